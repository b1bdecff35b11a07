// Move sequencer of ilx_em_upd_search: executes a displacement path from its empty end
// (exact-match microarchitecture, Move sequencer), one copy at a time, each source
// re-read and re-hashed before it is written into its destination.
module ilx_em_upd_move
  import ilx_pkg::*;
  import ilx_em_pkg::*;
#(
    parameter  int unsigned EM_ROWS = EM_DEF_ROWS,
    parameter  int unsigned WAYS    = EM_DEF_WAYS,
    localparam int unsigned ROW_W   = $clog2(EM_ROWS),
    localparam int unsigned WIDX_W  = $clog2(WAYS)  // way index into the port arrays
) (
    input logic clk,
    input logic rst_ni,
    input logic start_i,  // path and job fields valid
    input logic drain_i,
    input ilx_em_entry_t entry_i,  // new key (insert), drained entry
    input logic [EM_WAY_W-1:0] drain_way_i,
    input logic [ROW_W-1:0] drain_row_i,
    // path[0] level 1 .. path[end_i] the empty node; held for the whole move
    input logic [EM_WAY_W-1:0] path_way_i[EM_MAX_DEPTH],
    input logic [ROW_W-1:0] path_row_i[EM_MAX_DEPTH],
    input logic [EM_DEPTH_W-1:0] path_end_i,
    // way ports (the search's own requests are idle while a move runs)
    output ilx_em_way_req_t move_way_req_o[WAYS],
    input logic srch_way_ack_i[WAYS],
    input ilx_em_way_rsp_t srch_way_rsp_i[WAYS],
    // re-hash of a re-read entry through the search's hash request register
    output logic move_hash_valid_o,
    output ilx_em_hkey_t move_hash_hkey_o,
    input logic move_hash_rsp_valid_i,
    input ilx_em_rows_t move_hash_rows_i,
    output logic move_done_o,  // one-cycle pulse, fields below
    output ilx_em_status_e move_status_o,  // EM_ST_OK or EM_ST_ECC_ERROR
    output logic [EM_WAY_W-1:0] move_way_o,
    output logic [EM_ROW_W-1:0] move_row_o,
    output logic move_change_o  // insert: final write acked now
);
  typedef enum logic [3:0] {
    M_IDLE,
    M_READ,        // re-read of path[src]
    M_READ_WAIT,
    M_CHECK,       // readable and valid: hash it
    M_HASH_WAIT,
    M_WRITE,       // copy path[src] into path[src + 1]
    M_FINAL,       // new key or drained entry into path[0]
    M_FINAL_WAIT,
    M_CLEAR,       // drain: the old row in way d
    M_CLEAR_WAIT,
    M_ERROR,       // the source of the last copy is cleared
    M_ERROR_WAIT,
    M_DONE
  } move_state_e;

  typedef struct packed {
    logic                valid;
    logic [EM_WAY_W-1:0] way;
    logic [ROW_W-1:0]    row;
  } move_rd_t;

  typedef struct packed {
    logic                valid;
    logic [EM_WAY_W-1:0] way;
    logic [ROW_W-1:0]    row;
    ilx_em_entry_t       data;
  } move_wr_t;

  move_state_e state_q;
  logic [EM_DEPTH_W-1:0] src_q;  // path level of the entry being moved
  logic copied_q;  // a copy was issued whose source is not yet overwritten
  move_rd_t rd_q;
  move_wr_t wr_q;
  logic rd_ack_d1_q;
  logic rd_ack_d2_q;  // read data on the port this cycle
  ilx_em_entry_t reread_q;
  logic reread_uncorr_q;
  ilx_em_status_e status_q;
  logic [EM_WAY_W-1:0] result_way_q;
  logic [ROW_W-1:0] result_row_q;

  logic [EM_WAY_W-1:0] src_way;
  logic [ROW_W-1:0] src_row;
  logic [EM_WAY_W-1:0] dst_way;
  logic [ROW_W-1:0] dst_row;
  logic rd_ack;
  logic wr_ack;
  logic hash_match;
  logic read_blocked;

  assign src_way = path_way_i[src_q];
  assign src_row = path_row_i[src_q];
  assign dst_way = path_way_i[src_q+EM_DEPTH_W'(1)];
  assign dst_row = path_row_i[src_q+EM_DEPTH_W'(1)];
  assign rd_ack = rd_q.valid && srch_way_ack_i[rd_q.way[WIDX_W-1:0]];
  assign wr_ack = wr_q.valid && srch_way_ack_i[wr_q.way[WIDX_W-1:0]];
  assign hash_match = move_hash_rows_i[dst_way][ROW_W-1:0] == dst_row;
  // one request per bank: a re-read waits behind a write still pending on its bank
  assign read_blocked = wr_q.valid && (wr_q.way == src_way);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      move_way_req_o[w] = '0;
      if (rd_q.valid && rd_q.way == EM_WAY_W'(w)) begin
        move_way_req_o[w].valid = 1'b1;
        move_way_req_o[w].row   = EM_ROW_W'(rd_q.row);
      end else if (wr_q.valid && wr_q.way == EM_WAY_W'(w)) begin
        move_way_req_o[w].valid = 1'b1;
        move_way_req_o[w].write = 1'b1;
        move_way_req_o[w].row   = EM_ROW_W'(wr_q.row);
        move_way_req_o[w].data  = wr_q.data;
      end
    end
  end

  assign move_hash_valid_o = (state_q == M_CHECK) && !reread_uncorr_q && reread_q.valid;
  assign move_hash_hkey_o = '{
          kind: reread_q.kind,
          table_id: reread_q.table_id,
          value: reread_q.value
      };
  assign move_change_o = (state_q == M_FINAL_WAIT) && wr_ack && !drain_i;
  assign move_done_o = (state_q == M_DONE);
  assign move_status_o = status_q;
  assign move_way_o = result_way_q;
  assign move_row_o = EM_ROW_W'(result_row_q);

  // Sequence
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= M_IDLE;
      src_q        <= '0;
      copied_q     <= 1'b0;
      status_q     <= EM_ST_OK;
      result_way_q <= '0;
      result_row_q <= '0;
    end else begin
      unique case (state_q)
        M_IDLE: begin
          if (start_i) begin
            copied_q <= 1'b0;
            if (path_end_i == '0) begin
              state_q <= M_FINAL;  // drain into an empty level-1 row: no copy
            end else begin
              src_q   <= path_end_i - EM_DEPTH_W'(1);
              state_q <= M_READ;
            end
          end
        end
        M_READ:       if (!read_blocked) state_q <= M_READ_WAIT;
        M_READ_WAIT:  if (rd_ack_d2_q) state_q <= M_CHECK;
        M_CHECK:      state_q <= move_hash_valid_o ? M_HASH_WAIT : M_ERROR;
        M_HASH_WAIT:  if (move_hash_rsp_valid_i) state_q <= hash_match ? M_WRITE : M_ERROR;
        M_WRITE: begin
          if (!wr_q.valid) begin  // the previous copy is performed: path order
            copied_q <= 1'b1;
            if (src_q == '0) begin
              state_q <= M_FINAL;
            end else begin
              src_q   <= src_q - EM_DEPTH_W'(1);
              state_q <= M_READ;
            end
          end
        end
        M_FINAL:      if (!wr_q.valid) state_q <= M_FINAL_WAIT;
        M_FINAL_WAIT: begin
          if (wr_ack) begin
            state_q <= drain_i ? M_CLEAR : M_DONE;
            status_q <= EM_ST_OK;
            result_way_q <= path_way_i[0];
            result_row_q <= path_row_i[0];
          end
        end
        M_CLEAR:      state_q <= M_CLEAR_WAIT;
        M_CLEAR_WAIT: if (wr_ack) state_q <= M_DONE;
        M_ERROR: begin
          if (!wr_q.valid) begin
            status_q     <= EM_ST_ECC_ERROR;
            result_way_q <= src_way;
            result_row_q <= src_row;
            state_q      <= copied_q ? M_ERROR_WAIT : M_DONE;
          end
        end
        M_ERROR_WAIT: if (wr_ack) state_q <= M_DONE;
        M_DONE:       state_q <= M_IDLE;
        default:      state_q <= M_IDLE;
      endcase
    end
  end

  // Re-read request, held until acked; its data EM_UPD_RD_LAT cycles after the ack
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q        <= '0;
      rd_ack_d1_q <= 1'b0;
      rd_ack_d2_q <= 1'b0;
    end else begin
      if (state_q == M_READ && !read_blocked) begin
        rd_q <= '{valid: 1'b1, way: src_way, row: src_row};
      end else if (rd_ack) begin
        rd_q.valid <= 1'b0;
      end
      rd_ack_d1_q <= rd_ack;
      rd_ack_d2_q <= rd_ack_d1_q;
    end
  end

  // Response registered before its check and hash
  always_ff @(posedge clk) begin
    if (rd_ack_d2_q) begin
      reread_q        <= srch_way_rsp_i[rd_q.way[WIDX_W-1:0]].data;
      reread_uncorr_q <= srch_way_rsp_i[rd_q.way[WIDX_W-1:0]].ecc_uncorr;
    end
  end

  // Write request, held until acked: copies, the final write, the clears
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else begin
      if (state_q == M_WRITE && !wr_q.valid) begin
        wr_q <= '{valid: 1'b1, way: dst_way, row: dst_row, data: reread_q};
      end else if (state_q == M_FINAL && !wr_q.valid) begin
        wr_q <= '{valid: 1'b1, way: path_way_i[0], row: path_row_i[0], data: entry_i};
      end else if (state_q == M_CLEAR) begin
        wr_q <= '{valid: 1'b1, way: drain_way_i, row: drain_row_i, data: '0};
      end else if (state_q == M_ERROR && !wr_q.valid && copied_q) begin
        wr_q <= '{valid: 1'b1, way: dst_way, row: dst_row, data: '0};
      end else if (wr_ack) begin
        wr_q.valid <= 1'b0;
      end
    end
  end

endmodule
