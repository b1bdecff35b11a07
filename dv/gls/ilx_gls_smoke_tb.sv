// Top-level smoke test at the ports of ilx_top, plain enough for Icarus on the netlist (ILX_GLS)
// and Verilator on the RTL: route inserts and deletes, their completions, then lookups.
`timescale 1ps / 1ps

module ilx_gls_smoke_tb;
  localparam int unsigned KEY_W = 320;  // ilx_key_t
  localparam int unsigned RESULT_W = 84;  // ilx_result_t
  localparam int unsigned AXIS_W = 256;
  localparam int unsigned HALF_PERIOD = 1250;  // 400 MHz
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned INIT_LIMIT = 2000;  // cycles from reset release to init done (131 on the RTL)
  localparam int unsigned CYCLE_LIMIT = 4000;  // whole test (about 720 on the RTL): a hang fails
  localparam int unsigned MAX_CMDS = 16;
  localparam int unsigned MAX_KEYS = 32;
  localparam int unsigned VRF_COUNT = `ILX_VRF_COUNT;
  localparam logic [11:0] BAD_VRF = VRF_COUNT;  // first VRF past the table

  localparam logic [3:0] OP_ROUTE_INSERT = 4'd1;
  localparam logic [3:0] OP_ROUTE_DELETE = 4'd2;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_REPLACED = 4'd1;
  localparam logic [3:0] ST_NOT_FOUND = 4'd2;
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [11:0] REG_EPOCH = 12'h028;
  localparam logic [11:0] REG_KEY_COUNT = 12'h060;
  localparam logic [11:0] REG_RESULT_COUNT = 12'h064;
  localparam logic [11:0] REG_CPL_COUNT = 12'h06C;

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
  logic slot_phase_o;  // not checked here

  // The netlist has its parameters fixed by synthesis; the RTL gets the same ones.
