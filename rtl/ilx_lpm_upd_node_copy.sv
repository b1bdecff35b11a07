// Copy engine for one node bank: streams an old child array into a new block
// with one node spliced in or out, one read and one write per word.
module ilx_lpm_upd_node_copy
  import ilx_pkg::*;
  import ilx_lpm_upd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_ni,
    input  logic                               start_i,
    input  node_job_t                          job_i,
    input  logic              [NODE_PTR_W-1:0] dst_base_i,
    input  ilx_node_t                          ins_word_i,  // held by the caller while busy
    output logic                               busy_o,
    output logic                               err_o,       // uncorrectable word read since start
    output ilx_node_upd_req_t                  req_o,
    input  logic                               ack_i,
    // rsp valid is implied by the ack timing; the data comes corrected
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilx_node_upd_rsp_t                  rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_NEXT,
    C_READ,
    C_WAIT,
    C_WRITE
  } copy_state_e;

  localparam int unsigned LAT_W = $clog2(UPD_RD_LAT + 1);

  copy_state_e                  state_q;
  copy_state_e                  state_d;
  /* verilator lint_off UNUSEDSIGNAL */
  node_job_t                    job_q;  // valid is the start itself
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NODE_PTR_W-1:0] dst_q;
  logic        [     CNT_W-1:0] word_q;  // index in the new array
  logic        [NODE_PTR_W-1:0] rd_addr_q;
  ilx_node_t                    data_q;
  logic        [     LAT_W-1:0] lat_q;
  logic                         err_q;

  // Source of new word j: an old word, or the inserted node.
  logic                         src_is_ins;
  logic        [     CNT_W-1:0] src_index;
  always_comb begin
    src_is_ins = 1'b0;
    src_index  = word_q;
    case (job_q.mode)
      NODE_INSERT: begin
        if (word_q == CNT_W'(job_q.pos)) src_is_ins = 1'b1;
        else if (word_q > CNT_W'(job_q.pos)) src_index = word_q - 1'b1;
      end
      NODE_REMOVE: begin
        if (word_q >= CNT_W'(job_q.pos)) src_index = word_q + 1'b1;
      end
      default: ;
    endcase
  end

  always_comb begin
    state_d = state_q;
    case (state_q)
      C_IDLE:  if (start_i) state_d = C_NEXT;
      C_NEXT: begin
        if (word_q == job_q.new_count) state_d = C_IDLE;
        else if (src_is_ins) state_d = C_WRITE;
        else state_d = C_READ;
      end
      C_READ:  if (ack_i) state_d = C_WAIT;
      C_WAIT:  if (lat_q == '0) state_d = C_WRITE;
      C_WRITE: if (ack_i) state_d = C_NEXT;
      default: state_d = C_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= C_IDLE;
      word_q  <= '0;
      lat_q   <= '0;
      err_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == C_IDLE && start_i) begin
        word_q <= '0;
        err_q  <= 1'b0;
      end
      if (state_q == C_WRITE && ack_i) begin
        word_q <= word_q + 1'b1;
      end
      if (state_q == C_READ && ack_i) begin
        lat_q <= LAT_W'(UPD_RD_LAT - 1);
      end else if (state_q == C_WAIT && lat_q != '0) begin
        lat_q <= lat_q - 1'b1;
      end
      if (state_q == C_WAIT && lat_q == '0 && rsp_i.ecc_uncorr) begin
        err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == C_IDLE && start_i) begin
      job_q <= job_i;
      dst_q <= dst_base_i;
    end
    if (state_q == C_NEXT) begin
      // Blocks are aligned to their size, so base | index is the address.
      rd_addr_q <= job_q.src_base | NODE_PTR_W'(src_index);
      if (src_is_ins) data_q <= ins_word_i;
    end
    if (state_q == C_WAIT && lat_q == '0) begin
      data_q <= rsp_i.data;  // corrected: the copy is written clean
    end
  end

  always_comb begin
    req_o       = '0;
    req_o.valid = (state_q == C_READ) || (state_q == C_WRITE);
    req_o.write = (state_q == C_WRITE);
    req_o.addr  = (state_q == C_WRITE) ? (dst_q | NODE_PTR_W'(word_q)) : rd_addr_q;
    req_o.data  = data_q;
  end

  assign busy_o = (state_q != C_IDLE);
  assign err_o  = err_q;

endmodule
