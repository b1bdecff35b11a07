// Key source and result sink agents (included by ilx_tb_pkg).

// Builds key contents. The default picks addresses under registered targets (the prefixes
// a test inserted) or at random; tests extend it for other mixes.
class ilx_key_gen;
  typedef struct {
    logic [VRF_W-1:0] vrf;
    bit af;
    logic [63:0] prefix;
    int unsigned len;
  } target_t;
  target_t targets[$];
  int unsigned max_targets = 4096;
  int unsigned random_pct = 10;  // keys at a random address in a random used VRF
  int unsigned bad_vrf_pct = 0;  // keys with vrf >= VRF_COUNT
  logic [VRF_W-1:0] vrfs[$];  // VRFs for random keys (0 when empty)
  ilx_key_t directed[$];  // sent first, in order (tag overwritten)

  function void add_target(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix);
    target_t t;
    t.vrf = vrf;
    t.af = af;
    t.len = len;
    t.prefix = prefix_mask(prefix, len);
    if (targets.size() >= max_targets) targets.delete(tb_rand(0, targets.size() - 1));
    targets.push_back(t);
  endfunction

  function void clear_targets();
    targets.delete();
  endfunction

  // Address with the top len bits of prefix; below it mostly random, sometimes the
  // prefix's neighbour just outside it.
  static function logic [63:0] addr_under(logic [63:0] prefix, int unsigned len);
    logic [63:0] noise = tb_rand64();
    logic [63:0] a;
    a = prefix_mask(prefix, len) | (len >= 64 ? '0 : (noise & (64'hFFFF_FFFF_FFFF_FFFF >> len)));
    if (len > 0 && tb_chance(10)) a ^= 64'h8000_0000_0000_0000 >> (len - 1);
    return a;
  endfunction

  static function ilx_key_t make_key(logic [VRF_W-1:0] vrf, bit af, logic [63:0] addr);
    ilx_key_t k;
    k = '0;
    k.vrf = vrf;
    k.af = af;
    // Bits below the route address are ignored by the route lookup: keep them random.
    if (af) k.dst = {addr, tb_rand64()};
    else k.dst = {addr[63:32], tb_rand64(), $urandom()};
    return k;
  endfunction

  // Queue n keys under a prefix ahead of the random mix.
  function void push_under(logic [VRF_W-1:0] vrf, bit af, int unsigned len, logic [63:0] prefix,
                           int unsigned n = 4);
    repeat (n) begin
      ilx_key_t k = make_key(vrf, af, addr_under(prefix, len));
      fill_acl(k);
      directed.push_back(k);
    end
  endfunction

  virtual function void fill_acl(ref ilx_key_t k);
    k.acl_table = ACL_TABLE_W'($urandom());
    k.src = tb_rand64();
    k.sport = 16'($urandom());
    k.dport = 16'($urandom());
    k.proto = 8'($urandom());
    k.dscp = 6'($urandom());
    k.tcp_flags = 8'($urandom());
    k.reserved = {7'($urandom()), $urandom()};
  endfunction

  virtual function ilx_key_t next();
    ilx_key_t k;
    logic [VRF_W-1:0] vrf;
    bit af;
    logic [63:0] addr;
    if (directed.size() != 0) return directed.pop_front();
    // At VRF_COUNT 4096 every 12-bit VRF is valid: no key can carry a bad one.
    if (TB_VRF_COUNT < (1 << VRF_W) && tb_chance(bad_vrf_pct)) begin
      vrf  = VRF_W'(tb_rand(TB_VRF_COUNT, (1 << VRF_W) - 1));
      af   = 1'($urandom());
      addr = tb_rand64();
    end else if (targets.size() == 0 || tb_chance(random_pct)) begin
      vrf  = vrfs.size() ? vrfs[tb_rand(0, vrfs.size()-1)] : '0;
      af   = 1'($urandom());
      addr = tb_rand64();
    end else begin
      target_t t = targets[tb_rand(0, targets.size()-1)];
      vrf  = t.vrf;
      af   = t.af;
      addr = addr_under(t.prefix, t.len);
    end
    k = make_key(vrf, af, addr);
    fill_acl(k);
    return k;
  endfunction
endclass

class ilx_key_source;
  virtual ilx_tb_if vif;
  ilx_key_gen gen;
  bit enabled;  // offer keys
  int unsigned gap_pct = 0;  // 0: saturating (valid every cycle)
  logic [TAG_W-1:0] next_tag;
  bit holding;
  ilx_key_t held;
  longint unsigned n_accepted;
  // intake measurement: keys accepted per 64-cycle window while measuring
  bit measuring;
  int unsigned win_cycles;
  int unsigned win_accepts;
  int unsigned win_min;
  int unsigned win_count;
  longint unsigned meas_accepts;
  longint unsigned meas_cycles;

  function new(virtual ilx_tb_if vif);
    this.vif = vif;
    gen = new();
  endfunction

  // Windows count only while keys are offered every cycle (saturating source).
  function void start_measure();
    measuring = 1;
    win_cycles = 0;
    win_accepts = 0;
    win_min = 64;
    win_count = 0;
    meas_accepts = 0;
    meas_cycles = 0;
  endfunction

  function void stop_measure();
    measuring = 0;
  endfunction

  // Returns 1 and the key when a key transfers in this cycle.
  function bit sample (output ilx_key_t k);
    bit acc = vif.rst_ni && vif.key_valid && vif.key_ready;
    if (measuring) begin
      if (!vif.key_valid) begin
        win_cycles  = 0;  // an idle source cycle voids the window
        win_accepts = 0;
      end else begin
        win_cycles++;
        meas_cycles++;
        if (acc) begin
          win_accepts++;
          meas_accepts++;
        end
        if (win_cycles == 64) begin
          if (win_accepts < win_min) win_min = win_accepts;
          win_count++;
          win_cycles  = 0;
          win_accepts = 0;
        end
      end
    end
    k = held;
    if (acc) begin
      holding = 0;
      n_accepted++;
    end
    return acc;
  endfunction

  function void drive();
    if (!vif.rst_ni) begin
      vif.key_valid <= 1'b0;
      holding = 0;
      return;
    end
    if (holding) return;
    if (enabled && !tb_chance(gap_pct)) begin
      held = gen.next();
      held.tag = next_tag;
      next_tag++;
      holding = 1;
      vif.key_valid <= 1'b1;
      vif.key <= held;
    end else begin
      vif.key_valid <= 1'b0;
    end
  endfunction
endclass

class ilx_result_sink;
  virtual ilx_tb_if vif;
  int unsigned stall_pct = 0;  // random backpressure
  int unsigned burst_max = 1;  // a stall decision holds for 1..burst_max cycles
  bit hold;  // tests force a long stall by setting this
  int unsigned left;
  bit ready_now;

  function new(virtual ilx_tb_if vif);
    this.vif = vif;
  endfunction

  function bit sample (output ilx_result_t r);
    r = vif.result;
    return vif.rst_ni && vif.result_valid && vif.result_ready;
  endfunction

  function void drive();
    if (left == 0) begin
      ready_now = !tb_chance(stall_pct);
      left = tb_rand(1, burst_max);
    end
    left--;
    vif.result_ready <= ready_now && !hold;
  endfunction
endclass
