// Directed route update cases (architecture, route update engine plan table) for IPv4 and
// IPv6, each checked by lookups that saturate the key port under output backpressure.
package route_cases_pkg;
  import ilx_pkg::*;
  import ilx_tb_pkg::*;

  class route_cases_test extends ilx_route_test;
    bit af;

    function new(string name, bit af);
      super.new(name);
      this.af = af;
      max_cycles = 300_000;
    endfunction

    // Length of the route for a role, per family: stride-boundary and interior cases.
    task run_v4();
      // path creation from an empty VRF: root, levels 1..3 and a result array
      ins_expect(0, 0, 24, v4(10, 1, 2, 0), 20'h00101, ST_OK);
      settle();
      // insert into an existing node: same level-3 node, new entry
      ins_expect(0, 0, 24, v4(10, 1, 3, 0), 20'h00102, ST_OK);
      // REPLACED: same prefix, new next hop (bits past len differ and are ignored)
      ins_expect(0, 0, 24, v4(10, 1, 2, 77), 20'h00103, ST_REPLACED);
      // prefix on a stride boundary stays in its parent (level 2)
      ins_expect(0, 0, 18, v4(10, 1, 0, 0), 20'h00104, ST_OK);
      // path ends above the prefix's level: level-4 node created under level 3
      ins_expect(0, 0, 25, v4(10, 1, 2, 128), 20'h00105, ST_OK);
      ins_expect(0, 0, 30, v4(10, 1, 2, 200), 20'h00106, ST_OK);
      ins_expect(0, 0, 32, v4(10, 1, 2, 201), 20'h00107, ST_OK);
      // sibling branch at level 2 and a new root child
      ins_expect(0, 0, 16, v4(10, 64, 0, 0), 20'h00108, ST_OK);
      ins_expect(0, 0, 16, v4(192, 168, 0, 0), 20'h00109, ST_OK);
      // root-level prefixes: /1 and /6 sit in the root's internal bitmap
      ins_expect(0, 0, 1, v4(128, 0, 0, 0), 20'h0010A, ST_OK);
      ins_expect(0, 0, 6, v4(8, 0, 0, 0), 20'h0010B, ST_OK);
      ins_expect(0, 0, 8, v4(11, 0, 0, 0), 20'h0010C, ST_OK);
      // a long single chain from the root, then its deletion collapses to the root
      ins_expect(0, 0, 32, v4(172, 16, 5, 7), 20'h0010D, ST_OK);
      settle();
      del_expect(0, 0, 32, v4(172, 16, 5, 7), ST_OK);
      settle();
      // VRF and family isolation: same bits elsewhere
      ins_expect(1, 0, 24, v4(10, 1, 2, 0), 20'h00201, ST_OK);
      ins_expect(0, 1, 24, v4(10, 1, 2, 0), 20'h00301, ST_OK);
      settle();
      // delete keeping content: level-3 node keeps 10.1.2.0/24 (bits past len ignored)
      del_expect(0, 0, 24, v4(10, 1, 3, 99), ST_OK);
      // delete with collapse: /32 empties level 5, level 4 keeps content
      del_expect(0, 0, 32, v4(10, 1, 2, 201), ST_OK);
      settle();
      // level 4 empties: collapse to level 3
      del_expect(0, 0, 25, v4(10, 1, 2, 128), ST_OK);
      del_expect(0, 0, 30, v4(10, 1, 2, 200), ST_OK);
      settle();
      // NOT_FOUND: absent length, absent prefix, already deleted
      del_expect(0, 0, 23, v4(10, 1, 2, 0), ST_NOT_FOUND);
      del_expect(0, 0, 24, v4(10, 9, 9, 0), ST_NOT_FOUND);
      del_expect(0, 0, 30, v4(10, 1, 2, 200), ST_NOT_FOUND);
      // BAD_LENGTH, BAD_VRF
      ins_expect(0, 0, 33, v4(10, 1, 2, 0), 20'h00bad, ST_BAD_LENGTH);
      ins_expect(0, 0, 127, v4(10, 1, 2, 0), 20'h00bad, ST_BAD_LENGTH);
      del_expect(0, 0, 33, v4(10, 1, 2, 0), ST_BAD_LENGTH);
      ins_expect(VRF_W'(TB_VRF_COUNT), 0, 24, v4(10, 1, 2, 0), 20'h00bad, ST_BAD_VRF);
      del_expect(12'hFFF, 0, 24, v4(10, 1, 2, 0), ST_BAD_VRF);
      flush_expect(VRF_W'(TB_VRF_COUNT), 0, 1, 20'h00bad, ST_BAD_VRF);
      settle();
    endtask

    task run_v6();
      ins_expect(0, 1, 48, v6(16'h2001, 16'h0db8, 16'h0012, 0), 20'h10101, ST_OK);
      settle();
      // same level-7 node (bits 42..47), new entry
      ins_expect(0, 1, 48, v6(16'h2001, 16'h0db8, 16'h0013, 0), 20'h10102, ST_OK);
      ins_expect(0, 1, 48, v6(16'h2001, 16'h0db8, 16'h0012, 16'hffff), 20'h10103, ST_REPLACED);
      // stride boundary /42 in level 6
      ins_expect(0, 1, 42, v6(16'h2001, 16'h0db8, 16'h0000, 0), 20'h10104, ST_OK);
      // deepest levels: /55 and /60 in level 9, /61 and /64 in level 10
      ins_expect(0, 1, 55, v6(16'h2001, 16'h0db8, 16'h0012, 16'h0000), 20'h10105, ST_OK);
      ins_expect(0, 1, 60, v6(16'h2001, 16'h0db8, 16'h0012, 16'h00a0), 20'h10106, ST_OK);
      ins_expect(0, 1, 61, v6(16'h2001, 16'h0db8, 16'h0012, 16'h00a8), 20'h10107, ST_OK);
      ins_expect(0, 1, 64, v6(16'h2001, 16'h0db8, 16'h0012, 16'h00af), 20'h10108, ST_OK);
      // sibling branches
      ins_expect(0, 1, 32, v6(16'h2001, 16'h0db9, 0, 0), 20'h10109, ST_OK);
      ins_expect(0, 1, 16, v6(16'hfd00, 0, 0, 0), 20'h1010A, ST_OK);
      ins_expect(0, 1, 1, v6(16'h8000, 0, 0, 0), 20'h1010B, ST_OK);
      ins_expect(0, 1, 6, v6(16'h2000, 0, 0, 0), 20'h1010C, ST_OK);
      // single chain through all eleven levels, then collapse
      ins_expect(0, 1, 64, v6(16'h3fff, 16'h1234, 16'h5678, 16'h9abc), 20'h1010D, ST_OK);
      settle();
      del_expect(0, 1, 64, v6(16'h3fff, 16'h1234, 16'h5678, 16'h9abc), ST_OK);
      settle();
      ins_expect(1, 1, 48, v6(16'h2001, 16'h0db8, 16'h0012, 0), 20'h10201, ST_OK);
      ins_expect(0, 0, 24, v6(16'h2001, 16'h0db8, 16'h0012, 0), 20'h10301, ST_OK);
      settle();
      del_expect(0, 1, 48, v6(16'h2001, 16'h0db8, 16'h0013, 16'h5555), ST_OK);
      del_expect(0, 1, 64, v6(16'h2001, 16'h0db8, 16'h0012, 16'h00af), ST_OK);
      settle();
      del_expect(0, 1, 61, v6(16'h2001, 16'h0db8, 16'h0012, 16'h00a8), ST_OK);
      del_expect(0, 1, 60, v6(16'h2001, 16'h0db8, 16'h0012, 16'h00a0), ST_OK);
      del_expect(0, 1, 55, v6(16'h2001, 16'h0db8, 16'h0012, 16'h0000), ST_OK);
      settle();
      del_expect(0, 1, 47, v6(16'h2001, 16'h0db8, 16'h0012, 0), ST_NOT_FOUND);
      del_expect(0, 1, 64, v6(16'h2001, 16'h0db8, 16'h0012, 16'h00af), ST_NOT_FOUND);
      ins_expect(0, 1, 65, v6(16'h2001, 16'h0db8, 0, 0), 20'h10bad, ST_BAD_LENGTH);
      del_expect(0, 1, 100, v6(16'h2001, 16'h0db8, 0, 0), ST_BAD_LENGTH);
      ins_expect(VRF_W'(TB_VRF_COUNT), 1, 48, v6(16'h2001, 0, 0, 0), 20'h10bad, ST_BAD_VRF);
      del_expect(12'hFFF, 1, 48, v6(16'h2001, 0, 0, 0), ST_BAD_VRF);
      flush_expect(12'hFFF, 1, 0, 0, ST_BAD_VRF);
      settle();
    endtask

    virtual task run();
      logic [63:0] p = af ? v6(16'h2001, 16'h0db8, 16'h0012, 0) : v4(10, 1, 2, 0);
      int unsigned deep = af ? 48 : 24;
      logic [31:0] ep;
      env.keys.gen.vrfs = '{0, 1, 2, 3};
      env.keys.gen.bad_vrf_pct = 2;
      // VRF default (len 0): insert, replace, delete, delete again
      ins_expect(0, af, 0, '0, 20'h0DEF0, ST_OK);
      settle();
      ins_expect(0, af, 0, '0, 20'h0DEF1, ST_REPLACED);
      settle();
      if (af) run_v6();
      else run_v4();
      del_expect(0, af, 0, '0, ST_OK);
      settle();
      del_expect(0, af, 0, '0, ST_NOT_FOUND);
      // last prefix of a VRF: the root empties, lookups fall back to the default
      ins_expect(3, af, 0, '0, 20'h0DEF3, ST_OK);
      ins_expect(3, af, deep, p, 20'h00333, ST_OK);
      settle();
      del_expect(3, af, deep, p, ST_OK);
      settle();
      ins_expect(3, af, deep, p, 20'h00334, ST_OK);
      settle();
      // flush with routes present: default set; then flush to no default; reuse after it
      flush_expect(0, af, 1, 20'h0F1F1, ST_OK);
      settle();
      flush_expect(0, af, 0, 20'h0, ST_OK);
      settle();
      ins_expect(0, af, deep, p, 20'h00444, ST_OK);
      ins_expect(0, af, deep / 2, p, 20'h00445, ST_OK);
      settle();
      flush_expect(2, af, 1, 20'h0F2F2, ST_OK);  // never used VRF
      settle();
      env.check_free_words("end of the directed cases");
      env.apb.rd(REG_EPOCH, ep);
      if (epoch_t'(ep) != env.host.epoch_lo)
        tb_error($sformatf("EPOCH reads %0d, last completion carried %0d", ep, env.host.epoch_lo));
      // Only table changes advance the epoch: none for NOT_FOUND and the BAD_ statuses.
      if (epoch_t'(ep) != env.host.claimed.num())
        tb_error($sformatf("EPOCH %0d after %0d table changes", ep, env.host.claimed.num()));
    endtask
  endclass

  route_cases_test route_cases_v4_inst = new("route_cases_v4", 0);
  route_cases_test route_cases_v6_inst = new("route_cases_v6", 1);
endpackage
