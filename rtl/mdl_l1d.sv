// Meadowlands-L1D: 48 KB 12-way coherent L1 data cache.
// The lanes in mdl_pipe own every tag and data access. Misses are decided by
// mdl_mshr and the retry queue, fills, snoops, scrubs and repairs reach the
// arrays only through the maintenance lane, and mdl_link carries requests and
// responses to the home node. mdl_pf feeds prefetches into free load-lane
// slots, mdl_amo performs atomics and CBOs handed over by the store lanes, and
// mdl_ras collects errors and owns the error registers.
module mdl_l1d
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_amo_pkg::*;
#(
    parameter int unsigned NUM_SETS         = NUM_SETS_DEF,
    parameter int unsigned MSHR_ENTRIES     = MSHR_ENTRIES_DEF,
    parameter int unsigned RQ_ENTRIES       = RQ_ENTRIES_DEF,
    parameter int unsigned PFQ_ENTRIES      = PFQ_ENTRIES_DEF,
    parameter int unsigned PF_DELTA_ENTRIES = PF_DELTA_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Load ports
    input  logic     [NUM_LD_PORTS-1:0] ld_req_valid_i,
    output logic     [NUM_LD_PORTS-1:0] ld_req_ready_o,
    input  ld_req_t  [NUM_LD_PORTS-1:0] ld_req_i,
    output logic     [NUM_LD_PORTS-1:0] ld_resp_valid_o,
    output ld_resp_t [NUM_LD_PORTS-1:0] ld_resp_o,

    // TLB ports
    output logic      [NUM_LD_PORTS-1:0] tlb_req_valid_o,
    output tlb_req_t  [NUM_LD_PORTS-1:0] tlb_req_o,
    input  tlb_resp_t [NUM_LD_PORTS-1:0] tlb_resp_i,

    // Store ports
    input  logic     [NUM_ST_PORTS-1:0] st_req_valid_i,
    output logic     [NUM_ST_PORTS-1:0] st_req_ready_o,
    input  st_req_t  [NUM_ST_PORTS-1:0] st_req_i,
    output logic     [NUM_ST_PORTS-1:0] st_resp_valid_o,
    output st_resp_t [NUM_ST_PORTS-1:0] st_resp_o,

    // Line release
    output logic  rel_valid_o,
    output line_t rel_line_o,

    // Request channel
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output req_flit_t req_o,
    input  logic      req_credit_i,

    // Response channel
    input  logic      rsp_valid_i,
    output logic      rsp_ready_o,
    input  rsp_flit_t rsp_i,

    // Snoop channel
    input  logic      snp_valid_i,
    output logic      snp_ready_o,
    input  snp_flit_t snp_i,
    output logic      snp_credit_o,

    // Snoop response channel
    output logic       srsp_valid_o,
    input  logic       srsp_ready_i,
    output srsp_flit_t srsp_o,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    output logic irq_o
);

  // Configuration and events
  cfg_t                                                           cfg;
  perf_evt_t                                                      pipe_perf;
  perf_evt_t                                                      mshr_perf;
  perf_evt_t                                                      pf_perf;
  perf_evt_t                                                      perf;
  inj_t                                                           inj;
  logic                                                           inj_done;
  logic                                                           arr_inj_done;
  logic                                                           mshr_inj_done;
  logic                                                           rq_inj_done;
  logic                                                           fill_inj_done;
  logic                                                           wb_inj_done;

  // Prefetcher
  pf_train_t                   [  NUM_LD_PORTS-1:0]               pf_train;
  logic                                                           pf_valid;
  logic                                                           pf_ready;
  mem_op_t                                                        pf_op;
  logic                        [  NUM_LD_PORTS-1:0]               pf_force;
  logic                                                           pf_room;
  pf_fill_t                                                       pf_fill;

  // Error unit
  ras_data_evt_t               [NUM_CORE_LANES-1:0]               ras_data_evt;
  ras_data_evt_t                                                  amo_data_evt;
  word_err_t                   [  NUM_LD_PORTS-1:0]               fill_word_evt;
  word_err_t                                                      fill_merge_evt;
  word_err_t                                                      wb_word_evt;
  word_err_t                                                      snp_word_evt;
  ras_par_evt_t                [NUM_CORE_LANES-1:0]               ras_par_evt;
  ras_entry_evt_t                                                 mshr_ras_par;
  ras_entry_evt_t                                                 rq_ras_par;
  m_req_t                                                         m_ras_req;
  logic                                                           m_ras_ready;
  m_act_t                                                         m_ras_act;
  ras_scrub_wr_t                                                  m_scrub;
  logic                                                           m_scrub_gnt;
  id_event_t                                                      wd_retire;
  id_event_t                                                      wd_release;
  id_search_t                  [NUM_CORE_LANES-1:0]               lane_id_search;
  id_event_t                                                      ack_queued;
  logic                                                           cmo_ready;
  mdl_fill_pkg::link_cmo_t                                        link_cmo;
  mdl_fill_pkg::link_cmo_ack_t                                    cmo_ack;
  line_event_t                                                    cmo_hold;
  line_event_t                                                    cmo_line;
  logic                                                           cmo_busy;
  logic                                                           wd_retire_ready;
  line_t                                                          wd_retire_line;
  logic                                                           ras_mapped;
  logic                        [    APB_DATA_W-1:0]               ras_rdata;
  logic                        [     RAS_IRQ_W-1:0]               ras_irq;

  // Arrays
  set_t                        [     NUM_LANES-1:0]               tag_rd_set;
  tag_entry_t                  [     NUM_LANES-1:0][NUM_WAYS-1:0] tag_rd_ways;
  set_t                                                           plru_rd_set;
  plru_t                                                          plru_rd;
  lane_hit_t                   [     NUM_LANES-1:0]               lane_hit;
  tag_wr_t                     [               1:0]               tag_wr;
  bank_req_t                   [     NUM_BANKS-1:0]               bank_req;
  bank_req_t                   [     NUM_BANKS-1:0]               bank_watch;
  code_t                       [     NUM_BANKS-1:0]               bank_rdata;

  // Misses
  miss_req_t                   [NUM_MISS_PORTS-1:0]               miss_req;
  logic                        [NUM_MISS_PORTS-1:0]               miss_cancel;
  miss_req_t                   [NUM_MISS_PORTS-1:0]               miss_sent;
  miss_rsp_t                   [NUM_MISS_PORTS-1:0]               miss_rsp;
  line_event_t                 [NUM_CORE_LANES-1:0]               lane_line;
  logic                        [NUM_CORE_LANES-1:0]               wb_lane_hit;
  logic                        [NUM_CORE_LANES-1:0]               rq_hit;

  // Retry queue
  rq_push_t                    [NUM_MISS_PORTS-1:0]               rq_push;
  logic                        [        RQ_IDX_W:0]               rq_free_cnt;
  logic                                                           rq_waiters;
  mshr_cmd_t                                                      entry_freed;
  rq_inj_t                                                        rq_inj;
  logic                                                           rq_inj_ready;
  rq_inj_t                                                        rq_st_inj;
  logic                                                           rq_st_inj_ready;
  logic                                                           rq_st_inj_error;

  // MSHR file and link
  mshr_req_t                                                      mshr_req;
  logic                                                           mshr_req_ready;
  req_sent_t                                                      req_sent;
  req_sent_t                                                      beat_arrive;
  id_event_t                                                      beat_taken;
  id_event_t                                                      beat_held;
  id_update_t                  [NUM_MISS_PORTS-1:0]               id_update;
  logic                        [            ID_W:0]               untracked_cnt;
  logic                        [            ID_W:0]               free_ids;
  id_event_t                                                      id_done;
  pend_st_t                                                       pend_st;

  // Fills
  logic                                                           fill_valid;
  logic                                                           fill_ready;
  fill_beat_t                                                     fill_beat;
  fill_ret_t                   [  NUM_LD_PORTS-1:0]               fill_ret;
  ret_done_t                   [  NUM_LD_PORTS-1:0]               ret_done;
  st_done_t                                                       st_done;
  logic                                                           st_done_ready;
  logic                                                           ack_valid;
  id_t                                                            ack_id;
  logic                                                           ack_ready;
  mshr_cmd_t                                                      fill_claim;
  mshr_cmd_t                                                      fill_reissue;
  mshr_cmd_t                                                      fill_retire;
  mshr_idx_t                                                      view_idx;
  mshr_view_t                                                     view;
  line_event_t                 [    FB_ENTRIES-1:0]               fill_busy;
  fb_idx_t                                                        fb_rd_slot;
  code_t                       [     NUM_BANKS-1:0]               fb_rd_data;

  // Maintenance lane
  m_req_t                                                         m_fill_req;
  logic                                                           m_fill_ready;
  m_req_t                                                         m_snp_req;
  logic                                                           m_snp_ready;
  tag_entry_t                  [      NUM_WAYS-1:0]               m_s2_ways;
  m_s3_t                                                          m_s3;
  m_act_t                                                         m_fill_act;
  m_act_t                                                         m_snp_act;
  m_done_t                                                        m_done;
  logic                                                           mshr_m_hit;
  mshr_idx_t                                                      mshr_m_entry;
  way_mask_t                                                      mshr_busy_ways;
  logic                                                           snp_pending;
  victim_t                                                        victim;
  line_rd_t                    [     NUM_BANKS-1:0]               line_rd;

  // Write-back buffer
  wb_alloc_t                                                      wb_alloc;
  wb_hdr_req_t                                                    wb_hdr;
  logic                                                           wb_hdr_ready;
  wb_idx_t                                                        wb_beat_slot;
  logic                                                           wb_beat_sel;
  logic                                                           wb_beat_take;
  logic                        [        BEAT_W-1:0]               wb_beat_data;
  logic                        [    BEAT_WORDS-1:0]               wb_beat_poison;
  wb_event_t                                                      wb_ack;
  line_event_t                                                    wb_release;
  logic                                                           wb_snp_hit;
  wb_idx_t                                                        wb_snp_slot;
  logic                                                           wb_snp_sent;
  wb_idx_t                                                        wb_snp_rd_slot;
  code_t                       [WORDS_PER_LINE-1:0]               wb_snp_rd_data;
  wb_event_t                                                      wb_snp_mark;

  logic                                                           mshr_view_error;
  logic                                                           wb_hdr_clean;

  // AMO sequencer
  amo_req_t                                                       amo_req;
  logic                                                           amo_busy;
  amo_resp_t                                                      amo_resp;
  logic                                                           amo_resp_ready;
  logic                                                           amo_done_claim;
  m_req_t                                                         m_amo_req;
  logic                                                           m_amo_ready;
  m_act_t                                                         m_amo_act;
  amo_word_t                                                      m_amo_word;
  amo_rd_t                                                        amo_rd;
  amo_lock_t                                                      amo_lock;
  way_mask_t                                                      amo_busy_ways;
  way_mask_t                                                      fill_open_ways;
  way_mask_t                                                      busy_ways;
  line_t                                                          wb_amo_line;
  logic                                                           wb_amo_hit;
  line_t                                                          repair_line;
  logic                                                           wb_repair_hit;
  logic                                                           link_repair_read;
  logic                                                           mshr_repair_unsent;
  logic                                                           repair_read;
  wb_event_t                                                      wb_amo_clean;
  cmo_req_t                                                       amo_cmo;

  logic                                                           rq_inj_error;

  mdl_pipe #(
      .NUM_SETS(NUM_SETS)
  ) u_pipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ld_req_valid_i  (ld_req_valid_i),
      .ld_req_ready_o  (ld_req_ready_o),
      .ld_req_i        (ld_req_i),
      .ld_resp_valid_o (ld_resp_valid_o),
      .ld_resp_o       (ld_resp_o),
      .tlb_req_valid_o (tlb_req_valid_o),
      .tlb_req_o       (tlb_req_o),
      .tlb_resp_i      (tlb_resp_i),
      .st_req_valid_i  (st_req_valid_i),
      .st_req_ready_o  (st_req_ready_o),
      .st_req_i        (st_req_i),
      .st_resp_valid_o (st_resp_valid_o),
      .st_resp_o       (st_resp_o),
      .rel_valid_o     (rel_valid_o),
      .rel_line_o      (rel_line_o),
      .tag_rd_set_o    (tag_rd_set),
      .tag_rd_ways_i   (tag_rd_ways),
      .plru_rd_set_o   (plru_rd_set),
      .plru_rd_i       (plru_rd),
      .lane_hit_o      (lane_hit),
      .tag_wr_o        (tag_wr),
      .bank_req_o      (bank_req),
      .bank_watch_o    (bank_watch),
      .bank_rdata_i    (bank_rdata),
      .lane_line_o     (lane_line),
      .miss_req_o      (miss_req),
      .miss_cancel_o   (miss_cancel),
      .miss_rsp_i      (miss_rsp),
      .rq_hit_o        (rq_hit),
      .fill_busy_i     (fill_busy),
      .rq_inj_i        (rq_inj),
      .rq_inj_error_i  (rq_inj_error),
      .rq_inj_ready_o  (rq_inj_ready),
      .rq_st_inj_i     (rq_st_inj),
      .rq_st_inj_error_i(rq_st_inj_error),
      .rq_st_inj_ready_o(rq_st_inj_ready),
      .fill_ret_i      (fill_ret),
      .ret_done_o      (ret_done),
      .st_done_i       (st_done),
      .st_done_ready_o (st_done_ready),
      .amo_req_o       (amo_req),
      .amo_busy_i      (amo_busy),
      .amo_resp_i      (amo_resp),
      .amo_resp_ready_o(amo_resp_ready),
      .amo_done_claim_i(amo_done_claim),
      .amo_wdata_i     (m_amo_word.wdata),
      .amo_rd_o        (amo_rd),
      .pf_train_o      (pf_train),
      .pf_valid_i      (pf_valid),
      .pf_ready_o      (pf_ready),
      .pf_op_i         (pf_op),
      .pf_force_i      (pf_force),
      .ras_data_evt_o  (ras_data_evt),
      .ras_par_evt_o   (ras_par_evt),
      .m_amo_req_i     (m_amo_req),
      .m_amo_ready_o   (m_amo_ready),
      .m_amo_act_i     (m_amo_act),
      .m_amo_word_i    (m_amo_word),
      .m_fill_req_i    (m_fill_req),
      .m_fill_ready_o  (m_fill_ready),
      .m_snp_req_i     (m_snp_req),
      .m_snp_ready_o   (m_snp_ready),
      .m_ras_req_i     (m_ras_req),
      .m_ras_ready_o   (m_ras_ready),
      .m_s2_ways_o     (m_s2_ways),
      .m_s3_o          (m_s3),
      .m_fill_act_i    (m_fill_act),
      .m_snp_act_i     (m_snp_act),
      .m_ras_act_i     (m_ras_act),
      .m_scrub_i       (m_scrub),
      .m_scrub_gnt_o   (m_scrub_gnt),
      .m_done_o        (m_done),
      .wb_alloc_o      (wb_alloc),
      .fb_rd_slot_o    (fb_rd_slot),
      .fb_rd_data_i    (fb_rd_data),
      .line_rd_o       (line_rd),
      .perf_o          (pipe_perf)
  );

  mdl_arr #(
      .NUM_SETS(NUM_SETS)
  ) u_arr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tag_rd_set_i (tag_rd_set),
      .tag_rd_ways_o(tag_rd_ways),
      .plru_rd_set_i(plru_rd_set),
      .plru_rd_o    (plru_rd),
      .lane_hit_i   (lane_hit),
      .tag_wr_i     (tag_wr),
      .bank_req_i   (bank_req),
      .bank_rdata_o (bank_rdata),
      .inj_i        (inj),
      .inj_done_o   (arr_inj_done)
  );

  mdl_mshr #(
      .NUM_SETS    (NUM_SETS),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .RQ_ENTRIES  (RQ_ENTRIES)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .miss_req_i      (miss_req),
      .miss_cancel_i   (miss_cancel),
      .miss_rsp_o      (miss_rsp),
      .lane_line_i     (lane_line),
      .lane_id_search_i(lane_id_search),
      .lane_wb_hit_i   (wb_lane_hit),
      .ack_queued_i    (ack_queued),
      .rq_hit_i        (rq_hit),
      .rq_push_o       (rq_push),
      .rq_free_cnt_i   (rq_free_cnt),
      .rq_waiters_i    (rq_waiters),
      .entry_freed_o   (entry_freed),
      .m_s3_i          (m_s3),
      .m_hit_o         (mshr_m_hit),
      .m_entry_o       (mshr_m_entry),
      .busy_ways_o     (mshr_busy_ways),
      .view_idx_i      (view_idx),
      .view_o          (view),
      .view_error_o    (mshr_view_error),
      .fill_claim_i    (fill_claim),
      .fill_reissue_i  (fill_reissue),
      .fill_retire_i   (fill_retire),
      .beat_arrive_i   (beat_arrive),
      .beat_taken_i    (beat_taken),
      .beat_held_i     (beat_held),
      .pend_st_o       (pend_st),
      .cmo_hold_i      (cmo_hold),
      .repair_line_i   (repair_line),
      .repair_unsent_o (mshr_repair_unsent),
      .mshr_req_o      (mshr_req),
      .mshr_req_ready_i(mshr_req_ready),
      .req_sent_i      (req_sent),
      .id_update_o     (id_update),
      .untracked_cnt_i (untracked_cnt),
      .free_ids_i      (free_ids),
      .pf_room_o       (pf_room),
      .perf_o          (mshr_perf),
      .ras_par_o       (mshr_ras_par),
      .inj_i           (inj),
      .inj_done_o      (mshr_inj_done)
  );

  mdl_rq #(
      .RQ_ENTRIES(RQ_ENTRIES)
  ) u_rq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (rq_push),
      .free_cnt_o    (rq_free_cnt),
      .waiters_o     (rq_waiters),
      .entry_freed_i (entry_freed),
      .id_done_i     (id_done),
      .line_release_i(wb_release),
      .m_s3_i        (m_s3),
      .m_fill_act_i  (m_fill_act),
      .inj_o         (rq_inj),
      .inj_error_o   (rq_inj_error),
      .inj_ready_i   (rq_inj_ready),
      .st_inj_o      (rq_st_inj),
      .st_inj_error_o(rq_st_inj_error),
      .st_inj_ready_i(rq_st_inj_ready),
      .ras_par_o     (rq_ras_par),
      .inj_i         (inj),
      .inj_done_o    (rq_inj_done)
  );

  mdl_link #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_link (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_o      (req_valid_o),
      .req_ready_i      (req_ready_i),
      .req_o            (req_o),
      .req_credit_i     (req_credit_i),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_ready_o      (rsp_ready_o),
      .rsp_i            (rsp_i),
      .mshr_req_i       (mshr_req),
      .mshr_req_ready_o (mshr_req_ready),
      .req_sent_o       (req_sent),
      .beat_arrive_o    (beat_arrive),
      .beat_taken_o     (beat_taken),
      .beat_held_o      (beat_held),
      .id_update_i      (id_update),
      .lane_line_i      (lane_line),
      .lane_search_o    (lane_id_search),
      .ack_queued_o     (ack_queued),
      .untracked_cnt_o  (untracked_cnt),
      .free_ids_o       (free_ids),
      .id_done_o        (id_done),
      .cmo_req_i        (link_cmo),
      .cmo_ready_o      (cmo_ready),
      .cmo_ack_o        (cmo_ack),
      .cmo_hold_i       (cmo_hold),
      .cmo_busy_o       (cmo_busy),
      .repair_line_i    (repair_line),
      .repair_read_o    (link_repair_read),
      .wd_retire_i      (wd_retire),
      .wd_retire_ready_o(wd_retire_ready),
      .wd_retire_line_o (wd_retire_line),
      .wd_release_i     (wd_release),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill_beat),
      .ack_valid_i      (ack_valid),
      .ack_id_i         (ack_id),
      .ack_ready_o      (ack_ready),
      .wb_hdr_i         (wb_hdr),
      .wb_hdr_clean_i   (wb_hdr_clean),
      .wb_hdr_ready_o   (wb_hdr_ready),
      .wb_beat_slot_o   (wb_beat_slot),
      .wb_beat_sel_o    (wb_beat_sel),
      .wb_beat_take_o   (wb_beat_take),
      .wb_beat_data_i   (wb_beat_data),
      .wb_beat_poison_i (wb_beat_poison),
      .wb_ack_o         (wb_ack)
  );

  mdl_ufill u_ufill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fill_valid_i   (fill_valid),
      .fill_ready_o   (fill_ready),
      .fill_i         (fill_beat),
      .m_req_o        (m_fill_req),
      .m_ready_i      (m_fill_ready),
      .m_s3_i         (m_s3),
      .m_act_o        (m_fill_act),
      .m_done_i       (m_done),
      .mshr_m_hit_i   (mshr_m_hit),
      .mshr_m_entry_i (mshr_m_entry),
      .view_idx_o     (view_idx),
      .view_i         (view),
      .view_error_i   (mshr_view_error),
      .snp_pending_i  (snp_pending),
      .victim_i       (victim),
      .fb_rd_slot_i   (fb_rd_slot),
      .fb_rd_data_o   (fb_rd_data),
      .fill_ret_o     (fill_ret),
      .ret_done_i     (ret_done),
      .word_evt_o     (fill_word_evt),
      .merge_evt_o    (fill_merge_evt),
      .st_done_o      (st_done),
      .st_done_ready_i(st_done_ready),
      .pend_st_i      (pend_st),
      .fill_claim_o   (fill_claim),
      .fill_reissue_o (fill_reissue),
      .fill_retire_o  (fill_retire),
      .ack_valid_o    (ack_valid),
      .ack_id_o       (ack_id),
      .ack_ready_i    (ack_ready),
      .fill_busy_o    (fill_busy),
      .open_ways_o    (fill_open_ways),
      .inj_i          (inj),
      .inj_done_o     (fill_inj_done)
  );

  mdl_wb u_wb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .m_s3_i       (m_s3),
      .busy_ways_i  (busy_ways),
      .victim_o     (victim),
      .alloc_i      (wb_alloc),
      .clean_i      (wb_amo_clean),
      .line_rd_i    (line_rd),
      .lane_line_i  (lane_line),
      .lane_hit_o   (wb_lane_hit),
      .snp_hit_o    (wb_snp_hit),
      .snp_slot_o   (wb_snp_slot),
      .snp_sent_o   (wb_snp_sent),
      .snp_rd_slot_i(wb_snp_rd_slot),
      .snp_rd_data_o(wb_snp_rd_data),
      .snp_mark_i   (wb_snp_mark),
      .hdr_o        (wb_hdr),
      .hdr_clean_o  (wb_hdr_clean),
      .hdr_ready_i  (wb_hdr_ready),
      .beat_slot_i  (wb_beat_slot),
      .beat_sel_i   (wb_beat_sel),
      .beat_data_o  (wb_beat_data),
      .beat_poison_o(wb_beat_poison),
      .beat_take_i  (wb_beat_take),
      .word_evt_o   (wb_word_evt),
      .ack_i        (wb_ack),
      .release_o    (wb_release),
      .amo_line_i   (wb_amo_line),
      .amo_hit_o    (wb_amo_hit),
      .repair_line_i(repair_line),
      .repair_hit_o (wb_repair_hit),
      .inj_i        (inj),
      .inj_done_o   (wb_inj_done)
  );

  // One target is armed at a time, so at most one unit applies the injection
  assign inj_done = arr_inj_done || mshr_inj_done || rq_inj_done || fill_inj_done || wb_inj_done;

  mdl_snp u_snp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .snp_valid_i (snp_valid_i),
      .snp_ready_o (snp_ready_o),
      .snp_i       (snp_i),
      .snp_credit_o(snp_credit_o),
      .srsp_valid_o(srsp_valid_o),
      .srsp_ready_i(srsp_ready_i),
      .srsp_o      (srsp_o),
      .word_evt_o  (snp_word_evt),
      .m_req_o     (m_snp_req),
      .m_ready_i   (m_snp_ready),
      .m_s3_i      (m_s3),
      .m_act_o     (m_snp_act),
      .m_done_i    (m_done),
      .line_rd_i   (line_rd),
      .pending_o   (snp_pending),
      .lock_i      (amo_lock),
      .wb_hit_i    (wb_snp_hit),
      .wb_slot_i   (wb_snp_slot),
      .wb_sent_i   (wb_snp_sent),
      .wb_rd_slot_o(wb_snp_rd_slot),
      .wb_rd_data_i(wb_snp_rd_data),
      .wb_mark_o   (wb_snp_mark)
  );

  // AMO, LR/SC and CBO sequencer. Victim selection skips its locked way as well as
  // the ways that MSHR entries upgrade in place and the lines whose merged loads are open.
  assign busy_ways = mshr_busy_ways | amo_busy_ways | fill_open_ways;
  assign link_cmo  = mdl_fill_pkg::link_cmo_t'(amo_cmo);

  mdl_amo #(
      .NUM_SETS(NUM_SETS)
  ) u_amo (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .req_i          (amo_req),
      .busy_o         (amo_busy),
      .resp_o         (amo_resp),
      .resp_ready_i   (amo_resp_ready),
      .st_done_i      (st_done),
      .st_done_ready_i(st_done_ready),
      .done_claim_o   (amo_done_claim),
      .m_req_o        (m_amo_req),
      .m_ready_i      (m_amo_ready),
      .m_s3_i         (m_s3),
      .m_act_o        (m_amo_act),
      .word_o         (m_amo_word),
      .rd_i           (amo_rd),
      .data_evt_o     (amo_data_evt),
      .m_done_i       (m_done),
      .m_fill_act_i   (m_fill_act),
      .victim_i       (victim),
      .lock_o         (amo_lock),
      .busy_ways_o    (amo_busy_ways),
      .rel_valid_i    (rel_valid_o),
      .rel_line_i     (rel_line_o),
      .wb_line_o      (wb_amo_line),
      .wb_hit_i       (wb_amo_hit),
      .wb_clean_o     (wb_amo_clean),
      .wb_release_i   (wb_release),
      .cmo_req_o      (amo_cmo),
      .cmo_ready_i    (cmo_ready),
      .cmo_ack_i      (cmo_ack_t'(cmo_ack)),
      .cmo_hold_o     (cmo_hold),
      .cmo_busy_i     (cmo_busy),
      .cmo_line_o     (cmo_line)
  );

  // Prefetcher. Its history table sees the first beat of every data response
  // that the fill unit takes.
  always_comb begin
    pf_fill          = '0;
    pf_fill.valid    = fill_valid && fill_ready && !fill_beat.flit.beat;
    pf_fill.line     = fill_beat.flit.line;
    pf_fill.prefetch = !fill_beat.demand;
  end

  // The prefetcher trains on the misses that were sent, so a cancelled one is left out
  always_comb begin
    miss_sent = miss_req;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      miss_sent[port].valid = miss_req[port].valid && !miss_cancel[port];
    end
  end

  mdl_pf #(
      .PFQ_ENTRIES     (PFQ_ENTRIES),
      .PF_DELTA_ENTRIES(PF_DELTA_ENTRIES)
  ) u_pf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg),
      .train_i   (pf_train),
      .pf_valid_o(pf_valid),
      .pf_ready_i(pf_ready),
      .pf_op_o   (pf_op),
      .pf_force_o(pf_force),
      .pf_room_i (pf_room),
      .miss_req_i(miss_sent),
      .fill_i    (pf_fill),
      .perf_o    (pf_perf)
  );

  // Error unit. A repair pass looks for reads of its bad way's line in the link's ID
  // table and among the MSHR file's unsent requests.
  assign repair_read = link_repair_read || mshr_repair_unsent;

  mdl_ras #(
      .NUM_SETS(NUM_SETS)
  ) u_ras (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .data_evt_i       (ras_data_evt),
      .m_data_evt_i     (amo_data_evt),
      .fill_evt_i       (fill_word_evt),
      .fill_merge_evt_i (fill_merge_evt),
      .wb_evt_i         (wb_word_evt),
      .snp_evt_i        (snp_word_evt),
      .par_evt_i        (ras_par_evt),
      .mshr_par_i       (mshr_ras_par),
      .rq_par_i         (rq_ras_par),
      .bank_req_i       (bank_watch),
      .m_req_o          (m_ras_req),
      .m_ready_i        (m_ras_ready),
      .m_s2_ways_i      (m_s2_ways),
      .m_s3_i           (m_s3),
      .victim_i         (victim),
      .m_act_o          (m_ras_act),
      .m_scrub_o        (m_scrub),
      .m_scrub_gnt_i    (m_scrub_gnt),
      .m_done_i         (m_done),
      .wb_repair_line_o (repair_line),
      .wb_repair_hit_i  (wb_repair_hit),
      .repair_read_i    (repair_read),
      .fill_busy_i      (fill_busy),
      .cmo_line_i       (cmo_line),
      .req_valid_i      (req_valid_o),
      .req_ready_i      (req_ready_i),
      .req_i            (req_o),
      .rsp_valid_i      (rsp_valid_i),
      .rsp_ready_i      (rsp_ready_o),
      .rsp_i            (rsp_i),
      .snp_valid_i      (snp_valid_i),
      .snp_ready_i      (snp_ready_o),
      .snp_i            (snp_i),
      .srsp_valid_i     (srsp_valid_o),
      .srsp_ready_i     (srsp_ready_i),
      .srsp_i           (srsp_o),
      .wd_retire_o      (wd_retire),
      .wd_retire_ready_i(wd_retire_ready),
      .wd_retire_line_i (wd_retire_line),
      .wd_release_o     (wd_release),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .apb_mapped_o     (ras_mapped),
      .apb_rdata_o      (ras_rdata),
      .irq_cause_o      (ras_irq)
  );

  // Events. Each unit drives only its own fields.
  assign perf = pipe_perf | mshr_perf | pf_perf;

  mdl_csr #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_csr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .pready_o    (pready_o),
      .prdata_o    (prdata_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .cfg_o       (cfg),
      .perf_i      (perf),
      .inj_o       (inj),
      .inj_done_i  (inj_done),
      .ras_irq_i   (ras_irq),
      .ras_mapped_i(ras_mapped),
      .ras_rdata_i (ras_rdata)
  );

endmodule
