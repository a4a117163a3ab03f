`ifndef BCP_DEFS_VH
`define BCP_DEFS_VH

// sizes
`define BCP_NUM_MOD 24
`define BCP_MOD_W 5
`define BCP_GROUP_LINKS 4
`define BCP_GROUPS 6
`define BCP_XTAL_W 8
`define BCP_GXTAL_W 13
`define BCP_ENERGY_W 12
`define BCP_COARSE_W 40
`define BCP_FINE_W 10
`define BCP_TIME_W 32
`define BCP_SORT_TIME_W 18

// link word {tuser, tdata}
`define BCP_LINK_W 72
`define BCP_LINK_KIND 71:70
`define BCP_LINK_ENERGY 69:58
`define BCP_LINK_XTAL 57:50
`define BCP_LINK_COARSE 49:10
`define BCP_LINK_FINE 9:0
`define BCP_LINK_TIME 31:0
`define BCP_LINK_COARSE_HIGH 49:32
`define BCP_KIND_SINGLE 2'b00
`define BCP_KIND_HEARTBEAT 2'b01

// time limits in LSB
`define BCP_DISORDER 32'd16777
`define BCP_SORT_SPAN 32'd131071
`define BCP_RANGE_LIMIT 32'd16777216
`define BCP_RUN_CLOCK_STEP 32'd1024
`define BCP_MARK_PERIOD 40'd64000

// single record {time, module, crystal, energy}
`define BCP_SINGLE_W 57
`define BCP_SINGLE_TIME 56:25
`define BCP_SINGLE_MOD 24:20
`define BCP_SINGLE_XTAL 19:12
`define BCP_SINGLE_GXTAL 24:12
`define BCP_SINGLE_ENERGY 11:0

// merge record {time[26:0], module, crystal, energy} and merge bound
`define BCP_MERGE_TIME_W 27
`define BCP_MERGE_SINGLE_W 52
`define BCP_MERGE_SINGLE_TIME 51:25
`define BCP_SEED_TIME_W 50

// list word and coincidence token
`define BCP_WORD_W 64
`define BCP_WORD_IS_EVENT_N 63
`define BCP_WORD_TYPE 63:61
`define BCP_WORD_DELAYED 62
`define BCP_WORD_XTAL_A 61:49
`define BCP_WORD_XTAL_B 48:36
`define BCP_WORD_DT 35:24
`define BCP_WORD_ENERGY_A 23:12
`define BCP_WORD_ENERGY_B 11:0
`define BCP_WORD_GATE_LEVEL 42
`define BCP_WORD_GATE_INPUT 41:40
`define BCP_WORD_COARSE 39:0
`define BCP_WORD_LOST 31:0
`define BCP_TYPE_MARK 3'b100
`define BCP_TYPE_GATE 3'b101
`define BCP_TYPE_LOSS 3'b110
`define BCP_DT_W 12

// run state
`define BCP_RUN_STATE_W 2
`define BCP_STATE_IDLE 2'd0
`define BCP_STATE_RUNNING 2'd1
`define BCP_STATE_DRAINING 2'd2

// registered run-state copies, two bits each in unit_run_state
`define BCP_UNIT_COPIES 6
`define BCP_COPY_MERGE 0
`define BCP_COPY_CALIB 1
`define BCP_COPY_COINC 2
`define BCP_COPY_LOR 3
`define BCP_COPY_HIST 4
`define BCP_COPY_LIST 5

// policy
`define BCP_POLICY_W 2
`define BCP_POLICY_TAKE_ALL_GOODS 2'd0
`define BCP_POLICY_KILL_MULTIPLES 2'd1
`define BCP_POLICY_MAX_ENERGY 2'd2

// configuration widths
`define BCP_WIN_W 11
`define BCP_DELAY_OFS_W 8
`define BCP_SEP_W 4
`define BCP_TIMEOUT_W 7

// axi
`define BCP_ADDR_W 32
`define BCP_DATA_W 64
`define BCP_ID_W 4
`define BCP_ID_LIST 4'd0
`define BCP_ID_HIST 4'd1
`define BCP_RESP_OKAY 2'b00

// apb
`define BCP_APB_ADDR_W 12

`endif
