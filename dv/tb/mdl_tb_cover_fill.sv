// Cover points of fills, snoops, store order, the retry queue, ID limits, errors and reset
module mdl_tb_cover_fill
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF,
    localparam int unsigned BUSY_W       = $clog2(MSHR_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Core ports
    input logic     [NUM_LD_PORTS-1:0] ld_req_valid_i,
    input logic     [NUM_LD_PORTS-1:0] ld_req_ready_o,
    input logic     [NUM_ST_PORTS-1:0] st_req_valid_i,
    input logic     [NUM_ST_PORTS-1:0] st_req_ready_o,
    input st_req_t  [NUM_ST_PORTS-1:0] st_req_i,
    input logic     [NUM_ST_PORTS-1:0] st_resp_valid_o,
    input st_resp_t [NUM_ST_PORTS-1:0] st_resp_o,

    // Link and APB
    input logic                       req_valid_o,
    input logic                       req_ready_i,
    input req_flit_t                  req_o,
    input logic                       rsp_valid_i,
    input logic                       rsp_ready_o,
    input rsp_flit_t                  rsp_i,
    input logic                       snp_valid_i,
    input logic                       snp_ready_o,
    input logic                       srsp_valid_o,
    input logic                       srsp_ready_i,
    input logic                       psel_i,
    input logic                       penable_i,
    input logic                       pwrite_i,
    input logic      [APB_ADDR_W-1:0] paddr_i,
    input logic      [APB_DATA_W-1:0] pwdata_i,
    input logic                       pready_o,

    // Between the units
    input cfg_t                             cfg,
    input m_s3_t                            m_s3,
    input m_act_t                           m_fill_act,
    input m_act_t                           m_snp_act,
    input victim_t                          victim,
    input logic                             fill_valid,
    input logic                             fill_ready,
    input fill_beat_t                       fill_beat,
    input mshr_cmd_t                        fill_claim,
    input mshr_idx_t                        view_idx,
    input mshr_view_t                       view,
    input pend_st_t                         pend_st,
    input wb_event_t                        wb_snp_mark,
    input logic                             wb_snp_sent,
    input rq_push_t    [NUM_MISS_PORTS-1:0] rq_push,
    input logic        [        RQ_IDX_W:0] rq_free_cnt,
    input id_event_t                        id_done,
    input line_event_t                      wb_release,
    input logic        [            ID_W:0] untracked_cnt,

    // Inside the MSHR file and the pipe
    input logic [BUSY_W-1:0] mshr_busy,
    input logic [    ID_W:0] prefetch_ids,
    input logic              retry_state
);

  `include "mdl_assert.svh"

  localparam int unsigned RESP_DELAY = 5;

  // Data responses seen by the fill unit, by line. At most one read of a line is outstanding,
  // so the last response taken for a line is the one whose pass comes next.
  bit   line_error [line_t];
  bit   line_poison[line_t];
  logic beat_taken;
  logic s3_error;
  logic s3_poison;

  assign beat_taken = fill_valid && fill_ready;

  always @(posedge clk_i) begin
    if (beat_taken && !fill_beat.flit.beat) begin
      line_error[fill_beat.flit.line]  = fill_beat.flit.error;
      line_poison[fill_beat.flit.line] = fill_beat.flit.poison != '0;
    end else if (beat_taken && fill_beat.flit.poison != '0) begin
      line_poison[fill_beat.flit.line] = 1'b1;
    end
  end

  always_comb begin
    s3_error  = line_error.exists(m_s3.line) ? line_error[m_s3.line] : 1'b0;
    s3_poison = line_poison.exists(m_s3.line) ? line_poison[m_s3.line] : 1'b0;
  end

  // Fill pass in S3
  logic fill_s3;
  logic fill_decided;
  logic fill_release_pass;
  logic set_parity_bad;
  logic set_has_lost;
  logic fill_writes;
  logic fill_dropped;
  logic only_dirty_wb_full;
  logic merged_with_store;

  assign fill_s3 = m_s3.valid && (m_s3.kind == MOP_FILL);
  assign fill_decided = fill_s3 && !m_fill_act.replay;
  assign fill_release_pass = m_fill_act.release_line && !m_fill_act.tag_wr && !m_fill_act.wr_line;
  assign set_parity_bad = (tag_parity_bad(m_s3.ways) | state_parity_bad(m_s3.ways)) != '0;
  assign fill_writes = m_fill_act.tag_wr || m_fill_act.wr_line || m_fill_act.rd_line;
  assign fill_dropped = fill_decided && !fill_release_pass && !fill_writes && !fill_claim.valid;
  assign only_dirty_wb_full = !m_s3.hit && victim.found && victim.dirty && !victim.clean_found
                           && !victim.wb_free;
  assign merged_with_store = view.valid && (view.num_loads != '0) && pend_st.valid
                          && (pend_st.entry == view_idx);

  always_comb begin
    set_has_lost = 1'b0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      set_has_lost = set_has_lost || m_s3.ways[way].state.lost;
    end
  end

  // Fill outcomes
  `MDL_COVER(cp_fill_install, fill_decided && m_fill_act.wr_line && !m_s3.hit)

  `MDL_COVER(cp_fill_merge_upgrade, fill_decided && m_s3.hit && m_fill_act.tag_wr)

  // An untracked fill that finds no entry and writes nothing, without an error to explain it
  `MDL_COVER(cp_fill_drop, fill_dropped && !s3_error && !set_has_lost)

  `MDL_COVER(cp_fill_uninstalled, fill_decided && fill_release_pass)

  `MDL_COVER(cp_dirty_victim_wb_full, fill_s3 && !fill_release_pass && only_dirty_wb_full)

  `MDL_COVER(cp_error_response_merged,
             fill_decided && !fill_release_pass && s3_error && merged_with_store)

  `MDL_COVER(cp_poison_install, fill_decided && m_fill_act.wr_line && s3_poison && !s3_error)

  // Snoops
  logic snoop_s3;

  assign snoop_s3 = m_s3.valid && (m_s3.kind == MOP_SNOOP) && !m_snp_act.replay;

  // The array copy is read instead when a CBO.CLEAN left the line dirty again
  `MDL_COVER(cp_snoop_wb_unsent,
             snoop_s3 && wb_snp_mark.valid && !m_snp_act.rd_line && !wb_snp_sent)

  `MDL_COVER(cp_snoop_wb_sent, snoop_s3 && wb_snp_mark.valid && !m_snp_act.rd_line && wb_snp_sent)

  // READ_UNIQUE requests outstanding, by ID, from the header to the first response flit
  logic        [NUM_IDS-1:0] unique_out_q;
  line_t       [NUM_IDS-1:0] unique_line_q;
  logic                      unique_to_s3;
  way_t                      hit_way;
  line_state_t               hit_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unique_out_q <= '0;
    end else begin
      if (rsp_valid_i && rsp_ready_o && !rsp_i.beat) begin
        unique_out_q[rsp_i.id] <= 1'b0;
      end
      if (req_valid_o && req_ready_i && req_o.hdr_valid && (req_o.hdr_op == REQ_READ_UNIQUE)) begin
        unique_out_q[req_o.hdr_id]  <= 1'b1;
        unique_line_q[req_o.hdr_id] <= req_o.hdr_line;
      end
    end
  end

  always_comb begin
    unique_to_s3 = 1'b0;
    for (int unsigned id = 0; id < NUM_IDS; id++) begin
      unique_to_s3 = unique_to_s3 || (unique_out_q[id] && (unique_line_q[id] == m_s3.line));
    end
    hit_way   = m_s3.hit_way;
    hit_state = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (hit_way == way_t'(way)) begin
        hit_state = m_s3.ways[way].state;
      end
    end
  end

  // SnpUnique is the only snoop that invalidates a line in S
  logic shared_dropped;

  assign shared_dropped = m_s3.hit && hit_state.valid && !hit_state.writable && m_snp_act.tag_wr
                       && !m_snp_act.tag_val.state.valid;

  `MDL_COVER(cp_snoop_upgrade, snoop_s3 && shared_dropped && unique_to_s3)

  // Store order
  logic [NUM_ST_PORTS-1:0]                               restart_taken;
  logic [NUM_ST_PORTS-1:0][RESP_DELAY-1:0]               restart_due_q;
  logic [NUM_ST_PORTS-1:0][RESP_DELAY-1:0][ST_TAG_W-1:0] restart_tag_q;
  logic [NUM_ST_PORTS-1:0]                               restart_retried;

  always_comb begin
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      restart_taken[port] = st_req_valid_i[port] && st_req_ready_o[port] && st_req_i[port].restart
                         && (st_req_i[port].op != ST_OP_RFO) && retry_state;
      restart_retried[port] = restart_due_q[port][RESP_DELAY-1] && st_resp_valid_o[port]
                           && (st_resp_o[port].status == STATUS_RETRY)
                           && (st_resp_o[port].tag == restart_tag_q[port][RESP_DELAY-1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_due_q <= '0;
      restart_tag_q <= '0;
    end else begin
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        restart_due_q[port] <= {restart_due_q[port][RESP_DELAY-2:0], restart_taken[port]};
        restart_tag_q[port] <= {restart_tag_q[port][RESP_DELAY-2:0], st_req_i[port].tag};
      end
    end
  end

  `MDL_COVER(cp_store_retry_state, !retry_state ##1 retry_state)

  `MDL_COVER(cp_restart, (restart_taken != '0) ##1 !retry_state)

  `MDL_COVER(cp_restart_repeat, restart_retried != '0)

  // Retry queue. A wait counts only when its event has not already happened, as the queue
  // checks at the push.
  id_event_t                        id_done_q;
  line_event_t                      release_q;
  logic        [NUM_MISS_PORTS-1:0] push_wait_id;
  logic        [NUM_MISS_PORTS-1:0] push_wait_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_done_q <= '0;
      release_q <= '0;
    end else begin
      id_done_q <= id_done;
      release_q <= wb_release;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      push_wait_id[port] = rq_push[port].valid && (rq_push[port].entry.wait_kind == WAIT_ID)
          && !(id_done.valid && (id_done.id == rq_push[port].entry.wait_id))
          && !(id_done_q.valid && (id_done_q.id == rq_push[port].entry.wait_id));
      push_wait_line[port] = rq_push[port].valid && (rq_push[port].entry.wait_kind == WAIT_LINE)
          && !(release_q.valid && (release_q.line == line_of(rq_push[port].entry.op.paddr)));
    end
  end

  `MDL_COVER(cp_rq_full, rq_free_cnt == '0)

  `MDL_COVER(cp_rq_wait_id, push_wait_id != '0)

  `MDL_COVER(cp_rq_wait_line, push_wait_line != '0)

  // ID limits
  `MDL_COVER(cp_id_limit, prefetch_ids >= (ID_W + 1)'(WB_ID_BASE - MSHR_ENTRIES))

  `MDL_COVER(cp_untracked_limit, untracked_cnt == (ID_W + 1)'(UNTRACKED_MAX))

  `MDL_COVER(cp_untracked_over_32, untracked_cnt > (ID_W + 1)'(UNTRACKED_MAX))

  // MODE written with a new value while entries are busy
  logic mode_write;

  assign mode_write = psel_i && penable_i && pwrite_i && pready_o && (paddr_i == REG_MODE)
                   && (pwdata_i[1:0] != cfg.mode);

  `MDL_COVER(cp_mode_change_busy, mode_write && (mshr_busy != '0))

  // Reset. Both points look across the reset, so neither is disabled by it.
  logic transfer;

  assign transfer = (ld_req_valid_i & ld_req_ready_o) != '0
                 || (st_req_valid_i & st_req_ready_o) != '0
                 || (req_valid_o && req_ready_i) || (rsp_valid_i && rsp_ready_o)
                 || (snp_valid_i && snp_ready_o) || (srsp_valid_o && srsp_ready_i)
                 || (psel_i && penable_i && pready_o);

  cp_reset_busy :
  cover property (@(posedge clk_i) rst_ni && (mshr_busy == BUSY_W'(MSHR_ENTRIES)) ##1 !rst_ni);

  cp_first_cycle :
  cover property (@(posedge clk_i) !rst_ni ##1 rst_ni ##1 transfer);

endmodule

bind mdl_l1d mdl_tb_cover_fill #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_cover_fill (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ld_req_valid_i (ld_req_valid_i),
    .ld_req_ready_o (ld_req_ready_o),
    .st_req_valid_i (st_req_valid_i),
    .st_req_ready_o (st_req_ready_o),
    .st_req_i       (st_req_i),
    .st_resp_valid_o(st_resp_valid_o),
    .st_resp_o      (st_resp_o),
    .req_valid_o    (req_valid_o),
    .req_ready_i    (req_ready_i),
    .req_o          (req_o),
    .rsp_valid_i    (rsp_valid_i),
    .rsp_ready_o    (rsp_ready_o),
    .rsp_i          (rsp_i),
    .snp_valid_i    (snp_valid_i),
    .snp_ready_o    (snp_ready_o),
    .srsp_valid_o   (srsp_valid_o),
    .srsp_ready_i   (srsp_ready_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pready_o       (pready_o),
    .cfg            (cfg),
    .m_s3           (m_s3),
    .m_fill_act     (m_fill_act),
    .m_snp_act      (m_snp_act),
    .victim         (victim),
    .fill_valid     (fill_valid),
    .fill_ready     (fill_ready),
    .fill_beat      (fill_beat),
    .fill_claim     (fill_claim),
    .view_idx       (view_idx),
    .view           (view),
    .pend_st        (pend_st),
    .wb_snp_mark    (wb_snp_mark),
    .wb_snp_sent    (wb_snp_sent),
    .rq_push        (rq_push),
    .rq_free_cnt    (rq_free_cnt),
    .id_done        (id_done),
    .wb_release     (wb_release),
    .untracked_cnt  (untracked_cnt),
    .mshr_busy      (u_mshr.u_decide.busy_i),
    .prefetch_ids   (u_mshr.u_decide.prefetch_ids_i),
    .retry_state    (u_pipe.retry_q)
);
