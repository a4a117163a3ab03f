typedef struct {
  longint unsigned cycle;
  int              index;
  bit              level;
} bcp_gate_edge_t;

// A change logged at cycle c is sampled at edge c + 1, and it gives a gate
// word when that edge comes after the edge of RUN = 1 (start) and no later
// than the edge of RUN = 0 (stop).
function automatic bit bcp_gate_edge_recorded(longint unsigned cycle, longint unsigned start,
                                              longint unsigned stop);
  return cycle + 1 > start && cycle + 1 <= stop;
endfunction

// Gate levels change at chosen cycles, a random part of a period after the
// rising edge, since the inputs are asynchronous. The log gives the cycle
// whose rising edge precedes each change.
class bcp_gate_driver;
  virtual bcp_gate_if vif;
  real skew_min = 0.5;
  real skew_max = 15.0;

  bcp_gate_edge_t edges[$];

  protected bcp_gate_edge_t plan[$];
  protected bit level[4];
  protected event changed;

  function new(virtual bcp_gate_if vif);
    this.vif = vif;
  endfunction

  function void set_level(longint unsigned cycle, int index, bit value);
    plan.push_back('{cycle, index, value});
    plan.sort(change) with (change.cycle);
    ->changed;
  endfunction

  function void add_pulses(int index, longint unsigned first, longint unsigned period,
                           longint unsigned width, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      set_level(first + i * period, index, 1'b1);
      set_level(first + i * period + width, index, 1'b0);
    end
  endfunction

  function bit idle();
    return plan.size() == 0;
  endfunction

  task run();
    forever begin
      if (plan.size() == 0) @(changed);
      else if (plan[0].cycle > bcp_cycle()) begin
        fork
          #(bcp_edge_time(plan[0].cycle) - $realtime);
          @(changed);
        join_any
        disable fork;
      end else begin
        #(skew_min + (skew_max - skew_min) * bcp_uniform());
        while (plan.size() != 0 && plan[0].cycle <= bcp_cycle()) begin
          bcp_gate_edge_t change;
          change = plan.pop_front();
          if (level[change.index] != change.level) begin
            level[change.index] = change.level;
            vif.gate_in[change.index] = change.level;
            change.cycle = bcp_cycle();
            edges.push_back(change);
            bcp_info("gate", $sformatf("input %0d to %0d", change.index, change.level), 2);
          end
        end
      end
    end
  endtask
endclass
