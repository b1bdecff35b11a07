// Top-level smoke test at the ports of ilx_em_top, plain enough for Icarus on the netlist
// (ILX_GLS) and Verilator on the RTL: inserts, lookups of each kind, deletes, a row read.
`timescale 1ps / 1ps

module ilx_em_gls_smoke_tb;
  localparam int unsigned KEY_W = 158;  // ilx_em_key_t
  localparam int unsigned RESULT_W = 59;  // ilx_em_result_t
  localparam int unsigned AXIS_W = 256;
  localparam int unsigned HALF_PERIOD = 1250;  // 400 MHz
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned EM_ROWS = `ILX_EM_ROWS;
  localparam int unsigned INIT_LIMIT = EM_ROWS + 512;  // the interface's bound for init_done
  localparam int unsigned CYCLE_LIMIT = INIT_LIMIT + 4000;  // whole test: a hang fails
  localparam int unsigned LATENCY = 7;  // accept to result, result FIFO empty
  localparam int unsigned MAX_CMDS = 16;
  localparam int unsigned MAX_KEYS = 32;

  localparam logic [3:0] OP_INSERT = 4'd1;
  localparam logic [3:0] OP_DELETE = 4'd2;
  localparam logic [3:0] OP_READ_ROW = 4'd6;
  localparam logic [3:0] ST_OK = 4'd0;
  localparam logic [3:0] ST_REPLACED = 4'd1;
  localparam logic [3:0] ST_NOT_FOUND = 4'd2;
  localparam logic [3:0] ST_BAD_COMMAND = 4'd6;
  localparam logic [1:0] KIND_V4 = 2'd0;
  localparam logic [1:0] KIND_V6 = 2'd1;
  localparam logic [1:0] KIND_LABEL = 2'd2;
  localparam logic [1:0] KIND_BAD = 2'd3;
  localparam logic [1:0] ROW_VALID = 2'd1;  // row state in row command data

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAM_ROWS = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [11:0] REG_EPOCH = 12'h028;
  localparam logic [11:0] REG_KEY_COUNT = 12'h060;
  localparam logic [11:0] REG_RESULT_COUNT = 12'h064;
  localparam logic [11:0] REG_CMD_COUNT = 12'h068;
  localparam logic [11:0] REG_CPL_COUNT = 12'h06C;
  localparam logic [11:0] REG_HIT_COUNT = 12'h070;
  localparam logic [11:0] REG_LOOKUP_ERR_COUNT = 12'h074;
  localparam logic [11:0] REG_ENTRIES = 12'h100;  // + 4 x kind
  localparam logic [31:0] ID_VALUE = 32'h494C_5845;
  localparam logic [31:0] STATUS_IDLE = 32'h9;  // init_done, command path empty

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
  logic irq_o;  // not checked here
  logic slot_phase_i;  // CONTROL.PHASE_EXT stays 0: not used

  // The netlist has its parameters fixed by synthesis; the RTL gets the same ones.
