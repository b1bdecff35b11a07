// Assertions for ilx_em_upd_search: one job per start, requests held until acked, the
// hash port, and the writes of a path in path order (exact-match microarchitecture, Move
// sequencer); a drain writes its way only with the final clear.
`ifndef SYNTHESIS
module ilx_em_upd_search_chk
  import ilx_em_pkg::*;
#(
    parameter int unsigned WAYS = EM_DEF_WAYS
) (
    input logic clk,
    input logic rst_ni,
    input logic ctl_srch_start_i,
    input logic ctl_srch_drain_i,
    input ilx_em_entry_t ctl_srch_entry_i,
    input logic [EM_WAY_W-1:0] ctl_srch_drain_way_i,
    input logic [EM_ROW_W-1:0] ctl_srch_drain_row_i,
    input logic srch_ctl_busy_o,
    input logic srch_ctl_done_o,
    input ilx_em_status_e srch_ctl_status_o,
    input logic srch_ctl_change_o,
    input ilx_em_way_req_t srch_way_req_o[WAYS],
    input logic srch_way_ack_i[WAYS],
    input ilx_em_way_rsp_t srch_way_rsp_i[WAYS],
    // verilator lint_off UNUSEDSIGNAL
    input ilx_em_hash_req_t srch_hash_req_o,  // key and rows: checked by the tests
    input ilx_em_hash_rsp_t srch_hash_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic move_start  // internal: the search is over, a path executes
);
  localparam int unsigned WIDX_W = $clog2(WAYS);  // way index into the port arrays
  localparam int unsigned EMPTY_LOG = 16;  // empty rows a search can read: its end and read-ahead

  typedef struct packed {
    logic [EM_WAY_W-1:0] way;
    logic [EM_ROW_W-1:0] row;
  } loc_t;

  logic job_open;
  logic moving;
  logic job_drain;
  ilx_em_entry_t job_entry;
  loc_t job_drain_loc;
  logic wrote;  // a write of this job was performed
  logic src_valid;  // the source of the last copy, not yet overwritten
  loc_t src_loc;
  logic final_done;  // the new key or drained entry is written
  logic clear_done;  // the job's last write is performed
  // re-reads not yet consumed by their copy: the next re-read may finish before the write
  loc_t reread_loc[2];
  ilx_em_entry_t reread_data[2];
  logic [1:0] reread_push;
  logic [1:0] reread_pop;
  logic [WIDX_W-1:0] reread_way_d1;
  logic [WIDX_W-1:0] reread_way_d2;
  logic reread_slot_d1;
  logic reread_slot_d2;
  logic reread_d1;
  logic reread_d2;
  logic wr_copy;
  loc_t empty_log[EMPTY_LOG];
  logic [4:0] empty_count;
  logic [EM_ROW_W-1:0] search_row_d1[WAYS];
  logic [EM_ROW_W-1:0] search_row_d2[WAYS];
  logic search_rd_d1[WAYS];
  logic search_rd_d2[WAYS];

  // the write performed this cycle, if any (the sequencer keeps one in flight)
  logic wr_fire;
  logic [3:0] wr_count;
  loc_t wr_loc;
  ilx_em_entry_t wr_data;
  logic wr_in_log;

  always_comb begin
    wr_fire  = 1'b0;
    wr_count = '0;
    wr_loc   = '0;
    wr_data  = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (srch_way_req_o[w].valid && srch_way_req_o[w].write && srch_way_ack_i[w]) begin
        wr_fire  = 1'b1;
        wr_count = wr_count + 4'd1;
        wr_loc   = '{way: EM_WAY_W'(w), row: srch_way_req_o[w].row};
        wr_data  = srch_way_req_o[w].data;
      end
    end
    wr_copy   = wr_data.valid && wr_data != job_entry;
    wr_in_log = 1'b0;
    for (int i = 0; i < EMPTY_LOG; i++) begin
      if (5'(i) < empty_count && empty_log[i] == wr_loc) wr_in_log = 1'b1;
    end
  end

  // Job and path tracking
  always_ff @(posedge clk or negedge rst_ni) begin
    logic [4:0] log_index;
    if (!rst_ni) begin
      job_open       <= 1'b0;
      moving         <= 1'b0;
      job_drain      <= 1'b0;
      job_entry      <= '0;
      job_drain_loc  <= '0;
      wrote          <= 1'b0;
      src_valid      <= 1'b0;
      src_loc        <= '0;
      final_done     <= 1'b0;
      clear_done     <= 1'b0;
      empty_count    <= '0;
      reread_d1      <= 1'b0;
      reread_d2      <= 1'b0;
      reread_way_d1  <= '0;
      reread_way_d2  <= '0;
      reread_loc     <= '{default: '0};
      reread_data[0] <= '0;
      reread_data[1] <= '0;
      reread_push    <= '0;
      reread_pop     <= '0;
      reread_slot_d1 <= 1'b0;
      reread_slot_d2 <= 1'b0;
      for (int i = 0; i < EMPTY_LOG; i++) empty_log[i] <= '0;
      for (int w = 0; w < WAYS; w++) begin
        search_rd_d1[w]  <= 1'b0;
        search_rd_d2[w]  <= 1'b0;
        search_row_d1[w] <= '0;
        search_row_d2[w] <= '0;
      end
    end else begin
      if (ctl_srch_start_i) begin
        job_open      <= 1'b1;
        job_drain     <= ctl_srch_drain_i;
        job_entry     <= ctl_srch_entry_i;
        job_drain_loc <= '{way: ctl_srch_drain_way_i, row: ctl_srch_drain_row_i};
        wrote         <= 1'b0;
        src_valid     <= 1'b0;
        final_done    <= 1'b0;
        clear_done    <= 1'b0;
      end
      if (srch_ctl_done_o) begin
        job_open <= 1'b0;
        moving   <= 1'b0;
      end
      if (move_start) moving <= 1'b1;
      // search reads: log the rows found empty
      for (int w = 0; w < WAYS; w++) begin
        search_rd_d1[w] <= !moving && srch_way_req_o[w].valid && !srch_way_req_o[w].write &&
                           srch_way_ack_i[w];
        search_row_d1[w] <= srch_way_req_o[w].row;
        search_rd_d2[w] <= search_rd_d1[w];
        search_row_d2[w] <= search_row_d1[w];
      end
      log_index = ctl_srch_start_i ? '0 : empty_count;  // several banks may answer at once
      for (int w = 0; w < WAYS; w++) begin
        if (search_rd_d2[w] && !srch_way_rsp_i[w].ecc_uncorr && !srch_way_rsp_i[w].data.valid &&
            log_index < 5'(EMPTY_LOG)) begin
          empty_log[log_index[3:0]] <= '{way: EM_WAY_W'(w), row: search_row_d2[w]};
          log_index = log_index + 5'd1;
        end
      end
      empty_count <= log_index;
      // move re-reads: source and data of the next copy
      reread_d1   <= 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        if (moving && srch_way_req_o[w].valid && !srch_way_req_o[w].write &&
            srch_way_ack_i[w]) begin
          reread_d1 <= 1'b1;
          reread_way_d1 <= WIDX_W'(w);
          reread_slot_d1 <= reread_push[0];
          reread_loc[reread_push[0]] <= '{way: EM_WAY_W'(w), row: srch_way_req_o[w].row};
          reread_push <= reread_push + 2'd1;
        end
      end
      reread_d2      <= reread_d1;
      reread_way_d2  <= reread_way_d1;
      reread_slot_d2 <= reread_slot_d1;
      if (reread_d2) reread_data[reread_slot_d2] <= srch_way_rsp_i[reread_way_d2].data;
      if (wr_fire && wr_copy) reread_pop <= reread_pop + 2'd1;
      if (ctl_srch_start_i) begin
        reread_push <= '0;
        reread_pop  <= '0;
      end
      if (wr_fire) begin
        wrote <= 1'b1;
        if (wr_copy) begin
          src_valid <= 1'b1;  // a copy: its source is the oldest re-read not yet copied
          src_loc   <= reread_loc[reread_pop[0]];
        end else begin
          src_valid <= 1'b0;
        end
        if (wr_data.valid && wr_data == job_entry) final_done <= 1'b1;
        if (!wr_data.valid) clear_done <= 1'b1;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  a_start_idle :
  assert property (ctl_srch_start_i |-> !job_open)
  else $error("search started while a job is open");

  a_done_once :
  assert property (srch_ctl_done_o |-> job_open && !ctl_srch_start_i)
  else $error("done without an open job");

  a_busy :
  assert property (job_open |-> srch_ctl_busy_o)
  else $error("busy low inside a job");

  a_status :
  assert property (srch_ctl_done_o |-> srch_ctl_status_o inside {EM_ST_OK, EM_ST_TABLE_FULL,
                                                                 EM_ST_ECC_ERROR})
  else $error("status outside OK, TABLE_FULL, ECC_ERROR");

  a_ok_complete :
  assert property (srch_ctl_done_o && srch_ctl_status_o == EM_ST_OK |->
                   final_done && (!job_drain || clear_done))
  else $error("OK before the path's last write");

  a_full_no_write :
  assert property (srch_ctl_done_o && srch_ctl_status_o == EM_ST_TABLE_FULL |-> !wrote)
  else $error("TABLE_FULL after a write");

  a_ecc_no_copy_left :
  assert property (srch_ctl_done_o && srch_ctl_status_o == EM_ST_ECC_ERROR |-> !src_valid)
  else $error("ECC_ERROR with a copied entry left in two rows");

  a_hash_busy :
  assert property (srch_hash_req_o.valid |-> srch_ctl_busy_o)
  else $error("hash request outside a job");

  a_hash_rsp :
  assert property (srch_hash_req_o.valid |=> srch_hash_rsp_i.valid && srch_hash_rsp_i.id == $past(
      srch_hash_req_o.id
  ))
  else $error("hash response missing or with another id");

  a_reread_depth :
  assert property (2'(reread_push - reread_pop) <= 2'd2)
  else $error("more than two re-reads ahead of their copies");

  a_one_write :
  assert property (wr_count <= 4'd1)
  else $error("two path writes at one edge");

  a_write_in_job :
  assert property (wr_fire |-> job_open && moving && !clear_done)
  else $error("write outside a path or after its last write");

  // each copy's destination is the previous copy's source; the first an empty row read
  a_path_order :
  assert property (wr_fire && !(job_drain && wr_loc == job_drain_loc) |->
                   (src_valid ? wr_loc == src_loc : (!wrote && wr_in_log)))
  else $error("write at %0d/%0d out of path order", wr_loc.way, wr_loc.row);

  a_copy_data :
  assert property (wr_fire && wr_data.valid && wr_data != job_entry |->
                   wr_data == reread_data[reread_pop[0]] && reread_push != reread_pop)
  else $error("copy data is not the entry re-read");

  a_drain_way :
  assert property (wr_fire && job_drain && wr_loc.way == job_drain_loc.way |->
                   wr_loc == job_drain_loc && !wr_data.valid && final_done)
  else $error("drain writes its way other than the final clear");

  for (genvar w = 0; w < WAYS; w++) begin : g_bank
    // last value kept here: Verilator's $stable in a generate loop misreads struct arrays
    ilx_em_way_req_t req;
    ilx_em_way_req_t req_last;
    logic            req_waiting;
    assign req = srch_way_req_o[w];
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        req_waiting <= 1'b0;
        req_last    <= '0;
      end else begin
        req_waiting <= req.valid && !srch_way_ack_i[w];
        req_last    <= req;
      end
    end

    a_req_held :
    assert property (req_waiting |-> req == req_last)
    else $error("way %0d request changed before its ack", w);

    a_req_in_job :
    assert property (srch_way_req_o[w].valid |-> srch_ctl_busy_o)
    else $error("way %0d request outside a job", w);

    a_no_read_drained :
    assert property (srch_way_req_o[w].valid && !srch_way_req_o[w].write && job_drain && job_open
                     |-> EM_WAY_W'(w) != job_drain_loc.way)
    else $error("drain reads its own way");
  end

  a_change :
  assert property (srch_ctl_change_o |-> wr_fire && !job_drain && wr_data == job_entry)
  else $error("change outside the insert's final write");

endmodule

bind ilx_em_upd_search ilx_em_upd_search_chk #(.WAYS(WAYS)) u_search_chk (.*);
`endif
