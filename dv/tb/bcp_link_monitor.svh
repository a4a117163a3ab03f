// A run owns the link transfers that complete after the edge at which RUN = 1
// took effect, up to and including the edge at which RUN = 0 took effect.
class bcp_run_record;
  int index;
  longint unsigned start_cycle;
  longint unsigned stop_cycle;
  bit stopped;
  bit aborted;
  bcp_link_xfer_t xfers[$];

  function bit owns(longint unsigned cycle);
    return cycle > start_cycle && (!stopped || cycle <= stop_cycle);
  endfunction
endclass

class bcp_link_monitor;
  virtual bcp_link_bus_if vif;

  bcp_link_xfer_t xfers[$];
  bcp_run_record runs[$];
  int unsigned lane_words[BCP_LANES];
  bit keep_all = 1;

  function new(virtual bcp_link_bus_if vif);
    this.vif = vif;
  endfunction

  function bcp_run_record start_run(longint unsigned cycle);
    bcp_run_record run;
    run = new();
    run.index = runs.size();
    run.start_cycle = cycle;
    runs.push_back(run);
    return run;
  endfunction

  function void stop_run(longint unsigned cycle, bit aborted = 0);
    if (runs.size() == 0 || runs[$].stopped) return;
    runs[$].stopped = 1;
    runs[$].stop_cycle = cycle;
    runs[$].aborted = aborted;
  endfunction

  function bcp_run_record current_run();
    if (runs.size() == 0) return null;
    return runs[$];
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if ((vif.cb.tvalid & vif.cb.tready) != '0) sample(bcp_cycle());
    end
  endtask

  protected function void sample(longint unsigned cycle);
    logic [BCP_LANES-1:0] taken;
    taken = vif.cb.tvalid & vif.cb.tready;
    for (int lane = 0; lane < BCP_LANES; lane++) begin
      if (taken[lane]) begin
        bcp_link_xfer_t xfer;
        xfer.cycle = cycle;
        xfer.lane = lane;
        xfer.word = {vif.cb.tuser[8*lane+:8], vif.cb.tdata[64*lane+:64]};
        lane_words[lane]++;
        if (keep_all) xfers.push_back(xfer);
        if (runs.size() != 0 && runs[$].owns(cycle)) runs[$].xfers.push_back(xfer);
      end
    end
  endfunction

  // Checks the sent streams against the link rules: the disorder bound and
  // every heartbeat promise. Streams with clock jumps or error words are
  // expected to fail, so only the lanes in the mask are checked.
  function int unsigned check_link_rules(const ref bcp_link_xfer_t stream[$],
                                         input logic [BCP_LANES-1:0] lanes = '1,
                                         input int unsigned disorder = `BCP_DISORDER);
    logic [31:0] latest[BCP_LANES];
    logic [31:0] promise[BCP_LANES];
    bit seen[BCP_LANES];
    bit promised[BCP_LANES];
    int unsigned violations;
    violations = 0;
    foreach (stream[i]) begin
      int lane;
      logic [31:0] t;
      lane = stream[i].lane;
      if (!lanes[lane]) continue;
      t = bcp_time32(bcp_word_time(stream[i].word));
      case (bcp_word_kind(stream[i].word))
        BCP_KIND_SINGLE: begin
          if (promised[lane] && bcp_time_before(t, promise[lane])) begin
            violations++;
            bcp_error("monitor", $sformatf("lane %0d single %0d below heartbeat promise %0d",
                                           lane, t, promise[lane]));
          end
          if (seen[lane] && bcp_time_before(t, latest[lane]) && latest[lane] - t > disorder) begin
            violations++;
            bcp_error("monitor", $sformatf("lane %0d single %0d is %0d LSB behind %0d", lane, t,
                                           latest[lane] - t, latest[lane]));
          end
          if (!seen[lane] || bcp_time_before(latest[lane], t)) latest[lane] = t;
          seen[lane] = 1;
        end
        BCP_KIND_HEARTBEAT: begin
          if (!promised[lane] || bcp_time_before(promise[lane], t)) promise[lane] = t;
          promised[lane] = 1;
        end
        default: ;
      endcase
    end
    return violations;
  endfunction
endclass
