// ilx_regs unit test cases, included into tb_regs.

// Expected dispatch and completions, built by the test from what it sent.
ilx_route_cmd_t route_expected[$];
ilx_acl_cmd_t acl_expected[$];
ilx_cpl_t cpl_expected[$];  // framer completions, in order
int unsigned next_tag = 1;

function automatic int new_tag();
  next_tag = (next_tag + 1) & 16'hFFFF;
  return next_tag;
endfunction

function automatic ilx_cpl_t bad_cpl(input int code, input int tag);
  ilx_cpl_t cpl = '0;
  cpl.opcode = ilx_opcode_e'(code);
  cpl.status = ST_BAD_COMMAND;
  cpl.tag = 16'(tag);
  cpl.epoch = epoch;
  return cpl;
endfunction

function automatic void send_good_route(input int code);
  ilx_route_cmd_t cmd = rand_route_cmd(code, new_tag());
  route_expected.push_back(cmd);
  send_packet(one_beat(encode_route(cmd), 1'b1));
endfunction

function automatic void send_good_acl(input int code);
  ilx_acl_cmd_t cmd = rand_acl_cmd(code, new_tag());
  acl_expected.push_back(cmd);
  send_packet(encode_acl(cmd));
endfunction

function automatic bit route_code(input int code);
  return code inside {OP_ROUTE_INSERT, OP_ROUTE_DELETE, OP_ROUTE_FLUSH, OP_ROUTE_RECLAIM};
endfunction

function automatic void send_good_random();
  int code = $urandom_range(1, 11);
  if (route_code(code)) send_good_route(code);
  else send_good_acl(code);
endfunction

// Waits until every expected command and framer completion has come out.
task automatic drain(input string what);
  int unsigned guard = 0;
  while ((route_seen.size() < route_expected.size() || acl_seen.size() < acl_expected.size() ||
          cpl_seen.size() < cpl_expected.size()) && guard < 20000) begin
    @(negedge clk);
    guard++;
  end
  repeat (20) @(negedge clk);
  check(route_seen.size() == route_expected.size(), $sformatf(
        "%s: %0d route commands dispatched, expected %0d",
        what,
        route_seen.size(),
        route_expected.size()
        ));
  check(acl_seen.size() == acl_expected.size(), $sformatf(
        "%s: %0d ACL commands dispatched, expected %0d", what, acl_seen.size(), acl_expected.size()
        ));
  check(cpl_seen.size() == cpl_expected.size(), $sformatf(
        "%s: %0d completions, expected %0d", what, cpl_seen.size(), cpl_expected.size()));
  for (int i = 0; i < route_seen.size() && i < route_expected.size(); i++) begin
    check(route_seen[i] == route_expected[i], $sformatf(
          "%s: route command %0d decoded %h, expected %h", what, i, route_seen[i], route_expected[i]
          ));
  end
  for (int i = 0; i < acl_seen.size() && i < acl_expected.size(); i++) begin
    check(acl_seen[i] == acl_expected[i], $sformatf(
          "%s: ACL command %0d decoded\n  %h\nexpected\n  %h", what, i, acl_seen[i], acl_expected[i]
          ));
  end
  for (int i = 0; i < cpl_seen.size() && i < cpl_expected.size(); i++) begin
    check(cpl_seen[i] == cpl_expected[i], $sformatf(
          "%s: completion %0d is %p, expected %p", what, i, cpl_seen[i], cpl_expected[i]));
  end
  check(cpl_marked.size() == 0, $sformatf(
        "%s: %0d completions with the ecc bit set", what, cpl_marked.size()));
  cpl_marked.delete();
  route_seen.delete();
  acl_seen.delete();
  cpl_seen.delete();
  route_expected.delete();
  acl_expected.delete();
  cpl_expected.delete();
endtask

// ---------------------------------------------------------------------------
// Header agreement: codes and encoders
// ---------------------------------------------------------------------------
task automatic test_header_codes();
  // node bank depths of the default build (Ilex-LPM interface, SRAM macros)
  int unsigned bank_depth[LEVELS] = '{
      16384,
      12288,
      12288,
      32768,
      24576,
      16384,
      12288,
      24576,
      8192,
      8192,
      8192
  };
  for (int k = 0; k < LEVELS; k++)
    check(hdr_value($sformatf("NODE_BANK_DEPTH%0d", k)) == int'(bank_depth[k]), $sformatf(
          "header node bank %0d depth", k));
  check(hdr_value("OP_ROUTE_INSERT") == OP_ROUTE_INSERT, "header OP_ROUTE_INSERT");
  check(hdr_value("OP_ROUTE_DELETE") == OP_ROUTE_DELETE, "header OP_ROUTE_DELETE");
  check(hdr_value("OP_ROUTE_FLUSH") == OP_ROUTE_FLUSH, "header OP_ROUTE_FLUSH");
  check(hdr_value("OP_ACL_ALLOC") == OP_ACL_ALLOC, "header OP_ACL_ALLOC");
  check(hdr_value("OP_ACL_FREE") == OP_ACL_FREE, "header OP_ACL_FREE");
  check(hdr_value("OP_ACL_WRITE_NODE") == OP_ACL_WRITE_NODE, "header OP_ACL_WRITE_NODE");
  check(hdr_value("OP_ACL_WRITE_RULE") == OP_ACL_WRITE_RULE, "header OP_ACL_WRITE_RULE");
  check(hdr_value("OP_ACL_FLIP") == OP_ACL_FLIP, "header OP_ACL_FLIP");
  check(hdr_value("OP_ROUTE_RECLAIM") == OP_ROUTE_RECLAIM, "header OP_ROUTE_RECLAIM");
  check(hdr_value("OP_ACL_REBUILD") == OP_ACL_REBUILD, "header OP_ACL_REBUILD");
  check(hdr_value("OP_ACL_CLAIM") == OP_ACL_CLAIM, "header OP_ACL_CLAIM");
  check(hdr_value("OP_CONT") == OP_CONT, "header OP_CONT");
  check(hdr_value("ST_OK") == ST_OK, "header ST_OK");
  check(hdr_value("ST_REPLACED") == ST_REPLACED, "header ST_REPLACED");
  check(hdr_value("ST_NOT_FOUND") == ST_NOT_FOUND, "header ST_NOT_FOUND");
  check(hdr_value("ST_OUT_OF_MEMORY") == ST_OUT_OF_MEMORY, "header ST_OUT_OF_MEMORY");
  check(hdr_value("ST_BAD_LENGTH") == ST_BAD_LENGTH, "header ST_BAD_LENGTH");
  check(hdr_value("ST_BAD_VRF") == ST_BAD_VRF, "header ST_BAD_VRF");
  check(hdr_value("ST_BAD_COMMAND") == ST_BAD_COMMAND, "header ST_BAD_COMMAND");
  check(hdr_value("ST_ECC_ERROR") == ST_ECC_ERROR, "header ST_ECC_ERROR");
  check(hdr_value("ST_BAD_BLOCK") == ST_BAD_BLOCK, "header ST_BAD_BLOCK");
  check(hdr_value("NUM_STATUS") == NUM_STATUS, "header NUM_STATUS");
  check(hdr_value("RAM_ID_VRF") == RAM_ID_VRF, "header RAM_ID_VRF");
  check(hdr_value("RAM_ID_NODE0") == RAM_ID_NODE0, "header RAM_ID_NODE0");
  check(hdr_value("RAM_ID_RESULT") == RAM_ID_RESULT, "header RAM_ID_RESULT");
  check(hdr_value("RAM_ID_CUT0") == RAM_ID_CUT0, "header RAM_ID_CUT0");
  check(hdr_value("RAM_ID_RULE0") == RAM_ID_RULE0, "header RAM_ID_RULE0");
  check(hdr_value("RAM_ID_MAP0") == RAM_ID_MAP0, "header RAM_ID_MAP0");
  check(hdr_value("RAM_ID_RESULT_FIFO") == RAM_ID_RESULT_FIFO, "header RAM_ID_RESULT_FIFO");
  check(hdr_value("RAM_ID_CMD_FIFO") == RAM_ID_CMD_FIFO, "header RAM_ID_CMD_FIFO");
  check(hdr_value("RAM_ID_CPL_FIFO") == RAM_ID_CPL_FIFO, "header RAM_ID_CPL_FIFO");
  check(hdr_value("RAM_ID_CE_LOG") == RAM_ID_CE_LOG, "header RAM_ID_CE_LOG");
  check(hdr_value("RAM_ID_UE_LOG") == RAM_ID_UE_LOG, "header RAM_ID_UE_LOG");
  check(hdr_value("RAM_ID_ACL_STAGE") == RAM_ID_ACL_STAGE, "header RAM_ID_ACL_STAGE");
  check(hdr_value("POOL_RESULT") == POOL_RESULT, "header POOL_RESULT");
  check(hdr_value("POOL_CUT0") == POOL_CUT0, "header POOL_CUT0");
  check(hdr_value("POOL_RULE") == POOL_RULE, "header POOL_RULE");
  check(hdr_value("NUM_POOLS") == NUM_POOLS, "header NUM_POOLS");
  check(hdr_value("ACL_POOL_RULE") == ACL_POOL_RULE, "header ACL_POOL_RULE");
  check(hdr_value("RULE_W") == $bits(ilx_rule_t), "header RULE_W");
  check(hdr_value("CTRL_RESET") == DEF_SLOT_RATIO, "header CTRL_RESET");
  check(hdr_value("SLOT_RATIO_MIN") == MIN_SLOT_RATIO, "header SLOT_RATIO_MIN");
  check(hdr_value("SLOT_RATIO_MAX") == MAX_SLOT_RATIO, "header SLOT_RATIO_MAX");
endtask

// The header's beat field positions must give the same beats as the
// specification's bit table.
task automatic test_header_encoders();
  int unsigned mismatches = 0;
  for (int n = 0; n < 200; n++) begin
    int code = $urandom_range(1, 9);
    logic [255:0] spec_beat0;
    logic [255:0] spec_beat1;
    bit [255:0] hdr_beat0;
    bit [255:0] hdr_beat1;
    if (route_code(code)) begin
      ilx_route_cmd_t cmd = rand_route_cmd(code, $urandom_range(0, 65535));
      spec_beat0 = encode_route(cmd);
      spec_beat1 = '0;
      hdr_encode_route(code, int'(cmd.tag), int'(cmd.vrf), int'(cmd.af), int'(cmd.len),
                       longint'(cmd.prefix), int'(cmd.next_hop), int'(cmd.default_valid),
                       hdr_beat0);
      hdr_beat1 = '0;
    end else begin
      ilx_acl_cmd_t cmd = rand_acl_cmd(code, $urandom_range(0, 65535));
      packet_t pkt = encode_acl(cmd);
      spec_beat0 = pkt.tdata[0];
      spec_beat1 = (pkt.tdata.size() > 1) ? pkt.tdata[1] : '0;
      hdr_encode_acl(code, int'(cmd.tag), int'(cmd.pool), int'(cmd.addr), int'(cmd.order),
                     longint'(cmd.node), int'(cmd.table_id), int'(cmd.root), cmd.rule, hdr_beat0,
                     hdr_beat1);
    end
    if (spec_beat0 != hdr_beat0 || spec_beat1 != hdr_beat1) begin
      mismatches++;
      if (mismatches < 4) begin
        $display("opcode %0d: spec beat0 %h\n            header beat0 %h", code, spec_beat0,
                 hdr_beat0);
      end
    end
  end
  check(mismatches == 0, $sformatf(
        "header encoders disagree with the spec on %0d commands", mismatches));
endtask

