// Layout harness for make pnr (not part of the design): the completion merge feeding the
// completion FIFO as ilx_regs joins them, so that the merge's path through the SECDED encoder
// into the FIFO's register-file write data is placed, clock-tree built and hold-repaired.
module ilx_regs_cpl_fifo
  import ilx_pkg::*;
#(
    // The sizes of ilx_regs' completion path.
    localparam int unsigned NUM_CPL_SRC = 3,  // route engine, commit, framer
    localparam int unsigned CPL_FIFO_DEPTH = 16,
    localparam int unsigned CPL_W = $bits(ilx_cpl_t),
    localparam int unsigned COUNT_W = $clog2(CPL_FIFO_DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       src_valid_i [NUM_CPL_SRC],
    output logic                       src_ready_o [NUM_CPL_SRC],
    input  ilx_cpl_t                   src_cpl_i   [NUM_CPL_SRC],
    output logic                       pop_valid_o,
    input  logic                       pop_ready_i,
    output logic         [  CPL_W-1:0] pop_data_o,
    output logic                       pop_uncorr_o,
    output logic         [COUNT_W-1:0] count_o,
    output ilx_ecc_evt_t               ecc_evt_o
);
  logic     cpl_push_valid;
  logic     cpl_push_ready;
  ilx_cpl_t cpl_push;

  ilx_regs_cpl_merge #(
      .NUM_SRC(NUM_CPL_SRC)
  ) u_cpl_merge (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .src_valid_i (src_valid_i),
      .src_ready_o (src_ready_o),
      .src_cpl_i   (src_cpl_i),
      .push_valid_o(cpl_push_valid),
      .push_ready_i(cpl_push_ready),
      .push_cpl_o  (cpl_push)
  );

  ilx_fifo #(
      .WIDTH       (CPL_W),
      .DEPTH       (CPL_FIFO_DEPTH),
      .RAM_ID      (RAM_ID_CPL_FIFO),
      .BYPASS      (1'b1),
      .ALWAYS_MACRO(1'b1)
  ) u_cpl_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(cpl_push_valid),
      .push_ready_o(cpl_push_ready),
      .push_data_i (cpl_push),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .pop_uncorr_o(pop_uncorr_o),
      .count_o     (count_o),
      .ecc_evt_o   (ecc_evt_o)
  );

endmodule
