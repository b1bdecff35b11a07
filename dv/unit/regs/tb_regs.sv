// ilx_regs unit test: registers and pslverr against the C header, command
// framing and decode, class dispatch, completion merge, ECC logs and filters,
// counters.
module tb_regs;
  import ilx_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned NUM_LOG_SRC = NUM_ECC_SRC + 2;

  // Header values exported by the DPI-C side (it includes the C header).
  import "DPI-C" function int hdr_reg_count();
  import "DPI-C" function void hdr_reg(
    input  int index,
    output int offset,
    output int reset_value,
    output int access,
    output int write_mask
  );
  import "DPI-C" function int hdr_value(input string name);
  import "DPI-C" function void hdr_encode_route(
    input int code,
    input int tag,
    input int vrf,
    input int af,
    input int len,
    input longint prefix,
    input int next_hop,
    input int default_valid,
    output bit [255:0] beat
  );
  import "DPI-C" function void hdr_encode_acl(
    input int code,
    input int tag,
    input int pool,
    input int addr,
    input int order,
    input longint node,
    input int table_id,
    input int root,
    input bit [356:0] rule,
    output bit [255:0] beat0,
    output bit [255:0] beat1
  );
  import "DPI-C" function int hdr_field_count();
  import "DPI-C" function void hdr_field(
    input int index,
    output string name,
    output int lsb,
    output int width
  );
  import "DPI-C" function void hdr_decode_cpl(
    input bit [255:0] beat,
    output int opcode,
    output int status,
    output int tag,
    output int epoch,
    output int data
  );
  import "DPI-C" function int hdr_cpl_ecc(input bit [255:0] beat);

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic init_done = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  logic cmd_tvalid = 1'b0;
  logic cmd_tready;
  logic [AXIS_W-1:0] cmd_tdata = '0;
  logic cmd_tlast = 1'b0;
  logic cpl_tvalid;
  logic cpl_tready = 1'b0;
  logic [AXIS_W-1:0] cpl_tdata;
  logic cpl_tlast;

  logic route_cmd_valid;
  logic route_cmd_ready = 1'b0;
  ilx_route_cmd_t route_cmd;
  logic acl_cmd_valid;
  logic acl_cmd_ready = 1'b0;
  ilx_acl_cmd_t acl_cmd;

  logic upd_cpl_valid = 1'b0;
  logic upd_cpl_ready;
  ilx_cpl_t upd_cpl = '0;
  logic commit_cpl_valid = 1'b0;
  logic commit_cpl_ready;
  ilx_cpl_t commit_cpl = '0;

  logic [SLOT_RATIO_W-1:0] slot_ratio;
  logic [EPOCH_W-1:0] epoch = '0;
  logic upd_busy = 1'b0;
  logic commit_busy = 1'b0;
  logic [FREE_WORDS_W-1:0] free_words[NUM_POOLS];
  logic key_accept = 1'b0;
  logic result_leave = 1'b0;
  ilx_ecc_evt_t ecc_evt[NUM_ECC_SRC];

  always #(CLK_PERIOD / 2) clk = ~clk;

  ilx_regs dut (
      .clk                     (clk),
      .rst_ni                  (rst_ni),
      .init_done_i             (init_done),
      .psel_i                  (psel),
      .penable_i               (penable),
      .pwrite_i                (pwrite),
      .paddr_i                 (paddr),
      .pwdata_i                (pwdata),
      .pstrb_i                 (pstrb),
      .pprot_i                 (3'b000),
      .prdata_o                (prdata),
      .pready_o                (pready),
      .pslverr_o               (pslverr),
      .irq_o                   (irq),
      .cmd_tvalid_i            (cmd_tvalid),
      .cmd_tready_o            (cmd_tready),
      .cmd_tdata_i             (cmd_tdata),
      .cmd_tlast_i             (cmd_tlast),
      .cpl_tvalid_o            (cpl_tvalid),
      .cpl_tready_i            (cpl_tready),
      .cpl_tdata_o             (cpl_tdata),
      .cpl_tlast_o             (cpl_tlast),
      .regs_upd_cmd_valid_o    (route_cmd_valid),
      .upd_regs_cmd_ready_i    (route_cmd_ready),
      .regs_upd_cmd_o          (route_cmd),
      .regs_commit_cmd_valid_o (acl_cmd_valid),
      .commit_regs_cmd_ready_i (acl_cmd_ready),
      .regs_commit_cmd_o       (acl_cmd),
      .upd_regs_cpl_valid_i    (upd_cpl_valid),
      .regs_upd_cpl_ready_o    (upd_cpl_ready),
      .upd_regs_cpl_i          (upd_cpl),
      .commit_regs_cpl_valid_i (commit_cpl_valid),
      .regs_commit_cpl_ready_o (commit_cpl_ready),
      .commit_regs_cpl_i       (commit_cpl),
      .regs_commit_slot_ratio_o(slot_ratio),
      .commit_regs_epoch_i     (epoch),
      .upd_regs_busy_i         (upd_busy),
      .commit_regs_busy_i      (commit_busy),
      .alloc_regs_free_words_i (free_words),
      .key_regs_accept_i       (key_accept),
      .top_regs_result_i       (result_leave),
      .top_regs_ecc_i          (ecc_evt)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  // Class methods stay out of line in the simulator, which keeps the test
  // processes small to compile.
  class tally_t;
    int unsigned passed = 0;
    int unsigned failed = 0;
    function void check(input bit ok, input string what, input longint unsigned at_cycle);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("FAIL [cycle %0d] %s", at_cycle, what);
      end
    endfunction
  endclass

  tally_t tally = new;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    tally.check(ok, what, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Independent command encoder, from the Ilex-LPM interface's bit table
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [255:0] tdata[$];
    bit tlast[$];
  } packet_t;

  function automatic logic [255:0] header_word(input int code, input int beats, input int tag);
    /*verilator no_inline_task*/  // pure; kept out of line
    logic [255:0] beat = '0;
    beat[3:0]  = 4'(code);
    beat[5:4]  = 2'(beats);
    beat[23:8] = 16'(tag);
    return beat;
  endfunction

  function automatic ilx_route_cmd_t rand_route_cmd(input int code, input int tag);
    /*verilator no_inline_task*/  // pure; kept out of line
    ilx_route_cmd_t cmd = '0;
    cmd.opcode = ilx_opcode_e'(code);
    cmd.tag = 16'(tag);
    cmd.vrf = 12'($urandom);
    cmd.af = 1'($urandom);
    if (code == OP_ROUTE_RECLAIM) begin
      cmd.vrf = '0;  // no body
      cmd.af  = 1'b0;
    end else if (code == OP_ROUTE_FLUSH) begin
      cmd.next_hop = 20'($urandom);
      cmd.default_valid = 1'($urandom);
    end else begin
      cmd.len = 7'($urandom_range(0, 80));
      cmd.prefix = {$urandom, $urandom};
      cmd.next_hop = 20'($urandom);
    end
    return cmd;
  endfunction

  function automatic logic [255:0] encode_route(input ilx_route_cmd_t cmd);
    /*verilator no_inline_task*/  // pure; kept out of line
    logic [255:0] beat = header_word(cmd.opcode, 1, cmd.tag);
    if (cmd.opcode == OP_ROUTE_RECLAIM) begin
      // header only
    end else if (cmd.opcode == OP_ROUTE_FLUSH) begin
      beat[51:32] = cmd.next_hop;
      beat[52] = cmd.default_valid;
      beat[53] = cmd.af;
      beat[65:54] = cmd.vrf;
    end else begin
      beat[51:32] = cmd.next_hop;
      beat[115:52] = cmd.prefix;
      beat[122:116] = cmd.len;
      beat[123] = cmd.af;
      beat[135:124] = cmd.vrf;
    end
    return beat;
  endfunction

  function automatic ilx_acl_cmd_t rand_acl_cmd(input int code, input int tag);
    /*verilator no_inline_task*/  // pure; kept out of line
    ilx_acl_cmd_t cmd = '0;
    cmd.opcode = ilx_opcode_e'(code);
    cmd.tag = 16'(tag);
    case (code)
      OP_ACL_ALLOC: begin
        cmd.pool  = 3'($urandom);
        cmd.order = 3'($urandom);
      end
      OP_ACL_FREE, OP_ACL_CLAIM: begin
        cmd.pool  = 3'($urandom);
        cmd.addr  = 12'($urandom);
        cmd.order = 3'($urandom);
      end
      OP_ACL_REBUILD: begin
        cmd.pool  = 3'($urandom);
        cmd.order = 3'($urandom_range(0, 1));  // the phase, in order[0]
      end
      OP_ACL_WRITE_NODE: begin
        cmd.pool = 3'($urandom);
        cmd.addr = 12'($urandom);
        cmd.node = {$urandom, $urandom};
      end
      OP_ACL_WRITE_RULE: begin
        logic [383:0] rule_bits;
        cmd.pool = 3'($urandom);
        cmd.addr = 12'($urandom_range(0, 1023));
        for (int i = 0; i < 12; i++) rule_bits[i*32+:32] = $urandom;
        cmd.rule = rule_bits[356:0];
      end
      OP_ACL_FLIP: begin
        cmd.table_id = 6'($urandom);
        cmd.root = 31'($urandom);
      end
      default: ;
    endcase
    return cmd;
  endfunction

  function automatic packet_t encode_acl(input ilx_acl_cmd_t cmd);
    /*verilator no_inline_task*/  // pure; kept out of line
    packet_t pkt;
    logic [255:0] beat = header_word(cmd.opcode, cmd.opcode == OP_ACL_WRITE_RULE ? 2 : 1, cmd.tag);
    logic [255:0] beat1 = '0;
    case (cmd.opcode)
      OP_ACL_ALLOC: begin
        beat[34:32] = cmd.order;
        beat[37:35] = cmd.pool;
      end
      OP_ACL_FREE, OP_ACL_CLAIM: begin
        beat[34:32] = cmd.order;
        beat[46:35] = cmd.addr;
        beat[49:47] = cmd.pool;
      end
      OP_ACL_REBUILD: begin
        beat[32] = cmd.order[0];
        beat[37:35] = cmd.pool;
      end
      OP_ACL_WRITE_NODE: begin
        beat[71:32] = cmd.node;
        beat[83:72] = cmd.addr;
        beat[86:84] = cmd.pool;
      end
      OP_ACL_WRITE_RULE: begin
        beat[136:32] = cmd.rule[356:252];
        beat[146:137] = cmd.addr[9:0];
        beat[149:147] = cmd.pool;
        beat1[3:0] = 4'hF;
        beat1[255:4] = cmd.rule[251:0];
      end
      OP_ACL_FLIP: begin
        beat[62:32] = cmd.root;
        beat[68:63] = cmd.table_id;
      end
      default: ;
    endcase
    pkt.tdata.push_back(beat);
    pkt.tlast.push_back(cmd.opcode != OP_ACL_WRITE_RULE);
    if (cmd.opcode == OP_ACL_WRITE_RULE) begin
      pkt.tdata.push_back(beat1);
      pkt.tlast.push_back(1'b1);
    end
    return pkt;
  endfunction

  function automatic packet_t one_beat(input logic [255:0] beat, input bit last);
    /*verilator no_inline_task*/  // pure; kept out of line
    packet_t pkt;
    pkt.tdata.push_back(beat);
    pkt.tlast.push_back(last);
    return pkt;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream drivers and monitors. Everything is driven at the falling edge and
  // sampled 1 ns later, so a handshake seen there happens at the next rise.
  // ---------------------------------------------------------------------------
  int unsigned cmd_gap_pct = 30;  // idle beats between command beats, percent
  int unsigned route_ready_pct = 70;
  int unsigned acl_ready_pct = 70;
  int unsigned cpl_ready_pct = 70;
  int unsigned packets_sent = 0;

  ilx_route_cmd_t route_seen[$];
  ilx_acl_cmd_t acl_seen[$];
  ilx_cpl_t cpl_seen[$];
  ilx_cpl_t cpl_marked[$];  // completions that left with the ecc bit set
  ilx_cpl_t upd_cpl_queue[$];
  ilx_cpl_t commit_cpl_queue[$];

  // Command driver: packets go out in the order queued; a reset drops the one
  // in progress.
  packet_t cmd_queue[$];

  function automatic void send_packet(input packet_t pkt);
    cmd_queue.push_back(pkt);
  endfunction

  initial begin
    packet_t pkt;
    bit aborted;
    @(negedge clk);
    forever begin
      if (cmd_queue.size() == 0 || !rst_ni) begin
        @(negedge clk);
      end else begin
        pkt = cmd_queue.pop_front();
        aborted = 1'b0;
        for (int b = 0; b < pkt.tdata.size() && !aborted; b++) begin
          while (rst_ni && $urandom_range(0, 99) < cmd_gap_pct) @(negedge clk);
          if (!rst_ni) begin
            aborted = 1'b1;
            break;
          end
          cmd_tvalid = 1'b1;
          cmd_tdata  = pkt.tdata[b];
          cmd_tlast  = pkt.tlast[b];
          #1;
          while (!cmd_tready && rst_ni) begin
            @(negedge clk);
            #1;
          end
          aborted = !rst_ni;
          @(negedge clk);
          cmd_tvalid = 1'b0;
        end
        if (!aborted) packets_sent++;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      route_cmd_ready = ($urandom_range(0, 99) < route_ready_pct);
      acl_cmd_ready = ($urandom_range(0, 99) < acl_ready_pct);
      cpl_tready = ($urandom_range(0, 99) < cpl_ready_pct);
      #1;
      if (route_cmd_valid && route_cmd_ready) route_seen.push_back(route_cmd);
      if (acl_cmd_valid && acl_cmd_ready) acl_seen.push_back(acl_cmd);
      if (cpl_tvalid && cpl_tready) begin
        int opcode, status, tag, cpl_epoch, data;
        ilx_cpl_t cpl;
        hdr_decode_cpl(cpl_tdata, opcode, status, tag, cpl_epoch, data);
        cpl.opcode = ilx_opcode_e'(opcode);
        cpl.status = ilx_status_e'(status);
        cpl.tag = 16'(tag);
        cpl.epoch = cpl_epoch;
        cpl.data = data;
        cpl_seen.push_back(cpl);
        if (hdr_cpl_ecc(cpl_tdata) != 0) cpl_marked.push_back(cpl);
        if (!cpl_tlast) check(0, "completion beat without tlast");
      end
    end
  end

  // Completion sources: hold valid until taken.
  initial begin
    forever begin
      @(negedge clk);
      if (upd_cpl_queue.size() != 0) begin
        upd_cpl_valid = 1'b1;
        upd_cpl = upd_cpl_queue[0];
      end else begin
        upd_cpl_valid = 1'b0;
      end
      if (commit_cpl_queue.size() != 0) begin
        commit_cpl_valid = 1'b1;
        commit_cpl = commit_cpl_queue[0];
      end else begin
        commit_cpl_valid = 1'b0;
      end
      #1;
      if (upd_cpl_valid && upd_cpl_ready) void'(upd_cpl_queue.pop_front());
      if (commit_cpl_valid && commit_cpl_ready) void'(commit_cpl_queue.pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // One process performs every transfer: setup, access, then idle.
  bit apb_req = 1'b0;
  bit apb_ack = 1'b0;
  bit apb_req_write;
  logic [11:0] apb_req_addr;
  logic [31:0] apb_req_wdata;
  logic [3:0] apb_req_strb;
  logic [31:0] apb_rsp_rdata;
  bit apb_rsp_err;

  initial begin
    forever begin
      @(negedge clk);
      if (apb_req) begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = apb_req_write;
        paddr = apb_req_addr;
        pwdata = apb_req_wdata;
        pstrb = apb_req_write ? apb_req_strb : 4'h0;
        @(negedge clk);
        penable = 1'b1;
        #1;
        if (!pready) check(0, "pready low");
        apb_rsp_rdata = prdata;
        apb_rsp_err   = pslverr;
        @(negedge clk);
        psel = 1'b0;
        penable = 1'b0;
        pwrite = 1'b0;
        #1;
        if (pslverr) check(0, "pslverr outside an access phase");
        apb_req = 1'b0;
        apb_ack = 1'b1;
      end
    end
  end

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    apb_req_write = write;
    apb_req_addr = addr;
    apb_req_wdata = wdata;
    apb_req_strb = strb;
    apb_ack = 1'b0;
    apb_req = 1'b1;
    wait (apb_ack);
    rdata = apb_rsp_rdata;
    err   = apb_rsp_err;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata, output bit err);
    apb_access(1'b0, addr, '0, 4'h0, rdata, err);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata, output bit err);
    logic [31:0] unused;
    apb_access(1'b1, addr, wdata, 4'hF, unused, err);
  endtask

  function automatic int reg_addr(input string name);
    return hdr_value(name);
  endfunction

  task automatic expect_read(input string name, input logic [31:0] expected);
    logic [31:0] value;
    bit err;
    apb_read(12'(reg_addr(name)), value, err);
    check(!err && value == expected, $sformatf(
          "%s read 0x%08h err %0d, expected 0x%08h", name, value, err, expected));
  endtask

  `include "tb_regs_tests.svh"

  initial begin
    for (int i = 0; i < NUM_ECC_SRC; i++) ecc_evt[i] = '0;
    for (int p = 0; p < NUM_POOLS; p++) free_words[p] = FREE_WORDS_W'(1000 + 17 * p);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    run_all_tests();
    $display("%0d passed, %0d failed", tally.passed, tally.failed);
    if (tally.failed != 0) $fatal(1, "ilx_regs unit test failed");
    $finish;
  end

  initial begin
    #(CLK_PERIOD * 400000);
    $display("%0d passed, %0d failed", tally.passed, tally.failed + 1);
    $fatal(1, "watchdog: test did not finish");
  end
endmodule
