// Signal bundle for the ilx_top ports, shared by the testbench agents.
interface ilx_tb_if (
    input logic clk
);
  import ilx_pkg::*;

  logic rst_ni;

  logic key_valid;
  logic key_ready;
  ilx_key_t key;

  logic result_valid;
  logic result_ready;
  ilx_result_t result;

  logic cmd_tvalid;
  logic cmd_tready;
  logic [AXIS_W-1:0] cmd_tdata;
  logic cmd_tlast;

  logic cpl_tvalid;
  logic cpl_tready;
  logic [AXIS_W-1:0] cpl_tdata;
  logic cpl_tlast;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic slot_phase;

  // Epoch counter of the top, observed for the write-invariant monitor only.
  logic [EPOCH_W-1:0] epoch;
endinterface
