// Traffic counters (wrapping): keys, results, command packets, completions
// sent, completions per status; flags completions with an error status.
module ilx_regs_counters
  import ilx_pkg::*;
(
    input  logic               clk,
    input  logic               rst_ni,
    input  logic               key_accept_i,
    input  logic               result_leave_i,
    input  logic               cmd_packet_i,                // tlast beat accepted on cmd
    input  logic               cpl_sent_i,                  // completion beat accepted on cpl
    input  ilx_status_e        cpl_status_i,
    output logic        [31:0] key_count_o,
    output logic        [31:0] result_count_o,
    output logic        [31:0] cmd_count_o,
    output logic        [31:0] cpl_count_o,
    output logic        [31:0] status_count_o[NUM_STATUS],
    output logic               cmd_error_o                  // pulse: status OUT_OF_MEMORY or worse
);
  logic [31:0] key_count_q;
  logic [31:0] result_count_q;
  logic [31:0] cmd_count_q;
  logic [31:0] cpl_count_q;
  logic [31:0] status_count_q[NUM_STATUS];
  logic cmd_error_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      key_count_q <= '0;
    end else if (key_accept_i) begin
      key_count_q <= key_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      result_count_q <= '0;
    end else if (result_leave_i) begin
      result_count_q <= result_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_count_q <= '0;
    end else if (cmd_packet_i) begin
      cmd_count_q <= cmd_count_q + 32'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_count_q <= '0;
    end else if (cpl_sent_i) begin
      cpl_count_q <= cpl_count_q + 32'd1;
    end
  end

  for (genvar s = 0; s < NUM_STATUS; s++) begin : g_status
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        status_count_q[s] <= '0;
      end else if (cpl_sent_i && (cpl_status_i == ilx_status_e'(s))) begin
        status_count_q[s] <= status_count_q[s] + 32'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_error_q <= 1'b0;
    end else begin
      cmd_error_q <= cpl_sent_i && (cpl_status_i >= ST_OUT_OF_MEMORY);
    end
  end

  assign key_count_o = key_count_q;
  assign result_count_o = result_count_q;
  assign cmd_count_o = cmd_count_q;
  assign cpl_count_o = cpl_count_q;
  assign status_count_o = status_count_q;
  assign cmd_error_o = cmd_error_q;
endmodule
