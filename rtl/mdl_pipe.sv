// Load, store and maintenance pipeline of the cache.
// Three load lanes and two store lanes run S0 to S5 side by side with the
// maintenance lane and its line mover. Here we join them: bank slots, the three
// miss ports, store order across the two store lanes, the prefetch queue's
// slot, and the bank and tag buses to the arrays.
module mdl_pipe
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
  import mdl_pf_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_amo_pkg::*;
#(
    parameter int unsigned NUM_SETS = NUM_SETS_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Load ports and TLB
    input  logic      [NUM_LD_PORTS-1:0] ld_req_valid_i,
    output logic      [NUM_LD_PORTS-1:0] ld_req_ready_o,
    input  ld_req_t   [NUM_LD_PORTS-1:0] ld_req_i,
    output logic      [NUM_LD_PORTS-1:0] ld_resp_valid_o,
    output ld_resp_t  [NUM_LD_PORTS-1:0] ld_resp_o,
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

    // Arrays
    output set_t       [NUM_LANES-1:0]               tag_rd_set_o,
    input  tag_entry_t [NUM_LANES-1:0][NUM_WAYS-1:0] tag_rd_ways_i,
    output set_t                                     plru_rd_set_o,
    input  plru_t                                    plru_rd_i,
    output lane_hit_t  [NUM_LANES-1:0]               lane_hit_o,
    output tag_wr_t    [          1:0]               tag_wr_o,
    output bank_req_t  [NUM_BANKS-1:0]               bank_req_o,
    output bank_req_t  [NUM_BANKS-1:0]               bank_watch_o,
    input  code_t      [NUM_BANKS-1:0]               bank_rdata_i,

    // Misses and the retry queue
    output line_event_t [NUM_CORE_LANES-1:0] lane_line_o,
    output miss_req_t   [NUM_MISS_PORTS-1:0] miss_req_o,
    output logic        [NUM_MISS_PORTS-1:0] miss_cancel_o,
    input  miss_rsp_t   [NUM_MISS_PORTS-1:0] miss_rsp_i,
    output logic        [NUM_CORE_LANES-1:0] rq_hit_o,
    input  line_event_t [    FB_ENTRIES-1:0] fill_busy_i,
    input  rq_inj_t                          rq_inj_i,
    input  logic                             rq_inj_error_i,
    output logic                             rq_inj_ready_o,
    input  rq_inj_t                          rq_st_inj_i,
    input  logic                             rq_st_inj_error_i,
    output logic                             rq_st_inj_ready_o,

    // Fills
    input  fill_ret_t [NUM_LD_PORTS-1:0] fill_ret_i,
    output ret_done_t [NUM_LD_PORTS-1:0] ret_done_o,
    input  st_done_t                     st_done_i,
    output logic                         st_done_ready_o,

    // AMO sequencer
    output amo_req_t  amo_req_o,
    input  logic      amo_busy_i,
    input  amo_resp_t amo_resp_i,
    output logic      amo_resp_ready_o,
    input  logic      amo_done_claim_i,
    input  code_t     amo_wdata_i,
    output amo_rd_t   amo_rd_o,

    // Prefetcher
    output pf_train_t [NUM_LD_PORTS-1:0] pf_train_o,
    input  logic                         pf_valid_i,
    output logic                         pf_ready_o,
    input  mem_op_t                      pf_op_i,
    input  logic      [NUM_LD_PORTS-1:0] pf_force_i,

    // Error events
    output ras_data_evt_t [NUM_CORE_LANES-1:0] ras_data_evt_o,
    output ras_par_evt_t  [NUM_CORE_LANES-1:0] ras_par_evt_o,

    // Maintenance lane
    input  m_req_t                        m_amo_req_i,
    output logic                          m_amo_ready_o,
    input  m_act_t                        m_amo_act_i,
    input  amo_word_t                     m_amo_word_i,
    input  m_req_t                        m_fill_req_i,
    output logic                          m_fill_ready_o,
    input  m_req_t                        m_snp_req_i,
    output logic                          m_snp_ready_o,
    input  m_req_t                        m_ras_req_i,
    output logic                          m_ras_ready_o,
    output tag_entry_t    [ NUM_WAYS-1:0] m_s2_ways_o,
    output m_s3_t                         m_s3_o,
    input  m_act_t                        m_fill_act_i,
    input  m_act_t                        m_snp_act_i,
    input  m_act_t                        m_ras_act_i,
    input  ras_scrub_wr_t                 m_scrub_i,
    output logic                          m_scrub_gnt_o,
    output m_done_t                       m_done_o,
    output wb_alloc_t                     wb_alloc_o,
    output fb_idx_t                       fb_rd_slot_o,
    input  code_t         [NUM_BANKS-1:0] fb_rd_data_i,
    output line_rd_t      [NUM_BANKS-1:0] line_rd_o,

    output perf_evt_t perf_o
);

  `include "mdl_assert.svh"

  localparam int unsigned NUM_STAGES = 4;

  // Miss ports are offered to demands first, stores ahead of loads
  localparam int unsigned MISS_ORDER[NUM_CORE_LANES] = '{3, 4, 0, 1, 2};

  // ---------------------------------------------------------------------------
  // Lane signals
  // ---------------------------------------------------------------------------

  bank_rd_req_t [NUM_CORE_LANES-1:0]                 rd_req;
  logic         [NUM_CORE_LANES-1:0]                 rd_gnt;
  bank_acc_t    [NUM_CORE_LANES-1:0]                 rd_acc;
  bank_wr_req_t [  NUM_ST_PORTS-1:0]                 wr_req;
  logic         [  NUM_ST_PORTS-1:0]                 wr_gnt;
  bank_acc_t    [  NUM_ST_PORTS-1:0]                 wr_acc;
  bank_wr_req_t [  NUM_ST_PORTS-1:0]                 scrub_req;
  logic         [  NUM_ST_PORTS-1:0]                 scrub_gnt;
  bank_acc_t    [  NUM_ST_PORTS-1:0]                 scrub_acc;
  st_slot_t     [  NUM_ST_PORTS-1:0]                 st_s4;
  st_write_t    [  NUM_ST_PORTS-1:0]                 st_s5;
  set_t         [               1:0]                 tag_wr_next_set;
  miss_cand_t   [NUM_CORE_LANES-1:0]                 miss_cand;
  logic         [NUM_CORE_LANES-1:0]                 miss_gnt;
  logic         [NUM_CORE_LANES-1:0][    PORT_W-1:0] miss_port;
  logic         [NUM_CORE_LANES-1:0]                 hit_evt;
  logic         [NUM_CORE_LANES-1:0]                 miss_evt;
  logic         [  NUM_LD_PORTS-1:0]                 ld_rq_valid;
  logic         [  NUM_LD_PORTS-1:0]                 ld_rq_ready;
  logic         [  NUM_LD_PORTS-1:0]                 ld_pf_valid;
  logic         [  NUM_LD_PORTS-1:0]                 ld_pf_ready;
  logic         [  NUM_ST_PORTS-1:0]                 st_rq_ready;
  logic         [  NUM_ST_PORTS-1:0]                 st_done_ready;
  st_done_t                                          lane_done;
  amo_req_t     [  NUM_ST_PORTS-1:0]                 st_amo_req;
  logic         [  NUM_ST_PORTS-1:0]                 st_amo_ready;

  // Store order
  logic         [  NUM_ST_PORTS-1:0]                 s0_store;
  logic         [  NUM_ST_PORTS-1:0]                 s0_restart;
  logic         [  NUM_ST_PORTS-1:0]                 s0_retried;
  logic         [  NUM_ST_PORTS-1:0][NUM_STAGES-1:0] blocker;
  // Port 1 is the youngest in its stage, so its S3 state holds back no store
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  NUM_ST_PORTS-1:0]                 risky_s3;
  logic         [  NUM_ST_PORTS-1:0]                 miss_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [  NUM_ST_PORTS-1:0]                 risky_s4;
  logic         [  NUM_ST_PORTS-1:0]                 miss_s4;
  logic         [  NUM_ST_PORTS-1:0]                 miss_block;
  logic         [  NUM_ST_PORTS-1:0][  NUM_STAGES:0] doom;
  logic         [  NUM_ST_PORTS-1:0]                 retry_pending;
  logic                                              pause;
  logic         [  NUM_ST_PORTS-1:0]                 pend_set;
  logic         [  NUM_ST_PORTS-1:0]                 pend_clear;

  // Set exclusion between the store lanes and the maintenance lane
  logic         [  NUM_ST_PORTS-1:0][NUM_STAGES-1:0] st_busy_valid;
  set_t         [  NUM_ST_PORTS-1:0][NUM_STAGES-1:0] st_busy_set;
  logic         [    NUM_STAGES-1:0]                 m_busy_valid;
  set_t         [    NUM_STAGES-1:0]                 m_busy_set;

  // Line mover
  // Maintenance-lane scrub write
  bank_wr_req_t                                      m_scrub_req;
  bank_acc_t                                         m_scrub_acc;

  logic                                              move_valid;
  move_t                                             move;
  logic         [  MOVE_COUNT_W-1:0]                 move_inflight;
  logic         [    MOVE_DEPTH-1:0]                 move_busy_valid;
  set_t         [    MOVE_DEPTH-1:0]                 move_busy_set;
  logic         [     NUM_BANKS-1:0]                 mover_rd_want;
  logic         [     NUM_BANKS-1:0]                 mover_wr_want;
  logic         [     NUM_BANKS-1:0]                 mover_rd_gnt;
  logic         [     NUM_BANKS-1:0]                 mover_wr_gnt;
  bank_acc_t    [     NUM_BANKS-1:0]                 mover_acc;
  m_done_t                                           move_done;

  // ---------------------------------------------------------------------------
  // Port valids and readies
  // ---------------------------------------------------------------------------

  // Held low in reset, also before the first clock edge of a reset that begins
  // with rst_ni already low
  logic         [  NUM_LD_PORTS-1:0]                 ld_ready;
  logic         [  NUM_LD_PORTS-1:0]                 ld_resp_valid;
  logic         [  NUM_LD_PORTS-1:0]                 tlb_valid;
  logic         [  NUM_ST_PORTS-1:0]                 st_ready;
  logic         [  NUM_ST_PORTS-1:0]                 st_resp_valid;
  logic                                              rel_valid;

  assign ld_req_ready_o  = ld_ready & {NUM_LD_PORTS{rst_ni}};
  assign ld_resp_valid_o = ld_resp_valid & {NUM_LD_PORTS{rst_ni}};
  assign tlb_req_valid_o = tlb_valid & {NUM_LD_PORTS{rst_ni}};
  assign st_req_ready_o  = st_ready & {NUM_ST_PORTS{rst_ni}};
  assign st_resp_valid_o = st_resp_valid & {NUM_ST_PORTS{rst_ni}};
  assign rel_valid_o     = rel_valid && rst_ni;

  // ---------------------------------------------------------------------------
  // Load lanes
  // ---------------------------------------------------------------------------

  // The prefetch goes to the lowest lane with a free slot, or only to the
  // lane of a forced slot
  always_comb begin
    logic placed;
    placed      = 1'b0;
    ld_pf_valid = '0;
    pf_ready_o  = 1'b0;
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      if ((pf_force_i == '0) ? (!placed && ld_pf_ready[port]) : pf_force_i[port]) begin
        ld_pf_valid[port] = pf_valid_i;
        pf_ready_o        = ld_pf_ready[port];
        placed            = 1'b1;
      end
    end
  end

  for (genvar port = 0; port < NUM_LD_PORTS; port++) begin : g_load
    assign ld_rq_valid[port] = rq_inj_i.valid && (rq_inj_i.lane == LANE_W'(port));

    mdl_pipe_load_lane #(
        .NUM_SETS(NUM_SETS),
        .PORT    (port)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .req_valid_i      (ld_req_valid_i[port]),
        .req_ready_o      (ld_ready[port]),
        .req_i            (ld_req_i[port]),
        .resp_valid_o     (ld_resp_valid[port]),
        .resp_o           (ld_resp_o[port]),
        .ret_done_o       (ret_done_o[port]),
        .tlb_req_valid_o  (tlb_valid[port]),
        .tlb_req_o        (tlb_req_o[port]),
        .tlb_resp_i       (tlb_resp_i[port]),
        .fill_ret_i       (fill_ret_i[port]),
        .rq_valid_i       (ld_rq_valid[port]),
        .rq_op_i          (rq_inj_i.op),
        .rq_error_i       (rq_inj_error_i),
        .rq_ready_o       (ld_rq_ready[port]),
        .pf_valid_i       (ld_pf_valid[port]),
        .pf_op_i          (pf_op_i),
        .pf_ready_o       (ld_pf_ready[port]),
        .pf_force_i       (pf_force_i[port]),
        .tag_rd_set_o     (tag_rd_set_o[port]),
        .tag_rd_ways_i    (tag_rd_ways_i[port]),
        .tag_wr_i         (tag_wr_o),
        .tag_wr_next_set_i(tag_wr_next_set),
        .rd_req_o         (rd_req[port]),
        .rd_gnt_i         (rd_gnt[port]),
        .rd_acc_o         (rd_acc[port]),
        .bank_rdata_i     (bank_rdata_i),
        .st_s4_i          (st_s4),
        .st_s5_i          (st_s5),
        .fill_busy_i      (fill_busy_i),
        .s2_line_o        (lane_line_o[port]),
        .miss_cand_o      (miss_cand[port]),
        .miss_gnt_i       (miss_gnt[port]),
        .miss_port_i      (miss_port[port]),
        .miss_rsp_i       (miss_rsp_i),
        .lane_hit_o       (lane_hit_o[port]),
        .rq_hit_o         (rq_hit_o[port]),
        .hit_evt_o        (hit_evt[port]),
        .miss_evt_o       (miss_evt[port]),
        .train_o          (pf_train_o[port]),
        .data_evt_o       (ras_data_evt_o[port]),
        .par_evt_o        (ras_par_evt_o[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Store lanes
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_ST_PORTS; port++) begin : g_store
    localparam int unsigned LANE = NUM_LD_PORTS + port;

    logic st_rq_valid;

    // A retried store comes back on the lane of its own port, where it is answered
    assign st_rq_valid = rq_st_inj_i.valid && (rq_st_inj_i.op.port == PORT_W'(port));

    mdl_pipe_store_lane #(
        .NUM_SETS(NUM_SETS),
        .PORT    (port)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .req_valid_i      (st_req_valid_i[port]),
        .req_ready_o      (st_ready[port]),
        .req_i            (st_req_i[port]),
        .resp_valid_o     (st_resp_valid[port]),
        .resp_o           (st_resp_o[port]),
        .amo_req_o        (st_amo_req[port]),
        .amo_resp_i       (amo_resp_i),
        .amo_resp_ready_o (st_amo_ready[port]),
        .rq_valid_i       (st_rq_valid),
        .rq_op_i          (rq_st_inj_i.op),
        .rq_error_i       (rq_st_inj_error_i),
        .rq_ready_o       (st_rq_ready[port]),
        .done_i           (lane_done),
        .done_ready_o     (st_done_ready[port]),
        .tag_rd_set_o     (tag_rd_set_o[LANE]),
        .tag_rd_ways_i    (tag_rd_ways_i[LANE]),
        .tag_wr_i         (tag_wr_o),
        .tag_wr_next_set_i(tag_wr_next_set),
        .m_busy_valid_i   (m_busy_valid),
        .m_busy_set_i     (m_busy_set),
        .busy_valid_o     (st_busy_valid[port]),
        .busy_set_o       (st_busy_set[port]),
        .rd_req_o         (rd_req[LANE]),
        .rd_gnt_i         (rd_gnt[LANE]),
        .rd_acc_o         (rd_acc[LANE]),
        .wr_req_o         (wr_req[port]),
        .wr_gnt_i         (wr_gnt[port]),
        .wr_acc_o         (wr_acc[port]),
        .scrub_req_o      (scrub_req[port]),
        .scrub_gnt_i      (scrub_gnt[port]),
        .scrub_acc_o      (scrub_acc[port]),
        .bank_rdata_i     (bank_rdata_i),
        .st_s4_i          (st_s4),
        .st_s5_i          (st_s5),
        .st_s4_o          (st_s4[port]),
        .st_s5_o          (st_s5[port]),
        .fill_busy_i      (fill_busy_i),
        .s2_line_o        (lane_line_o[LANE]),
        .miss_cand_o      (miss_cand[LANE]),
        .miss_gnt_i       (miss_gnt[LANE]),
        .miss_port_i      (miss_port[LANE]),
        .miss_rsp_i       (miss_rsp_i),
        .s0_store_o       (s0_store[port]),
        .s0_restart_o     (s0_restart[port]),
        .s0_retried_o     (s0_retried[port]),
        .blocker_o        (blocker[port]),
        .risky_s3_o       (risky_s3[port]),
        .risky_s4_o       (risky_s4[port]),
        .miss_s3_o        (miss_s3[port]),
        .miss_s4_o        (miss_s4[port]),
        .miss_block_i     (miss_block[port]),
        .doom_i           (doom[port]),
        .retry_pending_o  (retry_pending[port]),
        .pause_i          (pause),
        .pend_set_o       (pend_set[port]),
        .pend_clear_o     (pend_clear[port]),
        .lane_hit_o       (lane_hit_o[LANE]),
        .rq_hit_o         (rq_hit_o[LANE]),
        .hit_evt_o        (hit_evt[LANE]),
        .miss_evt_o       (miss_evt[LANE]),
        .data_evt_o       (ras_data_evt_o[LANE]),
        .par_evt_o        (ras_par_evt_o[LANE])
    );
  end

  always_comb begin
    rq_inj_ready_o    = 1'b0;
    rq_st_inj_ready_o = 1'b0;
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      if (rq_inj_i.lane == LANE_W'(port)) begin
        rq_inj_ready_o = ld_rq_ready[port];
      end
    end
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      if (rq_st_inj_i.op.port == PORT_W'(port)) begin
        rq_st_inj_ready_o = st_rq_ready[port];
      end
    end
  end

  // The completion of a line request for the sequencer goes to the sequencer
  always_comb begin
    lane_done       = st_done_i;
    lane_done.valid = st_done_i.valid && !amo_done_claim_i;
    st_done_ready_o = amo_done_claim_i;
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      if ((st_done_i.port == PORT_W'(port)) && !amo_done_claim_i) begin
        st_done_ready_o = st_done_ready[port];
      end
    end
  end

  // At most one store lane reports to the sequencer in a cycle, since an op for it
  // kills every younger store
  always_comb begin
    amo_req_o        = st_amo_req[0];
    amo_resp_ready_o = st_amo_ready[0];
    if (st_amo_req[1].valid) begin
      amo_req_o = st_amo_req[1];
    end
    if (amo_resp_i.port == PORT_W'(1)) begin
      amo_resp_ready_o = st_amo_ready[1];
    end
  end

  // ---------------------------------------------------------------------------
  // Store order
  // ---------------------------------------------------------------------------

  // The store ports pause while a killed store is still to be answered, so a
  // restart never arrives ahead of the RETRY of an older store
  assign pause = |retry_pending;

  // A store that cannot be performed, or that waits for its miss, kills every
  // younger store, in the earlier stages and on port 1 in its own stage. New
  // stores are also killed while the pending store miss is outstanding and in
  // the retry state, which starts in the cycle a RETRY is seen at a port.
  logic                    retry_q;
  logic                    retry_d;
  logic                    retry_seen;
  logic                    pending_q;
  logic                    pending_d;
  logic                    any_blocker;
  logic [NUM_ST_PORTS-1:0] restart_clear;

  always_comb begin
    retry_seen = 1'b0;
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      retry_seen = retry_seen || (st_resp_valid_o[port] && (st_resp_o[port].status == STATUS_RETRY));
    end
  end

  // A taken ordered op can be answered RETRY late, by the sequencer or when its line
  // request comes back from the retry queue and fails, and the core then restarts from
  // that op. A request already waiting at a port in that cycle was sent before the core
  // saw the RETRY and cannot be withdrawn, so its restart does not end the retry state.
  logic [NUM_ST_PORTS-1:0] late_answer_q;
  logic [NUM_ST_PORTS-1:0] late_answer_d;
  logic                    late_retry;
  logic [NUM_ST_PORTS-1:0] stale_q;
  logic [NUM_ST_PORTS-1:0] stale_d;
  logic [NUM_ST_PORTS-1:0] restart_ok;

  always_comb begin
    late_retry = 1'b0;
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      late_answer_d[port] = (st_amo_req[port].valid && st_amo_req[port].line_op) ||
          (amo_resp_i.valid && amo_resp_ready_o && (amo_resp_i.port == PORT_W'(port)));
      late_retry = late_retry || (late_answer_q[port] && st_resp_valid_o[port] &&
                                  (st_resp_o[port].status == STATUS_RETRY));
    end

    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      stale_d[port] = st_req_valid_i[port] && !st_req_ready_o[port] &&
          (stale_q[port] || late_retry);
      restart_ok[port] = s0_restart[port] && !stale_q[port];
    end
  end

  always_comb begin
    any_blocker = 1'b0;
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      any_blocker = any_blocker || (|blocker[port]);
    end

    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      for (int stage = 1; stage <= NUM_STAGES; stage++) begin
        doom[port][stage] = 1'b0;
        for (int older = stage + 1; older <= NUM_STAGES; older++) begin
          doom[port][stage] = doom[port][stage] || blocker[0][older-1] || blocker[1][older-1];
        end
        if (port == 1) begin
          doom[port][stage] = doom[port][stage] || blocker[0][stage-1];
        end
      end
    end

    doom[0][0] = any_blocker || (!s0_retried[0] && (pending_q || amo_busy_i ||
                                                    ((retry_q || retry_seen) && !restart_ok[0])));
    restart_clear[0] = s0_store[0] && restart_ok[0] && retry_q && !doom[0][0];
    // Port 0 is the older only between two core requests. The pending store miss back in
    // port 1's S0 is older than any store the core presents, so port 0's doom spares it.
    doom[1][0] = any_blocker ||
        (!s0_retried[1] && ((s0_store[0] && doom[0][0]) || pending_q || amo_busy_i ||
                            ((retry_seen || (retry_q && !restart_clear[0])) && !restart_ok[1])));
    restart_clear[1] = s0_store[1] && restart_ok[1] && retry_q && !doom[1][0];
  end

  assign retry_d = (retry_q && !(|restart_clear)) || retry_seen;
  assign pending_d = (|pend_set) ||
      (pending_q && !(|pend_clear) && !(st_done_i.valid && st_done_ready_o));

  // Older stores that could still fail keep a younger store miss from being sent
  assign miss_block[0] = (|risky_s4) || (|miss_s4);
  assign miss_block[1] = miss_block[0] || risky_s3[0] || miss_s3[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q       <= 1'b0;
      pending_q     <= 1'b0;
      late_answer_q <= '0;
      stale_q       <= '0;
    end else begin
      retry_q       <= retry_d;
      pending_q     <= pending_d;
      late_answer_q <= late_answer_d;
      stale_q       <= stale_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Miss ports
  // ---------------------------------------------------------------------------

  // Each lane counts the offering lanes ahead of it in the order, so the ports are given out in
  // parallel
  always_comb begin
    miss_gnt      = '0;
    miss_port     = '0;
    miss_req_o    = '0;
    miss_cancel_o = '0;
    for (int index = 0; index < NUM_CORE_LANES; index++) begin
      int unsigned lane;
      logic [2:0] ahead;
      lane  = MISS_ORDER[index];
      ahead = '0;
      for (int other = 0; other < NUM_CORE_LANES; other++) begin
        int unsigned other_lane;
        other_lane = MISS_ORDER[other];
        if (miss_cand[other_lane].valid
            && ((miss_cand[other_lane].demand && !miss_cand[lane].demand)
                || ((miss_cand[other_lane].demand == miss_cand[lane].demand) && (other < index))))
        begin
          ahead = ahead + 1'b1;
        end
      end
      if (miss_cand[lane].valid && (ahead < 3'(NUM_MISS_PORTS))) begin
        miss_gnt[lane]  = 1'b1;
        miss_port[lane] = PORT_W'(ahead);
      end
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        if (miss_gnt[lane] && (miss_port[lane] == PORT_W'(port))) begin
          miss_req_o[port]    = miss_req_o[port] | miss_cand[lane].req;
          miss_cancel_o[port] = miss_cancel_o[port] | miss_cand[lane].cancel;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance lane and line mover
  // ---------------------------------------------------------------------------

  mdl_pipe_mlane #(
      .NUM_SETS(NUM_SETS)
  ) u_mlane (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .m_amo_req_i      (m_amo_req_i),
      .m_amo_ready_o    (m_amo_ready_o),
      .m_fill_req_i     (m_fill_req_i),
      .m_fill_ready_o   (m_fill_ready_o),
      .m_snp_req_i      (m_snp_req_i),
      .m_snp_ready_o    (m_snp_ready_o),
      .m_ras_req_i      (m_ras_req_i),
      .m_ras_ready_o    (m_ras_ready_o),
      .st_busy_valid_i  (st_busy_valid),
      .st_busy_set_i    (st_busy_set),
      .move_busy_valid_i(move_busy_valid),
      .move_busy_set_i  (move_busy_set),
      .move_inflight_i  (move_inflight),
      .busy_valid_o     (m_busy_valid),
      .busy_set_o       (m_busy_set),
      .tag_rd_set_o     (tag_rd_set_o[LANE_M]),
      .tag_rd_ways_i    (tag_rd_ways_i[LANE_M]),
      .plru_rd_set_o    (plru_rd_set_o),
      .plru_rd_i        (plru_rd_i),
      .tag_wr_o         (tag_wr_o[0]),
      .tag_wr_next_set_o(tag_wr_next_set[0]),
      .m_s2_ways_o      (m_s2_ways_o),
      .m_s3_o           (m_s3_o),
      .m_fill_act_i     (m_fill_act_i),
      .m_snp_act_i      (m_snp_act_i),
      .m_ras_act_i      (m_ras_act_i),
      .m_amo_act_i      (m_amo_act_i),
      .m_amo_word_i     (m_amo_word_i),
      .scrub_i          (m_scrub_i),
      .scrub_req_o      (m_scrub_req),
      .scrub_gnt_i      (m_scrub_gnt_o),
      .scrub_acc_o      (m_scrub_acc),
      .wb_alloc_o       (wb_alloc_o),
      .rel_valid_o      (rel_valid),
      .rel_line_o       (rel_line_o),
      .move_valid_o     (move_valid),
      .move_o           (move),
      .move_done_i      (move_done),
      .m_done_o         (m_done_o)
  );

  mdl_line_mover #(
      .NUM_SETS(NUM_SETS)
  ) u_mover (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_valid_i     (move_valid),
      .push_i           (move),
      .inflight_o       (move_inflight),
      .busy_valid_o     (move_busy_valid),
      .busy_set_o       (move_busy_set),
      .rd_want_o        (mover_rd_want),
      .wr_want_o        (mover_wr_want),
      .rd_gnt_i         (mover_rd_gnt),
      .wr_gnt_i         (mover_wr_gnt),
      .acc_o            (mover_acc),
      .bank_rdata_i     (bank_rdata_i),
      .fb_rd_slot_o     (fb_rd_slot_o),
      .fb_rd_data_i     (fb_rd_data_i),
      .line_rd_o        (line_rd_o),
      .amo_wdata_i      (amo_wdata_i),
      .amo_rd_o         (amo_rd_o),
      .tag_wr_o         (tag_wr_o[1]),
      .tag_wr_next_set_o(tag_wr_next_set[1]),
      .plru_touch_o     (lane_hit_o[LANE_M]),
      .done_o           (move_done)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  mdl_bank_arb u_bank_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_req_i      (rd_req),
      .rd_gnt_o      (rd_gnt),
      .wr_req_i      (wr_req),
      .wr_gnt_o      (wr_gnt),
      .scrub_req_i   (scrub_req),
      .scrub_gnt_o   (scrub_gnt),
      .m_scrub_req_i (m_scrub_req),
      .m_scrub_gnt_o (m_scrub_gnt_o),
      .mover_rd_i    (mover_rd_want),
      .mover_wr_i    (mover_wr_want),
      .mover_rd_gnt_o(mover_rd_gnt),
      .mover_wr_gnt_o(mover_wr_gnt)
  );

  // Each bank has at most one access a cycle, by the slots granted a cycle ahead
  localparam int unsigned USER_MOVER = NUM_CORE_LANES + NUM_ST_PORTS;
  localparam int unsigned USER_M_SCRUB = USER_MOVER + NUM_ST_PORTS + 1;

  logic [NUM_BANKS-1:0][USER_M_SCRUB:0] bank_users;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_req_o[bank] = '0;
      bank_users[bank] = '0;
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        if (rd_acc[lane].en && (rd_acc[lane].bank == BANK_W'(bank))) begin
          bank_req_o[bank].en = 1'b1;
          bank_req_o[bank].row = rd_acc[lane].row;
          bank_users[bank][lane] = 1'b1;
        end
      end
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        if (wr_acc[port].en && (wr_acc[port].bank == BANK_W'(bank))) begin
          bank_req_o[bank].en    = 1'b1;
          bank_req_o[bank].we    = 1'b1;
          bank_req_o[bank].row   = wr_acc[port].row;
          bank_req_o[bank].wdata = wr_acc[port].wdata;
          bank_users[bank][NUM_CORE_LANES+port] = 1'b1;
        end
        if (scrub_acc[port].en && (scrub_acc[port].bank == BANK_W'(bank))) begin
          bank_req_o[bank].en    = 1'b1;
          bank_req_o[bank].we    = 1'b1;
          bank_req_o[bank].row   = scrub_acc[port].row;
          bank_req_o[bank].wdata = scrub_acc[port].wdata;
          bank_users[bank][NUM_CORE_LANES+NUM_ST_PORTS+1+port] = 1'b1;
        end
      end
      if (mover_acc[bank].en) begin
        bank_req_o[bank].en    = 1'b1;
        bank_req_o[bank].we    = mover_acc[bank].we;
        bank_req_o[bank].row   = mover_acc[bank].row;
        bank_req_o[bank].wdata = mover_acc[bank].wdata;
        bank_users[bank][USER_MOVER] = 1'b1;
      end
      if (m_scrub_acc.en && (m_scrub_acc.bank == BANK_W'(bank))) begin
        bank_req_o[bank].en    = 1'b1;
        bank_req_o[bank].we    = m_scrub_acc.we;
        bank_req_o[bank].row   = m_scrub_acc.row;
        bank_req_o[bank].wdata = m_scrub_acc.wdata;
        bank_users[bank][USER_M_SCRUB] = 1'b1;
      end
    end
  end

  // Bank writes of this cycle for the error unit, from registers alone. A store
  // write shows from the S4 slot it holds, even when the store then fails, so
  // the store's syndrome stays off the error unit's paths. The unit only drops
  // queued scrubs on these, which is safe for a write that does not happen.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_watch_o[bank] = '0;
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        if (st_s4[port].valid && (st_s4[port].bank == BANK_W'(bank))) begin
          bank_watch_o[bank].en  = 1'b1;
          bank_watch_o[bank].we  = 1'b1;
          bank_watch_o[bank].row = st_s4[port].row;
        end
        if (scrub_acc[port].en && (scrub_acc[port].bank == BANK_W'(bank))) begin
          bank_watch_o[bank].en  = 1'b1;
          bank_watch_o[bank].we  = 1'b1;
          bank_watch_o[bank].row = scrub_acc[port].row;
        end
      end
      if (mover_acc[bank].en && mover_acc[bank].we) begin
        bank_watch_o[bank].en  = 1'b1;
        bank_watch_o[bank].we  = 1'b1;
        bank_watch_o[bank].row = mover_acc[bank].row;
      end
      if (m_scrub_acc.en && (m_scrub_acc.bank == BANK_W'(bank))) begin
        bank_watch_o[bank].en  = 1'b1;
        bank_watch_o[bank].we  = 1'b1;
        bank_watch_o[bank].row = m_scrub_acc.row;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  function automatic logic [1:0] count_events(logic [NUM_CORE_LANES-1:0] events,
                                              logic [NUM_CORE_LANES-1:0] select);
    int unsigned total;
    total = 0;
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      total = total + ((events[lane] && select[lane]) ? 1 : 0);
    end
    return (total > 3) ? 2'd3 : 2'(total);
  endfunction

  localparam logic [NUM_CORE_LANES-1:0] LOAD_LANES = 5'b00111;
  localparam logic [NUM_CORE_LANES-1:0] STORE_LANES = 5'b11000;

  // A demand hit that clears a prefetch bit counts a useful prefetch
  logic [NUM_CORE_LANES-1:0] useful_evt;

  for (genvar lane = 0; lane < NUM_CORE_LANES; lane++) begin : g_useful
    assign useful_evt[lane] = lane_hit_o[lane].valid && lane_hit_o[lane].clear_prefetch;
  end

  // RFOs left without a miss port
  logic [NUM_CORE_LANES-1:0] rfo_drop_evt;

  for (genvar lane = 0; lane < NUM_CORE_LANES; lane++) begin : g_rfo_drop
    assign rfo_drop_evt[lane] = miss_cand[lane].valid && !miss_cand[lane].cancel
        && !miss_cand[lane].demand && !miss_gnt[lane];
  end

  // Registered, so that the counter adders start from flops
  perf_evt_t perf_d;
  perf_evt_t perf_q;

  always_comb begin
    perf_d           = '0;
    perf_d.ld_hit    = count_events(hit_evt, LOAD_LANES);
    perf_d.ld_miss   = count_events(miss_evt, LOAD_LANES);
    perf_d.st_hit    = count_events(hit_evt, STORE_LANES);
    perf_d.st_miss   = count_events(miss_evt, STORE_LANES);
    perf_d.pf_useful = count_events(useful_evt, LOAD_LANES);
    perf_d.rfo_drop  = count_events(rfo_drop_evt, STORE_LANES);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_d;
    end
  end

  assign perf_o = perf_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    `MDL_ASSERT(one_access_per_bank, $onehot0(bank_users[bank]))
    `MDL_ASSERT(write_watched,
                bank_req_o[bank].en && bank_req_o[bank].we |->
                bank_watch_o[bank].en && bank_watch_o[bank].row == bank_req_o[bank].row)
  end

  for (genvar port = 0; port < NUM_ST_PORTS; port++) begin : g_st_check
    `MDL_ASSERT(st_resp_known, !$isunknown(st_resp_valid_o[port]))
  end

  `MDL_ASSERT_HANDSHAKE(rq_inj_hs, rq_inj_i.valid, rq_inj_ready_o, rq_inj_i)
  `MDL_ASSERT_HANDSHAKE(st_done_hs, st_done_i.valid, st_done_ready_o, st_done_i)
  `MDL_ASSERT_HANDSHAKE(rq_st_inj_hs, rq_st_inj_i.valid, rq_st_inj_ready_o, rq_st_inj_i)
  `MDL_ASSERT(rq_inj_lane, rq_inj_i.valid |-> rq_inj_i.lane < LANE_W'(NUM_LD_PORTS))
  `MDL_ASSERT(rq_st_inj_port, rq_st_inj_i.valid |-> rq_st_inj_i.op.port < PORT_W'(NUM_ST_PORTS))
  `MDL_ASSERT(st_done_port, st_done_i.valid |-> st_done_i.port < PORT_W'(NUM_ST_PORTS))
  `MDL_ASSERT(st_done_for_pending, st_done_i.valid |-> pending_q)
  `MDL_ASSERT(one_amo_report, !(st_amo_req[0].valid && st_amo_req[1].valid))
  `MDL_ASSERT(amo_report_when_idle, amo_req_o.valid && !amo_req_o.line_op |-> !amo_busy_i)
  `MDL_ASSERT(single_pending_store, $onehot0(pend_set)
              && !(pending_q && (|pend_set) && !(|pend_clear)))
  `MDL_ASSERT(restart_port0_only, st_req_valid_i[0] && st_req_valid_i[1] |-> !st_req_i[1].restart)
  `MDL_ASSERT(closed_at_late_retry, late_retry |-> st_req_ready_o == '0)
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_miss_check
    `MDL_ASSERT(miss_rsp_follows_req, miss_rsp_i[port].valid |-> $past(miss_req_o[port].valid))
  end
  `MDL_ASSERT(tag_writes_apart,
              tag_wr_o[0].valid && tag_wr_o[1].valid |-> tag_wr_o[0].set != tag_wr_o[1].set)
  for (genvar port = 0; port < 2; port++) begin : g_tag_wr_check
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      `MDL_ASSERT(tag_write_beats_hit,
                  !(tag_wr_o[port].valid && lane_hit_o[lane].valid &&
                    tag_wr_o[port].set == lane_hit_o[lane].set &&
                    tag_wr_o[port].way == lane_hit_o[lane].way &&
                    (lane_hit_o[lane].set_dirty || lane_hit_o[lane].clear_prefetch)))
    end
  end
`endif

endmodule
