// Hook bound into every ilx_ram_1r1w: a flop array (no macro model) reports its accesses to
// the RAM access log and takes the bit flips that ilx_sram_fault_pkg::flip schedules for it.
module ilx_tb_mon_flop_ram #(
    parameter  int unsigned DEPTH        = 64,
    parameter  int unsigned WIDTH        = 64,
    parameter  bit          ALWAYS_MACRO = 1'b0,
    localparam int unsigned AW           = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             we,
    input logic [   AW-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic             re,
    input logic [   AW-1:0] raddr
);
  // Same choice as the wrapper: flops up to FLOP_MAX_BITS unless ALWAYS_MACRO, else macros
  // with their own models.
  if (!ALWAYS_MACRO && (DEPTH * WIDTH <= ilx_ram_pkg::FLOP_MAX_BITS)) begin : g_flop_array
    int unsigned log_id;
    int unsigned fault_id;
    string ram_path;

    // %m is <wrapper>.<hook>.g_flop_array (and any block below): the text before <hook>.
    function automatic string wrapper_path(string scope);
      int at = ilx_sram_fault_pkg::find_text(scope, ".g_flop_array", 0);
      for (int i = at - 1; i > 0; i--) if (scope.substr(i, i) == ".") return scope.substr(0, i - 1);
      return scope;
    endfunction

    initial begin
      ram_path = wrapper_path($sformatf("%m"));
      log_id   = ilx_tb_pkg::ram_log.register_flops(ram_path, DEPTH, WIDTH);
      fault_id = ilx_sram_fault_pkg::register_flops(ram_path, DEPTH, WIDTH);
    end

    always @(posedge clk)
      if (ilx_tb_pkg::ram_log_any && ilx_tb_pkg::ram_log.watched[log_id]) begin
        if (we === 1'b1) ilx_tb_pkg::ram_log.record(log_id, 1'b1, waddr, 256'(wdata));
        if (re === 1'b1) ilx_tb_pkg::ram_log.record(log_id, 1'b0, raddr, '0);
      end

    // Between rising edges, so that no write or read of the array races the flip; the
    // array is the wrapper's g_flops.mem_q.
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