// The header's ACL word field positions must match the package structs.
function automatic logic [RULE_DATA_W-1:0] word_with_field(input string name,
                                                           input logic [127:0] value);
  ilx_rule_t rule = '0;
  ilx_cut_node_t node = '0;
  ilx_acl_root_t root = '0;
  case (name)
    "RULE_VALID": rule.valid = value[0];
    "RULE_AF": rule.af = value[0];
    "RULE_AF_CARE": rule.af_care = value[0];
    "RULE_SRC_PREFIX": rule.src_prefix = value[63:0];
    "RULE_SRC_LEN": rule.src_len = value[6:0];
    "RULE_DST_PREFIX": rule.dst_prefix = value;
    "RULE_DST_LEN": rule.dst_len = value[7:0];
    "RULE_SPORT_LO": rule.sport_lo = value[15:0];
    "RULE_SPORT_HI": rule.sport_hi = value[15:0];
    "RULE_DPORT_LO": rule.dport_lo = value[15:0];
    "RULE_DPORT_HI": rule.dport_hi = value[15:0];
    "RULE_PROTO": rule.proto = value[7:0];
    "RULE_PROTO_MASK": rule.proto_mask = value[7:0];
    "RULE_DSCP": rule.dscp = value[5:0];
    "RULE_DSCP_MASK": rule.dscp_mask = value[5:0];
    "RULE_TCP_FLAGS": rule.tcp_flags = value[7:0];
    "RULE_TCP_FLAGS_MASK": rule.tcp_flags_mask = value[7:0];
    "RULE_PRIO": rule.prio = value[11:0];
    "RULE_ACTION": rule.action = value[15:0];
    "RULE_NUM": rule.rule_num = value[10:0];
    "CUT_KIND": node.kind = ilx_acl_kind_e'(value[1:0]);
    "CUT_FIELD_A": node.field_a = ilx_acl_field_e'(value[2:0]);
    "CUT_LSB_A": node.lsb_a = value[6:0];
    "CUT_NBITS_A": node.nbits_a = value[2:0];
    "CUT_FIELD_B": node.field_b = ilx_acl_field_e'(value[2:0]);
    "CUT_LSB_B": node.lsb_b = value[6:0];
    "CUT_NBITS_B": node.nbits_b = value[2:0];
    "CUT_CHILD_BASE": node.child_base = value[11:0];
    "ROOT_VALID": root.valid = value[0];
    "ROOT_KIND": root.kind = ilx_acl_kind_e'(value[1:0]);
    "ROOT_ROW": root.row = value[11:0];
    "ROOT_DEFAULT_ACTION": root.default_action = value[15:0];
    default: check(0, {"header field without a struct field: ", name});
  endcase
  if (name.substr(0, 3) == "CUT_") return RULE_DATA_W'(node);
  if (name.substr(0, 4) == "ROOT_") return RULE_DATA_W'(root);
  return rule;
endfunction

