// ASAP7 fakeram/fakeregfile macro table and the tiling choice for the RAM
// wrappers. Sizes are the macro LEF footprints in units of 10 nm.
package ilx_ram_pkg;

  localparam int unsigned FLOP_MAX_BITS = 4096;  // arrays up to this size are flops

  // Cost of a tiling: footprint with the 2 um placement halo on every side,
  // plus 20 um^2 per macro for power straps and pin escape; ties go to the
  // fewer macros. Resulting choice for the default build:
  //
  //   RAM (words x code bits)     macro              tiles (rows x cols)
  //   VRF table   8192 x 43       fakeram7_2048x39   4 x 2
  //   node bank  16384 x 240      fakeram7_256x256   64 x 1
  //   result     98304 x 88       fakeram7_2048x39   48 x 3
  //   cut bank    4096 x 47       fakeram7_2048x39   2 x 2
  //   rule bank   1024 x 367      fakeram7_256x256   4 x 2
  //   node map     256 x 137      fakeram7_256x32    1 x 5
  //   result map  1536 x 137      fakeram7_2048x39   1 x 4
  //   cut map       64 x 137      fakeram7_64x28     1 x 5
  //   result FIFO   48 x 92       fakeregfile_64x64  1 x 2
  //   cmd FIFO      16 x 266      fakeregfile_32x46  1 x 6
  //   cpl FIFO      16 x 96       fakeregfile_32x46  1 x 3 (ALWAYS_MACRO; else flops)
  //   ECC log       16 x 54       fakeregfile_64x64  1 x 1 (ALWAYS_MACRO; else flops)
  //   rule staging  32 x 367      fakeregfile_32x46  1 x 8
  localparam int unsigned HALO = 200;
  localparam longint unsigned MACRO_OVERHEAD = 200_000;

  // One-port macros (fakeram7_*): rd_out, addr_in, we_in, wd_in, clk, ce_in.
  localparam int unsigned SP_KINDS = 9;
  localparam int unsigned SP_64X21 = 0;
  localparam int unsigned SP_64X25 = 1;
  localparam int unsigned SP_64X28 = 2;
  localparam int unsigned SP_64X256 = 3;
  localparam int unsigned SP_128X64 = 4;
  localparam int unsigned SP_256X32 = 5;
  localparam int unsigned SP_256X34 = 6;
  localparam int unsigned SP_256X256 = 7;
  localparam int unsigned SP_2048X39 = 8;

  localparam int unsigned SP_DEPTH[SP_KINDS] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned SP_WIDTH[SP_KINDS] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam int unsigned SP_SIZE_X[SP_KINDS] = '{
      551,
      1311,
      1463,
      3325,
      1672,
      836,
      893,
      3325,
      2033
  };
  localparam int unsigned SP_SIZE_Y[SP_KINDS] = '{
      1120,
      600,
      600,
      4680,
      2160,
      4200,
      4200,
      8400,
      16660
  };

  // 1R1W macros (fakeregfile_*): rdata_out, raddr_in, ren_in, rclk, waddr_in,
  // wdata_in, wmask_in, wen_in, wclk.
  localparam int unsigned RF_KINDS = 3;
  localparam int unsigned RF_32X46 = 0;
  localparam int unsigned RF_64X64 = 1;
  localparam int unsigned RF_128X64 = 2;

  localparam int unsigned RF_DEPTH[RF_KINDS] = '{32, 64, 128};
  localparam int unsigned RF_WIDTH[RF_KINDS] = '{46, 64, 64};
  localparam int unsigned RF_SIZE_X[RF_KINDS] = '{608, 836, 836};
  localparam int unsigned RF_SIZE_Y[RF_KINDS] = '{1680, 2800, 3360};

  function automatic int unsigned tiles(input int unsigned size, input int unsigned macro_size);
    return (size + macro_size - 1) / macro_size;
  endfunction

  function automatic longint unsigned tiling_cost(
      input int unsigned depth, input int unsigned width, input int unsigned macro_depth,
      input int unsigned macro_width, input int unsigned size_x, input int unsigned size_y);
    longint unsigned count;
    count = longint'(tiles(depth, macro_depth)) * longint'(tiles(width, macro_width));
    return count * ((longint'(size_x) + longint'(2 * HALO)) * (longint'(size_y) + longint'(2 * HALO)) +
                    MACRO_OVERHEAD);
  endfunction

  function automatic int unsigned sp_pick(input int unsigned depth, input int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     best_count;
    int unsigned     count;
    best = 0;
    best_cost = '1;
    best_count = '1;
    for (int unsigned k = 0; k < SP_KINDS; k++) begin
      cost  = tiling_cost(depth, width, SP_DEPTH[k], SP_WIDTH[k], SP_SIZE_X[k], SP_SIZE_Y[k]);
      count = tiles(depth, SP_DEPTH[k]) * tiles(width, SP_WIDTH[k]);
      if (cost < best_cost || (cost == best_cost && count < best_count)) begin
        best = k;
        best_cost = cost;
        best_count = count;
      end
    end
    return best;
  endfunction

  function automatic int unsigned rf_pick(input int unsigned depth, input int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned     best_count;
    int unsigned     count;
    best = 0;
    best_cost = '1;
    best_count = '1;
    for (int unsigned k = 0; k < RF_KINDS; k++) begin
      cost  = tiling_cost(depth, width, RF_DEPTH[k], RF_WIDTH[k], RF_SIZE_X[k], RF_SIZE_Y[k]);
      count = tiles(depth, RF_DEPTH[k]) * tiles(width, RF_WIDTH[k]);
      if (cost < best_cost || (cost == best_cost && count < best_count)) begin
        best = k;
        best_cost = cost;
        best_count = count;
      end
    end
    return best;
  endfunction

endpackage
