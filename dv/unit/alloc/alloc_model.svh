// Reference model of one allocator pool: a per-word owner array, written from
// the allocator's contract (aligned buddy blocks, exact-block frees).
class alloc_pool_model;
  int unsigned depth;
  int          owner[];      // start word of the block holding the word, or -1
  int          order_of[];   // order of the block starting at the word, or -1
  bit          dead_sb[];    // superblock out of use after an uncorrectable read
  bit          rb_sb[];      // ACL repair: out of use, map rewritten, claims go here
  bit          rb_open;
  int unsigned used_words;   // allocated words, reserved block excluded
  int unsigned reserved_words;

  function new(int unsigned depth_words);
    depth = depth_words;
    owner = new[depth];
    order_of = new[depth];
    dead_sb = new[depth / 64];
    rb_sb = new[depth / 64];
    reset();
  endfunction

  function void reset();
    foreach (owner[w]) owner[w] = -1;
    foreach (order_of[w]) order_of[w] = -1;
    foreach (dead_sb[s]) dead_sb[s] = 1'b0;
    foreach (rb_sb[s]) rb_sb[s] = 1'b0;
    rb_open = 1'b0;
    used_words = 0;
    reserved_words = 0;
  endfunction

  function void reserve(int unsigned base, int unsigned order);
    mark(base, order);
    reserved_words = 1 << order;
  endfunction

  function void mark(int unsigned base, int unsigned order);
    for (int unsigned w = base; w < base + (1 << order); w++) owner[w] = base;
    order_of[base] = order;
  endfunction

  // FREE_WORDS: free words of the superblocks in use.
  function int unsigned free_words();
    int unsigned count = 0;
    for (int unsigned s = 0; s < depth / 64; s++) if (!dead_sb[s]) count += sb_free(s);
    return count;
  endfunction

  function int unsigned sb_free(int unsigned s);
    int unsigned count = 0;
    for (int unsigned w = s * 64; w < (s + 1) * 64; w++) count += (owner[w] == -1);
    return count;
  endfunction

  // ACL repair open: every superblock out of use is emptied and under rebuild.
  function int unsigned repair_open();
    int unsigned count = 0;
    for (int unsigned s = 0; s < depth / 64; s++) begin
      rb_sb[s] = dead_sb[s];
      if (dead_sb[s]) begin
        count++;
        for (int unsigned w = s * 64; w < (s + 1) * 64; w++) begin
          if (order_of[w] >= 0) used_words -= 1 << order_of[w];
          owner[w] = -1;
          order_of[w] = -1;
        end
      end
    end
    rb_open = 1'b1;
    return count;
  endfunction

  // ACL repair end: the superblocks still under rebuild are back in use.
  function int unsigned repair_end();
    int unsigned count = 0;
    for (int unsigned s = 0; s < depth / 64; s++) begin
      if (rb_sb[s]) begin
        count += sb_free(s);
        dead_sb[s] = 1'b0;
        rb_sb[s] = 1'b0;
      end
    end
    rb_open = 1'b0;
    return count;
  endfunction

  function bit block_free(int unsigned base, int unsigned order);
    if (base + (1 << order) > depth) return 1'b0;
    for (int unsigned w = base; w < base + (1 << order); w++) if (owner[w] != -1) return 1'b0;
    return 1'b1;
  endfunction

  // Any aligned free block of this order in a superblock still in service.
  function bit has_fit(int unsigned order);
    if (order > 6) return 1'b0;
    for (int unsigned base = 0; base < depth; base += (1 << order)) begin
      if (!dead_sb[base/64] && block_free(base, order)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // An aligned block inside the pool.
  function bit valid_block(int unsigned base, int unsigned order);
    return order <= 6 && base < depth && base % (1 << order) == 0;
  endfunction

  function bit is_block(int unsigned base, int unsigned order);
    if (base >= depth || order > 6) return 1'b0;
    return owner[base] == int'(base) && order_of[base] == int'(order);
  endfunction

  // Checks an OK alloc; returns an error text or "".
  function string take(int unsigned base, int unsigned order);
    if (order > 6) return "alloc OK for order > 6";
    if (base % (1 << order) != 0) return $sformatf("base %0d not aligned to order %0d", base, order);
    if (base + (1 << order) > depth) return $sformatf("block %0d/%0d past the pool", base, order);
    if (dead_sb[base/64]) return $sformatf("block %0d in a superblock out of use", base);
    if (!block_free(base, order))
      return $sformatf("block %0d/%0d overlaps an allocated block at %0d", base, order,
                       first_owned(base, order));
    mark(base, order);
    used_words += 1 << order;
    return "";
  endfunction

  // Checks an OK claim of an ACL repair (its superblock is out of use).
  function string claim(int unsigned base, int unsigned order);
    if (!rb_open || !rb_sb[base/64]) return $sformatf("claim %0d outside a repair", base);
    if (!block_free(base, order)) return $sformatf("claim %0d/%0d overlaps", base, order);
    mark(base, order);
    used_words += 1 << order;
    return "";
  endfunction

  function int first_owned(int unsigned base, int unsigned order);
    for (int unsigned w = base; w < base + (1 << order); w++) if (owner[w] != -1) return owner[w];
    return -1;
  endfunction

  function void release_block(int unsigned base, int unsigned order);
    for (int unsigned w = base; w < base + (1 << order); w++) owner[w] = -1;
    order_of[base] = -1;
    used_words -= 1 << order;
  endfunction

  // Allocated blocks (reserved one excluded), as {base, order} pairs.
  function void blocks(ref int unsigned bases[$], ref int unsigned orders[$], input int skip_base);
    bases.delete();
    orders.delete();
    for (int unsigned w = 0; w < depth; w++) begin
      if (order_of[w] >= 0 && int'(w) != skip_base) begin
        bases.push_back(w);
        orders.push_back(order_of[w]);
      end
    end
  endfunction
endclass