task automatic test_header_words();
  string name;
  int lsb;
  int width;
  for (int i = 0; i < hdr_field_count(); i++) begin
    hdr_field(i, name, lsb, width);
    for (int n = 0; n < 4; n++) begin
      logic [127:0] value = {$urandom, $urandom, $urandom, $urandom};
      logic [RULE_DATA_W-1:0] expected = '0;
      value = (width >= 128) ? value : (value & ((128'd1 << width) - 1));
      if (n == 0) value = (width >= 128) ? '1 : ((128'd1 << width) - 1);
      expected = RULE_DATA_W'(value) << lsb;
      check(word_with_field(name, value) == expected, $sformatf(
            "header field %s at [%0d +: %0d] disagrees with the package struct", name, lsb, width));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Registers: reset values, access rules, pslverr
// ---------------------------------------------------------------------------
localparam int ACC_RO = 0;
localparam int ACC_RW = 1;
localparam int ACC_W1C = 2;
localparam int ACC_WO = 3;
localparam int ACC_INPUT = 4;

function automatic bit header_maps(input int addr);
  int offset, reset_value, access, write_mask;
  for (int i = 0; i < hdr_reg_count(); i++) begin
    hdr_reg(i, offset, reset_value, access, write_mask);
    if (offset == addr) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic logic [31:0] input_value(input int addr);
  int pool;
  if (addr == reg_addr("REG_EPOCH")) return epoch;
  pool = (addr - reg_addr("REG_FREE_WORDS0")) / 4;
  return 32'(free_words[pool]);
endfunction

task automatic test_reset_values();
  int offset, reset_value, access, write_mask;
  logic [31:0] value;
  bit err;
  for (int i = 0; i < hdr_reg_count(); i++) begin
    hdr_reg(i, offset, reset_value, access, write_mask);
    if (access == ACC_WO) continue;
    apb_read(12'(offset), value, err);
    if (access == ACC_INPUT) begin
      check(!err && value == input_value(offset), $sformatf(
            "reg 0x%03h reads 0x%08h, input is 0x%08h", offset, value, input_value(offset)));
    end else begin
      check(!err && value == 32'(reset_value), $sformatf(
            "reg 0x%03h reset 0x%08h err %0d, header says 0x%08h", offset, value, err, reset_value
            ));
    end
  end
  check(slot_ratio == SLOT_RATIO_W'(hdr_value("CTRL_RESET")), "slot ratio output after reset");
  check(irq == 1'b0, "irq low after reset");
endtask

task automatic test_unmapped();
  logic [31:0] value;
  bit err;
  int unsigned read_errors = 0;
  int unsigned unmapped = 0;
  logic [11:0] unmapped_sample[] = '{
      12'h01C,
      12'h02C,
      12'h038,
      12'h03C,
      12'h070,
      12'h0A4,
      12'h0C4,
      12'h14C,
      12'hFFC
  };
  for (int addr = 0; addr < hdr_value("REG_SPACE"); addr += 4) begin
    if (header_maps(addr)) continue;
    unmapped++;
    apb_read(12'(addr), value, err);
    if (!err) begin
      read_errors++;
      if (read_errors < 4) $display("unmapped 0x%03h read without pslverr", addr);
    end
  end
  check(read_errors == 0, $sformatf(
        "%0d of %0d unmapped words read without pslverr", read_errors, unmapped));
  // Writes to a sample of unmapped words, and byte offsets inside mapped words.
  foreach (unmapped_sample[i]) begin
    apb_write(unmapped_sample[i], 32'hFFFF_FFFF, err);
    check(err, $sformatf("write to unmapped 0x%03h without pslverr", unmapped_sample[i]));
  end
  apb_read(12'(reg_addr("REG_ID") + 1), value, err);
  check(err, "read of a byte offset inside ID without pslverr");
  apb_write(12'(reg_addr("REG_CTRL") + 2), 32'd100, err);
  check(err, "write to a byte offset inside CTRL without pslverr");
  expect_read("REG_CTRL", 32'(hdr_value("CTRL_RESET")));
endtask

task automatic test_read_only();
  string write_only[] = '{"REG_ECC_CE_POP", "REG_ECC_UE_POP", "REG_ECC_FILTER_CLEAR"};
  int offset, reset_value, access, write_mask;
  logic [31:0] old_value;
  logic [31:0] new_value;
  bit err;
  for (int i = 0; i < hdr_reg_count(); i++) begin
    hdr_reg(i, offset, reset_value, access, write_mask);
    if (access != ACC_RO && access != ACC_INPUT) continue;
    apb_read(12'(offset), old_value, err);
    apb_write(12'(offset), ~old_value, err);
    check(err, $sformatf("write to read-only 0x%03h without pslverr", offset));
    apb_read(12'(offset), new_value, err);
    check(new_value == old_value, $sformatf("write to read-only 0x%03h changed it", offset));
  end
  // write-only registers refuse reads
  foreach (write_only[i]) begin
    apb_read(12'(reg_addr(write_only[i])), old_value, err);
    check(err && old_value == 0, {"read of ", write_only[i], " without pslverr"});
  end
  // LOST_WORDS is gone: its word is unmapped
  apb_read(12'h02C, old_value, err);
  check(err && old_value == 0, "read of 0x02C (no register) without pslverr");
  apb_write(12'h02C, 32'h0, err);
  check(err, "write of 0x02C (no register) without pslverr");
endtask

task automatic test_ctrl();
  logic [31:0] unused;
  bit err;
  int unsigned legal[] = '{16, 256, 100, 17, 255};
  int unsigned illegal[] = '{0, 15, 257, 511, 32'hFFFF_FFFF, 8};
  logic [3:0] bad_strb[] = '{4'h0, 4'h1, 4'h7, 4'hE};
  foreach (legal[i]) begin
    apb_write(12'(reg_addr("REG_CTRL")), legal[i], err);
    check(!err, $sformatf("CTRL write %0d refused", legal[i]));
    expect_read("REG_CTRL", legal[i]);
    check(slot_ratio == SLOT_RATIO_W'(legal[i]), "slot ratio output follows CTRL");
  end
  foreach (illegal[i]) begin
    apb_write(12'(reg_addr("REG_CTRL")), illegal[i], err);
    check(err, $sformatf("CTRL write 0x%0h without pslverr", illegal[i]));
    expect_read("REG_CTRL", 255);
  end
  // pstrb other than 0xF: refused, nothing changes
  foreach (bad_strb[i]) begin
    logic [3:0] strb = bad_strb[i];
    apb_access(1'b1, 12'(reg_addr("REG_CTRL")), 32'd64, strb, unused, err);
    check(err, $sformatf("CTRL write with pstrb %h without pslverr", strb));
    expect_read("REG_CTRL", 255);
    apb_access(1'b1, 12'(reg_addr("REG_IRQ_ENABLE")), 32'd7, strb, unused, err);
    check(err, $sformatf("IRQ_ENABLE write with pstrb %h without pslverr", strb));
    expect_read("REG_IRQ_ENABLE", 0);
  end
  apb_write(12'(reg_addr("REG_CTRL")), 32'(hdr_value("CTRL_RESET")), err);
  check(!err, "CTRL restore");
  // IRQ_ENABLE keeps only its three bits
  apb_write(12'(reg_addr("REG_IRQ_ENABLE")), 32'hFFFF_FFFF, err);
  check(!err, "IRQ_ENABLE write refused");
  expect_read("REG_IRQ_ENABLE", 32'(hdr_value("IRQ_MASK")));
  apb_write(12'(reg_addr("REG_IRQ_ENABLE")), 32'h0, err);
  expect_read("REG_IRQ_ENABLE", 0);
endtask

task automatic test_status_inputs();
  bit err;
  logic [31:0] value;
  int unsigned init_bit = hdr_value("STATUS_INIT_DONE");
  int unsigned route_bit = hdr_value("STATUS_ROUTE_BUSY");
  int unsigned acl_bit = hdr_value("STATUS_ACL_BUSY");
  int unsigned empty_bit = hdr_value("STATUS_CMD_EMPTY");
  expect_read("REG_STATUS", empty_bit | init_bit);
  upd_busy = 1'b1;
  expect_read("REG_STATUS", empty_bit | init_bit | route_bit);
  commit_busy = 1'b1;
  upd_busy = 1'b0;
  expect_read("REG_STATUS", empty_bit | init_bit | acl_bit);
  commit_busy = 1'b0;
  epoch = 32'hDEAD_0001;
  expect_read("REG_EPOCH", 32'hDEAD_0001);
  for (int p = 0; p < NUM_POOLS; p++) free_words[p] = FREE_WORDS_W'($urandom);
  for (int p = 0; p < NUM_POOLS; p++) begin
    apb_read(12'(reg_addr("REG_FREE_WORDS0") + 4 * p), value, err);
    check(!err && value == 32'(free_words[p]), $sformatf(
          "FREE_WORDS[%0d] 0x%0h, expected 0x%0h", p, value, free_words[p]));
  end
endtask

// ---------------------------------------------------------------------------
// Command path
// ---------------------------------------------------------------------------
task automatic test_ready_before_init();
  int unsigned ready_seen = 0;
  cmd_tvalid = 1'b1;
  cmd_tdata  = header_word(OP_ROUTE_INSERT, 1, 7);
  cmd_tlast  = 1'b1;
  repeat (50) begin
    @(negedge clk);
    #1;
    if (cmd_tready) ready_seen++;
  end
  cmd_tvalid = 1'b0;
  check(ready_seen == 0, "cmd_tready high before init done");
  @(negedge clk);
  init_done = 1'b1;
  @(negedge clk);
  #1;
  check(cmd_tready, "cmd_tready low new_value init done");
endtask

task automatic test_dispatch_all_opcodes();
  for (int code = 1; code <= 11; code++) begin
    for (int n = 0; n < 6; n++) begin
      if (route_code(code)) send_good_route(code);
      else send_good_acl(code);
    end
  end
  for (int n = 0; n < 300; n++) send_good_random();
  // ACL_WRITE_RULE of every bank of its 3-bit field reaches the ACL class as sent:
  // the bank range (RULES_PER_BUCKET) is checked there, not by the framer
  for (int bank = 0; bank < 8; bank++) begin
    ilx_acl_cmd_t cmd = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
    cmd.pool = 3'(bank);
    acl_expected.push_back(cmd);
    send_packet(encode_acl(cmd));
  end
  drain("dispatch");
endtask

task automatic test_framing();
  int tag;
  logic [255:0] beat;
  packet_t pkt;
  ilx_acl_cmd_t rule;
  int bad_beats[] = '{0, 2, 3};
  int bad_cont[] = '{0, 1, 7, 14};
  int unknown[] = '{0, 12, 13, 14};

  // wrong beat count: one-beat opcodes with beats 0, 2, 3
  for (int code = 1; code <= 11; code++) begin
    if (code == OP_ACL_WRITE_RULE) continue;
    foreach (bad_beats[i]) begin
      tag = new_tag();
      cpl_expected.push_back(bad_cpl(code, tag));
      send_packet(one_beat(header_word(code, bad_beats[i], tag), 1'b1));
      send_good_random();
    end
  end
  // wrong beat count: ACL_WRITE_RULE with beats 1, as one beat and as two
  tag = new_tag();
  cpl_expected.push_back(bad_cpl(OP_ACL_WRITE_RULE, tag));
  send_packet(one_beat(header_word(OP_ACL_WRITE_RULE, 1, tag), 1'b1));
  send_good_random();
  rule = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
  pkt = encode_acl(rule);
  pkt.tdata[0][5:4] = 2'd1;
  cpl_expected.push_back(bad_cpl(OP_ACL_WRITE_RULE, rule.tag));
  send_packet(pkt);
  send_good_random();

  // early tlast: ACL_WRITE_RULE ending on beat 0
  rule = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
  pkt  = encode_acl(rule);
  cpl_expected.push_back(bad_cpl(OP_ACL_WRITE_RULE, rule.tag));
  send_packet(one_beat(pkt.tdata[0], 1'b1));
  send_good_random();
  // ... and its continuation sent afterwards is a stray continuation
  cpl_expected.push_back(bad_cpl(OP_CONT, pkt.tdata[1][23:8]));
  send_packet(one_beat(pkt.tdata[1], 1'b1));
  send_good_random();

  // late tlast: a one-beat command running into a second beat that looks good
  for (int code = 1; code <= 11; code++) begin
    if (code == OP_ACL_WRITE_RULE) continue;
    tag = new_tag();
    cpl_expected.push_back(bad_cpl(code, tag));
    pkt = one_beat(header_word(code, 1, tag), 1'b0);
    pkt.tdata.push_back(encode_route(rand_route_cmd(OP_ROUTE_INSERT, new_tag())));
    pkt.tlast.push_back(1'b1);
    send_packet(pkt);
    send_good_random();
  end
  // late tlast: ACL_WRITE_RULE with a third beat
  rule = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
  pkt = encode_acl(rule);
  pkt.tlast[1] = 1'b0;
  pkt.tdata.push_back(header_word(OP_CONT, 0, 0));
  pkt.tlast.push_back(1'b1);
  cpl_expected.push_back(bad_cpl(OP_ACL_WRITE_RULE, rule.tag));
  send_packet(pkt);
  send_good_random();
  // late tlast: a long packet of four beats
  tag = new_tag();
  cpl_expected.push_back(bad_cpl(OP_ROUTE_FLUSH, tag));
  pkt = one_beat(header_word(OP_ROUTE_FLUSH, 1, tag), 1'b0);
  for (int b = 0; b < 3; b++) begin
    pkt.tdata.push_back(header_word(OP_ACL_FLIP, 1, 0));
    pkt.tlast.push_back(b == 2);
  end
  send_packet(pkt);
  send_good_random();

  // wrong continuation code on beat 1 of ACL_WRITE_RULE
  foreach (bad_cont[i]) begin
    rule = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
    pkt = encode_acl(rule);
    pkt.tdata[1][3:0] = 4'(bad_cont[i]);
    cpl_expected.push_back(bad_cpl(OP_ACL_WRITE_RULE, rule.tag));
    send_packet(pkt);
    send_good_random();
  end

  // stray continuation, one beat and two beats
  tag = new_tag();
  beat = header_word(OP_CONT, 1, tag);
  beat[255:32] = {7{$urandom}};
  cpl_expected.push_back(bad_cpl(OP_CONT, tag));
  send_packet(one_beat(beat, 1'b1));
  send_good_random();
  tag = new_tag();
  cpl_expected.push_back(bad_cpl(OP_CONT, tag));
  pkt = one_beat(header_word(OP_CONT, 2, tag), 1'b0);
  pkt.tdata.push_back(header_word(OP_CONT, 0, 0));
  pkt.tlast.push_back(1'b1);
  send_packet(pkt);
  send_good_random();

  // unknown opcodes, with and without a second beat
  foreach (unknown[i]) begin
    int code = unknown[i];
    tag = new_tag();
    cpl_expected.push_back(bad_cpl(code, tag));
    send_packet(one_beat(header_word(code, 1, tag), 1'b1));
    send_good_random();
    tag = new_tag();
    cpl_expected.push_back(bad_cpl(code, tag));
    pkt = one_beat(header_word(code, 2, tag), 1'b0);
    pkt.tdata.push_back(header_word(OP_CONT, 0, 0));
    pkt.tlast.push_back(1'b1);
    send_packet(pkt);
    send_good_random();
  end

  // back-to-back bad packets with no gap
  cmd_gap_pct = 0;
  for (int n = 0; n < 20; n++) begin
    tag = new_tag();
    cpl_expected.push_back(bad_cpl(OP_CONT, tag));
    send_packet(one_beat(header_word(OP_CONT, 1, tag), 1'b1));
  end
  cmd_gap_pct = 30;
  drain("framing");
endtask

// ROUTE_RECLAIM: one beat, no body, route class; body bits are ignored.
task automatic test_reclaim_framing();
  int tag;
  logic [255:0] beat;
  packet_t pkt;
  for (int n = 0; n < 4; n++) begin
    ilx_route_cmd_t cmd = '0;
    cmd.opcode = OP_ROUTE_RECLAIM;
    cmd.tag = 16'(new_tag());
    route_expected.push_back(cmd);
    beat = header_word(OP_ROUTE_RECLAIM, 1, cmd.tag);
    if (n % 2 == 1) beat[255:32] = {7{$urandom}};
    send_packet(one_beat(beat, 1'b1));
    send_good_acl($urandom_range(4, 8));
  end
  // two beats declared, or tlast late: BAD_COMMAND, dropped through tlast
  tag = new_tag();
  cpl_expected.push_back(bad_cpl(OP_ROUTE_RECLAIM, tag));
  pkt = one_beat(header_word(OP_ROUTE_RECLAIM, 2, tag), 1'b0);
  pkt.tdata.push_back(header_word(OP_CONT, 0, 0));
  pkt.tlast.push_back(1'b1);
  send_packet(pkt);
  send_good_route(OP_ROUTE_RECLAIM);
  tag = new_tag();
  cpl_expected.push_back(bad_cpl(OP_ROUTE_RECLAIM, tag));
  pkt = one_beat(header_word(OP_ROUTE_RECLAIM, 1, tag), 1'b0);
  pkt.tdata.push_back(header_word(OP_ROUTE_RECLAIM, 1, new_tag()));
  pkt.tlast.push_back(1'b1);
  send_packet(pkt);
  send_good_route(OP_ROUTE_INSERT);
  drain("reclaim framing");
endtask

// A stalled ACL class does not hold route commands behind it.
task automatic test_class_bypass();
  int unsigned guard = 0;
  acl_ready_pct = 0;
  @(negedge clk);
  send_good_acl(OP_ACL_FLIP);
  send_good_acl(OP_ACL_WRITE_NODE);
  for (int n = 0; n < 8; n++) send_good_route($urandom_range(1, 3));
  while (route_seen.size() < 8 && guard < 2000) begin
    @(negedge clk);
    guard++;
  end
  check(route_seen.size() == 8, "route commands held behind a stalled ACL class");
  check(acl_seen.size() == 0, "ACL command dispatched while commit not ready");
  check(!dut.cmd_empty, "command path reported empty with ACL commands queued");
  acl_ready_pct = 70;
  drain("class bypass, ACL side");
  // and the reverse: a stalled route class does not hold ACL commands
  route_ready_pct = 0;
  guard = 0;
  @(negedge clk);
  for (int n = 0; n < 4; n++) send_good_route($urandom_range(1, 3));
  for (int n = 0; n < 8; n++) send_good_acl($urandom_range(4, 8));
  while (acl_seen.size() < 8 && guard < 2000) begin
    @(negedge clk);
    guard++;
  end
  check(acl_seen.size() == 8, "ACL commands held behind a stalled route class");
  check(route_seen.size() == 0, "route command dispatched while the engine not ready");
  route_ready_pct = 70;
  drain("class bypass, route side");
endtask

// ---------------------------------------------------------------------------
// Completion merge: order within a source, round-robin fairness
// ---------------------------------------------------------------------------
localparam int NUM_CPL_SRC = 3;
int unsigned taken_while_waiting[NUM_CPL_SRC][NUM_CPL_SRC];
int unsigned fairness_violations = 0;
bit fairness_on = 1'b0;

// While source i waits (valid, not taken), each other source is taken at most
// once old_value i.
initial begin
  forever begin
    @(negedge clk);
    #2;
    if (fairness_on) begin
      for (int i = 0; i < NUM_CPL_SRC; i++) begin
        if (dut.cpl_src_valid[i] && dut.cpl_src_ready[i]) begin
          for (int j = 0; j < NUM_CPL_SRC; j++) taken_while_waiting[i][j] = 0;
        end else if (dut.cpl_src_valid[i]) begin
          for (int j = 0; j < NUM_CPL_SRC; j++) begin
            if (j != i && dut.cpl_src_valid[j] && dut.cpl_src_ready[j]) begin
              taken_while_waiting[i][j]++;
              if (taken_while_waiting[i][j] > 1) fairness_violations++;
            end
          end
        end else begin
          for (int j = 0; j < NUM_CPL_SRC; j++) taken_while_waiting[i][j] = 0;
        end
      end
    end
  end
end

function automatic ilx_cpl_t make_cpl(input int source, input int seq);
  /*verilator no_inline_task*/  // pure; kept out of line
  ilx_cpl_t cpl;
  cpl.opcode = ilx_opcode_e'(source == 0 ? $urandom_range(1, 3) : $urandom_range(4, 8));
  cpl.status = ilx_status_e'($urandom_range(0, 2));
  cpl.tag = 16'((source << 12) | seq);
  cpl.epoch = $urandom;
  cpl.data = $urandom;
  return cpl;
endfunction

task automatic test_merge();
  ilx_cpl_t upd_sent[$];
  ilx_cpl_t commit_sent[$];
  int unsigned upd_next = 0;
  int unsigned commit_next = 0;
  int unsigned framer_seen = 0;
  int unsigned framer_sent = 0;
  int unsigned guard = 0;
  int tag;
  fairness_violations = 0;
  cpl_ready_pct = 0;
  fairness_on = 1'b1;
  for (int n = 0; n < 60; n++) begin
    ilx_cpl_t cpl_u = make_cpl(1, n);
    ilx_cpl_t cpl_c = make_cpl(2, n);
    upd_cpl_queue.push_back(cpl_u);
    upd_sent.push_back(cpl_u);
    commit_cpl_queue.push_back(cpl_c);
    commit_sent.push_back(cpl_c);
  end
  // Bad packets keep the framer source busy; they back up until the sink runs.
  cmd_gap_pct = 0;
  for (int n = 0; n < 30; n++) begin
    tag = new_tag();
    send_packet(one_beat(header_word(OP_CONT, 1, tag), 1'b1));
    framer_sent++;
  end
  repeat (100) @(negedge clk);
  cpl_ready_pct = 60;
  while (cpl_seen.size() < 150 && guard < 20000) begin
    @(negedge clk);
    guard++;
  end
  repeat (20) @(negedge clk);
  fairness_on = 1'b0;
  cmd_gap_pct = 30;
  check(cpl_seen.size() == 150, $sformatf(
        "merge: %0d completions out, expected 150", cpl_seen.size()));
  foreach (cpl_seen[i]) begin
    if (cpl_seen[i].status == ST_BAD_COMMAND) begin
      framer_seen++;
    end else if (cpl_seen[i].tag[15:12] == 4'd1) begin
      check(upd_next < upd_sent.size() && cpl_seen[i] == upd_sent[upd_next], $sformatf(
            "merge: route completion %0d out of order or changed", upd_next));
      upd_next++;
    end else begin
      check(commit_next < commit_sent.size() && cpl_seen[i] == commit_sent[commit_next], $sformatf(
            "merge: ACL completion %0d out of order or changed", commit_next));
      commit_next++;
    end
  end
  check(framer_seen == framer_sent, "merge: framer completions lost");
  check(fairness_violations == 0, $sformatf(
        "merge: %0d round-robin fairness violations", fairness_violations));
  cpl_seen.delete();
  cpl_ready_pct = 70;
endtask

// ---------------------------------------------------------------------------
// ECC logs: two logs (corrected, uncorrectable), each behind a filter of the
// (RAM id, address) of its last 16 logged records
// ---------------------------------------------------------------------------
localparam int LOG_CE = 0;
localparam int LOG_UE = 1;
localparam int LOG_DEPTH = 16;

typedef struct packed {
  logic                  uncorr;
  logic [5:0]            ram_id;
  logic [ECC_ADDR_W-1:0] addr;
  logic [SYNDROME_W-1:0] syndrome;
  logic                  ctx_valid;
  logic                  af;
  logic [VRF_W-1:0]      vrf;
} ecc_rec_t;

typedef ecc_rec_t ecc_rec_q_t[$];

longint unsigned corr_sent = 0;
longint unsigned uncorr_sent = 0;

function automatic ecc_rec_t rand_rec(input int source, input bit uncorr);
  /*verilator no_inline_task*/  // pure; kept out of line
  ecc_rec_t rec;
  rec.uncorr = uncorr;
  // the top's last source is the rule staging RAM, past the two command-path FIFOs
  rec.ram_id = (source == NUM_ECC_SRC - 1) ? 6'(RAM_ID_ACL_STAGE) : 6'(source);
  rec.addr = 17'($urandom);
  rec.syndrome = 10'($urandom);
  rec.ctx_valid = (source < NUM_LPM_ECC) && 1'($urandom);  // only route RAMs name a table
  rec.af = rec.ctx_valid ? 1'($urandom) : 1'b0;
  rec.vrf = rec.ctx_valid ? 12'($urandom) : '0;
  return rec;
endfunction

function automatic ecc_rec_t word_rec(input int source, input int addr, input bit uncorr);
  /*verilator no_inline_task*/  // pure; kept out of line
  ecc_rec_t rec = rand_rec(source, uncorr);
  rec.addr = 17'(addr);
  return rec;
endfunction

// Puts one event on source i for the coming cycle. A record without table
// context carries junk there, which the log must not show.
function automatic void drive_evt(input int i, input ecc_rec_t rec);
  ecc_evt[i] = '0;
  ecc_evt[i].valid = 1'b1;
  ecc_evt[i].uncorr = rec.uncorr;
  ecc_evt[i].ram_id = rec.ram_id;
  ecc_evt[i].addr = rec.addr;
  ecc_evt[i].syndrome = rec.syndrome;
  ecc_evt[i].ctx_valid = rec.ctx_valid;
  ecc_evt[i].ctx.af = rec.ctx_valid ? rec.af : 1'($urandom);
  ecc_evt[i].ctx.vrf = rec.ctx_valid ? rec.vrf : 12'($urandom);
  if (rec.uncorr) uncorr_sent++;
  else corr_sent++;
endfunction

function automatic void idle_evts();
  for (int i = 0; i < NUM_ECC_SRC; i++) ecc_evt[i] = '0;
endfunction

// Drives one cycle of events: recs[i] valid for sources in fire. One process
// does the driving; the task hands it the cycle's events and waits.
bit fire_req = 1'b0;
bit fire_ack = 1'b0;
bit fire_sel[NUM_ECC_SRC];
ecc_rec_t fire_recs[NUM_ECC_SRC];

initial begin
  forever begin
    @(negedge clk);
    if (fire_req) begin
      idle_evts();
      for (int i = 0; i < NUM_ECC_SRC; i++) begin
        if (fire_sel[i]) drive_evt(i, fire_recs[i]);
      end
      @(negedge clk);
      idle_evts();
      fire_req = 1'b0;
      fire_ack = 1'b1;
    end
  end
end

task automatic fire_events(input bit fire[NUM_ECC_SRC], input ecc_rec_t recs[NUM_ECC_SRC]);
  fire_sel  = fire;
  fire_recs = recs;
  fire_ack  = 1'b0;
  fire_req  = 1'b1;
  wait (fire_ack);
endtask

task automatic fire_one(input int source, input ecc_rec_t rec);
  bit fire[NUM_ECC_SRC];
  ecc_rec_t recs[NUM_ECC_SRC];
  for (int i = 0; i < NUM_ECC_SRC; i++) fire[i] = (i == source);
  recs[source] = rec;
  fire_events(fire, recs);
endtask

function automatic int log_reg(input int kind, input string suffix);
  return reg_addr({kind == LOG_UE ? "REG_ECC_UE_" : "REG_ECC_CE_", suffix});
endfunction

function automatic string log_name(input int kind);
  return (kind == LOG_UE) ? "UE log" : "CE log";
endfunction

task automatic log_status(input int kind, output int count, output bit overflow);
  logic [31:0] status;
  bit err;
  apb_read(12'(log_reg(kind, "STATUS")), status, err);
  check(!err, {log_name(kind), " STATUS read refused"});
  count = status & hdr_value("ECC_LOG_COUNT_MASK");
  overflow = (status & hdr_value("ECC_LOG_OVERFLOW")) != 0;
endtask

// Lets the holding registers drain, then pops every record of one log.
task automatic read_log(input int kind, output ecc_rec_t recs[$], output bit overflow);
  logic [31:0] head0;
  logic [31:0] head1;
  logic [31:0] head2;
  bit err;
  int count;
  repeat (80) @(negedge clk);
  log_status(kind, count, overflow);
  recs.delete();
  for (int n = 0; n < count; n++) begin
    ecc_rec_t rec;
    apb_read(12'(log_reg(kind, "HEAD0")), head0, err);
    apb_read(12'(log_reg(kind, "HEAD1")), head1, err);
    apb_read(12'(log_reg(kind, "HEAD2")), head2, err);
    check((head0 & hdr_value("ECC_HEAD0_VALID")) != 0, {
          log_name(kind), " head not valid with records held"});
    rec.uncorr = (head0 & hdr_value("ECC_HEAD0_UNCORR")) != 0;
    rec.ram_id =
        6'((head0 & hdr_value("ECC_HEAD0_RAM_ID_MASK")) >> hdr_value("ECC_HEAD0_RAM_ID_SHIFT"));
    rec.syndrome = 10'(head0 & hdr_value("ECC_HEAD0_SYNDROME_MASK"));
    rec.addr = 17'(head1 & hdr_value("ECC_HEAD1_ADDR_MASK"));
    rec.ctx_valid = (head2 & hdr_value("ECC_HEAD2_TABLE_VALID")) != 0;
    rec.af = (head2 & hdr_value("ECC_HEAD2_AF")) != 0;
    rec.vrf = 12'((head2 & hdr_value("ECC_HEAD2_VRF_MASK")) >> hdr_value("ECC_HEAD2_VRF_SHIFT"));
    check((head2 & ~(hdr_value("ECC_HEAD2_TABLE_VALID") | hdr_value("ECC_HEAD2_AF") | hdr_value(
          "ECC_HEAD2_VRF_MASK"))) == 0, {log_name(kind), " HEAD2 reserved bits set"});
    check(rec.uncorr == (kind == LOG_UE), {log_name(kind), " holds a record of the other kind"});
    check((head0 & hdr_value("ECC_HEAD0_DAMAGED")) == 0, {
          log_name(kind), " head marked damaged with no error in its RAM"});
    recs.push_back(rec);
    apb_write(12'(log_reg(kind, "POP")), 32'h0, err);
    check(!err, {log_name(kind), " POP write refused"});
  end
  begin
    logic [31:0] value;
    apb_read(12'(log_reg(kind, "HEAD0")), value, err);
    check(!err && value == 0, {log_name(kind), " HEAD0 not 0 after popping all"});
  end
  log_status(kind, count, err);
  check(count == 0, {log_name(kind), " not empty after popping all"});
endtask

task automatic read_logs(output ecc_rec_t ce[$], output bit ce_overflow, output ecc_rec_t ue[$],
                         output bit ue_overflow);
  read_log(LOG_CE, ce, ce_overflow);
  read_log(LOG_UE, ue, ue_overflow);
endtask

task automatic clear_overflows();
  bit err;
  apb_write(12'(log_reg(LOG_CE, "STATUS")), hdr_value("ECC_LOG_OVERFLOW"), err);
  check(!err, "ECC_CE_STATUS W1C refused");
  apb_write(12'(log_reg(LOG_UE, "STATUS")), hdr_value("ECC_LOG_OVERFLOW"), err);
  check(!err, "ECC_UE_STATUS W1C refused");
endtask

task automatic clear_filters(input int mask);
  bit err;
  apb_write(12'(reg_addr("REG_ECC_FILTER_CLEAR")), 32'(mask), err);
  check(!err, "ECC_FILTER_CLEAR write refused");
endtask

task automatic clear_filters_all();
  clear_filters(hdr_value("ECC_FILTER_CLEAR_CE") | hdr_value("ECC_FILTER_CLEAR_UE"));
endtask

function automatic bit rec_in(input ecc_rec_t rec, inout ecc_rec_t pool[$]);
  foreach (pool[i]) begin
    if (pool[i] == rec) begin
      pool.delete(i);
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Every logged record was sent (once); removes them from sent.
function automatic bit all_sent(input ecc_rec_t logged[$], inout ecc_rec_t sent[$]);
  bit ok = 1'b1;
  foreach (logged[i]) if (!rec_in(logged[i], sent)) ok = 1'b0;
  return ok;
endfunction

function automatic int count_kind(input ecc_rec_t recs[$], input bit uncorr);
  int n = 0;
  foreach (recs[i]) if (recs[i].uncorr == uncorr) n++;
  return n;
endfunction

function automatic int min16(input int n);
  return (n > LOG_DEPTH) ? LOG_DEPTH : n;
endfunction

task automatic expect_counters();
  repeat (10) @(negedge clk);
  expect_read("REG_ECC_CORR_COUNT", 32'(corr_sent));
  expect_read("REG_ECC_UNCORR_COUNT", 32'(uncorr_sent));
endtask

// One cycle of events on distinct words: each kind logs up to 16 and
// overflows past that, independently of the other kind.
task automatic check_burst(input string what, input bit fire[NUM_ECC_SRC],
                           input ecc_rec_t recs[NUM_ECC_SRC]);
  ecc_rec_t sent[$];
  ecc_rec_t ce[$];
  ecc_rec_t ue[$];
  bit ce_overflow;
  bit ue_overflow;
  int sent_ce;
  int sent_ue;
  clear_filters_all();
  for (int i = 0; i < NUM_ECC_SRC; i++) if (fire[i]) sent.push_back(recs[i]);
  sent_ce = count_kind(sent, 1'b0);
  sent_ue = count_kind(sent, 1'b1);
  fire_events(fire, recs);
  expect_counters();
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ce.size() == min16(sent_ce) && ce_overflow == (sent_ce > LOG_DEPTH), $sformatf(
        "%s: %0d CEs sent, %0d logged, overflow %0d", what, sent_ce, ce.size(), ce_overflow));
  check(ue.size() == min16(sent_ue) && ue_overflow == (sent_ue > LOG_DEPTH), $sformatf(
        "%s: %0d UEs sent, %0d logged, overflow %0d", what, sent_ue, ue.size(), ue_overflow));
  check(all_sent(ce, sent) && all_sent(ue, sent), {
        what, ": a logged record was never sent, or was logged twice"});
  clear_overflows();
endtask

task automatic test_ecc_log();
  bit fire[NUM_ECC_SRC];
  ecc_rec_t recs[NUM_ECC_SRC];
  ecc_rec_t ce[$];
  ecc_rec_t ue[$];
  bit ce_overflow;
  bit ue_overflow;
  int picked;

  // Ten sources in one cycle, both kinds
  for (int i = 0; i < NUM_ECC_SRC; i++) fire[i] = 1'b0;
  for (int n = 0; n < 10; n++) begin
    do picked = $urandom_range(0, NUM_ECC_SRC - 1); while (fire[picked]);
    fire[picked] = 1'b1;
    recs[picked] = rand_rec(picked, 1'($urandom_range(0, 2) == 0));
  end
  // a refused pop (pstrb not 0xF) leaves the log alone
  begin
    logic [31:0] unused;
    bit err;
    int count;
    bit overflow;
    fire_events(fire, recs);
    repeat (80) @(negedge clk);
    apb_access(1'b1, 12'(log_reg(LOG_CE, "POP")), 32'h0, 4'h1, unused, err);
    check(err, "ECC_CE_POP with pstrb 1 without pslverr");
    apb_access(1'b1, 12'(log_reg(LOG_UE, "POP")), 32'h0, 4'h7, unused, err);
    check(err, "ECC_UE_POP with pstrb 7 without pslverr");
    log_status(LOG_CE, count, overflow);
    picked = count;
    log_status(LOG_UE, count, overflow);
    check(picked + count == 10, $sformatf(
          "10 events: %0d + %0d records after refused pops", picked, count));
    read_logs(ce, ce_overflow, ue, ue_overflow);
    expect_counters();
  end

  // Every source in one cycle, random kinds
  for (int i = 0; i < NUM_ECC_SRC; i++) begin
    fire[i] = 1'b1;
    recs[i] = rand_rec(i, 1'($urandom_range(0, 1)));
  end
  check_burst("all-source burst", fire, recs);

  // Both logs overflow independently: 20 UEs with 5 CEs, then the reverse
  for (int i = 0; i < NUM_ECC_SRC; i++) begin
    fire[i] = (i < 25);
    recs[i] = rand_rec(i, i < 20);
  end
  check_burst("20 UEs and 5 CEs", fire, recs);
  for (int i = 0; i < NUM_ECC_SRC; i++) begin
    fire[i] = (i >= 10 && i < 33);
    recs[i] = rand_rec(i, i >= 30);
  end
  check_burst("20 CEs and 3 UEs", fire, recs);
  // the overflow bits clear separately
  for (int i = 0; i < NUM_ECC_SRC; i++) begin
    fire[i] = 1'b1;
    recs[i] = rand_rec(i, i < 20 || i >= 40);
  end
  clear_filters_all();
  fire_events(fire, recs);
  repeat (80) @(negedge clk);
  begin
    bit err;
    int count;
    bit overflow;
    apb_write(12'(log_reg(LOG_UE, "STATUS")), hdr_value("ECC_LOG_OVERFLOW"), err);
    log_status(LOG_UE, count, overflow);
    check(count == 16 && !overflow, "UE overflow W1C: not cleared, or records lost");
    log_status(LOG_CE, count, overflow);
    check(count == 16 && overflow, "UE overflow W1C cleared the CE overflow");
    apb_write(12'(log_reg(LOG_CE, "STATUS")), hdr_value("ECC_LOG_OVERFLOW"), err);
    log_status(LOG_CE, count, overflow);
    check(count == 16 && !overflow, "CE overflow W1C: not cleared, or records lost");
  end
  read_logs(ce, ce_overflow, ue, ue_overflow);
  expect_counters();

  // A source that fires on consecutive cycles while ten others wait finds its
  // holding register full. A lone event from source 0 first puts the
  // round-robin pointer at 0, so source 30 is served after 20..29.
  clear_filters_all();
  fire_one(0, rand_rec(0, 1'b0));
  read_logs(ce, ce_overflow, ue, ue_overflow);
  @(negedge clk);
  for (int cyc = 0; cyc < 3; cyc++) begin
    idle_evts();
    for (int i = 20; i <= 30; i++) begin
      if (cyc == 0 || i == 30) begin
        ecc_rec_t rec = word_rec(i, cyc, 1'b0);
        rec.syndrome = 10'(i);
        drive_evt(i, rec);
      end
    end
    @(negedge clk);
  end
  idle_evts();
  expect_counters();
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ce_overflow && ce.size() == 11 && !ue_overflow && ue.size() == 0, $sformatf(
        "holding register full: %0d logged, overflow %0d", ce.size(), ce_overflow));
  // the first event found the register empty, so it is the one kept
  begin
    bit first_kept = 1'b0;
    foreach (ce[i]) if (ce[i].ram_id == 6'd30 && ce[i].addr == 17'd0) first_kept = 1'b1;
    check(first_kept, "holding register full: the held record was overwritten");
  end
  clear_overflows();

  // ... but a repeat of the waiting word is no loss: no overflow
  clear_filters_all();
  fire_one(0, rand_rec(0, 1'b0));
  read_logs(ce, ce_overflow, ue, ue_overflow);
  @(negedge clk);
  for (int cyc = 0; cyc < 3; cyc++) begin
    idle_evts();
    for (int i = 20; i <= 30; i++) if (cyc == 0 || i == 30) drive_evt(i, word_rec(i, 5, 1'b0));
    @(negedge clk);
  end
  idle_evts();
  expect_counters();
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(!ce_overflow && ce.size() == 11, $sformatf(
        "repeats of a waiting word: %0d logged, overflow %0d", ce.size(), ce_overflow));

  // One source firing every cycle does not lock others out of either log
  begin
    bit found = 1'b0;
    ecc_rec_t ue_rec = word_rec(40, 17'h1ABCD, 1'b1);
    ecc_rec_t ce_rec = word_rec(41, 17'h0BEEF, 1'b0);
    clear_filters_all();
    @(negedge clk);
    for (int cyc = 0; cyc < 40; cyc++) begin
      idle_evts();
      drive_evt(3, word_rec(3, cyc, 1'b0));
      if (cyc == 4) drive_evt(40, ue_rec);
      if (cyc == 6) drive_evt(41, ce_rec);
      @(negedge clk);
    end
    idle_evts();
    expect_counters();
    read_logs(ce, ce_overflow, ue, ue_overflow);
    check(ue.size() == 1 && !ue_overflow && ue[0] == ue_rec, "busy source: UE not logged as sent");
    check(ce.size() == 16 && ce_overflow, "busy source: CE log not full with overflow");
    foreach (ce[i]) if (ce[i] == ce_rec) found = 1'b1;
    check(found, "a busy source locked another source's CE out of the log");
    clear_overflows();
  end

  // Random bursts checked against counters and a drop-aware log model
  for (int round = 0; round < 20; round++) begin
    for (int i = 0; i < NUM_ECC_SRC; i++) begin
      fire[i] = ($urandom_range(0, 99) < 45);
      recs[i] = rand_rec(i, 1'($urandom_range(0, 3) == 0));
    end
    check_burst($sformatf("random burst %0d", round), fire, recs);
  end
endtask

// A word read by every key logs once; FILTER_CLEAR lets it log again.
task automatic test_ecc_filter();
  ecc_rec_t ce[$];
  ecc_rec_t ue[$];
  bit ce_overflow;
  bit ue_overflow;
  ecc_rec_t rec_a = word_rec(5, 17'h00123, 1'b0);
  ecc_rec_t rec_b = word_rec(6, 17'h00123, 1'b0);  // same address, another RAM
  ecc_rec_t rec_u = word_rec(5, 17'h00123, 1'b1);  // same word, uncorrectable

  clear_filters_all();
  // 100 cycles of the same CE, with a second RAM at the same address
  @(negedge clk);
  for (int cyc = 0; cyc < 100; cyc++) begin
    idle_evts();
    drive_evt(5, rec_a);
    if (cyc % 7 == 3) drive_evt(6, rec_b);
    @(negedge clk);
  end
  idle_evts();
  expect_counters();
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ce.size() == 2 && !ce_overflow && ue.size() == 0, $sformatf(
        "repeated CE: %0d records, overflow %0d (expected 2, 0)", ce.size(), ce_overflow));
  check(
      ce.size() == 2 && ((ce[0] == rec_a && ce[1] == rec_b) || (ce[0] == rec_b && ce[1] == rec_a)),
      "repeated CE: records differ from the events");

  // popped from the log, still in the filter
  repeat (5) fire_one(5, rec_a);
  read_log(LOG_CE, ce, ce_overflow);
  check(ce.size() == 0, "repeated CE logged again after a pop, filter not cleared");

  // an uncorrectable error of the same word goes to its own log and filter
  repeat (5) fire_one(5, rec_u);
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ue.size() == 1 && ue[0] == rec_u && ce.size() == 0, $sformatf(
        "UE of a filtered CE word: %0d UE, %0d CE records", ue.size(), ce.size()));

  // clearing the UE filter leaves the CE filter alone
  clear_filters(hdr_value("ECC_FILTER_CLEAR_UE"));
  fire_one(5, rec_a);
  fire_one(5, rec_u);
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ce.size() == 0 && ue.size() == 1 && ue[0] == rec_u, $sformatf(
        "UE filter clear: %0d CE, %0d UE records (expected 0, 1)", ce.size(), ue.size()));

  // clearing the CE filter: the word logs once more
  clear_filters(hdr_value("ECC_FILTER_CLEAR_CE"));
  repeat (3) fire_one(5, rec_a);
  fire_one(5, rec_u);
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ce.size() == 1 && ce[0] == rec_a && ue.size() == 0, $sformatf(
        "CE filter clear: %0d CE, %0d UE records (expected 1, 0)", ce.size(), ue.size()));

  // The filter keeps the last 16 logged words: 16 new ones push the oldest out
  clear_filters_all();
  for (int n = 0; n < 16; n++) fire_one(n, word_rec(n, 100 + n, 1'b0));
  read_log(LOG_CE, ce, ce_overflow);
  check(ce.size() == 16 && !ce_overflow, $sformatf("16 words: %0d logged", ce.size()));
  fire_one(0, word_rec(0, 100, 1'b0));
  read_log(LOG_CE, ce, ce_overflow);
  check(ce.size() == 0, "word 0 of 16 logged again while in the filter");
  fire_one(16, word_rec(16, 116, 1'b0));
  fire_one(0, word_rec(0, 100, 1'b0));
  fire_one(2, word_rec(2, 102, 1'b0));
  read_log(LOG_CE, ce, ce_overflow);
  check(ce.size() == 2 && ce[0].addr == 17'd116 && ce[1].addr == 17'd100, $sformatf(
        "17th word: %0d logged (expected words 116 and 100 only)", ce.size()));

  // A record dropped on a full log does not enter the filter
  clear_filters_all();
  for (int n = 0; n < 16; n++) fire_one(n, word_rec(n, 200 + n, 1'b1));
  fire_one(20, word_rec(20, 300, 1'b1));
  repeat (80) @(negedge clk);
  begin
    int count;
    bit overflow;
    bit err;
    log_status(LOG_UE, count, overflow);
    check(count == 16 && overflow, $sformatf(
          "full UE log: %0d records, overflow %0d", count, overflow));
    apb_write(12'(log_reg(LOG_UE, "POP")), 32'h0, err);
  end
  fire_one(20, word_rec(20, 300, 1'b1));
  read_log(LOG_UE, ue, ue_overflow);
  check(ue.size() == 16 && ue[15].addr == 17'd300 && ue[15].ram_id == 6'd20, {
        "a word dropped on a full log was filtered later"});
  clear_overflows();
  expect_counters();
  clear_filters_all();
endtask

// A UE behind a stream of CEs from the same and other sources is logged, and
// it replaces the CE waiting in its source's holding register.
task automatic test_ecc_ue_behind_ces();
  ecc_rec_t ce[$];
  ecc_rec_t ue[$];
  bit ce_overflow;
  bit ue_overflow;
  ecc_rec_t ue_recs[$];
  clear_filters_all();
  @(negedge clk);
  for (int cyc = 0; cyc < 60; cyc++) begin
    idle_evts();
    for (int i = 0; i < NUM_ECC_SRC; i++) drive_evt(i, word_rec(i, 1000 + cyc, 1'b0));
    if (cyc == 10 || cyc == 31) begin
      ecc_rec_t rec = word_rec(3, 2000 + cyc, 1'b1);  // over source 3's CE of this cycle
      corr_sent--;
      drive_evt(3, rec);
      ue_recs.push_back(rec);
    end
    if (cyc == 45) begin
      ecc_rec_t rec = word_rec(NUM_ECC_SRC - 1, 3000, 1'b1);
      corr_sent--;
      drive_evt(NUM_ECC_SRC - 1, rec);
      ue_recs.push_back(rec);
    end
    @(negedge clk);
  end
  idle_evts();
  expect_counters();
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ce.size() == 16 && ce_overflow, $sformatf(
        "CE stream: %0d CE records, overflow %0d", ce.size(), ce_overflow));
  check(ue.size() == 3 && !ue_overflow, $sformatf(
        "UEs behind a CE stream: %0d logged (expected 3), overflow %0d", ue.size(), ue_overflow));
  check(all_sent(ue, ue_recs) && ue_recs.size() == 0, "UEs behind a CE stream: records differ");
  clear_overflows();
endtask

// Records carry the route table of VRF, node and result RAMs only.
task automatic test_ecc_context();
  ecc_rec_t sent[$];
  ecc_rec_t ce[$];
  ecc_rec_t ue[$];
  bit ce_overflow;
  bit ue_overflow;
  clear_filters_all();
  for (int n = 0; n < 12; n++) begin
    // a table from a route RAM (VRF, node, result), none from any other source
    int source = (n % 2 == 0) ? $urandom_range(0, NUM_LPM_ECC - 1) :
        $urandom_range(0, NUM_ECC_SRC - 1);
    ecc_rec_t rec = word_rec(source, 500 + n, n % 3 == 0);
    rec.ctx_valid = (n % 2 == 0);
    rec.af = rec.ctx_valid ? 1'(n >> 1) : 1'b0;
    rec.vrf = rec.ctx_valid ? 12'(12'hF00 + 37 * n) : '0;
    fire_one(source, rec);
    sent.push_back(rec);
  end
  read_logs(ce, ce_overflow, ue, ue_overflow);
  check(ce.size() + ue.size() == 12, $sformatf("context: %0d records of 12", ce.size() + ue.size()
        ));
  check(all_sent(ce, sent) && all_sent(ue, sent) && sent.size() == 0,
        "context: HEAD2 differs from the event's table, or junk shown without table valid");
  expect_counters();
endtask

task automatic test_ecc_saturation();
  bit fire[NUM_ECC_SRC];
  ecc_rec_t recs[NUM_ECC_SRC];
  ecc_rec_t ce[$];
  ecc_rec_t ue[$];
  bit ce_overflow;
  bit ue_overflow;
  // Start the counters near the top; the state is put there by the test.
  @(negedge clk);
  dut.u_ecc_log.corr_count_q   = 32'hFFFF_FFF0;
  dut.u_ecc_log.uncorr_count_q = 32'hFFFF_FFFE;
  for (int i = 0; i < NUM_ECC_SRC; i++) begin
    fire[i] = 1'b1;
    recs[i] = rand_rec(i, i < 10);
  end
  fire_events(fire, recs);
  repeat (10) @(negedge clk);
  expect_read("REG_ECC_CORR_COUNT", 32'hFFFF_FFFF);
  expect_read("REG_ECC_UNCORR_COUNT", 32'hFFFF_FFFF);
  read_logs(ce, ce_overflow, ue, ue_overflow);
  clear_overflows();
  clear_filters_all();
endtask

// ---------------------------------------------------------------------------
// Interrupts
// ---------------------------------------------------------------------------
task automatic test_irq();
  ecc_rec_t ce[$];
  ecc_rec_t ue[$];
  bit ce_overflow;
  bit ue_overflow;
  bit err;
  int unsigned log_bit = hdr_value("IRQ_ECC_LOG");
  int unsigned uncorr_bit = hdr_value("IRQ_ECC_UNCORR");
  int unsigned cmd_bit = hdr_value("IRQ_CMD_ERROR");
  ilx_cpl_t cpl;
  logic [31:0] unused;

  // clear whatever earlier tests left
  apb_write(12'(reg_addr("REG_IRQ_STATUS")), 32'hFFFF_FFFF, err);
  expect_read("REG_IRQ_STATUS", 0);
  clear_filters_all();

  // a corrected event: log bit only
  fire_one(7, rand_rec(7, 1'b0));
  repeat (10) @(negedge clk);
  expect_read("REG_IRQ_STATUS", log_bit);
  check(!irq, "irq with every enable off");
  apb_write(12'(reg_addr("REG_IRQ_ENABLE")), log_bit, err);
  repeat (3) @(negedge clk);
  check(irq, "irq low with the log bit set and enabled");
  apb_write(12'(reg_addr("REG_IRQ_STATUS")), log_bit, err);
  expect_read("REG_IRQ_STATUS", log_bit);  // live, not clearable
  read_logs(ce, ce_overflow, ue, ue_overflow);
  repeat (3) @(negedge clk);
  expect_read("REG_IRQ_STATUS", 0);
  check(!irq, "irq high after the log emptied");

  // an uncorrectable event: sticky bit until written 1; the log bit follows
  // the UE log alone
  fire_one(30, rand_rec(30, 1'b1));
  repeat (10) @(negedge clk);
  expect_read("REG_IRQ_STATUS", uncorr_bit | log_bit);
  check(irq, "irq low with only the UE log holding a record");
  apb_write(12'(reg_addr("REG_IRQ_ENABLE")), 0, err);
  read_logs(ce, ce_overflow, ue, ue_overflow);
  expect_read("REG_IRQ_STATUS", uncorr_bit);
  check(!irq, "irq from a disabled cause");
  apb_write(12'(reg_addr("REG_IRQ_ENABLE")), uncorr_bit, err);
  repeat (3) @(negedge clk);
  check(irq, "irq low with the uncorrectable bit set and enabled");
  apb_write(12'(reg_addr("REG_IRQ_STATUS")), cmd_bit | log_bit, err);
  expect_read("REG_IRQ_STATUS", uncorr_bit);
  apb_access(1'b1, 12'(reg_addr("REG_IRQ_STATUS")), uncorr_bit, 4'h3, unused, err);
  check(err, "IRQ_STATUS write with pstrb 3 without pslverr");
  expect_read("REG_IRQ_STATUS", uncorr_bit);
  apb_write(12'(reg_addr("REG_IRQ_STATUS")), uncorr_bit, err);
  expect_read("REG_IRQ_STATUS", 0);
  repeat (3) @(negedge clk);
  check(!irq, "irq high after W1C");

  // command errors: statuses below OUT_OF_MEMORY do not count
  apb_write(12'(reg_addr("REG_IRQ_ENABLE")), cmd_bit, err);
  for (int s = 0; s < 3; s++) begin
    cpl = make_cpl(1, s);
    cpl.status = ilx_status_e'(s);
    upd_cpl_queue.push_back(cpl);
  end
  repeat (40) @(negedge clk);
  expect_read("REG_IRQ_STATUS", 0);
  for (int s = 3; s < NUM_STATUS; s++) begin
    cpl = make_cpl(2, s);
    cpl.status = ilx_status_e'(s);
    commit_cpl_queue.push_back(cpl);
    repeat (40) @(negedge clk);
    expect_read("REG_IRQ_STATUS", cmd_bit);
    check(irq, $sformatf("irq low after a status %0d completion", s));
    apb_write(12'(reg_addr("REG_IRQ_STATUS")), cmd_bit, err);
    expect_read("REG_IRQ_STATUS", 0);
  end
  apb_write(12'(reg_addr("REG_IRQ_ENABLE")), 0, err);
  cpl_seen.delete();
endtask

// ---------------------------------------------------------------------------
// Traffic counters
// ---------------------------------------------------------------------------
int unsigned keys_sent = 0;
int unsigned results_sent = 0;
int unsigned cpl_total = 0;
int unsigned status_total[NUM_STATUS];

initial begin
  forever begin
    @(negedge clk);
    #3;
    if (cpl_tvalid && cpl_tready) begin
      int opcode, status, tag, cpl_epoch, data;
      hdr_decode_cpl(cpl_tdata, opcode, status, tag, cpl_epoch, data);
      cpl_total++;
      if (status < NUM_STATUS) status_total[status]++;
    end
  end
end

task automatic test_counters();
  logic [31:0] value;
  bit err;
  repeat (2000) begin
    @(negedge clk);
    key_accept   = ($urandom_range(0, 99) < 80);
    result_leave = ($urandom_range(0, 99) < 60);
    if (key_accept) keys_sent++;
    if (result_leave) results_sent++;
  end
  @(negedge clk);
  key_accept   = 1'b0;
  result_leave = 1'b0;
  expect_read("REG_KEY_COUNT", keys_sent);
  expect_read("REG_RESULT_COUNT", results_sent);
  expect_read("REG_CMD_COUNT", packets_sent);
  expect_read("REG_CPL_COUNT", cpl_total);
  for (int s = 0; s < NUM_STATUS; s++) begin
    apb_read(12'(reg_addr("REG_STATUS_COUNT0") + 4 * s), value, err);
    check(!err && value == status_total[s], $sformatf(
          "STATUS_COUNT[%0d] %0d, expected %0d", s, value, status_total[s]));
  end
endtask

// Reset in the middle of command traffic empties every queue and counter.
task automatic test_reset_under_traffic();
  for (int n = 0; n < 40; n++) send_good_random();
  repeat (30) @(negedge clk);
  rst_ni = 1'b0;
  cmd_queue.delete();
  repeat (3) @(negedge clk);
  #1;
  check(!route_cmd_valid && !acl_cmd_valid && !cpl_tvalid, "queues not empty in reset");
  rst_ni = 1'b1;
  route_seen.delete();
  acl_seen.delete();
  cpl_seen.delete();
  route_expected.delete();
  acl_expected.delete();
  cpl_expected.delete();
  upd_cpl_queue.delete();
  commit_cpl_queue.delete();
  repeat (5) @(negedge clk);
  expect_read("REG_CMD_COUNT", 0);
  expect_read("REG_CPL_COUNT", 0);
  expect_read("REG_CTRL", 32'(hdr_value("CTRL_RESET")));
  expect_read("REG_STATUS", hdr_value("STATUS_CMD_EMPTY") | hdr_value("STATUS_INIT_DONE"));
  // the block works again
  for (int n = 0; n < 30; n++) send_good_random();
  drain("after reset");
endtask

// ---------------------------------------------------------------------------
// Uncorrectable FIFO words: double flips in the command and completion FIFO
// RAMs, placed by the RAM address each word was written to.
// ---------------------------------------------------------------------------
typedef struct {
  int unsigned addr;
  logic [AXIS_W-1:0] tdata;  // the low bits of the stored word
} cmd_ram_write_t;

typedef struct {
  int unsigned addr;
  ilx_cpl_t word;
} cpl_ram_write_t;

cmd_ram_write_t cmd_ram_writes[$];
cpl_ram_write_t cpl_ram_writes[$];

always @(posedge clk) begin
  if (rst_ni && dut.u_cmd_intake.u_cmd_fifo.ram_write)
    cmd_ram_writes.push_back('{int'(dut.u_cmd_intake.u_cmd_fifo.wr_ptr_q),
                               dut.u_cmd_intake.u_cmd_fifo.push_data_i[AXIS_W-1:0]});
  if (rst_ni && dut.u_cpl_fifo.ram_write)
    cpl_ram_writes.push_back('{int'(dut.u_cpl_fifo.wr_ptr_q), dut.u_cpl_fifo.push_data_i});
end

function automatic int cmd_ram_addr(input logic [AXIS_W-1:0] tdata);
  for (int i = cmd_ram_writes.size() - 1; i >= 0; i--)
    if (cmd_ram_writes[i].tdata == tdata) return int'(cmd_ram_writes[i].addr);
  return -1;
endfunction

function automatic int cpl_ram_addr(input ilx_cpl_t word);
  for (int i = cpl_ram_writes.size() - 1; i >= 0; i--)
    if (cpl_ram_writes[i].word == word) return int'(cpl_ram_writes[i].addr);
  return -1;
endfunction

function automatic ilx_cpl_t ecc_cpl(input int code, input int tag);
  ilx_cpl_t cpl = bad_cpl(code, tag);
  cpl.status = ST_ECC_ERROR;
  return cpl;
endfunction

// Command beats to corrupt once they sit in the RAM: bit_b < 0 is a single flip.
// Codeword bits are tdata at [255:0], then whatever the word holds above it
// (check bits, and tlast if it were stored there).
logic [AXIS_W-1:0] cmd_flip_word[$];
int cmd_flip_bit_a[$];
int cmd_flip_bit_b[$];

function automatic void plan_cmd_flip(input logic [255:0] tdata, input int bit_a, input int bit_b);
  cmd_flip_word.push_back(tdata);
  cmd_flip_bit_a.push_back(bit_a);
  cmd_flip_bit_b.push_back(bit_b);
endfunction

// Stalls both class queues and fills them with route commands, so that the
// packets queued next wait in the command FIFO RAM.
task automatic cmd_fifo_stall();
  route_ready_pct = 0;
  acl_ready_pct = 0;
  repeat (4) @(negedge clk);
  cmd_ram_writes.delete();
  // four in the route queue, one at the framer, one in the FIFO's skid register
  for (int n = 0; n < 6; n++) send_good_route(OP_ROUTE_INSERT);
endtask

// Waits until every queued packet is in the FIFO, applies the planned flips,
// then lets the queues run and checks dispatch and completions.
task automatic cmd_fifo_release(input string what, input int unsigned uncorr_words);
  string paths[$];
  logic [31:0] ue_before;
  logic [31:0] ue_after;
  bit err;
  int unsigned guard = 0;
  while ((cmd_queue.size() != 0 || cmd_tvalid) && guard < 2000) begin
    @(negedge clk);
    guard++;
  end
  repeat (5) @(negedge clk);
  check(cmd_queue.size() == 0, {what, ": packets not taken into the command FIFO"});
  paths = ilx_sram_fault_pkg::find_ram("u_cmd_fifo.u_ram");
  check(paths.size() == 1, {what, ": command FIFO RAM has no macro model"});
  apb_read(12'(reg_addr("REG_ECC_UNCORR_COUNT")), ue_before, err);
  foreach (cmd_flip_word[i]) begin
    int addr = cmd_ram_addr(cmd_flip_word[i]);
    check(addr >= 0, $sformatf("%s: planned beat %0d is not in the FIFO RAM", what, i));
    if (addr >= 0 && paths.size() == 1) begin
      ilx_sram_fault_pkg::flip(paths[0], addr, cmd_flip_bit_a[i]);
      if (cmd_flip_bit_b[i] >= 0) ilx_sram_fault_pkg::flip(paths[0], addr, cmd_flip_bit_b[i]);
    end
  end
  repeat (3) @(negedge clk);
  route_ready_pct = 70;
  acl_ready_pct = 70;
  drain(what);
  apb_read(12'(reg_addr("REG_ECC_UNCORR_COUNT")), ue_after, err);
  check(ue_after - ue_before == uncorr_words, $sformatf(
        "%s: %0d uncorrectable errors counted, expected %0d", what, ue_after - ue_before,
        uncorr_words));
  cmd_flip_word.delete();
  cmd_flip_bit_a.delete();
  cmd_flip_bit_b.delete();
endtask

task automatic test_cmd_fifo_ecc();
  ilx_route_cmd_t route;
  ilx_acl_cmd_t acl;
  packet_t pkt;
  logic [255:0] beat;
  int tag;

  // Round 1: one-beat commands and both beats of ACL_WRITE_RULE.
  cmd_fifo_stall();
  // body bits: ECC_ERROR with the code and tag sent, nothing dispatched
  route = rand_route_cmd(OP_ROUTE_INSERT, new_tag());
  beat  = encode_route(route);
  cpl_expected.push_back(ecc_cpl(OP_ROUTE_INSERT, route.tag));
  plan_cmd_flip(beat, 40, 100);
  send_packet(one_beat(beat, 1'b1));
  send_good_route(OP_ROUTE_DELETE);
  // a code bit and a tag bit: the completion carries them as read
  route = rand_route_cmd(OP_ROUTE_DELETE, new_tag());
  beat  = encode_route(route);
  cpl_expected.push_back(ecc_cpl(OP_ROUTE_DELETE ^ 1, route.tag ^ 1));
  plan_cmd_flip(beat, 0, 8);
  send_packet(one_beat(beat, 1'b1));
  // ACL_WRITE_RULE, beat 0 bad: its good beat 1 is dropped, not read as a stray
  acl = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
  pkt = encode_acl(acl);
  cpl_expected.push_back(ecc_cpl(OP_ACL_WRITE_RULE, acl.tag));
  plan_cmd_flip(pkt.tdata[0], 50, 140);
  send_packet(pkt);
  send_good_acl(OP_ACL_FLIP);
  // ACL_WRITE_RULE, beat 1 bad: nothing written
  acl = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
  pkt = encode_acl(acl);
  cpl_expected.push_back(ecc_cpl(OP_ACL_WRITE_RULE, acl.tag));
  plan_cmd_flip(pkt.tdata[1], 10, 200);
  send_packet(pkt);
  // a single flip is corrected and the command runs as sent
  route = rand_route_cmd(OP_ROUTE_INSERT, new_tag());
  beat  = encode_route(route);
  route_expected.push_back(route);
  plan_cmd_flip(beat, 60, -1);
  send_packet(one_beat(beat, 1'b1));
  send_good_acl(OP_ACL_WRITE_RULE);
  cmd_fifo_release("command FIFO double flips", 4);

  // Round 2: framing errors meet uncorrectable beats, and a flip just above tdata.
  cmd_fifo_stall();
  // tlast late, the extra beat uncorrectable: one ECC_ERROR for the packet
  tag = new_tag();
  cpl_expected.push_back(ecc_cpl(OP_ROUTE_INSERT, tag));
  pkt  = one_beat(header_word(OP_ROUTE_INSERT, 1, tag), 1'b0);
  beat = encode_route(rand_route_cmd(OP_ROUTE_INSERT, new_tag()));
  pkt.tdata.push_back(beat);
  pkt.tlast.push_back(1'b1);
  plan_cmd_flip(beat, 70, 71);
  send_packet(pkt);
  send_good_route(OP_ROUTE_FLUSH);
  // the packet behind a bad one-beat packet runs: tlast is not in the bad word
  route = rand_route_cmd(OP_ROUTE_INSERT, new_tag());
  beat  = encode_route(route);
  cpl_expected.push_back(ecc_cpl(OP_ROUTE_INSERT, route.tag));
  plan_cmd_flip(beat, AXIS_W, 90);
  send_packet(one_beat(beat, 1'b1));
  send_good_acl(OP_ACL_FLIP);
  send_good_route(OP_ROUTE_INSERT);
  // both beats of a rule write bad: one completion
  acl = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
  pkt = encode_acl(acl);
  cpl_expected.push_back(ecc_cpl(OP_ACL_WRITE_RULE, acl.tag));
  plan_cmd_flip(pkt.tdata[0], 33, 34);
  plan_cmd_flip(pkt.tdata[1], 250, 5);
  send_packet(pkt);
  // framing error without ECC still completes BAD_COMMAND at its last beat
  tag = new_tag();
  cpl_expected.push_back(bad_cpl(13, tag));
  pkt = one_beat(header_word(13, 2, tag), 1'b0);
  pkt.tdata.push_back(header_word(OP_CONT, 0, 0));
  pkt.tlast.push_back(1'b1);
  send_packet(pkt);
  send_good_acl(OP_ACL_WRITE_RULE);
  cmd_fifo_release("command FIFO framing with double flips", 4);
endtask

// Packet boundaries under uncorrectable command words: every codeword bit
// above tdata (check bits, or a stored tlast) is flipped with a tdata bit in a
// one-beat packet and in each beat of a rule write, each with a good packet
// right behind it. Each bad packet completes ECC_ERROR once; every other packet
// is dispatched. Then a reset with a rule write half received and a bad word
// in the FIFO: framing starts again at a packet boundary.
task automatic test_cmd_fifo_tlast();
  localparam int unsigned ABOVE = secded_check_w(AXIS_W);  // bits above tdata in every layout
  ilx_route_cmd_t route;
  ilx_acl_cmd_t acl;
  packet_t pkt;
  logic [255:0] beat;

  for (int k = 0; k < ABOVE; k++) begin
    cmd_fifo_stall();
    route = rand_route_cmd(OP_ROUTE_DELETE, new_tag());
    beat  = encode_route(route);
    cpl_expected.push_back(ecc_cpl(OP_ROUTE_DELETE, route.tag));
    plan_cmd_flip(beat, AXIS_W + k, 40 + k);
    send_packet(one_beat(beat, 1'b1));
    send_good_acl(OP_ACL_FLIP);
    acl = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
    pkt = encode_acl(acl);
    cpl_expected.push_back(ecc_cpl(OP_ACL_WRITE_RULE, acl.tag));
    plan_cmd_flip(pkt.tdata[0], AXIS_W + (k + 3) % ABOVE, 180 + k);
    send_packet(pkt);
    send_good_route(OP_ROUTE_INSERT);
    acl = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
    pkt = encode_acl(acl);
    cpl_expected.push_back(ecc_cpl(OP_ACL_WRITE_RULE, acl.tag));
    plan_cmd_flip(pkt.tdata[1], AXIS_W + (k + 6) % ABOVE, 100 + k);
    send_packet(pkt);
    send_good_acl(OP_ACL_WRITE_RULE);
    cmd_fifo_release($sformatf("codeword bit %0d above tdata", k), 3);
  end

  // Reset in mid-packet, twice: first with a rule write's beat 0, a bad
  // one-beat packet and another beat 0 waiting in the FIFO RAM; then with a
  // rule write's beat 0 taken by the framer, which waits for its continuation.
  cmd_fifo_stall();
  acl  = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
  pkt  = encode_acl(acl);
  send_packet(one_beat(pkt.tdata[0], 1'b0));
  beat = encode_route(rand_route_cmd(OP_ROUTE_INSERT, new_tag()));
  send_packet(one_beat(beat, 1'b1));
  send_packet(one_beat(pkt.tdata[0], 1'b0));
  while (cmd_queue.size() != 0 || cmd_tvalid) @(negedge clk);
  repeat (5) @(negedge clk);
  begin
    string paths[$] = ilx_sram_fault_pkg::find_ram("u_cmd_fifo.u_ram");
    int addr = cmd_ram_addr(beat);
    check(paths.size() == 1 && addr >= 0, "reset in mid-packet: bad beat not in the FIFO RAM");
    if (paths.size() == 1 && addr >= 0) begin
      ilx_sram_fault_pkg::flip(paths[0], addr, AXIS_W);
      ilx_sram_fault_pkg::flip(paths[0], addr, 7);
    end
  end
  for (int phase = 0; phase < 2; phase++) begin
    repeat (3) @(negedge clk);
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    route_seen.delete();
    acl_seen.delete();
    cpl_seen.delete();
    route_expected.delete();
    acl_expected.delete();
    cpl_expected.delete();
    route_ready_pct = 70;
    acl_ready_pct = 70;
    repeat (5) @(negedge clk);
    expect_read("REG_STATUS", hdr_value("STATUS_CMD_EMPTY") | hdr_value("STATUS_INIT_DONE"));
    if (phase == 0) begin
      acl = rand_acl_cmd(OP_ACL_WRITE_RULE, new_tag());
      pkt = encode_acl(acl);
      send_packet(one_beat(pkt.tdata[0], 1'b0));
      while (cmd_queue.size() != 0 || cmd_tvalid) @(negedge clk);
      repeat (20) @(negedge clk);
      check(route_seen.size() == 0 && acl_seen.size() == 0 && cpl_seen.size() == 0,
            "reset in mid-packet: a rule write's first beat alone was dispatched or completed");
    end
  end
  for (int n = 0; n < 30; n++) begin
    if (n % 3 == 0) send_good_acl(OP_ACL_WRITE_RULE);
    else send_good_random();
  end
  drain("after a reset in mid-packet");
endtask

// Completion FIFO: a double flip leaves as read with the ecc bit set; a
// single flip is corrected.
task automatic test_cpl_fifo_ecc();
  localparam int unsigned NUM_CPL = 12;
  ilx_cpl_t sent[$];
  ilx_cpl_t expected[$];
  ilx_cpl_t marked[$];
  logic [$bits(ilx_cpl_t)-1:0] mask;
  int victims[3] = '{4, 7, 9};
  int bit_a[3] = '{3, 81, 40};
  int bit_b[3] = '{20, 70, -1};
  int unsigned guard = 0;
  logic [31:0] ce_before, ce_after, ue_before, ue_after;
  bit err;
  string paths[$];

  cpl_ready_pct = 0;
  repeat (4) @(negedge clk);
  cpl_ram_writes.delete();
  apb_read(12'(reg_addr("REG_ECC_CORR_COUNT")), ce_before, err);
  apb_read(12'(reg_addr("REG_ECC_UNCORR_COUNT")), ue_before, err);
  for (int i = 0; i < NUM_CPL; i++) begin
    ilx_cpl_t cpl;
    cpl.opcode = ilx_opcode_e'($urandom_range(1, 9));
    cpl.status = ilx_status_e'($urandom_range(0, NUM_STATUS - 1));
    cpl.tag = 16'($urandom);
    cpl.epoch = $urandom;
    cpl.data = $urandom;
    sent.push_back(cpl);
    expected.push_back(cpl);
    upd_cpl_queue.push_back(cpl);
  end
  while (upd_cpl_queue.size() != 0 && guard < 1000) begin
    @(negedge clk);
    guard++;
  end
  repeat (5) @(negedge clk);
  paths = ilx_sram_fault_pkg::find_ram("u_cpl_fifo.u_ram");
  check(paths.size() == 1, "completion FIFO RAM has no macro model");
  foreach (victims[v]) begin
    int addr = cpl_ram_addr(sent[victims[v]]);
    check(addr >= 0, $sformatf("completion %0d is not in the FIFO RAM", victims[v]));
    if (addr >= 0 && paths.size() == 1) begin
      mask = '0;
      mask[bit_a[v]] = 1'b1;
      ilx_sram_fault_pkg::flip(paths[0], addr, bit_a[v]);
      if (bit_b[v] >= 0) begin
        mask[bit_b[v]] = 1'b1;
        ilx_sram_fault_pkg::flip(paths[0], addr, bit_b[v]);
        expected[victims[v]] = ilx_cpl_t'(sent[victims[v]] ^ mask);  // as read
        marked.push_back(expected[victims[v]]);
      end
    end
  end
  repeat (3) @(negedge clk);  // the models apply the flips at the next edge
  cpl_ready_pct = 70;
  guard = 0;
  while (cpl_seen.size() < NUM_CPL && guard < 2000) begin
    @(negedge clk);
    guard++;
  end
  repeat (10) @(negedge clk);
  check(cpl_seen.size() == NUM_CPL, $sformatf(
        "completion FIFO flips: %0d completions, expected %0d", cpl_seen.size(), NUM_CPL));
  for (int i = 0; i < cpl_seen.size() && i < NUM_CPL; i++) begin
    check(cpl_seen[i] == expected[i], $sformatf(
          "completion FIFO flips: completion %0d is %p, expected %p", i, cpl_seen[i], expected[i]
          ));
  end
  check(cpl_marked.size() == marked.size(), $sformatf(
        "completion FIFO flips: %0d marked, expected %0d", cpl_marked.size(), marked.size()));
  for (int i = 0; i < cpl_marked.size() && i < marked.size(); i++) begin
    check(cpl_marked[i] == marked[i], $sformatf(
          "completion FIFO flips: marked completion %0d is %p, expected %p", i, cpl_marked[i],
          marked[i]));
  end
  // the FIFO is the last event source at the log's ports: its words count like any other
  apb_read(12'(reg_addr("REG_ECC_CORR_COUNT")), ce_after, err);
  apb_read(12'(reg_addr("REG_ECC_UNCORR_COUNT")), ue_after, err);
  check(ue_after - ue_before == 32'(marked.size()), $sformatf(
        "completion FIFO flips: %0d uncorrectable errors counted, expected %0d",
        ue_after - ue_before, marked.size()));
  check(ce_after - ce_before == 32'($size(victims) - marked.size()), $sformatf(
        "completion FIFO flips: %0d corrected errors counted, expected %0d", ce_after - ce_before,
        $size(victims) - marked.size()));
  cpl_seen.delete();
  cpl_marked.delete();
endtask

// ---------------------------------------------------------------------------
// The logs' own RAMs (RAM ids 50, 51): a corrected entry shows as logged, an
// uncorrectable one as read with HEAD0 damaged set; either error is counted
// and logged like any other RAM's, addressed by the log entry.
// ---------------------------------------------------------------------------
typedef struct {
  int unsigned addr;
  logic [46:0] word;
} log_ram_write_t;

log_ram_write_t log_ram_writes[2][$];

always @(posedge clk) begin
  if (rst_ni && dut.u_ecc_log.g_log[0].u_log.ram_write)
    log_ram_writes[0].push_back('{int'(dut.u_ecc_log.g_log[0].u_log.wr_ptr_q),
                                  dut.u_ecc_log.g_log[0].u_log.push_data_i});
  if (rst_ni && dut.u_ecc_log.g_log[1].u_log.ram_write)
    log_ram_writes[1].push_back('{int'(dut.u_ecc_log.g_log[1].u_log.wr_ptr_q),
                                  dut.u_ecc_log.g_log[1].u_log.push_data_i});
end

// A log entry from the top: RAM id, address, syndrome, table valid, af, vrf.
function automatic logic [46:0] log_word(input ecc_rec_t rec);
  return {rec.ram_id, rec.addr, rec.syndrome, rec.ctx_valid, rec.af, rec.vrf};
endfunction

function automatic ecc_rec_t log_word_rec(input logic [46:0] word, input bit uncorr);
  ecc_rec_t rec;
  {rec.ram_id, rec.addr, rec.syndrome, rec.ctx_valid, rec.af, rec.vrf} = word;
  rec.uncorr = uncorr;
  return rec;
endfunction

// Pops one log until it stays empty (records of the log RAMs arrive while it
// is read), with each record's damaged bit.
task automatic drain_log(input int kind, output ecc_rec_t recs[$], output bit damaged[$]);
  logic [31:0] head0;
  logic [31:0] head1;
  logic [31:0] head2;
  bit err;
  bit overflow;
  int count;
  int quiet;
  recs.delete();
  damaged.delete();
  quiet = 0;
  repeat (80) @(negedge clk);
  while (quiet < 40 && recs.size() < 64) begin
    log_status(kind, count, overflow);
    if (count == 0) begin
      quiet++;
      continue;
    end
    quiet = 0;
    apb_read(12'(log_reg(kind, "HEAD0")), head0, err);
    apb_read(12'(log_reg(kind, "HEAD1")), head1, err);
    apb_read(12'(log_reg(kind, "HEAD2")), head2, err);
    begin
      ecc_rec_t rec;
      check((head0 & hdr_value("ECC_HEAD0_VALID")) != 0, {
            log_name(kind), " head not valid with records held"});
      rec.uncorr = (head0 & hdr_value("ECC_HEAD0_UNCORR")) != 0;
      rec.ram_id =
          6'((head0 & hdr_value("ECC_HEAD0_RAM_ID_MASK")) >> hdr_value("ECC_HEAD0_RAM_ID_SHIFT"));
      rec.syndrome = 10'(head0 & hdr_value("ECC_HEAD0_SYNDROME_MASK"));
      rec.addr = 17'(head1 & hdr_value("ECC_HEAD1_ADDR_MASK"));
      rec.ctx_valid = (head2 & hdr_value("ECC_HEAD2_TABLE_VALID")) != 0;
      rec.af = (head2 & hdr_value("ECC_HEAD2_AF")) != 0;
      rec.vrf = 12'((head2 & hdr_value("ECC_HEAD2_VRF_MASK")) >> hdr_value("ECC_HEAD2_VRF_SHIFT"));
      recs.push_back(rec);
      damaged.push_back((head0 & hdr_value("ECC_HEAD0_DAMAGED")) != 0);
    end
    apb_write(12'(log_reg(kind, "POP")), 32'h0, err);
    check(!err, {log_name(kind), " POP write refused"});
  end
  check(quiet >= 40, {log_name(kind), " does not empty"});
endtask

task automatic test_log_ram_ecc();
  localparam int unsigned PER_LOG = 6;
  localparam int unsigned SYN_LSB = 14;  // the syndrome field in a log entry
  string paths[2][$];
  ecc_rec_t sent[2][$];
  ecc_rec_t got[2][$];
  bit damaged[2][$];
  bit fire[NUM_ECC_SRC];
  ecc_rec_t recs[NUM_ECC_SRC];
  logic [31:0] ce_before, ce_after, ue_before, ue_after;
  bit err;
  // per log: the entry with a single flip and the one with a double flip, and
  // their RAM addresses
  int single_at[2] = '{3, 4};
  int double_at[2] = '{4, 2};
  int single_addr[2] = '{-1, -1};
  int double_addr[2] = '{-1, -1};

  begin
    ecc_rec_t ce[$];
    ecc_rec_t ue[$];
    bit ce_overflow;
    bit ue_overflow;
    read_logs(ce, ce_overflow, ue, ue_overflow);
  end
  clear_filters_all();
  clear_overflows();
  paths[0] = ilx_sram_fault_pkg::find_ram("u_ecc_log.g_log[0].u_log.u_ram");
  paths[1] = ilx_sram_fault_pkg::find_ram("u_ecc_log.g_log[1].u_log.u_ram");
  check(paths[0].size() == 1 && paths[1].size() == 1, "ECC log RAMs have no macro model");
  log_ram_writes[0].delete();
  log_ram_writes[1].delete();
  apb_read(12'(reg_addr("REG_ECC_CORR_COUNT")), ce_before, err);
  apb_read(12'(reg_addr("REG_ECC_UNCORR_COUNT")), ue_before, err);
  // six records per log in one cycle, on distinct sources and words; past the
  // two-entry output buffer they sit in the RAM
  for (int i = 0; i < NUM_ECC_SRC; i++) fire[i] = 1'b0;
  for (int n = 0; n < 2 * PER_LOG; n++) begin
    int source = 3 * n + 1;
    bit uncorr = (n % 2 == 1);
    recs[source] = word_rec(source, 700 + n, uncorr);
    fire[source] = 1'b1;
    sent[uncorr].push_back(recs[source]);
  end
  fire_events(fire, recs);
  repeat (30) @(negedge clk);
  for (int g = 0; g < 2; g++) begin
    foreach (log_ram_writes[g][w]) begin
      if (log_ram_writes[g][w].word == log_word(sent[g][single_at[g]]))
        single_addr[g] = int'(log_ram_writes[g][w].addr);
      if (log_ram_writes[g][w].word == log_word(sent[g][double_at[g]]))
        double_addr[g] = int'(log_ram_writes[g][w].addr);
    end
    check(single_addr[g] >= 0 && double_addr[g] >= 0, $sformatf(
          "%s: chosen records not seen written to the log RAM (entry layout?)", log_name(g)));
    if (single_addr[g] >= 0 && double_addr[g] >= 0 && paths[g].size() == 1) begin
      ilx_sram_fault_pkg::flip(paths[g][0], single_addr[g], 30);
      ilx_sram_fault_pkg::flip(paths[g][0], double_addr[g], SYN_LSB);
      ilx_sram_fault_pkg::flip(paths[g][0], double_addr[g], SYN_LSB + 2);
      // as read: the syndrome field with two bits flipped
      sent[g][double_at[g]].syndrome ^= 10'b101;
    end
  end
  repeat (3) @(negedge clk);
  // Each log's reads log into the other too: the CE log once more at the end.
  drain_log(LOG_CE, got[0], damaged[0]);
  drain_log(LOG_UE, got[1], damaged[1]);
  begin
    ecc_rec_t more[$];
    bit more_damaged[$];
    drain_log(LOG_CE, more, more_damaged);
    got[0] = {got[0], more};
    damaged[0] = {damaged[0], more_damaged};
  end
  for (int kind = 0; kind < 2; kind++) begin
    int from_rams = 0;
    int marked = 0;
    bit seen[2] = '{0, 0};
    ecc_rec_t as_read = sent[kind][double_at[kind]];
    foreach (got[kind][i]) begin
      ecc_rec_t rec = got[kind][i];
      if (damaged[kind][i]) begin
        marked++;
        check(rec == as_read, $sformatf(
              "%s: damaged record %p, expected as read %p", log_name(kind), rec, as_read));
        void'(rec_in(rec, sent[kind]));
      end else if (rec.ram_id == 6'(RAM_ID_CE_LOG) || rec.ram_id == 6'(RAM_ID_UE_LOG)) begin
        int g = (rec.ram_id == 6'(RAM_ID_UE_LOG)) ? 1 : 0;
        int want_addr = (kind == LOG_UE) ? double_addr[g] : single_addr[g];
        // a single flip has an odd-weight syndrome, a double flip a nonzero even one
        check(!rec.ctx_valid && int'(rec.addr) == want_addr && rec.syndrome != '0 &&
              ($countones(rec.syndrome) % 2 == ((kind == LOG_UE) ? 0 : 1)), $sformatf(
              "%s: record of the %s RAM %p (entry %0d expected)", log_name(kind), log_name(g),
              rec, want_addr));
        seen[g] = 1'b1;
        from_rams++;
      end else begin
        check(rec_in(rec, sent[kind]), $sformatf("%s: record %p not sent", log_name(kind), rec));
      end
    end
    check(marked == 1, $sformatf("%s: %0d records marked damaged, expected 1", log_name(kind),
                                 marked));
    check(seen[0] && seen[1] && from_rams == 2, $sformatf(
          "%s: %0d records of the log RAMs, expected one per log", log_name(kind), from_rams));
    check(sent[kind].size() == 0, $sformatf(
          "%s: %0d sent records not logged", log_name(kind), sent[kind].size()));
  end
  // every event counted: the sent ones and one of each kind per log RAM
  corr_sent += 2;
  uncorr_sent += 2;
  apb_read(12'(reg_addr("REG_ECC_CORR_COUNT")), ce_after, err);
  apb_read(12'(reg_addr("REG_ECC_UNCORR_COUNT")), ue_after, err);
  check(ce_after - ce_before == 32'(PER_LOG + 2), $sformatf(
        "log RAM flips: %0d corrected errors counted, expected %0d", ce_after - ce_before,
        PER_LOG + 2));
  check(ue_after - ue_before == 32'(PER_LOG + 2), $sformatf(
        "log RAM flips: %0d uncorrectable errors counted, expected %0d", ue_after - ue_before,
        PER_LOG + 2));
  begin
    int count;
    bit overflow;
    log_status(LOG_CE, count, overflow);
    check(!overflow, "log RAM flips: the CE log overflowed");
    log_status(LOG_UE, count, overflow);
    check(!overflow, "log RAM flips: the UE log overflowed");
  end
  clear_filters_all();
endtask

// Each test runs in its own process (smaller simulator code per process);
// the tests still run one after another, in this order.
int test_running = -1;

`define REGS_TEST(ID, NAME) \
  initial begin \
    forever begin \
      wait (test_running == ID); \
      $display("[cycle %0d] %s", cycle, `"NAME`"); \
      test_``NAME(); \
      test_running = -1; \
    end \
  end

`REGS_TEST(0, header_codes)
`REGS_TEST(1, header_encoders)
`REGS_TEST(2, header_words)
`REGS_TEST(3, reset_values)
`REGS_TEST(4, unmapped)
`REGS_TEST(5, read_only)
`REGS_TEST(6, ctrl)
`REGS_TEST(7, ready_before_init)
`REGS_TEST(8, status_inputs)
`REGS_TEST(9, dispatch_all_opcodes)
`REGS_TEST(10, framing)
`REGS_TEST(11, class_bypass)
`REGS_TEST(12, merge)
`REGS_TEST(13, ecc_log)
`REGS_TEST(14, ecc_filter)
`REGS_TEST(15, ecc_ue_behind_ces)
`REGS_TEST(16, ecc_context)
`REGS_TEST(17, ecc_saturation)
`REGS_TEST(18, irq)
`REGS_TEST(19, counters)
`REGS_TEST(20, reset_under_traffic)
`REGS_TEST(21, reclaim_framing)
`REGS_TEST(22, cmd_fifo_ecc)
`REGS_TEST(23, cpl_fifo_ecc)
`REGS_TEST(24, cmd_fifo_tlast)
`REGS_TEST(25, log_ram_ecc)

task automatic run_all_tests();
  for (int id = 0; id < 26; id++) begin
    test_running = id;
    wait (test_running == -1);
  end
endtask