`ifdef ILX_GLS
  ilx_em_top dut (
`else
  ilx_em_top #(
      .EM_ROWS  (`ILX_EM_ROWS),
      .EM_SEARCH(`ILX_EM_SEARCH)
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
      .slot_phase_i  (slot_phase_i)
  );

  logic [AXIS_W-1:0] expected_cpl[MAX_CMDS];
  logic [RESULT_W-1:0] expected_result[MAX_KEYS];
  int unsigned key_accept_cycle[MAX_KEYS];
  int unsigned cmds_sent = 0;
  int unsigned cpls_seen = 0;
  int unsigned keys_sent = 0;
  int unsigned results_seen = 0;
  int unsigned hits_sent = 0;
  int unsigned bad_kinds_sent = 0;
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
      $display("TEST gls_em_smoke FAILED (%0d errors)", errors + 1);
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

  // Completions: one beat each, in command order, checked whole.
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
        $display("ERROR cycle %0d: completion %0d (tag %h), tlast %b", cycle, cpls_seen,
                 expected_cpl[cpls_seen][23:8], cpl_tlast_o);
        $display("      got  changed %b row nh %h value %h table %h kind %h | %h",
                 cpl_tdata_o[251], cpl_tdata_o[250:231], cpl_tdata_o[230:103], cpl_tdata_o[102:91],
                 cpl_tdata_o[90:89], cpl_tdata_o[88:0]);
        $display("      want changed %b row nh %h value %h table %h kind %h | %h",
                 expected_cpl[cpls_seen][251], expected_cpl[cpls_seen][250:231],
                 expected_cpl[cpls_seen][230:103], expected_cpl[cpls_seen][102:91],
                 expected_cpl[cpls_seen][90:89], expected_cpl[cpls_seen][88:0]);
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
                   expected_result[results_seen][58:43]);
          $display("      got  tag %h hit %b nh %h data %h epoch %h ecc %b bad_kind %b",
                   result_o[58:43], result_o[42], result_o[41:22], result_o[21:10], result_o[9:2],
                   result_o[1], result_o[0]);
          $display("      want tag %h hit %b nh %h data %h epoch %h ecc %b bad_kind %b",
                   expected_result[results_seen][58:43], expected_result[results_seen][42],
                   expected_result[results_seen][41:22], expected_result[results_seen][21:10],
                   expected_result[results_seen][9:2], expected_result[results_seen][1],
                   expected_result[results_seen][0]);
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

  // Key value MSB-aligned as the kind stores it: IPv4 [127:96], IPv6 [127:0], label [127:108].
  function automatic logic [127:0] masked(input logic [1:0] kind, input logic [127:0] value);
    case (kind)
      KIND_V4: return {value[127:96], 96'h0};
      KIND_V6: return value;
      KIND_LABEL: return {value[127:108], 108'h0};
      default: return '0;
    endcase
  endfunction

  task automatic send_beat(input logic [AXIS_W-1:0] beat);
    bit taken;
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
    cmd_tdata_i  = 'x;
    cmd_tlast_i  = 1'bx;
  endtask

  // EM_INSERT or EM_DELETE, one beat, and the completion it must get: status, the way and row
  // its data names (0 for statuses that name none), whether it changes the table.
  task automatic key_cmd(input logic [3:0] code, input logic [15:0] tag, input logic [1:0] kind,
                         input logic [11:0] table_id, input logic [127:0] value,
                         input logic [19:0] next_hop, input logic [11:0] data,
                         input logic [3:0] status, input logic [2:0] way, input logic [13:0] row,
                         input logic changed);
    logic [AXIS_W-1:0] beat;
    logic [AXIS_W-1:0] cpl;
    if (changed) epoch = epoch + 1;
    beat = '0;
    beat[3:0] = code;
    beat[5:4] = 2'd1;
    beat[23:8] = tag;
    beat[43:32] = data;
    beat[63:44] = next_hop;
    beat[191:64] = value;
    beat[203:192] = table_id;
    beat[205:204] = kind;
    cpl = '0;
    cpl[3:0] = code;
    cpl[7:4] = status;
    cpl[23:8] = tag;
    cpl[55:24] = epoch;
    cpl[69:56] = row;  // no moves: none of these inserts searches
    cpl[72:70] = way;
    cpl[251] = changed;
    expected_cpl[cmds_sent] = cpl;
    cmds_sent++;
    send_beat(beat);
  endtask

  // EM_READ_ROW of a row that holds a valid entry: its fields come back, nothing changes.
  task automatic read_row(input logic [15:0] tag, input logic [2:0] way, input logic [13:0] row,
                          input logic [1:0] kind, input logic [11:0] table_id,
                          input logic [127:0] value, input logic [19:0] next_hop,
                          input logic [11:0] data);
    logic [AXIS_W-1:0] beat;
    logic [AXIS_W-1:0] cpl;
    beat = '0;
    beat[3:0] = OP_READ_ROW;
    beat[5:4] = 2'd1;
    beat[23:8] = tag;
    beat[45:32] = row;
    beat[48:46] = way;
    cpl = '0;
    cpl[3:0] = OP_READ_ROW;
    cpl[7:4] = ST_OK;
    cpl[23:8] = tag;
    cpl[55:24] = epoch;
    cpl[67:56] = data;
    cpl[69:68] = ROW_VALID;
    cpl[72:70] = way;
    cpl[90:89] = kind;
    cpl[102:91] = table_id;
    cpl[230:103] = masked(kind, value);
    cpl[250:231] = next_hop;
    expected_cpl[cmds_sent] = cpl;
    cmds_sent++;
    send_beat(beat);
  endtask

  // A lookup key and the result it must get at the current epoch.
  task automatic lookup(input logic [15:0] tag, input logic [1:0] kind, input logic [11:0] table_id,
                        input logic [127:0] value, input logic hit, input logic [19:0] next_hop,
                        input logic [11:0] data);
    logic [KEY_W-1:0] key;
    logic [RESULT_W-1:0] result;
    bit taken;
    key = {tag, kind, table_id, value};
    result = '0;
    result[58:43] = tag;
    result[42] = hit;
    result[41:22] = hit ? next_hop : 20'h0;
    result[21:10] = hit ? data : 12'h0;
    result[9:2] = epoch[7:0];
    result[0] = kind == KIND_BAD;
    expected_result[keys_sent] = result;
    if (hit) hits_sent++;
    if (kind == KIND_BAD) bad_kinds_sent++;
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
    err  = pslverr_o;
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

  // Keys A, B, C and their rows at 1K rows under the reset seeds are the interface's vectors
  // (Exact-match block interface, Hash generator). D is another IPv4 key of table 5 whose way-0
  // row is A's, so it goes to way 1; its rows come from the same section's vector script.
  localparam logic [11:0] TABLE_A = 12'd5;
  localparam logic [127:0] VALUE_A = {32'h0A01_0203, 96'h0};  // 10.1.2.3
  localparam logic [11:0] TABLE_B = 12'd7;
  localparam logic [127:0] VALUE_B = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
  localparam logic [11:0] TABLE_C = 12'd0;
  localparam logic [127:0] VALUE_C = {20'd100000, 108'h0};
  localparam logic [127:0] VALUE_D = {32'h0A01_0037, 96'h0};  // 10.1.0.55
  localparam logic [13:0] ROW_A_WAY0 = 14'd843;
  localparam logic [13:0] ROW_B_WAY0 = 14'd235;
  localparam logic [13:0] ROW_C_WAY0 = 14'd331;
  localparam logic [13:0] ROW_D_WAY1 = 14'd461;
  localparam logic [95:0] V4_LOW_ONES = '1;  // value bits an IPv4 key ignores
  localparam logic [107:0] LABEL_LOW_ONES = '1;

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
    slot_phase_i = 1'b0;  // CONTROL.PHASE_EXT is 0: the block's own slot counter
    if (EM_ROWS != 1024) begin
      $display("ERROR the stated rows are for EM_ROWS 1024, not %0d", EM_ROWS);
      $display("TEST gls_em_smoke FAILED (1 errors)");
      $finish;
    end
    repeat (RESET_CYCLES) next_drive();
    rst_ni = 1'b1;
    release_cycle = cycle;
    // Init: key_ready and cmd_tready stay low until every row is written empty.
    while (!(key_ready_o === 1'b1 && cmd_tready_o === 1'b1) && cycle - release_cycle < INIT_LIMIT)
    next_drive();
    if (key_ready_o !== 1'b1 || cmd_tready_o !== 1'b1) begin
      $display("ERROR init not done within %0d cycles of reset release", INIT_LIMIT);
      $display("TEST gls_em_smoke FAILED (%0d errors)", errors + 1);
      $finish;
    end
    $display("INFO  init done %0d cycles after reset release", cycle - release_cycle);
    check_reg(REG_ID, "ID", ID_VALUE);
    check_reg(REG_PARAM_ROWS, "PARAM_ROWS", EM_ROWS);
    check_reg(REG_STATUS, "STATUS", STATUS_IDLE);
    check_reg(REG_EPOCH, "EPOCH", 32'd0);

    // Into an empty table each key goes to way 0; D meets A there and takes way 1.
    key_cmd(OP_INSERT, 16'h0101, KIND_V4, TABLE_A, VALUE_A, 20'hA0011, 12'h0A1, ST_OK, 3'd0,
            ROW_A_WAY0, 1'b1);
    key_cmd(OP_INSERT, 16'h0102, KIND_V6, TABLE_B, VALUE_B, 20'hB0022, 12'h0B2, ST_OK, 3'd0,
            ROW_B_WAY0, 1'b1);
    key_cmd(OP_INSERT, 16'h0103, KIND_LABEL, TABLE_C, VALUE_C, 20'hC0033, 12'h0C3, ST_OK, 3'd0,
            ROW_C_WAY0, 1'b1);
    key_cmd(OP_INSERT, 16'h0104, KIND_V4, TABLE_A, VALUE_D, 20'hD0044, 12'h0D4, ST_OK, 3'd1,
            ROW_D_WAY1, 1'b1);
    // A again, its ignored bits set and a new payload: REPLACED in place, a change.
    key_cmd(OP_INSERT, 16'h0105, KIND_V4, TABLE_A, VALUE_A | V4_LOW_ONES, 20'hA0055, 12'h0A5,
            ST_REPLACED, 3'd0, ROW_A_WAY0, 1'b1);
    // C with the same payload: REPLACED, nothing written, no change.
    key_cmd(OP_INSERT, 16'h0106, KIND_LABEL, TABLE_C, VALUE_C, 20'hC0033, 12'h0C3, ST_REPLACED,
            3'd0, ROW_C_WAY0, 1'b0);
    key_cmd(OP_INSERT, 16'h0107, KIND_BAD, TABLE_A, VALUE_A, 20'hE0066, 12'h0E6, ST_BAD_COMMAND,
            3'd0, 14'd0, 1'b0);
    wait_cpls();
    $display("INFO  %0d inserts completed by cycle %0d", cmds_sent, cycle);

    // Output ready: the first result gives the fixed latency. A hit and misses of each kind.
    lookup(16'h2001, KIND_V4, TABLE_A, VALUE_A, 1'b1, 20'hA0055, 12'h0A5);
    lookup(16'h2002, KIND_V4, TABLE_A, {32'h0A01_0203, 96'h1234_5678}, 1'b1, 20'hA0055, 12'h0A5);
    lookup(16'h2003, KIND_V4, TABLE_A, VALUE_D, 1'b1, 20'hD0044, 12'h0D4);  // from way 1
    lookup(16'h2004, KIND_V4, TABLE_A, {32'h0A01_0204, 96'h0}, 1'b0, 20'h0, 12'h0);
    lookup(16'h2005, KIND_V4, 12'd6, VALUE_A, 1'b0, 20'h0, 12'h0);  // another table
    lookup(16'h2006, KIND_V6, TABLE_B, VALUE_B, 1'b1, 20'hB0022, 12'h0B2);
    lookup(16'h2007, KIND_V6, TABLE_B, VALUE_B + 128'd1, 1'b0, 20'h0, 12'h0);
    lookup(16'h2008, KIND_V4, TABLE_B, VALUE_B, 1'b0, 20'h0, 12'h0);  // B's bits as IPv4
    lookup(16'h2009, KIND_LABEL, TABLE_C, VALUE_C, 1'b1, 20'hC0033, 12'h0C3);
    lookup(16'h200A, KIND_LABEL, TABLE_C, VALUE_C | LABEL_LOW_ONES, 1'b1, 20'hC0033, 12'h0C3);
    lookup(16'h200B, KIND_LABEL, TABLE_C, {20'd100001, 108'h0}, 1'b0, 20'h0, 12'h0);
    lookup(16'h200C, KIND_BAD, TABLE_A, VALUE_A, 1'b0, 20'h0, 12'h0);  // bad_kind
    wait_results();
    $display("INFO  %0d lookups done by cycle %0d, first latency %0d cycles", keys_sent, cycle,
             first_latency);
    if (first_latency != LATENCY) begin
      errors++;
      $display("ERROR first latency %0d cycles, want %0d", first_latency, LATENCY);
    end

    // Delete A (its rows as inserted), then again: NOT_FOUND. D stays in way 1.
    key_cmd(OP_DELETE, 16'h0201, KIND_V4, TABLE_A, VALUE_A, 20'h0, 12'h0, ST_OK, 3'd0, ROW_A_WAY0,
            1'b1);
    key_cmd(OP_DELETE, 16'h0202, KIND_V4, TABLE_A, VALUE_A, 20'h0, 12'h0, ST_NOT_FOUND, 3'd0, 14'd0,
            1'b0);
    read_row(16'h0203, 3'd1, ROW_D_WAY1, KIND_V4, TABLE_A, VALUE_D, 20'hD0044, 12'h0D4);
    wait_cpls();
    $display("INFO  deletes completed by cycle %0d", cycle);

    result_stall = 1;
    lookup(16'h3001, KIND_V4, TABLE_A, VALUE_A, 1'b0, 20'h0, 12'h0);
    lookup(16'h3002, KIND_V4, TABLE_A, VALUE_D, 1'b1, 20'hD0044, 12'h0D4);
    lookup(16'h3003, KIND_V6, TABLE_B, VALUE_B, 1'b1, 20'hB0022, 12'h0B2);
    lookup(16'h3004, KIND_LABEL, TABLE_C, VALUE_C, 1'b1, 20'hC0033, 12'h0C3);
    lookup(16'h3005, KIND_BAD, TABLE_C, VALUE_C, 1'b0, 20'h0, 12'h0);
    wait_results();
    result_stall = 0;
    $display("INFO  %0d lookups done by cycle %0d", keys_sent, cycle);

    check_reg(REG_EPOCH, "EPOCH", epoch);
    check_reg(REG_STATUS, "STATUS", STATUS_IDLE);
    check_reg(REG_ENTRIES + 12'd0, "ENTRIES[IPv4]", 32'd1);
    check_reg(REG_ENTRIES + 12'd4, "ENTRIES[IPv6]", 32'd1);
    check_reg(REG_ENTRIES + 12'd8, "ENTRIES[label]", 32'd1);
    check_reg(REG_KEY_COUNT, "KEY_COUNT", keys_sent);
    check_reg(REG_RESULT_COUNT, "RESULT_COUNT", results_seen);
    check_reg(REG_HIT_COUNT, "HIT_COUNT", hits_sent);
    check_reg(REG_LOOKUP_ERR_COUNT, "LOOKUP_ERR_COUNT", bad_kinds_sent);
    check_reg(REG_CMD_COUNT, "CMD_COUNT", cmds_sent);
    check_reg(REG_CPL_COUNT, "CPL_COUNT", cpls_seen);
    repeat (4) next_drive();
    if (cpls_seen != cmds_sent || results_seen != keys_sent) begin
      errors++;
      $display("ERROR %0d completions for %0d commands, %0d results for %0d keys", cpls_seen,
               cmds_sent, results_seen, keys_sent);
    end
    if (errors == 0) $display("TEST gls_em_smoke PASSED");
    else $display("TEST gls_em_smoke FAILED (%0d errors)", errors);
    $finish;
  end
endmodule
