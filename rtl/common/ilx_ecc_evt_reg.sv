// ECC event record of one route-table RAM (VRF, node or result bank): registered
// off the correction path, one per read that found an error, with its table.
module ilx_ecc_evt_reg
  import ilx_pkg::*;
#(
    parameter int unsigned RAM_ID = 0
) (
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            read_i,      // corrected read data this cycle
    input  logic                            corr_i,
    input  logic                            uncorr_i,
    input  logic           [ECC_ADDR_W-1:0] addr_i,
    input  logic           [SYNDROME_W-1:0] syndrome_i,
    input  ilx_route_ctx_t                  ctx_i,       // the key's or the command's table
    output ilx_ecc_evt_t                    evt_o
);
  logic found;
  assign found = read_i & (corr_i | uncorr_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o.valid <= found;
      if (found) begin  // record fields load only with an event
        evt_o.uncorr <= uncorr_i;
        evt_o.ram_id <= 6'(RAM_ID);
        evt_o.addr <= addr_i;
        evt_o.syndrome <= syndrome_i;
        evt_o.ctx_valid <= 1'b1;
        evt_o.ctx <= ctx_i;
      end
    end
  end

endmodule
