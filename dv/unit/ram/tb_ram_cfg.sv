// ilx_ram_sp_ecc check at one size: random reads and writes against an array
// model, read data held between reads, macro tiling as documented, and single
// and double bit flips through ilx_sram_fault_pkg.
module tb_ram_cfg #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned DATA_W = 36,
    parameter int unsigned MACROS = 0,   // expected tiles; 0 for flops
    parameter int unsigned SEED   = 1
) (
    input  logic        clk,
    output int unsigned passed_o,
    output int unsigned failed_o,
    output logic        done_o
);
  localparam int unsigned CHECK_W = ilx_pkg::secded_check_w(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam int unsigned AW = $clog2(DEPTH);

  logic               ce;
  logic               we;
  logic [     AW-1:0] addr;
  logic [ DATA_W-1:0] wdata;
  logic [ CODE_W-1:0] rcode;
  logic [CHECK_W-1:0] rsyndrome;
  logic [ DATA_W-1:0] rdata_fixed;
  logic               corr;
  logic               uncorr;

  ilx_ram_sp_ecc #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) u_ram (
      .clk        (clk),
      .ce_i       (ce),
      .we_i       (we),
      .addr_i     (addr),
      .wdata_i    (wdata),
      .rcode_o    (rcode),
      .rsyndrome_o(rsyndrome)
  );

  ilx_secded_cor #(
      .DATA_W(DATA_W)
  ) u_cor (
      .code_i    (rcode),
      .syndrome_i(rsyndrome),
      .data_o    (rdata_fixed),
      .corr_o    (corr),
      .uncorr_o  (uncorr)
  );

  logic  [DATA_W-1:0] model    [DEPTH];
  bit                 written  [DEPTH];
  string              ram_path;

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W+31:0] value;
    for (int unsigned i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom();
    return value[DATA_W-1:0];
  endfunction

  function automatic void check(input string name, input bit ok);
    if (ok) begin
      passed_o++;
      $display("PASS ram %0dx%0d %s", DEPTH, DATA_W, name);
    end else begin
      failed_o++;
      $display("FAIL ram %0dx%0d %s", DEPTH, DATA_W, name);
    end
  endfunction

  // One access; inputs change on the falling edge.
  task automatic access (input bit write, input int unsigned word, input logic [DATA_W-1:0] data);
    @(negedge clk);
    ce = 1'b1;
    we = write;
    addr = AW'(word);
    wdata = data;
    @(negedge clk);
    ce = 1'b0;
    we = 1'b0;
  endtask

  task automatic write_word(input int unsigned word, input logic [DATA_W-1:0] data);
    access (1'b1, word, data);
    model[word]   = data;
    written[word] = 1'b1;
  endtask

  // Read; the result is on rcode after the edge that takes the address.
  task automatic read_word(input int unsigned word);
    access (1'b0, word, '0);
  endtask

  initial begin : p_main
    int unsigned                                 errors;
    int unsigned                                 word;
    int unsigned                                 bit_a;
    int unsigned                                 bit_b;
    logic                           [CODE_W-1:0] held;
    ilx_sram_fault_pkg::path_list_t              paths;
    passed_o = 0;
    failed_o = 0;
    done_o   = 1'b0;
    void'($urandom(SEED));
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    foreach (written[i]) written[i] = 1'b0;
    ram_path = $sformatf("%m");
    ram_path = {ram_path.substr(0, ram_path.len() - 8), ".u_ram"};  // replace ".p_main"
    repeat (2) @(negedge clk);

    // Random traffic: about half writes, reads checked against the model.
    errors = 0;
    for (int unsigned n = 0; n < 3000; n++) begin
      word = (n < 200) ? $urandom_range(31) : $urandom_range(DEPTH - 1);
      if ($urandom_range(1)) begin
        write_word(word, random_word());
      end else begin
        read_word(word);
        if (written[word] && (rsyndrome != '0 || rcode[DATA_W-1:0] != model[word])) errors++;
      end
    end
    check("random read/write", errors == 0);

    // Read data holds through idle cycles and writes.
    write_word(1, random_word());
    read_word(1);
    held = rcode;
    write_word(2, random_word());
    repeat (3) @(negedge clk);
    check("read data held", rcode == held);

    // First and last word of the address space.
    write_word(0, random_word());
    write_word(DEPTH - 1, random_word());
    read_word(0);
    errors = int'(rcode[DATA_W-1:0] != model[0]);
    read_word(DEPTH - 1);
    errors += int'(rcode[DATA_W-1:0] != model[DEPTH-1]);
    check("first and last word", errors == 0);

    if (MACROS != 0) begin
      paths =
          ilx_sram_fault_pkg::find_ram(ram_path.substr(ram_path.len() - 12, ram_path.len() - 1));
      check($sformatf("find_ram finds %s", ram_path), paths.size() == 1 && paths[0] == ram_path);
      errors = 0;
      foreach (ilx_sram_fault_pkg::macros[i]) begin
        if (ilx_sram_fault_pkg::macros[i].ram_path == ram_path) errors++;
      end
      check($sformatf("%0d macros tile the RAM", errors), errors == MACROS);

      // Single flips over every tile column: corrected, and persistent.
      errors = 0;
      for (int unsigned n = 0; n < 200; n++) begin
        word  = $urandom_range(DEPTH - 1);
        bit_a = (n < CODE_W) ? n : $urandom_range(CODE_W - 1);
        write_word(word, random_word());
        ilx_sram_fault_pkg::flip(ram_path, word, bit_a);
        @(negedge clk);
        read_word(word);
        if (!corr || uncorr || rdata_fixed != model[word]) errors++;
        if (bit_a < DATA_W && rcode[bit_a] == model[word][bit_a]) errors++;  // raw bit flipped
        read_word(word);
        if (!corr) errors++;
      end
      check("single flips corrected and persistent", errors == 0);

      // Double flips in one word: flagged uncorrectable.
      errors = 0;
      for (int unsigned n = 0; n < 200; n++) begin
        word  = $urandom_range(DEPTH - 1);
        bit_a = $urandom_range(CODE_W - 1);
        bit_b = (bit_a + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        write_word(word, random_word());
        ilx_sram_fault_pkg::flip(ram_path, word, bit_a);
        ilx_sram_fault_pkg::flip(ram_path, word, bit_b);
        @(negedge clk);
        read_word(word);
        if (corr || !uncorr) errors++;
        // a rewrite clears the fault
        write_word(word, random_word());
        read_word(word);
        if (rsyndrome != '0 || rcode[DATA_W-1:0] != model[word]) errors++;
      end
      check("double flips detected, rewrite clears", errors == 0);
    end
    done_o = 1'b1;
  end
endmodule