`ifdef ILX_GLS
  ilx_top dut (
`else
  ilx_top #(
      .VRF_COUNT       (`ILX_VRF_COUNT),
      .NODE_DEPTH      (`ILX_NODE_DEPTH),
      .RESULT_DEPTH    (`ILX_RESULT_DEPTH),
      .CUT_DEPTH       (`ILX_CUT_DEPTH),
      .RULE_ROWS       (`ILX_RULE_ROWS),
      .RULES_PER_BUCKET(`ILX_RULES_PER_BUCKET)
  ) dut (
`endif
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
      .slot_phase_o  (slot_phase_o)
  );

  logic [AXIS_W-1:0] expected_cpl[MAX_CMDS];
  logic [RESULT_W-1:0] expected_result[MAX_KEYS];
  int unsigned key_accept_cycle[MAX_KEYS];
  int unsigned cmds_sent = 0;
  int unsigned cpls_seen = 0;
  int unsigned keys_sent = 0;
  int unsigned results_seen = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned first_latency = 0;
  logic [31:0] epoch = 0;  // the block's epoch as this test expects it
  bit result_stall = 0;  // fixed backpressure pattern on the result stream

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk)
    if (cycle == CYCLE_LIMIT) begin
      $display("ERROR cycle limit %0d reached: %0d of %0d completions, %0d of %0d results",
               CYCLE_LIMIT, cpls_seen, cmds_sent, results_seen, keys_sent);
      $display("TEST gls_smoke FAILED (%0d errors)", errors + 1);
      $finish;
    end

  // Drive at 1 ps past a rising edge; sample 10 ps before the next one, when outputs have
  // settled, so a transfer is decided the same way in Icarus and Verilator.
  task automatic wait_sample();
    @(negedge clk);
    #(HALF_PERIOD - 10);
  endtask

  task automatic next_drive();
    @(posedge clk);
    #1;
  endtask

  // Completions: one beat each, route commands complete in order.
  always @(negedge clk) begin
    #(HALF_PERIOD - 10);
    if (cpl_tvalid_o === 1'bx) begin
      errors++;
      $display("ERROR cycle %0d: cpl_tvalid unknown", cycle);
    end
    if (cpl_tvalid_o === 1'b1 && cpl_tready_i) begin
      if (cpls_seen >= cmds_sent) begin
        errors++;
        $display("ERROR cycle %0d: completion %h with no command outstanding", cycle, cpl_tdata_o);
      end else if (cpl_tdata_o !== expected_cpl[cpls_seen] || cpl_tlast_o !== 1'b1) begin
        errors++;
        $display("ERROR cycle %0d: completion %0d (tag %h)", cycle, cpls_seen,
                 expected_cpl[cpls_seen][23:8]);
        $display("      got  %h tlast %b", cpl_tdata_o[87:0], cpl_tlast_o);
        $display("      want %h", expected_cpl[cpls_seen][87:0]);
        if (cpl_tdata_o[255:88] !== '0) $display("      upper bits %h", cpl_tdata_o[255:88]);
      end
      cpls_seen++;
    end
  end

  // Results: in key order, each against the value the test states.
  always @(negedge clk) begin
    #(HALF_PERIOD - 10);
    if (result_valid_o === 1'bx) begin
      errors++;
      $display("ERROR cycle %0d: result_valid unknown", cycle);
    end
    if (result_valid_o === 1'b1 && result_ready_i) begin
      if (results_seen >= keys_sent) begin
        errors++;
        $display("ERROR cycle %0d: result %h with no key outstanding", cycle, result_o);
      end else begin
        if (results_seen == 0) first_latency = cycle - key_accept_cycle[0];
        if (result_o !== expected_result[results_seen]) begin
          errors++;
          $display("ERROR cycle %0d: result %0d (tag %h)", cycle, results_seen,
                   expected_result[results_seen][83:68]);
          $display("      got  tag %h nh %h len %0d hit %b action %h rule %h acl_hit %b %s %h",
                   result_o[83:68], result_o[67:48], result_o[47:41], result_o[40],
                   result_o[39:24], result_o[23:13], result_o[12], "epoch/flags",
                   result_o[11:0]);
          $display("      want tag %h nh %h len %0d hit %b action %h rule %h acl_hit %b %s %h",
                   expected_result[results_seen][83:68], expected_result[results_seen][67:48],
                   expected_result[results_seen][47:41], expected_result[results_seen][40],
                   expected_result[results_seen][39:24], expected_result[results_seen][23:13],
                   expected_result[results_seen][12], "epoch/flags",
                   expected_result[results_seen][11:0]);
        end
      end
      results_seen++;
    end
  end

  // Result backpressure: when enabled, low on two cycles in five.
  initial result_ready_i = 1'b1;
  always @(posedge clk) begin
    #1;
    result_ready_i = !(result_stall && (cycle % 5 >= 3));
  end

  // A route command: ROUTE_INSERT or ROUTE_DELETE, one beat, and the completion it must get.
  task automatic route_cmd(input logic [3:0] code, input logic [15:0] tag, input logic [11:0] vrf,
                           input logic af, input logic [6:0] len, input logic [63:0] prefix,
                           input logic [19:0] next_hop, input logic [3:0] status);
    logic [AXIS_W-1:0] beat;
    logic [AXIS_W-1:0] cpl;
    bit taken;
    if (status == ST_OK || status == ST_REPLACED) epoch = epoch + 1;  // a visible write
    beat = '0;
    beat[3:0] = code;
    beat[5:4] = 2'd1;
    beat[23:8] = tag;
    if (code == OP_ROUTE_INSERT) beat[51:32] = next_hop;
    beat[115:52] = prefix;
    beat[122:116] = len;
    beat[123] = af;
    beat[135:124] = vrf;
    cpl = '0;
    cpl[3:0] = code;
    cpl[7:4] = status;
    cpl[23:8] = tag;
    cpl[55:24] = epoch;
    expected_cpl[cmds_sent] = cpl;
    cmds_sent++;
    cmd_tvalid_i = 1'b1;
    cmd_tdata_i = beat;
    cmd_tlast_i = 1'b1;
    taken = 0;
    while (!taken) begin
      wait_sample();
      taken = cmd_tready_o === 1'b1;
      next_drive();
    end
    cmd_tvalid_i = 1'b0;
    cmd_tdata_i = 'x;
    cmd_tlast_i = 1'bx;
  endtask

  // A lookup key (ACL table 0, never flipped) and the result it must get.
  task automatic lookup(input logic [15:0] tag, input logic [11:0] vrf, input logic af,
                        input logic [127:0] dst, input logic [19:0] next_hop,
                        input logic [6:0] route_len, input logic route_hit);
    logic [KEY_W-1:0] key;
    logic [RESULT_W-1:0] result;
    bit taken;
    key = '0;
    key[319:304] = tag;
    key[303:292] = vrf;
    key[285] = af;
    key[284:157] = dst;
    key[156:93] = 64'h0123_4567_89AB_CDEF;  // source, seen only by the ACL
    key[92:77] = 16'd1234;
    key[76:61] = 16'd80;
    key[60:53] = 8'd6;
    result = '0;
    result[83:68] = tag;
    result[67:48] = next_hop;
    result[47:41] = route_len;
    result[40] = route_hit;
    result[11:4] = epoch[7:0];
    result[1] = vrf >= VRF_COUNT;  // bad_vrf
    result[0] = 1'b1;  // bad_acl_table: action 0, rule 0, no ACL hit
    expected_result[keys_sent] = result;
    key_valid_i = 1'b1;
    key_i = key;
    taken = 0;
    while (!taken) begin
      wait_sample();
      taken = key_ready_o === 1'b1;
      if (taken) key_accept_cycle[keys_sent] = cycle;
      next_drive();
    end
    keys_sent++;
    key_valid_i = 1'b0;
    key_i = 'x;
  endtask

  task automatic wait_cpls();
    while (cpls_seen < cmds_sent) next_drive();
  endtask

  task automatic wait_results();
    while (results_seen < keys_sent) next_drive();
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = addr;
    next_drive();
    penable_i = 1'b1;
    wait_sample();  // pready is always 1
    data = prdata_o;
    err = pslverr_o;
    next_drive();
    psel_i = 1'b0;
    penable_i = 1'b0;
    paddr_i = 'x;
  endtask

  task automatic check_reg(input logic [11:0] addr, input string name, input logic [31:0] want);
    logic [31:0] data;
    logic err;
    apb_read(addr, data, err);
    if (data !== want || err !== 1'b0) begin
      errors++;
      $display("ERROR %s (0x%h): read %h pslverr %b, want %h", name, addr, data, err, want);
    end else begin
      $display("INFO  %s = 0x%h", name, data);
    end
  endtask

  localparam logic [11:0] VRF_A = 12'd1;
  localparam logic [11:0] VRF_B = 12'd2;
  localparam logic V4 = 1'b0;
  localparam logic V6 = 1'b1;

  initial begin
    int unsigned release_cycle;
    rst_ni = 1'b0;
    key_valid_i = 1'b0;
    key_i = 'x;
    cmd_tvalid_i = 1'b0;
    cmd_tdata_i = 'x;
    cmd_tlast_i = 1'bx;
    cpl_tready_i = 1'b1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = 'x;
    pwdata_i = 'x;
    pstrb_i = 4'hF;
    pprot_i = 3'd0;
    repeat (RESET_CYCLES) next_drive();
    rst_ni = 1'b1;
    release_cycle = cycle;
    // Init: key_ready and cmd_tready stay low until the sweeps are done.
    while (!(key_ready_o === 1'b1 && cmd_tready_o === 1'b1) && cycle - release_cycle < INIT_LIMIT)
      next_drive();
    if (key_ready_o !== 1'b1 || cmd_tready_o !== 1'b1) begin
      $display("ERROR init not done within %0d cycles of reset release", INIT_LIMIT);
      $display("TEST gls_smoke FAILED (%0d errors)", errors + 1);
      $finish;
    end
    $display("INFO  init done %0d cycles after reset release", cycle - release_cycle);
    check_reg(REG_STATUS, "STATUS", 32'h9);
    check_reg(REG_EPOCH, "EPOCH", 32'd0);

    // Nested prefixes in two VRFs and both families; /24 ends on a stride boundary.
    route_cmd(OP_ROUTE_INSERT, 16'h0101, VRF_A, V4, 7'd8, 64'h0A00_0000_0000_0000, 20'hA0011,
              ST_OK);
    route_cmd(OP_ROUTE_INSERT, 16'h0102, VRF_A, V4, 7'd24, 64'h0A01_0200_0000_0000, 20'h50012,
              ST_OK);
    route_cmd(OP_ROUTE_INSERT, 16'h0103, VRF_A, V4, 7'd32, 64'h0A01_0203_0000_0000, 20'h0FF13,
              ST_OK);
    route_cmd(OP_ROUTE_INSERT, 16'h0104, VRF_B, V4, 7'd16, 64'h0A00_0000_0000_0000, 20'h00021,
              ST_OK);
    route_cmd(OP_ROUTE_INSERT, 16'h0105, VRF_B, V4, 7'd0, 64'h0, 20'hC002D, ST_OK);  // default
    route_cmd(OP_ROUTE_INSERT, 16'h0106, VRF_A, V6, 7'd32, 64'h2001_0DB8_0000_0000, 20'h30031,
              ST_OK);
    route_cmd(OP_ROUTE_INSERT, 16'h0107, VRF_A, V6, 7'd64, 64'h2001_0DB8_0001_0002, 20'h3FF32,
              ST_OK);
    route_cmd(OP_ROUTE_INSERT, 16'h0108, VRF_B, V6, 7'd48, 64'h2001_0DB8_0000_0000, 20'h40041,
              ST_OK);
    route_cmd(OP_ROUTE_INSERT, 16'h0109, VRF_B, V4, 7'd16, 64'h0A00_0000_0000_0000, 20'h00022,
              ST_REPLACED);
    wait_cpls();
    $display("INFO  %0d inserts completed by cycle %0d", cmds_sent, cycle);

    // Output ready: the first result gives the fixed latency.
    lookup(16'h2001, VRF_A, V4, {32'h0A09_0909, 96'h0}, 20'hA0011, 7'd8, 1'b1);
    lookup(16'h2002, VRF_A, V4, {32'h0A01_024D, 96'h0}, 20'h50012, 7'd24, 1'b1);
    lookup(16'h2003, VRF_A, V4, {32'h0A01_0203, 96'h0}, 20'h0FF13, 7'd32, 1'b1);
    lookup(16'h2004, VRF_A, V4, {32'h0B00_0001, 96'h0}, 20'h0, 7'd0, 1'b0);  // miss, no default
    lookup(16'h2005, VRF_B, V4, {32'h0A00_0505, 96'h0}, 20'h00022, 7'd16, 1'b1);
    lookup(16'h2006, VRF_B, V4, {32'h0A01_0203, 96'h0}, 20'hC002D, 7'd0, 1'b1);  // VRF default
    lookup(16'h2007, VRF_B, V4, {32'hC0A8_0001, 96'h0}, 20'hC002D, 7'd0, 1'b1);
    lookup(16'h2008, VRF_A, V6, {64'h2001_0DB8_FFFF_0000, 64'h0}, 20'h30031, 7'd32, 1'b1);
    lookup(16'h2009, VRF_A, V6, {64'h2001_0DB8_0001_0002, 64'hFFFF_0000_0000_0001}, 20'h3FF32,
           7'd64, 1'b1);  // bits past /64 ignored
    lookup(16'h200A, VRF_A, V6, {64'h2001_0DB8_0001_0003, 64'h0}, 20'h30031, 7'd32, 1'b1);
    lookup(16'h200B, VRF_B, V6, {64'h2001_0DB8_0000_1234, 64'h0}, 20'h40041, 7'd48, 1'b1);
    lookup(16'h200C, VRF_B, V6, {64'h2001_0DB9_0000_0000, 64'h0}, 20'h0, 7'd0, 1'b0);  // miss
    lookup(16'h200D, 12'd0, V4, {32'h0A01_0203, 96'h0}, 20'h0, 7'd0, 1'b0);  // empty VRF
    lookup(16'h200E, BAD_VRF, V4, {32'h0A01_0203, 96'h0}, 20'h0, 7'd0, 1'b0);  // bad_vrf
    wait_results();
    $display("INFO  %0d lookups done by cycle %0d, first latency %0d cycles", keys_sent, cycle,
             first_latency);

    // Delete the /24: its keys fall back to the /8; a second delete finds nothing.
    route_cmd(OP_ROUTE_DELETE, 16'h0201, VRF_A, V4, 7'd24, 64'h0A01_0200_0000_0000, 20'h0, ST_OK);
    route_cmd(OP_ROUTE_DELETE, 16'h0202, VRF_A, V4, 7'd24, 64'h0A01_0200_0000_0000, 20'h0,
              ST_NOT_FOUND);
    wait_cpls();
    $display("INFO  deletes completed by cycle %0d", cycle);

    result_stall = 1;
    lookup(16'h3001, VRF_A, V4, {32'h0A01_024D, 96'h0}, 20'hA0011, 7'd8, 1'b1);
    lookup(16'h3002, VRF_A, V4, {32'h0A01_0203, 96'h0}, 20'h0FF13, 7'd32, 1'b1);
    lookup(16'h3003, VRF_A, V4, {32'h0A01_0301, 96'h0}, 20'hA0011, 7'd8, 1'b1);
    lookup(16'h3004, VRF_B, V4, {32'h0A00_0505, 96'h0}, 20'h00022, 7'd16, 1'b1);
    lookup(16'h3005, VRF_A, V6, {64'h2001_0DB8_0001_0002, 64'h0}, 20'h3FF32, 7'd64, 1'b1);
    wait_results();
    result_stall = 0;
    $display("INFO  %0d lookups done by cycle %0d", keys_sent, cycle);

    check_reg(REG_EPOCH, "EPOCH", epoch);
    check_reg(REG_STATUS, "STATUS", 32'h9);
    check_reg(REG_KEY_COUNT, "KEY_COUNT", keys_sent);
    check_reg(REG_RESULT_COUNT, "RESULT_COUNT", results_seen);
    check_reg(REG_CPL_COUNT, "CPL_COUNT", cpls_seen);
    repeat (4) next_drive();
    if (cpls_seen != cmds_sent || results_seen != keys_sent) begin
      errors++;
      $display("ERROR %0d completions for %0d commands, %0d results for %0d keys", cpls_seen,
               cmds_sent, results_seen, keys_sent);
    end
    if (errors == 0) $display("TEST gls_smoke PASSED");
    else $display("TEST gls_smoke FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
