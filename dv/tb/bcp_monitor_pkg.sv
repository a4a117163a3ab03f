// Figures kept by the bound monitors. The monitors never clear them, so a
// test reads them at two points of a run and takes the difference.
package bcp_monitor_pkg;

  longint unsigned coinc_stall_cycles = 0;

endpackage
