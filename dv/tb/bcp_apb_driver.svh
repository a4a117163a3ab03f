class bcp_apb_driver;
  virtual bcp_apb_if vif;
  int unsigned ready_timeout = 1000;

  // edge at which the last access phase completed
  longint unsigned last_cycle;
  int unsigned accesses;

  protected semaphore lock;

  function new(virtual bcp_apb_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task write(input logic [11:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    access(1'b1, addr, data, unused, slverr);
  endtask

  task read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    access(1'b0, addr, $urandom, data, slverr);
  endtask

  protected task access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit slverr);
    int unsigned waits;
    lock.get();

    // setup
    @(vif.cb);
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= wdata;

    // access, held until PREADY
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    waits = 0;
    do begin
      @(vif.cb);
      if (++waits > ready_timeout) bcp_fail($sformatf("APB access to %h never completed", addr));
    end while (!vif.cb.pready);

    rdata = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    last_cycle = bcp_cycle();
    accesses++;
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    bcp_info("apb", $sformatf("%s %h data %h%s", write ? "write" : "read", addr,
                              write ? wdata : rdata, slverr ? " PSLVERR" : ""), 3);
    lock.put();
  endtask
endclass
