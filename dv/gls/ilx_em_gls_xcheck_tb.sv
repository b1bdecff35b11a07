// Gate-level reset check in Icarus: the synthesized ilx_em_top starts from X, takes reset with
// the clock running and must then hold every control output at 0 or 1 through init and after.
`timescale 1ps / 1ps

module ilx_em_gls_xcheck_tb;
  localparam int unsigned KEY_W = 158;  // ilx_em_key_t
  localparam int unsigned RESULT_W = 59;  // ilx_em_result_t
  localparam int unsigned AXIS_W = 256;
  localparam int unsigned HALF_PERIOD = 1250;  // 400 MHz
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned EM_ROWS = `ILX_EM_ROWS;
  localparam int unsigned INIT_LIMIT = EM_ROWS + 512;  // the interface's bound for init_done
  localparam int unsigned AFTER_INIT = 200;  // idle cycles checked after init
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [31:0] STATUS_IDLE = 32'h9;  // init_done, command path empty
  localparam int unsigned CONTROL_OUTPUTS = 7;

  logic clk;
  logic rst_ni;
  logic key_valid_i;
  logic key_ready_o;
  logic [KEY_W-1:0] key_i;
  logic result_valid_o;
  logic result_ready_i;
  logic [RESULT_W-1:0] result_o;
  logic cmd_tvalid_i;
  logic cmd_tready_o;
  logic [AXIS_W-1:0] cmd_tdata_i;
  logic cmd_tlast_i;
  logic cpl_tvalid_o;
  logic cpl_tready_i;
  logic [AXIS_W-1:0] cpl_tdata_o;
  logic cpl_tlast_o;
  logic psel_i;
  logic penable_i;
  logic pwrite_i;
  logic [11:0] paddr_i;
  logic [31:0] pwdata_i;
  logic [3:0] pstrb_i;
  logic [2:0] pprot_i;
  logic [31:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic irq_o;
  logic slot_phase_i;

  ilx_em_top dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .key_valid_i   (key_valid_i),
      .key_ready_o   (key_ready_o),
      .key_i         (key_i),
      .result_valid_o(result_valid_o),
      .result_ready_i(result_ready_i),
      .result_o      (result_o),
      .cmd_tvalid_i  (cmd_tvalid_i),
      .cmd_tready_o  (cmd_tready_o),
      .cmd_tdata_i   (cmd_tdata_i),
      .cmd_tlast_i   (cmd_tlast_i),
      .cpl_tvalid_o  (cpl_tvalid_o),
      .cpl_tready_i  (cpl_tready_i),
      .cpl_tdata_o   (cpl_tdata_o),
      .cpl_tlast_o   (cpl_tlast_o),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .slot_phase_i  (slot_phase_i)
  );

  wire [CONTROL_OUTPUTS-1:0] control_outputs = {
    key_ready_o, result_valid_o, cmd_tready_o, cpl_tvalid_o, pready_o, pslverr_o, irq_o
  };
  function automatic string output_name(input int unsigned index);  // index 0 = irq_o
    case (index)
      0: return "irq";
      1: return "pslverr";
      2: return "pready";
      3: return "cpl_tvalid";
      4: return "cmd_tready";
      5: return "result_valid";
      default: return "key_ready";
    endcase
  endfunction

  int unsigned x_cycles[CONTROL_OUTPUTS];
  int unsigned x_first[CONTROL_OUTPUTS];  // first cycle unknown
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned checks = 0;
  bit checking = 0;
  string phase = "reset";

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Sampled just before each rising edge, when the outputs have settled.
  always @(negedge clk) begin
    #(HALF_PERIOD - 10);
    if (checking) begin
      checks++;
      for (int i = 0; i < CONTROL_OUTPUTS; i++)
      if (control_outputs[i] === 1'bx || control_outputs[i] === 1'bz) begin
        if (x_cycles[i] == 0) x_first[i] = cycle;
        x_cycles[i]++;
      end
    end
    if (checking && ^control_outputs === 1'bx) begin
      errors++;
      if (errors <= 20)
        $display(
            "ERROR cycle %0d (%s): {key_ready, result_valid, cmd_tready, %s} = %b",
            cycle,
            phase,
            "cpl_tvalid, pready, pslverr, irq",
            control_outputs
        );
    end
  end

  // One APB read; data and error are sampled with pready.
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    @(posedge clk);
    #1;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = addr;
    @(posedge clk);
    #1;
    penable_i = 1'b1;
    do @(posedge clk); while (pready_o !== 1'b1 && cycle < INIT_LIMIT * 2);
    data = prdata_o;
    err  = pslverr_o;
    #1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    paddr_i = 'x;
  endtask

  initial begin
    logic [31:0] status;
    logic status_err;
    int unsigned release_cycle;
    // Valids and selects idle; data inputs stay unknown, as they may on a real bus.
    rst_ni = 1'bx;
    key_valid_i = 1'b0;
    key_i = 'x;
    result_ready_i = 1'b1;
    cmd_tvalid_i = 1'b0;
    cmd_tdata_i = 'x;
    cmd_tlast_i = 1'bx;
    cpl_tready_i = 1'b1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'bx;
    paddr_i = 'x;
    pwdata_i = 'x;
    pstrb_i = 'x;
    pprot_i = 'x;
    slot_phase_i = 1'b0;  // ilx_top's phase output is known out of its reset
    #(3 * HALF_PERIOD + 100);
    rst_ni = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    checking = 1;  // asynchronous reset has acted
    repeat (RESET_CYCLES - 2) @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_ni = 1'b1;
    release_cycle = cycle;
    phase = "init";
    while (key_ready_o !== 1'b1 && cycle - release_cycle < INIT_LIMIT) @(posedge clk);
    if (key_ready_o !== 1'b1) begin
      $display("ERROR key_ready not seen within %0d cycles of reset release", INIT_LIMIT);
      errors++;
    end else begin
      $display("INFO  key_ready after %0d cycles", cycle - release_cycle);
    end
    phase = "after init";
    apb_read(REG_STATUS, status, status_err);
    $display("INFO  STATUS %h pslverr %b", status, status_err);
    if (status_err !== 1'b0 || status !== STATUS_IDLE) begin
      $display("ERROR STATUS read: data %h pslverr %b, want %h", status, status_err, STATUS_IDLE);
      errors++;
    end
    repeat (AFTER_INIT) @(posedge clk);
    $display("INFO  control outputs checked on %0d cycles", checks);
    for (int i = CONTROL_OUTPUTS - 1; i >= 0; i--) begin
      string name;
      name = output_name(i);
      if (x_cycles[i] == 0) $display("INFO  %s: never unknown", name);
      else
        $display(
            "INFO  %s: %0d cycles unknown, the first at cycle %0d", name, x_cycles[i], x_first[i]
        );
    end
    if (errors == 0) $display("TEST gls_em_xcheck PASSED");
    else $display("TEST gls_em_xcheck FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
