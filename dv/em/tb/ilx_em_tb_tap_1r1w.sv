// Access tap bound into every 1R1W macro model: reports the accesses of watched RAMs
// (command and completion FIFOs) to the FIFO access log.
module ilx_em_tb_tap_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic wen,
    input logic [AW-1:0] waddr,
    input logic ren,
    input logic [AW-1:0] raddr
);
  int tap_id = -1;

  initial begin
    #1;
    tap_id = ilx_em_tb_pkg::fifo_mon.attach($sformatf("%m"));
  end

  always @(posedge clk)
    if (tap_id >= 0 && ilx_em_tb_pkg::fifo_mon.watching) begin
      if (wen === 1'b1) ilx_em_tb_pkg::fifo_mon.record(tap_id, 1'b1, int'(waddr));
      if (ren === 1'b1) ilx_em_tb_pkg::fifo_mon.record(tap_id, 1'b0, int'(raddr));
    end
endmodule
