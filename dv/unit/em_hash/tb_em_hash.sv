// ilx_em_hash unit test through its ports: lookup and engine rows against the hash model,
// the worked vectors, seed loads and the matrix switch, reset seeds after a reset.
module tb_em_hash #(
    parameter int unsigned EM_ROWS = 1024
);
  import ilx_pkg::*;
  import ilx_em_pkg::*;
  import ilx_em_hash_model_pkg::*;

  localparam logic [EM_ROW_W-1:0] ROW_MASK = EM_ROW_W'(EM_ROWS - 1);
  localparam int unsigned INIT_LIMIT = EM_ROWS + 512;  // block init bound (interface, Reset)
  localparam int unsigned LOAD_LIMIT = 1000;  // no done by then: a hang, not a figure
  localparam logic [63:0] DEMO_SEED = 64'h0123_4567_89AB_CDEF;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_ni;
  logic pipe_valid;
  ilx_em_hkey_t pipe_hkey;
  ilx_em_rows_t rows;
  ilx_em_hash_req_t eng_req;
  ilx_em_hash_rsp_t eng_rsp;
  ilx_em_seed_load_t seed_load;
  logic seed_ready;
  logic seed_done;
  logic init_done;
  logic [EM_SEED_W-1:0] regs_seed[EM_WAYS];

  ilx_em_hash #(
      .EM_ROWS(EM_ROWS)
  ) dut (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .pipe_hash_valid_i    (pipe_valid),
      .pipe_hash_hkey_i     (pipe_hkey),
      .hash_pipe_rows_o     (rows),
      .upd_hash_req_i       (eng_req),
      .hash_upd_rsp_o       (eng_rsp),
      .upd_hash_seed_i      (seed_load),
      .hash_upd_seed_ready_o(seed_ready),
      .hash_upd_seed_done_o (seed_done),
      .hash_init_done_o     (init_done),
      .hash_regs_seed_o     (regs_seed)
  );

  // ---------------------------------------------------------------------------
  // Reference state: matrices in force, loads taken and not yet done
  // ---------------------------------------------------------------------------
  em_matrix_set_t ref_set;
  logic [63:0] ref_seed[EM_WAYS];
  int unsigned loads_open[EM_WAYS];  // taken, done not seen: the way's rows are not checked
  typedef struct {
    int unsigned way;
    logic [63:0] seed;
    longint unsigned taken;
  } load_t;
  load_t loads[$];

  // Expected outputs of the next cycle, from the inputs of this one.
  bit exp_rows_valid;
  ilx_em_hkey_t exp_rows_key;
  ilx_em_hkey_t exp_rsp_key;
  ilx_em_rows_t exp_rows;
  logic [EM_WAYS-1:0] exp_rows_check;
  bit exp_rsp_valid;
  ilx_em_hash_rsp_t exp_rsp;
  logic [EM_WAYS-1:0] exp_rsp_check;

  longint unsigned cycle;
  longint unsigned reset_release;
  bit in_init;  // out of reset, init_done not yet seen
  bit was_init_done;
  int unsigned errors;
  int unsigned checks;
  int unsigned max_load_cycles;
  int unsigned max_init_cycles;
  // cover points of the switch
  int unsigned cov_key_take_cycle;  // key hashed in the take cycle, old matrix checked
  int unsigned cov_key_after_done;  // key hashed in the cycle after done, new matrix checked
  int unsigned cov_load_under_keys;
  int unsigned cov_back_to_back_loads;
  int unsigned cov_reset_mid_load;
  int unsigned cov_vector_keys;  // worked-vector keys driven on both ports, results checked

  localparam int unsigned MAX_ERRORS = 30;
  localparam longint unsigned MAX_CYCLES = 400_000;  // watchdog: a hung port ends the run

  function automatic void fail(string msg);
    errors++;
    $display("ERROR [cycle %0d] %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("%0d passed, %0d failed (stopped at %0d errors)",
               (checks > errors) ? checks - errors : 0, errors, errors);
      $fatal(1, "em_hash unit test failed");
    end
  endfunction

  always @(posedge clk)
    if (cycle == MAX_CYCLES) begin
      $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors + 1);
      $fatal(1, "em_hash unit test: watchdog at %0d cycles", MAX_CYCLES);
    end

  function automatic void reset_reference();
    ref_set = em_reset_matrix_set();
    for (int unsigned w = 0; w < EM_WAYS; w++) begin
      ref_seed[w]   = MODEL_RESET_SEED[w];
      loads_open[w] = 0;
    end
    loads.delete();
    exp_rows_valid = 0;
    exp_rsp_valid  = 0;
  endfunction

  function automatic logic [EM_WAYS-1:0] ways_checked();
    logic [EM_WAYS-1:0] mask;
    for (int unsigned w = 0; w < EM_WAYS; w++) mask[w] = loads_open[w] == 0;
    return mask;
  endfunction

  function automatic void compare_rows(string port, ilx_em_hkey_t hkey, ilx_em_rows_t got,
                                       ilx_em_rows_t want, logic [EM_WAYS-1:0] check);
    for (int unsigned w = 0; w < EM_WAYS; w++)
    if (check[w]) begin
      checks++;
      if ((got[w] & ROW_MASK) != (want[w] & ROW_MASK))
        fail($sformatf(
             "%s row of way %0d for key %h: %0d, expected %0d",
             port,
             w,
             hkey,
             got[w] & ROW_MASK,
             want[w] & ROW_MASK
             ));
    end
  endfunction

  // Sampled at each rising edge: inputs and outputs of the cycle that the edge ends.
  bit armed;  // init done in the last cycle: this cycle's outputs are checked
  bit done_last;
  always @(posedge clk) begin
    cycle++;
    if (!rst_ni) begin
      if (init_done) fail("hash_init_done_o high in reset");
      reset_reference();
      in_init = 1;
      was_init_done = 0;
      armed = 0;
      done_last = 0;
      reset_release = cycle;
    end else begin
      // init_done: rises once within the bound, stays high
      if (was_init_done && !init_done) fail("hash_init_done_o fell without a reset");
      if (in_init && init_done) begin
        in_init = 0;
        if (cycle - reset_release > max_init_cycles) max_init_cycles = int'(cycle - reset_release);
      end
      if (in_init && cycle - reset_release == INIT_LIMIT)
        fail($sformatf("hash_init_done_o not high %0d cycles after reset", INIT_LIMIT));
      was_init_done = init_done;

      // Outputs of this cycle against the expectations of the last one.
      if (armed) begin
        if (exp_rows_valid) compare_rows("lookup", exp_rows_key, rows, exp_rows, exp_rows_check);
        checks++;
        if (eng_rsp.valid !== exp_rsp_valid)
          fail($sformatf(
               "engine rsp valid %b, expected %b (request one cycle before)",
               eng_rsp.valid,
               exp_rsp_valid
               ));
        else if (exp_rsp_valid) begin
          if (eng_rsp.id != exp_rsp.id)
            fail($sformatf("engine rsp id %0d, expected %0d", eng_rsp.id, exp_rsp.id));
          compare_rows("engine", exp_rsp_key, eng_rsp.rows, exp_rsp.rows, exp_rsp_check);
        end
      end

      // Seed readback: the seed in force; while a load is open, the old or the new one.
      if (init_done)
        for (int unsigned w = 0; w < EM_WAYS; w++) begin
          bit match_new;
          match_new = 0;
          foreach (loads[i]) if (loads[i].way == w && regs_seed[w] == loads[i].seed) match_new = 1;
          checks++;
          if (regs_seed[w] != ref_seed[w] && !(loads_open[w] > 0 && match_new))
            fail($sformatf("SEED of way %0d reads %h, expected %h", w, regs_seed[w], ref_seed[w]));
        end

      // Expectations for the next cycle, with the matrices in force in this one.
      armed = init_done;
      exp_rows_valid = pipe_valid;
      if (pipe_valid) begin
        exp_rows_key   = pipe_hkey;
        exp_rows       = em_rows(ref_set, pipe_hkey);
        exp_rows_check = ways_checked();
        if (init_done && seed_load.valid && seed_ready) cov_key_take_cycle++;
        if (init_done && done_last && ways_checked() == '1) cov_key_after_done++;
      end
      exp_rsp_valid = eng_req.valid;
      if (eng_req.valid) begin
        exp_rsp_key   = eng_req.hkey;
        exp_rsp.id    = eng_req.id;
        exp_rsp.rows  = em_rows(ref_set, eng_req.hkey);
        exp_rsp_check = ways_checked();
      end

      // Done of this cycle: the oldest open load is in force for keys of the next cycle.
      // (A done during init, for the reset seeds, is not a load's.)
      done_last = 0;
      if (seed_done && init_done) begin
        done_last = 1;
        if (loads.size() == 0) fail("seed done without a load taken");
        else begin
          load_t l;
          l = loads.pop_front();
          ref_set[l.way] = em_expand(l.seed);
          ref_seed[l.way] = l.seed;
          loads_open[l.way]--;
          if (cycle - l.taken > max_load_cycles) max_load_cycles = int'(cycle - l.taken);
        end
      end
      // A load taken in this cycle: this cycle's keys used the old matrix.
      if (init_done && seed_load.valid && seed_ready) begin
        load_t l;
        l.way   = int'(seed_load.way);
        l.seed  = seed_load.seed;
        l.taken = cycle;
        loads.push_back(l);
        loads_open[l.way]++;
      end
      foreach (loads[i])
      if (cycle - loads[i].taken > LOAD_LIMIT) begin
        fail($sformatf("no seed done %0d cycles after the load of way %0d", LOAD_LIMIT, loads[i].way
             ));
        loads[i].taken = cycle;
      end
    end
  end

  // Handshake properties of the ports.
  assert property (@(posedge clk) disable iff (!rst_ni || !init_done) eng_rsp.valid |-> $past(
      eng_req.valid
  ))
  else fail("engine response without a request");
  assert property (@(posedge clk) disable iff (!rst_ni)
      seed_load.valid && !seed_ready |=> seed_load.valid && $stable(
      seed_load
  ))
  else fail("testbench: seed load dropped before ready");

  // ---------------------------------------------------------------------------
  // Stimulus: driven at the falling edge
  // ---------------------------------------------------------------------------
  int unsigned lookup_pct;
  int unsigned engine_pct;
  bit hold_key;  // repeat the same key on both ports
  ilx_em_hkey_t held_key;
  logic [EM_NODE_W-1:0] next_id;
  bit resetting;

  function automatic ilx_em_hkey_t random_key();
    ilx_em_kind_e kind = ilx_em_kind_e'($urandom_range(2, 0));
    logic [EM_VALUE_W-1:0] value = {$urandom(), $urandom(), $urandom(), $urandom()};
    return em_hash_key(kind, EM_TABLE_W'($urandom()), value);
  endfunction

  // No request in reset or before init done, as from the pipe and the update engine; the
  // keys and ids are random even then.
  always @(negedge clk) begin
    ilx_em_hkey_t k;
    bit live;
    live = rst_ni && init_done && !resetting;
    k = hold_key ? held_key : random_key();
    pipe_valid <= live && $urandom_range(99, 0) < lookup_pct;
    pipe_hkey <= k;
    eng_req.valid <= live && $urandom_range(99, 0) < engine_pct;
    eng_req.hkey <= hold_key ? held_key : random_key();
    eng_req.id <= next_id;
    next_id <= next_id + 1'b1;
  end

  task automatic cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(int unsigned length);
    resetting = 1;  // no request in the cycle that reset starts
    @(negedge clk);
    rst_ni <= 1'b0;
    cycles(length);
    rst_ni <= 1'b1;
    resetting = 0;
  endtask

  task automatic wait_init();
    int unsigned n;
    n = 0;
    while (!init_done && n < INIT_LIMIT + 10) begin
      @(negedge clk);
      n++;
    end
  endtask

  // Present a load and hold it until taken; optionally wait for its done.
  task automatic load_seed(int unsigned way, logic [63:0] seed, bit wait_done);
    int unsigned n;
    n = 0;
    @(negedge clk);
    seed_load.valid <= 1'b1;
    seed_load.way   <= EM_WAY_W'(way);
    seed_load.seed  <= seed;
    do begin
      @(posedge clk);
      n++;
    end while (!seed_ready && n < LOAD_LIMIT);
    if (!seed_ready) fail($sformatf("seed load of way %0d not taken in %0d cycles", way, n));
    @(negedge clk);
    seed_load.valid <= 1'b0;
    seed_load.way   <= EM_WAY_W'($urandom());
    seed_load.seed  <= {$urandom(), $urandom()};
    if (wait_done) begin
      n = 0;
      while (loads.size() != 0 && n < LOAD_LIMIT + 10) begin
        @(negedge clk);
        n++;
      end
    end
  endtask

  function automatic logic [63:0] random_seed();
    logic [63:0] s;
    do s = {$urandom(), $urandom()}; while (s == 0);
    return s;
  endfunction

  // The worked vectors of the interface (keys A, B, C) through both ports.
  task automatic vector_keys();
    ilx_em_hkey_t vec[3];
    vec[0] = em_hash_key(EM_KIND_IPV4, 12'd5, {32'h0A01_0203, 96'h0});
    vec[1] = em_hash_key(EM_KIND_IPV6, 12'd7, 128'h2001_0DB8_0000_0000_0000_0000_0000_0001);
    vec[2] = em_hash_key(EM_KIND_LABEL, 12'd0, {20'd100000, 108'h0});
    for (int unsigned r = 0; r < 2; r++)
      foreach (vec[i]) begin
        hold_key = 1;
        held_key = vec[i];
        cycles(3);
        cov_vector_keys++;
      end
    hold_key = 0;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    lookup_pct = 0;
    engine_pct = 0;
    hold_key = 0;
    next_id = '0;
    rst_ni = 1'b0;
    seed_load = '0;
    max_load_cycles = 0;
    max_init_cycles = 0;
    resetting = 0;
    cov_key_take_cycle = 0;
    cov_key_after_done = 0;
    cov_load_under_keys = 0;
    cov_back_to_back_loads = 0;
    cov_reset_mid_load = 0;
    cov_vector_keys = 0;
    // Diagnosis only: +NO_RTL_ASSERTIONS turns the design's bound checkers off, so that a run
    // stopped by one shows what the ports do after it.
    if ($test$plusargs("NO_RTL_ASSERTIONS")) $assertoff(0, dut);
    if (em_hash_self_check() != 0) fail("hash model differs from the worked vectors");
    $display("INFO  EM_ROWS %0d", EM_ROWS);

    // Reset from random state; random keys and ids (no valid) during reset and init.
    lookup_pct = 50;
    engine_pct = 50;
    cycles(5);
    rst_ni <= 1'b1;
    wait_init();
    if (!init_done) fail("init not done");

    // Worked vectors under the reset seeds, then way 0 under the demonstration seed.
    lookup_pct = 100;
    engine_pct = 100;
    vector_keys();
    load_seed(0, DEMO_SEED, 1);
    vector_keys();

    // Random keys on both ports, saturating and sparse, random loads of every way.
    for (int unsigned round = 0; round < 200; round++) begin
      lookup_pct = (round % 4 == 0) ? 30 : 100;
      engine_pct = (round % 3 == 0) ? 40 : 100;
      cycles($urandom_range(200, 20));
      if (lookup_pct == 100) cov_load_under_keys++;
      // a seed equal to another way's is allowed
      load_seed($urandom_range(EM_WAYS - 1, 0), (round % 7 == 3) ? ref_seed[$urandom_range(
                EM_WAYS-1, 0)] : random_seed(), round % 2 == 0);
    end
    cycles(LOAD_LIMIT / 4);

    // Matrix switch under one key repeated on both ports: the row of the way changes
    // exactly once, at done, and no other way's row moves.
    for (int unsigned w = 0; w < EM_WAYS; w++) begin
      lookup_pct = 100;
      engine_pct = 100;
      hold_key   = 1;
      held_key   = random_key();
      cycles(5);
      load_seed(w, random_seed(), 1);
      cycles(5);
      hold_key = 0;
    end

    // Loads back to back: two ways, then the same way twice.
    for (int unsigned r = 0; r < 4; r++) begin
      int unsigned w;
      w = $urandom_range(EM_WAYS - 1, 0);
      load_seed(w, random_seed(), 0);
      load_seed((r < 2) ? (w + 1) % EM_WAYS : w, random_seed(), 1);
      cov_back_to_back_loads++;
      cycles(10);
    end

    // Reset in mid-load and in init: seeds and matrices back to the reset ones.
    for (int unsigned r = 0; r < 3; r++) begin
      load_seed($urandom_range(EM_WAYS - 1, 0), random_seed(), 0);
      cycles($urandom_range(30, 1));
      if (loads.size() != 0) cov_reset_mid_load++;
      do_reset($urandom_range(4, 1));
      if (r == 1) begin
        cycles($urandom_range(100, 5));
        do_reset(2);
      end
      wait_init();
      if (!init_done) fail("init not done after reset");
      vector_keys();
      cycles(100);
    end
    lookup_pct = 0;
    engine_pct = 0;
    cycles(5);

    if (cov_key_take_cycle == 0) fail("cover: no key hashed in a take cycle");
    if (cov_key_after_done == 0) fail("cover: no key hashed in the cycle after a done");
    if (cov_reset_mid_load == 0) fail("cover: no reset in mid-load");
    $display("METRIC em_hash_init_cycles %0d <=%0d", max_init_cycles, INIT_LIMIT);
    $display("METRIC em_hash_seed_load_cycles_max %0d info", max_load_cycles);
    $display("INFO  cover: key in take cycle %0d, key after done %0d, loads under keys %0d,",
             cov_key_take_cycle, cov_key_after_done, cov_load_under_keys);
    $display("INFO  cover: back-to-back loads %0d, reset mid-load %0d", cov_back_to_back_loads,
             cov_reset_mid_load);
    // Test-plan points for make coverage (dv/coverage/em_cover_points.txt).
    $display("COVER hash_vector_keys %0d", cov_vector_keys);
    $display("COVER hash_key_take_cycle %0d", cov_key_take_cycle);
    $display("COVER hash_key_after_done %0d", cov_key_after_done);
    $display("COVER hash_reset_mid_load %0d", cov_reset_mid_load);
    $display("%0d passed, %0d failed", (checks > errors) ? checks - errors : 0, errors);
    if (errors != 0) $fatal(1, "em_hash unit test failed");
    $finish;
  end
endmodule
