// Testbench-wide counters, logging, metrics and register addresses (included by ilx_tb_pkg).

typedef longint unsigned epoch_t;  // model epoch; the block's is 32 bits

localparam int unsigned TB_VRF_COUNT = `ILX_VRF_COUNT;
localparam int unsigned TB_NODE_DEPTH = `ILX_NODE_DEPTH;
localparam int unsigned TB_RESULT_DEPTH = `ILX_RESULT_DEPTH;
localparam int unsigned TB_CUT_DEPTH = `ILX_CUT_DEPTH;
localparam int unsigned TB_RULE_ROWS = `ILX_RULE_ROWS;
localparam int unsigned TB_RULES_PER_BUCKET = `ILX_RULES_PER_BUCKET;
localparam int unsigned TB_ACL_TABLES = `ILX_ACL_TABLES;
localparam int unsigned TB_OUT_CREDITS = `ILX_OUT_CREDITS;
localparam int unsigned TB_ACL_STAGE_DEPTH = `ILX_ACL_STAGE_DEPTH;
localparam int unsigned TB_SLOT_RATIO = `ILX_SLOT_RATIO;

// Register map (Ilex-LPM interface, Registers)
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_VERSION = 12'h004;
localparam logic [11:0] REG_PARAM_VRF = 12'h008;
localparam logic [11:0] REG_PARAM_NODE = 12'h00C;
localparam logic [11:0] REG_PARAM_RESULT = 12'h010;
localparam logic [11:0] REG_PARAM_ACL = 12'h014;
localparam logic [11:0] REG_PARAM_ACL_MEM = 12'h018;
localparam logic [11:0] REG_CTRL = 12'h020;
localparam logic [11:0] REG_STATUS = 12'h024;
localparam logic [11:0] REG_EPOCH = 12'h028;
localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
localparam logic [11:0] REG_ECC_CORR_COUNT = 12'h040;
localparam logic [11:0] REG_ECC_UNCORR_COUNT = 12'h044;
localparam logic [11:0] REG_ECC_CE_STATUS = 12'h048;  // corrected-error log
localparam logic [11:0] REG_ECC_CE_HEAD0 = 12'h04C;
localparam logic [11:0] REG_ECC_CE_HEAD1 = 12'h050;
localparam logic [11:0] REG_ECC_CE_HEAD2 = 12'h054;
localparam logic [11:0] REG_ECC_CE_POP = 12'h058;
localparam logic [11:0] REG_ECC_FILTER_CLEAR = 12'h05C;
localparam logic [11:0] REG_ECC_UE_STATUS = 12'h0B0;  // uncorrectable-error log
localparam logic [11:0] REG_ECC_UE_HEAD0 = 12'h0B4;
localparam logic [11:0] REG_ECC_UE_HEAD1 = 12'h0B8;
localparam logic [11:0] REG_ECC_UE_HEAD2 = 12'h0BC;
localparam logic [11:0] REG_ECC_UE_POP = 12'h0C0;
localparam logic [11:0] REG_KEY_COUNT = 12'h060;
localparam logic [11:0] REG_RESULT_COUNT = 12'h064;
localparam logic [11:0] REG_CMD_COUNT = 12'h068;
localparam logic [11:0] REG_CPL_COUNT = 12'h06C;
localparam logic [11:0] REG_STATUS_COUNT0 = 12'h080;
localparam logic [11:0] REG_FREE_WORDS0 = 12'h100;

function automatic logic [11:0] reg_free_words(int unsigned pool);
  return REG_FREE_WORDS0 + 12'(4 * pool);
endfunction

// Words of node bank k: a fixed share of NODE_DEPTH in quarters (Ilex-LPM interface,
// SRAM macros).
localparam int unsigned TB_NODE_BANK_QUARTERS[LEVELS] = '{4, 3, 3, 8, 6, 4, 3, 6, 2, 2, 2};

function automatic int unsigned tb_node_bank_depth(int unsigned node_depth, int unsigned level);
  return node_depth / 4 * TB_NODE_BANK_QUARTERS[level];
endfunction

// Words of route pool `pool` (node bank 0..10, result bank 11) at the given depths, the
// build's by default. Tests take route bank depths only from here.
function automatic int unsigned route_pool_depth(int unsigned pool,
                                                 int unsigned node_depth = TB_NODE_DEPTH,
                                                 int unsigned result_depth = TB_RESULT_DEPTH);
  /*verilator no_inline_task*/  // called at many sites: one copy
  return (pool == POOL_RESULT) ? result_depth : tb_node_bank_depth(node_depth, pool);
