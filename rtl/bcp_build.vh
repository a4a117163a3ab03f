`ifndef BCP_BUILD_VH
`define BCP_BUILD_VH

// memory macros only in the synthesis build
`ifdef BCP_USE_MACROS
`define BCP_MACRO_DEFAULT 1
`else
`define BCP_MACRO_DEFAULT 0
`endif

`endif
