// Command intake shared by both blocks: the command FIFO, and beside it each beat's tlast
// in flops, so that an uncorrectable word cannot move a packet boundary.
module ilx_cmd_intake
  import ilx_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned RAM_ID  = RAM_ID_CMD_FIFO,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       init_done_i,    // tready stays low before it
    // command stream
    input  logic                       cmd_tvalid_i,
    output logic                       cmd_tready_o,
    input  logic         [ AXIS_W-1:0] cmd_tdata_i,
    input  logic                       cmd_tlast_i,
    output logic                       cmd_accept_o,   // a beat taken from the stream
    // beats to the framer
    output logic                       beat_valid_o,
    input  logic                       beat_ready_i,
    output logic         [ AXIS_W-1:0] beat_tdata_o,
    output logic                       beat_tlast_o,
    output logic                       beat_uncorr_o,
    output logic         [COUNT_W-1:0] count_o,
    output ilx_ecc_evt_t               ecc_evt_o
);
  logic               push_ready;
  logic               accept;
  logic               beat_take;
  // The tlast store's handshake and count equal the FIFO's; the checker compares them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               tlast_ready;
  logic               tlast_valid;
  logic [COUNT_W-1:0] tlast_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_tready_o = init_done_i & push_ready;
  assign accept       = cmd_tvalid_i & cmd_tready_o;
  assign cmd_accept_o = accept;

  ilx_fifo #(
      .WIDTH (AXIS_W),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID),
      .BYPASS(1'b1)
  ) u_cmd_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(accept),
      .push_ready_o(push_ready),
      .push_data_i (cmd_tdata_i),
      .pop_valid_o (beat_valid_o),
      .pop_ready_i (beat_ready_i),
      .pop_data_o  (beat_tdata_o),
      .pop_uncorr_o(beat_uncorr_o),
      .count_o     (count_o),
      .ecc_evt_o   (ecc_evt_o)
  );

  // Pushed and popped with the FIFO (same depth, same handshakes), so its head is the
  // tlast of the FIFO's head beat.
  assign beat_take = beat_valid_o & beat_ready_i;

  ilx_regs_queue #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_cmd_tlast (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(accept),
      .push_ready_o(tlast_ready),
      .push_data_i (cmd_tlast_i),
      .pop_valid_o (tlast_valid),
      .pop_ready_i (beat_take),
      .pop_data_o  (beat_tlast_o),
      .count_o     (tlast_count)
  );
endmodule
