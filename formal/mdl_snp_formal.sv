// Formal top of the snoop queue with models of the home node and the maintenance lane
module mdl_snp_formal
  import mdl_pkg::*;
#(
    localparam int unsigned LINE_SEL_W = 2,
    localparam int unsigned COUNT_W    = 4
) (
    input logic clk_i,

    // Snoop ID under watch, sampled in the reset cycle
    input logic [SNP_ID_W-1:0] watch_sid_i,

    // Home node
    input logic                     snp_fire_i,
    input logic    [  SNP_ID_W-1:0] snp_sid_i,
    input snp_op_e                  snp_op_i,
    input logic    [LINE_SEL_W-1:0] snp_line_i,
    input logic                     srsp_ready_i,

    // Maintenance lane and write-back buffer
    input logic    m_ready_i,
    input logic    s3_fire_i,
    input logic    s3_hit_i,
    input logic    s3_writable_i,
    input logic    s3_dirty_i,
    input logic    wb_hit_i,
    input wb_idx_t wb_slot_i,
    input logic    wb_sent_i,
    input logic    done_fire_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Lines differ in PA[12] and the set bit PA[6]
  function automatic line_t line_of_sel(logic [LINE_SEL_W-1:0] sel);
    paddr_t addr;
    addr     = '0;
    addr[12] = sel[1];
    addr[6]  = sel[0];
    return line_of(addr);
  endfunction

  logic [SNP_ID_W-1:0] watch_sid_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_sid_q <= watch_sid_i;
    end
  end

  // Device under proof
  logic                       snp_valid;
  logic                       snp_ready;
  snp_flit_t                  snp;
  logic                       snp_credit;
  logic                       srsp_valid;
  srsp_flit_t                 srsp;
  m_req_t                     m_req;
  logic                       m_ready;
  m_s3_t                      m_s3;
  m_act_t                     m_act;
  m_done_t                    m_done;
  line_rd_t   [NUM_BANKS-1:0] line_rd;
  logic                       pending;
  wb_idx_t                    wb_rd_slot;
  wb_event_t                  wb_mark;

  mdl_snp u_snp (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .snp_valid_i (snp_valid),
      .snp_ready_o (snp_ready),
      .snp_i       (snp),
      .snp_credit_o(snp_credit),
      .srsp_valid_o(srsp_valid),
      .srsp_ready_i(srsp_ready_i),
      .srsp_o      (srsp),
      .m_req_o     (m_req),
      .m_ready_i   (m_ready),
      .m_s3_i      (m_s3),
      .m_act_o     (m_act),
      .m_done_i    (m_done),
      .line_rd_i   (line_rd),
      .pending_o   (pending),
      .wb_hit_i    (m_s3.valid && !m_s3.hit && wb_hit_i),
      .wb_slot_i   (wb_slot_i),
      .wb_sent_i   (wb_sent_i),
      .wb_rd_slot_o(wb_rd_slot),
      .wb_rd_data_i('0),
      .wb_mark_o   (wb_mark)
  );

  // Home node: a snoop needs a credit and an ID that is not outstanding
  logic [     COUNT_W-1:0] credits_q;
  logic [SNPQ_ENTRIES-1:0] open_q;
  logic                    srsp_last;

  assign srsp_last = srsp_valid && srsp_ready_i && (srsp.beat || !srsp.has_data);

  always_comb begin
    snp       = '0;
    snp.sid   = snp_sid_i;
    snp.op    = snp_op_i;
    snp.line  = line_of_sel(snp_line_i);
    snp_valid = rst_n && snp_fire_i && (credits_q != '0) && !open_q[snp_sid_i];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= '0;
      open_q    <= '0;
    end else begin
      credits_q <= credits_q + COUNT_W'(snp_credit) - COUNT_W'(snp_valid && snp_ready);
      if (srsp_last) begin
        open_q[srsp.sid] <= 1'b0;
      end
      if (snp_valid && snp_ready) begin
        open_q[snp_sid_i] <= 1'b1;
      end
    end
  end

  // Maintenance lane: one snoop pass at a time, S3 and then completion. Dirty data reach
  // the snoop buffer with the completion.
  typedef enum logic [1:0] {
    LANE_IDLE = 2'd0,
    LANE_S3   = 2'd1,
    LANE_DONE = 2'd2
  } lane_state_e;

  lane_state_e                lane_q;
  logic        [FB_IDX_W-1:0] lane_src_q;
  line_t                      lane_line_q;
  logic                       lane_data_q;

  assign m_ready = rst_n && m_ready_i && (lane_q == LANE_IDLE);

  always_comb begin
    line_state_t state;
    state          = '0;
    state.valid    = s3_hit_i;
    state.writable = s3_hit_i && (s3_writable_i || s3_dirty_i);
    state.dirty    = s3_hit_i && s3_dirty_i;

    m_s3           = '0;
    m_s3.valid     = rst_n && s3_fire_i && (lane_q == LANE_S3);
    m_s3.kind      = MOP_SNOOP;
    m_s3.src       = lane_src_q;
    m_s3.line      = lane_line_q;
    m_s3.hit       = s3_hit_i;
    m_s3.hit_way   = '0;
    m_s3.ways[0]   = make_tag_entry(lane_line_q[LINE_W-1-:TAG_W], state);

    m_done         = '0;
    m_done.valid   = rst_n && done_fire_i && (lane_q == LANE_DONE);
    m_done.kind    = MOP_SNOOP;
    m_done.src     = lane_src_q;

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line_rd[bank]       = '0;
      line_rd[bank].valid = m_done.valid && lane_data_q;
      line_rd[bank].dest  = RD_TO_SNP;
      line_rd[bank].slot  = wb_idx_t'(lane_src_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lane_q      <= LANE_IDLE;
      lane_src_q  <= '0;
      lane_line_q <= '0;
      lane_data_q <= 1'b0;
    end else begin
      case (lane_q)
        LANE_IDLE: begin
          if (m_req.valid && m_ready) begin
            lane_q      <= LANE_S3;
            lane_src_q  <= m_req.src;
            lane_line_q <= m_req.line;
          end
        end
        LANE_S3: begin
          if (m_s3.valid) begin
            lane_q      <= LANE_DONE;
            lane_data_q <= m_act.rd_line;
          end
        end
        default: begin
          if (m_done.valid) begin
            lane_q <= LANE_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas that make the properties inductive
  // ---------------------------------------------------------------------------

  localparam logic [2:0] ENTRY_FREE = 3'd0;
  localparam logic [2:0] ENTRY_SENDING = 3'd5;
  localparam int unsigned SUM_W = 6;

  logic [SUM_W-1:0] busy_entries;
  logic [SUM_W-1:0] credit_sum;
  logic             sid_mismatch;
  logic             sending_mismatch;
  logic             output_mismatch;

  always_comb begin
    logic [SUM_W-1:0] holders;
    busy_entries     = '0;
    sid_mismatch     = 1'b0;
    sending_mismatch = 1'b0;
    for (int entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      busy_entries = busy_entries + SUM_W'(u_snp.state_q[entry] != ENTRY_FREE);
      if ((u_snp.state_q[entry] == ENTRY_SENDING)
          != (u_snp.out_valid_q && (32'(u_snp.out_idx_q) == entry))) begin
        sending_mismatch = 1'b1;
      end
    end
    for (int sid = 0; sid < SNPQ_ENTRIES; sid++) begin
      holders = '0;
      for (int entry = 0; entry < SNPQ_ENTRIES; entry++) begin
        if ((u_snp.state_q[entry] != ENTRY_FREE) && (32'(u_snp.snoop_q[entry].sid) == sid)) begin
          holders = holders + 1'b1;
        end
      end
      if (holders != SUM_W'(open_q[sid])) begin
        sid_mismatch = 1'b1;
      end
    end
    credit_sum = SUM_W'(credits_q) + busy_entries + SUM_W'(u_snp.owed_q) + SUM_W'(u_snp.credit_q);

    output_mismatch = 1'b0;
    if (u_snp.out_valid_q) begin
      output_mismatch = (u_snp.out_q.sid != u_snp.snoop_q[u_snp.out_idx_q].sid)
                     || (u_snp.out_last_q != (u_snp.out_q.beat || !u_snp.out_q.has_data))
                     || (u_snp.beat1_pending_q != (!u_snp.out_q.beat && u_snp.out_q.has_data));
    end else begin
      output_mismatch = u_snp.beat1_pending_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      credits_conserved : assert (credit_sum == SUM_W'(SNPQ_ENTRIES));
      credits_out_split : assert (u_props.credits_out_q == 5'(SUM_W'(credits_q) + busy_entries));
      one_entry_per_sid : assert (!sid_mismatch);
      sending_in_output : assert (!sending_mismatch);
      output_consistent : assert (!output_mismatch);
      watched_open : assert (u_props.g_watch[0].open_q == open_q[watch_sid_q]);
    end
  end
  always_comb begin
    if (rst_n) begin
      watched_beat1 :
      assert (u_props.g_watch[0].beat1_due_q == (u_snp.out_valid_q && u_snp.out_q.beat && (u_snp.out_q.sid == watch_sid_q)));
    end
  end

  mdl_snp_props #(
      .ALL_IDS(1'b0)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .watch_sid_i (watch_sid_q),
      .snp_valid_i (snp_valid),
      .snp_ready_o (snp_ready),
      .snp_i       (snp),
      .snp_credit_o(snp_credit),
      .srsp_valid_o(srsp_valid),
      .srsp_ready_i(srsp_ready_i),
      .srsp_o      (srsp)
  );

endmodule
