// Testbench-wide counters, logging, metrics and register addresses (included by ilx_em_tb_pkg).

localparam int unsigned EM_WAYS = EM_MAX_WAYS;  // the block has five ways
localparam int unsigned TB_EM_ROWS = `ILX_EM_ROWS;
localparam int unsigned TB_EM_SEARCH = `ILX_EM_SEARCH;
localparam int unsigned TB_SLOT_RATIO = `ILX_EM_SLOT_RATIO;
localparam int unsigned TB_ROW_BITS = $clog2(TB_EM_ROWS);
localparam int unsigned TB_OUT_CREDITS = EM_DEF_OUT_CREDITS;

// Register map (exact-match interface, Registers)
localparam logic [11:0] REG_ID = 12'h000;
localparam logic [11:0] REG_VERSION = 12'h004;
localparam logic [11:0] REG_PARAM_ROWS = 12'h008;
localparam logic [11:0] REG_PARAM_EM = 12'h00C;
localparam logic [11:0] REG_CONTROL = 12'h020;
localparam logic [11:0] REG_STATUS = 12'h024;
localparam logic [11:0] REG_EPOCH = 12'h028;
localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
localparam logic [11:0] REG_ECC_CORR_COUNT = 12'h040;
localparam logic [11:0] REG_ECC_UNCORR_COUNT = 12'h044;
localparam logic [11:0] REG_ECC_CE_STATUS = 12'h048;
localparam logic [11:0] REG_ECC_CE_HEAD0 = 12'h04C;
localparam logic [11:0] REG_ECC_CE_HEAD1 = 12'h050;
localparam logic [11:0] REG_ECC_CE_HEAD2 = 12'h054;
localparam logic [11:0] REG_ECC_CE_POP = 12'h058;
localparam logic [11:0] REG_ECC_FILTER_CLEAR = 12'h05C;
localparam logic [11:0] REG_KEY_COUNT = 12'h060;
localparam logic [11:0] REG_RESULT_COUNT = 12'h064;
localparam logic [11:0] REG_CMD_COUNT = 12'h068;
localparam logic [11:0] REG_CPL_COUNT = 12'h06C;
localparam logic [11:0] REG_HIT_COUNT = 12'h070;
localparam logic [11:0] REG_LOOKUP_ERR_COUNT = 12'h074;
localparam logic [11:0] REG_STATUS_COUNT0 = 12'h080;
localparam logic [11:0] REG_ECC_UE_STATUS = 12'h0B0;
localparam logic [11:0] REG_ECC_UE_HEAD0 = 12'h0B4;
localparam logic [11:0] REG_ECC_UE_HEAD1 = 12'h0B8;
localparam logic [11:0] REG_ECC_UE_HEAD2 = 12'h0BC;
localparam logic [11:0] REG_ECC_UE_POP = 12'h0C0;
localparam logic [11:0] REG_ENTRIES0 = 12'h100;
localparam logic [11:0] REG_SEED_LO0 = 12'h120;

localparam logic [31:0] EM_ID_VALUE = 32'h494C_5845;  // "ILXE"
localparam logic [31:0] EM_VERSION_VALUE = 32'h0001_0000;
localparam int unsigned EM_INIT_LIMIT = TB_EM_ROWS + 512;  // init_done within this

// Completion beat fields (exact-match interface, Commands)
localparam int unsigned CPL_CHANGED_BIT = 251;
localparam int unsigned CPL_ECC_BIT = 88;

typedef longint unsigned epoch_t;  // model epoch; the block's is 32 bits

longint unsigned tb_cycle;  // clock edges since time 0
int unsigned tb_errors;
int unsigned tb_max_errors = 20;
bit tb_stop_request;
bit tb_verbose;

function automatic void tb_error(string msg);
  tb_errors++;
  $display("ERROR [cycle %0d] %s", tb_cycle, msg);
  if (tb_errors >= tb_max_errors) tb_stop_request = 1;
endfunction

function automatic void tb_info(string msg);
  $display("INFO  [cycle %0d] %s", tb_cycle, msg);
  $fflush();
endfunction

// One measured figure per line: "METRIC name value target". A target ">=N", "<=N" or "N"
// is checked, and a miss fails the run; "info" and other words are printed only.
function automatic void tb_metric(string name, real value, string target);
  string op = target.len() > 2 ? target.substr(0, 1) : "";
  bit is_bound = op == ">=" || op == "<=";
  bit is_exact = target.len() > 0 && target[0] >= 8'h30 && target[0] <= 8'h39;
  real bound = is_bound ? target.substr(2, target.len() - 1).atoreal() : target.atoreal();
  if (value == $floor(value)) $display("METRIC %s %0d %s", name, longint'(value), target);
  else $display("METRIC %s %0.2f %s", name, value, target);
  if ((op == ">=" && value < bound) || (op == "<=" && value > bound) ||
      (!is_bound && is_exact && value != bound))
    tb_error($sformatf("target missed: %s is %0g, target %s", name, value, target));
endfunction

// Test-plan cover points: counted by name, printed at the end, missing ones listed.
int unsigned tb_cover_hits[string];

function automatic void tb_cover(string name);
  if (!tb_cover_hits.exists(name)) tb_cover_hits[name] = 0;
  tb_cover_hits[name]++;
endfunction

function automatic int unsigned tb_rand(int unsigned lo, int unsigned hi);
  return $urandom_range(hi, lo);
endfunction

function automatic bit tb_chance(int unsigned percent);
  return $urandom_range(99, 0) < percent;
endfunction

function automatic logic [63:0] tb_rand64();
  return {$urandom(), $urandom()};
endfunction

function automatic logic [127:0] tb_rand128();
  return {$urandom(), $urandom(), $urandom(), $urandom()};
endfunction
