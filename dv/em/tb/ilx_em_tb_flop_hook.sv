// Hook bound into every ilx_ram_1r1w (as the top-level testbench of ilx_top does): a flop
// array (no macro model) registers with the fault package, takes its bit flips between
// clock edges, and reports its writes to the FIFO access log.
module ilx_em_tb_flop_hook #(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 64,
    parameter  bit          ALWAYS_MACRO = 1'b0,
    localparam int unsigned AW           = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic          clk,
    input logic          we,
    input logic [AW-1:0] waddr
);
  if (!ALWAYS_MACRO && (DEPTH * WIDTH <= ilx_ram_pkg::FLOP_MAX_BITS)) begin : g_flop_array
    int unsigned fault_id;
    string ram_path;

    // %m is <wrapper>.<hook>.g_flop_array: the text before <hook>.
    function automatic string wrapper_path(string scope);
      int at = ilx_sram_fault_pkg::find_text(scope, ".g_flop_array", 0);
      for (int i = at - 1; i > 0; i--) if (scope.substr(i, i) == ".") return scope.substr(0, i - 1);
      return scope;
    endfunction

    initial begin
      ram_path = wrapper_path($sformatf("%m"));
      fault_id = ilx_sram_fault_pkg::register_flops(ram_path, DEPTH, WIDTH);
    end

    always @(posedge clk)
      if (ilx_em_tb_pkg::fifo_mon.watching && we === 1'b1)
        ilx_em_tb_pkg::fifo_mon.accesses.push_back('{ram_path: ram_path, write: 1'b1,
                                                   word: int'(waddr),
                                                   cycle: ilx_em_tb_pkg::tb_cycle});

    // Between rising edges; the array is the wrapper's g_flops.mem_q.
    always @(negedge clk)
      if (ilx_sram_fault_pkg::flop_pending_count != 0) begin
        int unsigned row;
        int unsigned bit_idx;
        while (ilx_sram_fault_pkg::take_flop_flip(
            fault_id, row, bit_idx
        )) begin
          g_flops.mem_q[row][bit_idx] = ~g_flops.mem_q[row][bit_idx];
        end
      end
  end
endmodule
