class bcp_watchdog;
  longint unsigned budget = 100_000;

  task run();
    forever begin
      longint unsigned now;
      now = bcp_cycle();
      if (now >= budget) bcp_fail($sformatf("cycle budget of %0d cycles used up", budget));
      #(real'(budget - now) * BCP_CLK_PERIOD);
    end
  endtask
endclass
