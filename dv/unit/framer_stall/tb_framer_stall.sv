// ilx_regs_framer with the class queues stalling for long runs: every good packet
// reaches its queue once, in order, and no beat is taken while its push waits.
module tb_framer_stall;
  import ilx_pkg::*;

  localparam int unsigned NUM_PACKETS = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                        beat_valid;
  logic                        beat_ready;
  logic           [AXIS_W-1:0] beat_tdata;
  logic                        beat_tlast;
  logic                        route_push_valid;
  logic                        route_push_ready;
  ilx_route_cmd_t              route_push_cmd;
  logic                        acl_push_valid;
  logic                        acl_push_ready;
  ilx_acl_cmd_t                acl_push_cmd;
  logic                        err_cpl_valid;
  ilx_cpl_t                    err_cpl;
  logic                        idle;

  ilx_regs_framer u_dut (
      .clk               (clk),
      .rst_ni            (rst_n),
      .beat_valid_i      (beat_valid),
      .beat_ready_o      (beat_ready),
      .beat_tdata_i      (beat_tdata),
      .beat_tlast_i      (beat_tlast),
      .beat_uncorr_i     (1'b0),
      .route_push_valid_o(route_push_valid),
      .route_push_ready_i(route_push_ready),
      .route_push_cmd_o  (route_push_cmd),
      .acl_push_valid_o  (acl_push_valid),
      .acl_push_ready_i  (acl_push_ready),
      .acl_push_cmd_o    (acl_push_cmd),
      .err_cpl_valid_o   (err_cpl_valid),
      .err_cpl_ready_i   (1'b1),
      .err_cpl_o         (err_cpl),
      .epoch_i           ('0),
      .idle_o            (idle)
  );

  typedef struct {
    logic [AXIS_W-1:0] tdata;
    logic              tlast;
  } beat_t;

  beat_t          beats          [$];
  ilx_acl_cmd_t   acl_expected   [$];
  ilx_route_cmd_t route_expected [$];
  int unsigned    errors = 0;
  int unsigned    acl_seen = 0;
  int unsigned    route_seen = 0;

  function automatic logic [31:0] header(ilx_opcode_e code, logic [1:0] count,
                                         logic [TAG_W-1:0] tag);
    ilx_cmd_hdr_t hdr;
    hdr = '0;
    hdr.code = code;
    hdr.beats = count;
    hdr.tag = tag;
    return 32'(hdr);
  endfunction

  function automatic logic [AXIS_W-1:0] random_bits();
    logic [AXIS_W-1:0] bits;
    for (int w = 0; w < AXIS_W / 32; w++) bits[w*32+:32] = $urandom();
    return bits;
  endfunction

  // One good packet into the beat queue and its command into the expected queue.
  task automatic add_packet(logic [TAG_W-1:0] tag);
    ilx_cmd_rule_body_t  rule_body;
    ilx_cmd_rule_beat1_t rule_beat1;
    ilx_cmd_flip_body_t  flip_body;
    ilx_cmd_route_body_t route_body;
    ilx_acl_cmd_t        acl_cmd;
    ilx_route_cmd_t      route_cmd;
    case ($urandom_range(
        0, 2
    ))
      0: begin  // ACL_WRITE_RULE: two beats
        rule_body = CMD_BODY_W'(random_bits());
        rule_beat1 = random_bits();
        rule_beat1.code = OP_CONT;
        beats.push_back('{{rule_body, header(OP_ACL_WRITE_RULE, 2'd2, tag)}, 1'b0});
        beats.push_back('{AXIS_W'(rule_beat1), 1'b1});
        acl_cmd = '0;
        acl_cmd.opcode = OP_ACL_WRITE_RULE;
        acl_cmd.tag = tag;
        acl_cmd.pool = rule_body.bank;
        acl_cmd.addr = CUT_PTR_W'(rule_body.row);
        acl_cmd.rule = ilx_rule_t'({rule_body.rule_hi, rule_beat1.rule_lo});
        acl_expected.push_back(acl_cmd);
      end
      1: begin  // ACL_FLIP: one beat
        flip_body = CMD_BODY_W'(random_bits());
        beats.push_back('{{flip_body, header(OP_ACL_FLIP, 2'd1, tag)}, 1'b1});
        acl_cmd = '0;
        acl_cmd.opcode = OP_ACL_FLIP;
        acl_cmd.tag = tag;
        acl_cmd.table_id = flip_body.table_id;
        acl_cmd.root = flip_body.root;
        acl_expected.push_back(acl_cmd);
      end
      default: begin  // ROUTE_INSERT: one beat
        route_body = CMD_BODY_W'(random_bits());
        beats.push_back('{{route_body, header(OP_ROUTE_INSERT, 2'd1, tag)}, 1'b1});
        route_cmd = '0;
        route_cmd.opcode = OP_ROUTE_INSERT;
        route_cmd.tag = tag;
        route_cmd.vrf = route_body.vrf;
        route_cmd.af = route_body.af;
        route_cmd.len = route_body.len;
        route_cmd.prefix = route_body.prefix;
        route_cmd.next_hop = route_body.next_hop;
        route_expected.push_back(route_cmd);
      end
    endcase
  endtask

  // Beat source: valid stays up with its data until taken.
  logic beat_taken;
  initial begin
    beat_valid = 1'b0;
    beat_tdata = '0;
    beat_tlast = 1'b0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (beat_valid && beat_taken) begin
        void'(beats.pop_front());
        beat_valid = 1'b0;
      end
      if (!beat_valid && beats.size() > 0 && $urandom_range(0, 99) < 80) begin
        beat_valid = 1'b1;
        beat_tdata = beats[0].tdata;
        beat_tlast = beats[0].tlast;
      end
    end
  end

  // Queue readiness: ACL stalls in runs of up to 40 cycles, route at random.
  int unsigned acl_stall_left = 0;
  initial begin
    acl_push_ready   = 1'b0;
    route_push_ready = 1'b0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (acl_stall_left > 0) begin
        acl_stall_left--;
        acl_push_ready = 1'b0;
      end else if ($urandom_range(0, 99) < 10) begin
        acl_stall_left = $urandom_range(1, 40);
        acl_push_ready = 1'b0;
      end else begin
        acl_push_ready = 1'b1;
      end
      route_push_ready = ($urandom_range(0, 99) < 60);
    end
  end

  // Handshakes sampled at the clock edge, before the flops update.
  always @(posedge clk) begin
    beat_taken <= beat_valid && beat_ready;
    if (rst_n && acl_push_valid && acl_push_ready) begin
      acl_seen++;
      if (acl_expected.size() == 0) begin
        errors++;
        $display("FAIL: ACL command with none expected (tag %0h)", acl_push_cmd.tag);
      end else begin
        if (acl_push_cmd !== acl_expected[0]) begin
          errors++;
          $display(
              "FAIL: ACL command %0d mismatch: got opcode %0d tag %0h, expected opcode %0d tag %0h",
              acl_seen, acl_push_cmd.opcode, acl_push_cmd.tag, acl_expected[0].opcode,
              acl_expected[0].tag);
        end
        void'(acl_expected.pop_front());
      end
    end
    if (rst_n && route_push_valid && route_push_ready) begin
      route_seen++;
      if (route_expected.size() == 0) begin
        errors++;
        $display("FAIL: route command with none expected (tag %0h)", route_push_cmd.tag);
      end else begin
        if (route_push_cmd !== route_expected[0]) begin
          errors++;
          $display("FAIL: route command %0d mismatch: got tag %0h, expected tag %0h", route_seen,
                   route_push_cmd.tag, route_expected[0].tag);
        end
        void'(route_expected.pop_front());
      end
    end
    if (rst_n && err_cpl_valid) begin
      errors++;
      $display("FAIL: BAD_COMMAND completion for a good packet (tag %0h)", err_cpl.tag);
    end
  end

  initial begin
    int unsigned cycles = 0;
    rst_n = 1'b0;
    for (int n = 0; n < NUM_PACKETS; n++) add_packet(TAG_W'(n));
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    while ((beats.size() > 0 || !idle) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    repeat (4) @(posedge clk);
    if (cycles >= WATCHDOG_CYCLES) begin
      errors++;
      $display("FAIL: watchdog, %0d beats left after %0d cycles", beats.size(), cycles);
    end
    if (acl_expected.size() != 0 || route_expected.size() != 0) begin
      errors++;
      $display("FAIL: %0d ACL and %0d route commands never pushed", acl_expected.size(),
               route_expected.size());
    end
    $display("%0d ACL and %0d route commands checked, %0d cycles", acl_seen, route_seen, cycles);
    if (errors == 0) $display("PASS framer_stall\n1 passed, 0 failed");
    else begin
      $display("FAIL framer_stall (%0d errors)\n0 passed, 1 failed", errors);
      $fatal(1, "framer_stall failed");
    end
    $finish;
  end
endmodule
