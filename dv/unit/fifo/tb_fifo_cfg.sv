// ilx_fifo check at one configuration: random push/pop against a queue model,
// full and empty phases, bypass latency, full-rate streaming, reset under
// traffic, and single and double bit flips in the RAM (macro models or flops):
// a double flip pops marked, every unmarked pop is exact.
module tb_fifo_cfg #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter bit          BYPASS = 1'b0,
    parameter int unsigned RAM_ID = 5,
    parameter int unsigned SEED   = 1
) (
    input  logic        clk,
    output int unsigned passed_o,
    output int unsigned failed_o,
    output logic        done_o
);
  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned CODE_W = WIDTH + ilx_pkg::secded_check_w(WIDTH);
  localparam bit HAS_MACROS = DEPTH * CODE_W > 4096;

  logic                              rst_ni;
  logic                              push_valid;
  logic                              push_ready;
  logic                  [WIDTH-1:0] push_data;
  logic                              pop_valid;
  logic                              pop_ready;
  logic                  [WIDTH-1:0] pop_data;
  logic                              pop_uncorr;
  logic                  [   CW-1:0] count;
  ilx_pkg::ilx_ecc_evt_t             ecc_evt;

  ilx_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .RAM_ID(RAM_ID),
      .BYPASS(BYPASS)
  ) u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .pop_uncorr_o(pop_uncorr),
      .count_o     (count),
      .ecc_evt_o   (ecc_evt)
  );

  // Scoreboard, updated at every rising edge.
  logic        [WIDTH-1:0] model_q                                  [$];
  int unsigned             data_errors;
  int unsigned             flag_errors;
  int unsigned             pops;
  int unsigned             corr_events;
  int unsigned             uncorr_events;
  int unsigned             event_errors;
  bit                      marks_expected;  // double flips injected
  int unsigned             marked_pops;
  int unsigned             mark_errors;
  int unsigned             empty_push_cycle;
  int unsigned             cycle;
  int unsigned             latency_worst;
  bit                      latency_armed;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] value;
    for (int unsigned i = 0; i < WIDTH; i += 32) value[i+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_ni) begin
      model_q.delete();
      latency_armed = 1'b0;
    end else begin
      if (count != CW'(model_q.size())) flag_errors++;
      if (push_ready != (model_q.size() != DEPTH)) flag_errors++;
      if (latency_armed && pop_valid) begin
        if (cycle - empty_push_cycle > latency_worst) latency_worst = cycle - empty_push_cycle;
        latency_armed = 1'b0;
      end
      if (ecc_evt.valid) begin
        if (ecc_evt.ram_id != 6'(RAM_ID) || ecc_evt.syndrome == '0 ||
            ecc_evt.addr >= ilx_pkg::ECC_ADDR_W'(DEPTH))
          event_errors++;
        if (ecc_evt.uncorr) uncorr_events++;
        else corr_events++;
      end
      if (pop_valid && pop_ready) begin
        pops++;
        if (model_q.size() == 0) data_errors++;
        else begin
          if (pop_uncorr) begin
            marked_pops++;
            if (!marks_expected) mark_errors++;
          end else if (pop_data != model_q[0]) begin
            data_errors++;
          end
          void'(model_q.pop_front());
        end
      end
      if (push_valid && push_ready) begin
        if (model_q.size() == 0 && !latency_armed && !(pop_valid && pop_ready)) begin
          latency_armed = 1'b1;
          empty_push_cycle = cycle;
        end
        model_q.push_back(push_data);
      end
    end
  end

  function automatic void check(input string name, input bit ok);
    if (ok) begin
      passed_o++;
      $display("PASS fifo w%0d d%0d bypass%0d %s", WIDTH, DEPTH, BYPASS, name);
    end else begin
      failed_o++;
      $display("FAIL fifo w%0d d%0d bypass%0d %s (data %0d, flags %0d, events %0d, marks %0d)",
               WIDTH, DEPTH, BYPASS, name, data_errors, flag_errors, event_errors, mark_errors);
    end
  endfunction

  function automatic void clear_counts();
    data_errors = 0;
    flag_errors = 0;
    event_errors = 0;
    corr_events = 0;
    uncorr_events = 0;
    marked_pops = 0;
    mark_errors = 0;
    pops = 0;
    latency_worst = 0;
  endfunction

  // Inputs change on the falling edge.
  task automatic traffic(input int unsigned cycles, input int unsigned push_pct,
                         input int unsigned pop_pct);
    repeat (cycles) begin
      @(negedge clk);
      push_valid = ($urandom_range(99) < push_pct);
      push_data  = random_word();
      pop_ready  = ($urandom_range(99) < pop_pct);
    end
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      push_valid = 1'b0;
      pop_ready  = 1'b0;
    end
  endtask

  task automatic drain();
    @(negedge clk);
    push_valid = 1'b0;
    pop_ready  = 1'b1;
    repeat (DEPTH + 8) @(negedge clk);
    pop_ready = 1'b0;
  endtask

  task automatic fill();
    @(negedge clk);
    pop_ready = 1'b0;
    repeat (DEPTH + 4) begin
      push_valid = 1'b1;
      push_data  = random_word();
      @(negedge clk);
    end
    push_valid = 1'b0;
  endtask

  // Macro storage flips through the model's fault interface (at its next
  // clock edge); flop storage is flipped in place.
  if (HAS_MACROS) begin : g_fault
    task automatic flip_bit(input string ram_path, input int unsigned word,
                            input int unsigned bit_idx);
      ilx_sram_fault_pkg::flip(ram_path, word, bit_idx);
    endtask
  end else begin : g_fault
    task automatic flip_bit(input string ram_path, input int unsigned word,
                            input int unsigned bit_idx);
      u_dut.u_ram.g_flops.mem_q[word][bit_idx] = !u_dut.u_ram.g_flops.mem_q[word][bit_idx];
    endtask
  end

  task automatic flip_every_word(input int unsigned bits);
    string ram_path;
    ram_path = $sformatf("%m");
    ram_path = {
      ram_path.substr(0, ram_path.len() - 17), ".u_dut.u_ram"
    };  // strip ".flip_every_word"
    for (int unsigned word = 0; word < DEPTH; word++) begin
      int unsigned first_bit;
      first_bit = $urandom_range(CODE_W - 1);
      g_fault.flip_bit(ram_path, word, first_bit);
      if (bits == 2)
        g_fault.flip_bit(ram_path, word, (first_bit + 1 + $urandom_range(CODE_W - 2)) % CODE_W);
    end
  endtask

  initial begin
    int unsigned stream_pops;
    passed_o = 0;
    failed_o = 0;
    done_o = 1'b0;
    cycle = 0;
    marks_expected = 1'b0;
    latency_armed = 1'b0;
    void'($urandom(SEED));
    rst_ni = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    clear_counts();
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    @(negedge clk);
    check("empty after reset", !pop_valid && count == '0 && push_ready);

    // Single push into an empty FIFO: latency.
    clear_counts();
    push_valid = 1'b1;
    push_data  = random_word();
    @(negedge clk);
    push_valid = 1'b0;
    idle(6);
    check($sformatf("push to pop_valid latency %0d", latency_worst),
          latency_worst == (BYPASS ? 1 : 3));
    drain();

    clear_counts();
    traffic(4000, 50, 50);
    traffic(2000, 90, 30);  // mostly full
    traffic(2000, 30, 90);  // mostly empty
    traffic(2000, 100, 100);
    drain();
    check($sformatf("random traffic, %0d pops", pops),
          data_errors == 0 && flag_errors == 0 && mark_errors == 0 &&
          pops > 3000 && corr_events == 0 && uncorr_events == 0);

    clear_counts();
    fill();
    check("full: ready low, count at depth", !push_ready && count == CW'(DEPTH));
    drain();
    check("full then drained",
          data_errors == 0 && flag_errors == 0 && pops == DEPTH && count == '0 && !pop_valid);

    // Streaming: push and pop every cycle with a standing backlog.
    clear_counts();
    traffic(DEPTH / 2, 100, 0);
    stream_pops = pops;
    traffic(500, 100, 100);
    stream_pops = pops - stream_pops;
    drain();
    check($sformatf("full rate: %0d pops in 500 cycles", stream_pops),
          data_errors == 0 && flag_errors == 0 && stream_pops >= 499);

    // Reset with the FIFO partly full and traffic running.
    clear_counts();
    traffic(DEPTH, 80, 20);
    rst_ni = 1'b0;
    traffic(2, 80, 20);
    rst_ni = 1'b1;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    @(negedge clk);
    check("reset under traffic empties", count == '0 && !pop_valid && push_ready);
    traffic(1000, 50, 50);
    drain();
    check("traffic after reset", data_errors == 0 && flag_errors == 0);

    clear_counts();
    fill();
    flip_every_word(1);
    idle(2);
    drain();
    check($sformatf("single flips corrected, %0d events", corr_events),
          data_errors == 0 && flag_errors == 0 && event_errors == 0 && uncorr_events == 0 &&
          mark_errors == 0 && corr_events >= DEPTH - 2 && corr_events <= DEPTH);

    // Double flips: every word read from the RAM pops marked and is logged;
    // the words already in the output buffer pop exact.
    clear_counts();
    fill();
    flip_every_word(2);
    idle(2);
    marks_expected = 1'b1;
    drain();
    marks_expected = 1'b0;
    check($sformatf("double flips flagged, %0d events", uncorr_events),
          flag_errors == 0 && event_errors == 0 && corr_events == 0 &&
          uncorr_events >= DEPTH - 2 && uncorr_events <= DEPTH);
    check($sformatf("double flips marked, %0d of %0d pops", marked_pops, pops),
          data_errors == 0 && marked_pops == uncorr_events && pops == DEPTH);

    // A marked word leaves no trace: traffic after it pops clean.
    clear_counts();
    traffic(1000, 50, 50);
    drain();
    check("traffic after marked words",
          data_errors == 0 && flag_errors == 0 && mark_errors == 0 && marked_pops == 0);
    if (HAS_MACROS) check("macro models registered", ilx_sram_fault_pkg::macro_count() > 0);
    done_o = 1'b1;
  end
endmodule
