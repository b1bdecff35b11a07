// Assertions for ilx_fifo: handshake, occupancy, bypass latency and the
// uncorrectable mark.
`ifndef SYNTHESIS
module ilx_fifo_chk #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    parameter  bit          BYPASS = 1'b0,
    localparam int unsigned CW     = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic             push_ready_o,
    input logic             pop_valid_o,
    input logic             pop_ready_i,
    input logic [WIDTH-1:0] pop_data_o,
    input logic             pop_uncorr_o,
    input logic [   CW-1:0] count_o
);
  logic push_fire;
  logic pop_fire;
  logic past_valid_q;  // $past() samples only post-reset cycles
  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire  = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) past_valid_q <= 1'b0;
    else past_valid_q <= 1'b1;
  end

  default clocking @(posedge clk);
  endclocking
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);  // sampled use of the async reset, checker only
  // verilator lint_on SYNCASYNCNET

  a_count_range :
  assert property (count_o <= CW'(DEPTH));
  a_ready_not_full :
  assert property (push_ready_o == (count_o != CW'(DEPTH)));
  a_valid_has_data :
  assert property (pop_valid_o |-> count_o != '0);
  a_count_step :
  assert property (past_valid_q |-> count_o == $past(
      count_o
  ) + CW'($past(
      push_fire
  )) - CW'($past(
      pop_fire
  )));
  // The head holds until it is taken.
  a_pop_hold :
  assert property (pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ) && $stable(
      pop_uncorr_o
  ));
  // A word pushed into an empty FIFO through the bypass is never marked.
  if (BYPASS) begin : g_bypass_clean
    a_bypass_unmarked :
    assert property (count_o == '0 && push_fire |=> !pop_uncorr_o);
  end
  // A stored word reaches the head within the RAM read latency.
  a_head_progress :
  assert property (count_o != '0 && !pop_valid_o |-> ##[1:2] pop_valid_o);
  if (BYPASS) begin : g_bypass
    a_bypass_latency :
    assert property (count_o == '0 && push_fire |=> pop_valid_o);
  end
endmodule

bind ilx_fifo ilx_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .BYPASS(BYPASS)
) u_fifo_chk (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .pop_uncorr_o(pop_uncorr_o),
    .count_o     (count_o)
);
`endif