endfunction

// Delete-only scratch block of a route pool: the top 64 words of a node bank, the top 32 of
// the result bank (Ilex-LPM interface, Registers).
function automatic int unsigned route_scratch_words(int unsigned pool);
  return (pool == POOL_RESULT) ? 32 : 64;
endfunction

function automatic int unsigned route_scratch_base(int unsigned pool);
  return route_pool_depth(pool) - route_scratch_words(pool);
endfunction

// Free words of each pool right after init (Ilex-LPM interface, Registers).
function automatic int unsigned init_free_words(int unsigned pool);
  if (pool <= POOL_RESULT) return route_pool_depth(pool) - route_scratch_words(pool);
  if (pool < POOL_RULE) return TB_CUT_DEPTH;
  return TB_RULE_ROWS;
endfunction

// Opcodes and completion fields of the Ilex-LPM interface (Commands) that the RTL
// package does not name.
localparam ilx_opcode_e OP_ACL_REBUILD_CODE = ilx_opcode_e'(4'hA);
localparam ilx_opcode_e OP_ACL_CLAIM_CODE = ilx_opcode_e'(4'hB);
localparam int unsigned CPL_ECC_BIT = 88;

longint unsigned tb_cycle;  // clock edges since time 0
int unsigned tb_errors;
int unsigned tb_max_errors = 20;
bit tb_stop_request;  // set when too many errors; the top ends the run
bit tb_verbose;  // +VERBOSE: log every command and completion
bit tb_ports_only;  // gate-level run: nothing inside ilx_top is observed

function automatic void tb_error(string msg);
  tb_errors++;
  $display("ERROR [cycle %0d] %s", tb_cycle, msg);
  if (tb_errors >= tb_max_errors) tb_stop_request = 1;
endfunction

function automatic void tb_info(string msg);
  $display("INFO  [cycle %0d] %s", tb_cycle, msg);
  $fflush();  // long runs are followed through their log
endfunction

// One measured figure per line: "METRIC name value target". A target ">=N", "<=N" or "N"
// is checked, and a miss fails the run; "info" and other words are printed only.
function automatic string metric_line(string name, real value, string target);
  /*verilator no_inline_task*/  // called at many sites: one copy
  string op = target.len() > 2 ? target.substr(0, 1) : "";
  bit is_bound = op == ">=" || op == "<=";
  bit is_exact = target.len() > 0 && target[0] >= 8'h30 && target[0] <= 8'h39;  // a digit
  real bound = is_bound ? target.substr(2, target.len() - 1).atoreal() : target.atoreal();
  if (value == $floor(value)) $display("METRIC %s %0d %s", name, longint'(value), target);
  else $display("METRIC %s %0.2f %s", name, value, target);
  if ((op == ">=" && value < bound) || (op == "<=" && value > bound) ||
      (!is_bound && is_exact && value != bound))
    return $sformatf("target missed: %s is %0g, target %s", name, value, target);
  return "";
endfunction

function automatic void tb_metric(string name, real value, string target);
  string miss = metric_line(name, value, target);  // prints the METRIC line
  if (miss != "") tb_error(miss);
endfunction

// Uniform integer in [lo, hi] from the simulator's seeded generator.
function automatic int unsigned tb_rand(int unsigned lo, int unsigned hi);
  return $urandom_range(hi, lo);
endfunction

function automatic bit tb_chance(int unsigned percent);
  return $urandom_range(99, 0) < percent;
endfunction

function automatic logic [63:0] tb_rand64();
  return {$urandom(), $urandom()};
endfunction

// Top len bits of a 64-bit MSB-aligned value, the rest cleared.
function automatic logic [63:0] prefix_mask(logic [63:0] value, int unsigned len);
  /*verilator no_inline_task*/  // called at many sites: one copy
  if (len == 0) return '0;
  if (len >= 64) return value;
  return value & ~(64'hFFFF_FFFF_FFFF_FFFF >> len);
endfunction

function automatic int unsigned max_route_len(bit af);
  return af ? 64 : 32;
endfunction

function automatic string af_name(bit af);
  return af ? "v6" : "v4";
endfunction
