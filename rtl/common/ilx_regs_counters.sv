// Traffic counters (wrapping): one per event input (keys, results, command packets,
// completions sent, ...), completions per status; flags completions with an error status.
module ilx_regs_counters
  import ilx_pkg::*;
#(
    parameter int unsigned NUM_EVENTS     = 4,
    parameter int unsigned NUM_STATUS_CNT = NUM_STATUS,
    parameter int unsigned ERROR_STATUS   = 32'(ST_OUT_OF_MEMORY)  // this status and above: irq
) (
    input  logic        clk,
    input  logic        rst_ni,
    input  logic        event_i       [    NUM_EVENTS],
    input  logic        cpl_sent_i,                      // completion beat accepted on cpl
    input  logic [ 3:0] cpl_status_i,
    output logic [31:0] event_count_o [    NUM_EVENTS],
    output logic [31:0] status_count_o[NUM_STATUS_CNT],
    output logic        cmd_error_o                      // pulse: status ERROR_STATUS or worse
);
  logic [31:0] event_count_q [    NUM_EVENTS];
  logic [31:0] status_count_q[NUM_STATUS_CNT];
  logic        cmd_error_q;

  for (genvar e = 0; e < NUM_EVENTS; e++) begin : g_event
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        event_count_q[e] <= '0;
      end else if (event_i[e]) begin
        event_count_q[e] <= event_count_q[e] + 32'd1;
      end
    end
  end

  for (genvar s = 0; s < NUM_STATUS_CNT; s++) begin : g_status
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        status_count_q[s] <= '0;
      end else if (cpl_sent_i && (cpl_status_i == 4'(s))) begin
        status_count_q[s] <= status_count_q[s] + 32'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_error_q <= 1'b0;
    end else begin
      cmd_error_q <= cpl_sent_i && (cpl_status_i >= 4'(ERROR_STATUS));
    end
  end

  assign event_count_o  = event_count_q;
  assign status_count_o = status_count_q;
  assign cmd_error_o    = cmd_error_q;
endmodule
