// Round-robin merge of completion sources into the completion FIFO; each
// source's completions keep their order.
module ilx_regs_cpl_merge
  import ilx_pkg::*;
#(
    parameter int unsigned NUM_SRC = 3
) (
    input  logic     clk,
    input  logic     rst_ni,
    input  logic     src_valid_i [NUM_SRC],
    output logic     src_ready_o [NUM_SRC],
    input  ilx_cpl_t src_cpl_i   [NUM_SRC],
    output logic     push_valid_o,
    input  logic     push_ready_i,
    output ilx_cpl_t push_cpl_o
);
  logic [NUM_SRC-1:0] request;
  logic [NUM_SRC-1:0] grant;

  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) request[i] = src_valid_i[i];
  end

  // The pointer moves only when a completion is taken.
  ilx_regs_rr_arb #(
      .NUM_REQ(NUM_SRC)
  ) u_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .request_i(request),
      .advance_i(push_ready_i),
      .grant_o  (grant)
  );

  always_comb begin
    push_cpl_o = '0;
    for (int i = 0; i < NUM_SRC; i++) begin
      if (grant[i]) push_cpl_o = push_cpl_o | src_cpl_i[i];
    end
  end

  assign push_valid_o = |request;

  always_comb begin
    for (int i = 0; i < NUM_SRC; i++) src_ready_o[i] = grant[i] & push_ready_i;
  end
endmodule
