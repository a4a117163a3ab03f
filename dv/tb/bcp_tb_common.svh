localparam int BCP_LANES = `BCP_NUM_MOD;
localparam real BCP_CLK_PERIOD = 15.625;
localparam longint unsigned BCP_FINE_PER_TICK = 1024;
localparam logic [49:0] BCP_TIME50_MASK = '1;

// link word kinds
localparam logic [1:0] BCP_KIND_SINGLE = 2'b00;
localparam logic [1:0] BCP_KIND_HEARTBEAT = 2'b01;
localparam logic [1:0] BCP_KIND_ERROR_A = 2'b10;
localparam logic [1:0] BCP_KIND_ERROR_B = 2'b11;

// register map
localparam logic [11:0] BCP_REG_ID = 12'h000;
localparam logic [11:0] BCP_REG_RUN = 12'h004;
localparam logic [11:0] BCP_REG_CONFIG = 12'h008;
localparam logic [11:0] BCP_REG_STATUS = 12'h00C;
localparam logic [11:0] BCP_REG_IRQ_STATUS = 12'h010;
localparam logic [11:0] BCP_REG_IRQ_EN = 12'h014;
localparam logic [11:0] BCP_REG_MODULE_EN = 12'h018;
localparam logic [11:0] BCP_REG_LINK_TIMEOUT = 12'h01C;
localparam logic [11:0] BCP_REG_COINC_WIN = 12'h020;
localparam logic [11:0] BCP_REG_DELAY_OFS = 12'h024;
localparam logic [11:0] BCP_REG_POLICY = 12'h028;
localparam logic [11:0] BCP_REG_MIN_MOD_SEP = 12'h02C;
localparam logic [11:0] BCP_REG_E_LO = 12'h030;
localparam logic [11:0] BCP_REG_E_HI = 12'h034;
localparam logic [11:0] BCP_REG_CAL_ADDR = 12'h038;
localparam logic [11:0] BCP_REG_CAL_DATA = 12'h03C;
localparam logic [11:0] BCP_REG_HIST_BASE = 12'h040;
localparam logic [11:0] BCP_REG_RADIAL_BINS = 12'h044;
localparam logic [11:0] BCP_REG_TOF_BINS = 12'h048;
localparam logic [11:0] BCP_REG_TOF_BIN_W = 12'h04C;
localparam logic [11:0] BCP_REG_NUM_PLANES = 12'h050;
localparam logic [11:0] BCP_REG_LUT_ADDR = 12'h054;
localparam logic [11:0] BCP_REG_LUT_DATA = 12'h058;
localparam logic [11:0] BCP_REG_LIST_BASE = 12'h060;
localparam logic [11:0] BCP_REG_LIST_SIZE = 12'h064;
localparam logic [11:0] BCP_REG_LIST_TAIL = 12'h068;
localparam logic [11:0] BCP_REG_LIST_HEAD = 12'h06C;
localparam logic [11:0] BCP_REG_LIST_IRQ_LEVEL = 12'h070;
localparam logic [11:0] BCP_REG_TIMEOUT_STATUS = 12'h080;
localparam logic [11:0] BCP_REG_LINK_ERROR_STATUS = 12'h084;
localparam logic [11:0] BCP_REG_DROP_STATUS = 12'h088;
localparam logic [11:0] BCP_REG_SINGLES_IN = 12'h100;
localparam logic [11:0] BCP_REG_ACCEPTED = 12'h104;
localparam logic [11:0] BCP_REG_REJECTED = 12'h108;
localparam logic [11:0] BCP_REG_DROPPED = 12'h10C;
localparam logic [11:0] BCP_REG_SORTER_OVERFLOWS = 12'h110;
localparam logic [11:0] BCP_REG_PROMPTS = 12'h114;
localparam logic [11:0] BCP_REG_DELAYS = 12'h118;
localparam logic [11:0] BCP_REG_PROMPT_MULTIPLES = 12'h11C;
localparam logic [11:0] BCP_REG_DELAYED_MULTIPLES = 12'h120;
localparam logic [11:0] BCP_REG_PROMPT_TRUNCATED = 12'h124;
localparam logic [11:0] BCP_REG_DELAYED_TRUNCATED = 12'h128;
localparam logic [11:0] BCP_REG_DELAY_OVERFLOWS = 12'h12C;
localparam logic [11:0] BCP_REG_OUT_OF_RANGE = 12'h130;
localparam logic [11:0] BCP_REG_SATURATED = 12'h134;
localparam logic [11:0] BCP_REG_LIST_LOST = 12'h138;
localparam logic [11:0] BCP_REG_BUS_ERRORS = 12'h13C;

localparam logic [31:0] BCP_ID_VALUE = 32'h4243_5001;

// error accounting
int unsigned bcp_error_count = 0;
int unsigned bcp_error_limit = 20;
int unsigned bcp_verbosity = 1;
string bcp_test_name = "none";

// The first rising edge is at half a period, and it is cycle 0. The result is
// valid anywhere inside a cycle, so it does not depend on process order at
// the edge.
function automatic longint unsigned bcp_cycle();
  real position;
  position = $realtime / BCP_CLK_PERIOD - 0.5;
  if (position < 0.0) return 0;
  return longint'($floor(position + 1.0e-6));
endfunction

function automatic real bcp_edge_time(longint unsigned cycle);
  return (real'(cycle) + 0.5) * BCP_CLK_PERIOD;
endfunction

function automatic void bcp_fail(string message);
  $fatal(1, "TEST %s FAILED: %s", bcp_test_name, message);
endfunction

function automatic void bcp_error(string source, string message);
  bcp_error_count++;
  $display("ERROR [%s] cycle %0d: %s", source, bcp_cycle(), message);
  if (bcp_error_count >= bcp_error_limit)
    bcp_fail($sformatf("%0d errors, the limit", bcp_error_count));
endfunction

function automatic void bcp_info(string source, string message, int unsigned level = 1);
  if (level <= bcp_verbosity) $display("INFO [%s] cycle %0d: %s", source, bcp_cycle(), message);
endfunction

// random helpers on $urandom
function automatic bit bcp_chance(int unsigned percent);
  return $urandom_range(99, 0) < percent;
endfunction

function automatic real bcp_uniform();
  return (real'($urandom) + 0.5) / 4294967296.0;
endfunction

function automatic real bcp_gauss();
  return $sqrt(-2.0 * $ln(bcp_uniform())) * $cos(2.0 * 3.14159265358979 * bcp_uniform());
endfunction

function automatic real bcp_exponential(real mean);
  return -mean * $ln(bcp_uniform());
endfunction

function automatic longint unsigned bcp_urandom64();
  return {$urandom, $urandom};
endfunction

// link words
function automatic logic [71:0] bcp_single_word(bcp_single_t single);
  return {BCP_KIND_SINGLE, single.energy, single.crystal, single.time50};
endfunction

function automatic logic [71:0] bcp_heartbeat_word(logic [49:0] time50);
  return {BCP_KIND_HEARTBEAT, 20'd0, time50};
endfunction

function automatic logic [1:0] bcp_word_kind(logic [71:0] word);
  return word[71:70];
endfunction

function automatic logic [49:0] bcp_word_time(logic [71:0] word);
  return word[49:0];
endfunction

function automatic bcp_single_t bcp_word_single(logic [71:0] word, int lane);
  bcp_single_t single;
  single.time50 = word[49:0];
  single.module_id = 5'(lane);
  single.crystal = word[57:50];
  single.energy = word[69:58];
  return single;
endfunction

// the 32-bit time used inside the block
function automatic logic [31:0] bcp_time32(logic [49:0] time50);
  return time50[31:0];
endfunction

// a is earlier than b, modulo 2^32
function automatic bit bcp_time_before(logic [31:0] a, logic [31:0] b);
  logic [31:0] difference;
  difference = b - a;
  return difference != 0 && difference < 32'h8000_0000;
endfunction
