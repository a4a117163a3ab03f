// Figures kept by the bound monitors. Tests read them between two points of
// a run, because the monitors never clear them.
package bcp_monitor_pkg;

  longint unsigned coinc_stall_cycles = 0;
  longint unsigned coinc_offer_cycles = 0;
  longint unsigned hist_hold_cycles = 0;

endpackage
