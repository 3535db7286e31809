// Fill unit: the fill buffer and the maintenance-lane pass of every Data response.
// A response lands in a free slot and asks for one M-lane pass, whose S3 decision (install,
// upgrade in place, drop or replay) mdl_ufill_decide makes. Merged loads are then returned from
// the slot, and the CompAck is queued once the loads are answered at their ports. The entry
// retires, and a pending store is answered, once the pass is done and the loads have left the
// slot, so neither waits for the request channel. An entry that must request E again is sent
// back only after the CompAck is queued. An error response, a lost way
// near the line or an MSHR entry that failed its parity check makes the fill install nothing
// and answer ERROR.
module mdl_ufill
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_fill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Responses from the link
    input  logic       fill_valid_i,
    output logic       fill_ready_o,
    input  fill_beat_t fill_i,

    // Maintenance lane
    output m_req_t                     m_req_o,
    input  logic                       m_ready_i,
    // The pass's PLRU bits and the set part of its line are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_s3_t                      m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output m_act_t                     m_act_o,
    input  m_done_t                    m_done_i,
    input  logic                       mshr_m_hit_i,
    input  mshr_idx_t                  mshr_m_entry_i,
    output mshr_idx_t                  view_idx_o,
    // Only the entry's ID, class and merged loads matter here. The victim's line is rebuilt
    // from the set's tags, because a clean way can be chosen instead.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_view_t                 view_i,
    input  logic                       view_error_i = 1'b0,
    input  logic                       snp_pending_i,
    input  victim_t                    victim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fb_idx_t                    fb_rd_slot_i,
    output code_t      [NUM_BANKS-1:0] fb_rd_data_o,

    // Merged loads and the pending store
    output fill_ret_t [NUM_LD_PORTS-1:0] fill_ret_o,
    input  ret_done_t [NUM_LD_PORTS-1:0] ret_done_i,
    output word_err_t [NUM_LD_PORTS-1:0] word_evt_o,
    output word_err_t                    merge_evt_o,
    output st_done_t                     st_done_o,
    input  logic                         st_done_ready_i,
    input  pend_st_t                     pend_st_i,

    // MSHR entry commands
    output mshr_cmd_t fill_claim_o,
    output mshr_cmd_t fill_reissue_o,
    output mshr_cmd_t fill_retire_o,

    // CompAck
    output logic ack_valid_o,
    output id_t  ack_id_o,
    input  logic ack_ready_i,

    output line_event_t [FB_ENTRIES-1:0] fill_busy_o,

    // Ways of the M-lane pass's set whose line still has merged loads to answer
    output way_mask_t open_ways_o,

    // Error injection into a fill-buffer word
    input  inj_t inj_i = '0,
    output logic inj_done_o
);

  `include "mdl_assert.svh"

  typedef logic [FB_ENTRIES-1:0] slot_mask_t;
  typedef logic [MAX_MERGED-1:0] load_mask_t;

  function automatic fb_idx_t slot_index(slot_mask_t onehot);
    fb_idx_t index;
    index = '0;
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      if (onehot[slot]) begin
        index = index | fb_idx_t'(slot);
      end
    end
    return index;
  endfunction

  function automatic load_mask_t lowest_load(load_mask_t loads);
    return loads & (~loads + 1'b1);
  endfunction

  function automatic slot_mask_t lowest_slot(slot_mask_t slots);
    return slots & (~slots + 1'b1);
  endfunction

  // Slot state
  slot_state_e [FB_ENTRIES-1:0] state_q;
  slot_state_e [FB_ENTRIES-1:0] state_d;
  slot_meta_t  [FB_ENTRIES-1:0] meta_q;
  finish_e     [FB_ENTRIES-1:0] finish_q;
  finish_e     [FB_ENTRIES-1:0] finish_d;
  mshr_idx_t   [FB_ENTRIES-1:0] entry_q;
  mshr_idx_t   [FB_ENTRIES-1:0] entry_d;
  slot_mask_t                   need_release_q;
  slot_mask_t                   need_release_d;
  slot_mask_t                   release_pass_q;
  slot_mask_t                   release_pass_d;
  slot_mask_t                   passed_q;
  slot_mask_t                   passed_d;

  slot_mask_t                   free_slots;
  slot_mask_t                   ready_slots;
  slot_mask_t                   ack_slots;
  slot_mask_t                   entry_slots;
  slot_mask_t                   entry_done;
  slot_mask_t                   free_now;
  slot_mask_t                   enter_ready;
  slot_mask_t                   done_now;
  slot_mask_t                   enter_ack;
  slot_mask_t                   enter_release;
  slot_mask_t                   owes_store;

  // Decision of the fill pass in S3
  fb_idx_t                      s3_slot;
  logic                         s3_release;
  logic                         s3_error;
  logic                         decide;

  // ---------------------------------------------------------------------------
  // Response intake
  // ---------------------------------------------------------------------------

  logic                         beat1_wait_q;
  fb_idx_t                      beat1_slot_q;
  logic                         beat_fire;
  logic                         beat0_fire;
  logic                         beat1_fire;
  fb_idx_t                      alloc_slot;
  fb_idx_t                      beat_slot;

  assign alloc_slot   = slot_index(lowest_slot(free_slots));
  assign fill_ready_o = beat1_wait_q || (free_slots != '0);
  assign beat_fire    = fill_valid_i && fill_ready_o;
  assign beat0_fire   = beat_fire && !fill_i.flit.beat;
  assign beat1_fire   = beat_fire && fill_i.flit.beat;
  assign beat_slot    = fill_i.flit.beat ? beat1_slot_q : alloc_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat1_wait_q <= 1'b0;
      beat1_slot_q <= '0;
    end else if (beat0_fire) begin
      beat1_wait_q <= !fill_i.flit.error;
      beat1_slot_q <= alloc_slot;
    end else if (beat1_fire) begin
      beat1_wait_q <= 1'b0;
    end
  end

  // The error bit of a slot also takes the errors found in its pass, for the load returns
  always_ff @(posedge clk_i) begin
    if (beat0_fire) begin
      meta_q[alloc_slot].id           <= fill_i.flit.id;
      meta_q[alloc_slot].owner        <= fill_i.owner;
      meta_q[alloc_slot].entry        <= fill_i.entry;
      meta_q[alloc_slot].demand       <= fill_i.demand;
      meta_q[alloc_slot].line         <= fill_i.flit.line;
      meta_q[alloc_slot].grant_unique <= fill_i.flit.grant_unique;
      meta_q[alloc_slot].error        <= fill_i.flit.error;
    end
    if (decide && !s3_release) begin
      meta_q[s3_slot].error <= s3_error;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  logic                                   merge_valid_q;
  fb_idx_t                                merge_slot_q;
  logic    [      BANK_W-1:0]             merge_word_q;
  word_t                                  merge_data_q;
  logic    [             7:0]             merge_mask_q;
  fb_idx_t [NUM_LD_PORTS-1:0]             ret_word_slot;
  logic    [NUM_LD_PORTS-1:0][BANK_W-1:0] ret_word_idx;
  code_t   [NUM_LD_PORTS-1:0]             ret_word_code;
  logic    [     CHECK_W-1:0]             merge_syndrome;
  logic                                   merge_corrected;

  logic inj_fill;

  assign inj_fill = inj_i.arm && (inj_i.target == INJ_QUEUE) && (inj_i.target_queue == INJ_FILL_BUFFER);

  mdl_fill_buffer u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .beat_valid_i     (beat_fire && !fill_i.flit.error),
      .beat_slot_i      (beat_slot),
      .beat_sel_i       (fill_i.flit.beat),
      .beat_data_i      (fill_i.flit.data),
      .beat_poison_i    (fill_i.flit.poison),
      .inj_valid_i      (inj_fill),
      .inj_word_i       (inj_i.bank),
      .inj_double_i     (inj_i.double_bit),
      .inj_done_o       (inj_done_o),
      .merge_valid_i    (merge_valid_q),
      .merge_slot_i     (merge_slot_q),
      .merge_word_i     (merge_word_q),
      .merge_data_i     (merge_data_q),
      .merge_mask_i     (merge_mask_q),
      .merge_syndrome_o (merge_syndrome),
      .merge_corrected_o(merge_corrected),
      .line_slot_i      (fb_rd_slot_i),
      .line_data_o      (fb_rd_data_o),
      .word_slot_i      (ret_word_slot),
      .word_idx_i       (ret_word_idx),
      .word_data_o      (ret_word_code)
  );

  // ---------------------------------------------------------------------------
  // M-lane requests
  // ---------------------------------------------------------------------------

  logic       mreq_valid_q;
  fb_idx_t    mreq_slot_q;
  logic       mreq_fire;
  logic       mreq_load;
  slot_mask_t mreq_held;
  slot_mask_t mreq_gnt;

  assign mreq_fire = mreq_valid_q && m_ready_i;
  assign mreq_load = !mreq_valid_q || mreq_fire;
  assign mreq_held = mreq_valid_q ? slot_mask_t'(1) << mreq_slot_q : '0;

  mdl_arb_rr #(
      .N(FB_ENTRIES)
  ) u_mreq_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i ((ready_slots | enter_ready) & ~mreq_held),
      .take_i(mreq_load),
      .gnt_o (mreq_gnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mreq_valid_q <= 1'b0;
      mreq_slot_q  <= '0;
    end else if (mreq_load) begin
      mreq_valid_q <= mreq_gnt != '0;
      mreq_slot_q  <= slot_index(mreq_gnt);
    end
  end

  always_comb begin
    m_req_o       = '0;
    m_req_o.valid = mreq_valid_q;
    m_req_o.kind  = MOP_FILL;
    m_req_o.src   = mreq_slot_q;
    m_req_o.line  = meta_q[mreq_slot_q].line;
  end

  // ---------------------------------------------------------------------------
  // S3 decision
  // ---------------------------------------------------------------------------

  slot_meta_t s3_meta;
  logic       s3_fill;
  mshr_idx_t  s3_entry;
  logic       s3_store;
  logic       merge_store;
  logic       take_entry;
  logic       no_way;
  logic       held;
  way_t       held_way;

  assign s3_slot    = m_s3_i.src;
  assign s3_meta    = meta_q[s3_slot];
  assign s3_release = release_pass_q[s3_slot];
  assign view_idx_o = s3_entry;

  mdl_ufill_decide u_decide (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .m_s3_i        (m_s3_i),
      .meta_i        (s3_meta),
      .release_i     (s3_release),
      .mshr_m_hit_i  (mshr_m_hit_i),
      .mshr_m_entry_i(mshr_m_entry_i),
      .view_i        (view_i),
      .view_error_i  (view_error_i),
      .snp_pending_i (snp_pending_i),
      .victim_i      (victim_i),
      .pend_st_i     (pend_st_i),
      .entry_o       (s3_entry),
      .m_act_o       (m_act_o),
      .fill_o        (s3_fill),
      .decide_o      (decide),
      .take_o        (take_entry),
      .error_o       (s3_error),
      .store_o       (s3_store),
      .merge_store_o (merge_store),
      .no_way_o      (no_way),
      .held_o        (held),
      .held_way_o    (held_way)
  );

  // The store is merged into the slot in S4 and S5 and is written at the end of S5, in time
  // for the line mover's first read of the slot in S4 + 2. The slot's loads are not picked
  // in S4, so their reads, in S6 or later, see the merged word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= decide && merge_store;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide && merge_store) begin
      merge_slot_q <= s3_slot;
      merge_word_q <= bank_of(pend_st_i.paddr);
      merge_data_q <= pend_st_i.data;
      merge_mask_q <= pend_st_i.mask;
    end
  end

  // A partial store reads the old word, so a corrected one is logged as for a merged load. A
  // full store replaces the word unread.
  word_err_t merge_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_evt_q <= '0;
    end else begin
      merge_evt_q.valid    <= merge_valid_q && merge_corrected && (merge_mask_q != 8'hff);
      merge_evt_q.line     <= meta_q[merge_slot_q].line;
      merge_evt_q.word     <= merge_word_q;
      merge_evt_q.syndrome <= merge_syndrome;
      merge_evt_q.id       <= meta_q[merge_slot_q].id;
    end
  end

  assign merge_evt_o = merge_evt_q;

  always_comb begin
    fill_claim_o       = '0;
    fill_claim_o.valid = take_entry;
    fill_claim_o.idx   = s3_entry;
  end

  // ---------------------------------------------------------------------------
  // Pending store answer
  // ---------------------------------------------------------------------------

  logic                   st_pending_q;
  fb_idx_t                st_slot_q;
  logic    [  PORT_W-1:0] st_port_q;
  logic    [ST_TAG_W-1:0] st_tag_q;
  status_e                st_status_q;
  logic                   st_answer;
  logic                   st_fire;

  // The store is answered with the fill's error, or DONE once the line holds it. The entry
  // retires with the answer, so a following store miss never finds the old one still pending
  // in the MSHR file. An AMO, LR or CBO.ZERO holds its lock from the install, so the answer
  // must not wait for the CompAck, which the request channel can hold back.
  assign st_answer = take_entry && s3_store && (s3_error || merge_store);
  assign st_fire   = st_done_o.valid && st_done_ready_i;

  // The store's slot, port and tag are taken in every pass that finds it, which keeps the
  // error and merge terms off their enable. They change only while no answer is owed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_pending_q <= 1'b0;
      st_slot_q    <= '0;
      st_port_q    <= '0;
      st_tag_q     <= '0;
      st_status_q  <= STATUS_DONE;
    end else begin
      if (take_entry && s3_store && !st_pending_q) begin
        st_slot_q   <= s3_slot;
        st_port_q   <= pend_st_i.port;
        st_tag_q    <= pend_st_i.tag;
        st_status_q <= s3_error ? STATUS_ERROR : STATUS_DONE;
      end
      if (st_answer) begin
        st_pending_q <= 1'b1;
      end else if (st_fire) begin
        st_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    st_done_o        = '0;
    st_done_o.valid  = st_pending_q && entry_done[st_slot_q];
    st_done_o.port   = st_port_q;
    st_done_o.tag    = st_tag_q;
    st_done_o.status = st_status_q;
  end

  // ---------------------------------------------------------------------------
  // Merged-load returns
  // ---------------------------------------------------------------------------

  // A return takes two cycles: a slot and up to one load per lane are picked, then the words
  // are read from the slot and corrected. Every slot's picks are formed side by side and the
  // grant selects one, to keep the pick short.
  load_mask_t [  FB_ENTRIES-1:0]                   ret_mask_q;
  load_mask_t [  FB_ENTRIES-1:0]                   ret_mask_d;
  merged_ld_t [  FB_ENTRIES-1:0][  MAX_MERGED-1:0] ret_loads_q;
  load_mask_t [  FB_ENTRIES-1:0][NUM_LD_PORTS-1:0] ret_lane_q;
  load_mask_t [  FB_ENTRIES-1:0][NUM_LD_PORTS-1:0] slot_pick;
  slot_mask_t                                      merge_hold_q;
  slot_mask_t                                      ret_slots;
  slot_mask_t                                      ret_gnt;
  ret_pick_t  [NUM_LD_PORTS-1:0]                   pick_q;
  ret_pick_t  [NUM_LD_PORTS-1:0]                   pick_d;
  fb_idx_t                                         pick_slot_q;
  slot_mask_t                                      pick_gnt_q;
  slot_mask_t                                      pick_holds;
  fill_ret_t  [NUM_LD_PORTS-1:0]                   fill_ret_q;
  fill_ret_t  [NUM_LD_PORTS-1:0]                   fill_ret_d;
  word_err_t  [NUM_LD_PORTS-1:0]                   word_evt_q;
  word_err_t  [NUM_LD_PORTS-1:0]                   word_evt_d;
  load_mask_t                                      new_loads;
  load_mask_t [NUM_LD_PORTS-1:0]                   new_lanes;

  always_comb begin
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      ret_slots[slot]  = (ret_mask_q[slot] != '0) && !merge_hold_q[slot];
      pick_holds[slot] = pick_gnt_q[slot];
    end
    // A load is returned only on its own lane, which a corrupt entry may not name
    for (int unsigned load = 0; load < MAX_MERGED; load++) begin
      new_loads[load] = (MERGED_CNT_W'(load) < view_i.num_loads)
                     && (view_i.loads[load].port < PORT_W'(NUM_LD_PORTS));
      for (int unsigned lane = 0; lane < NUM_LD_PORTS; lane++) begin
        new_lanes[lane][load] = view_i.loads[load].port == PORT_W'(lane);
      end
    end
  end

  // Pick
  mdl_arb_rr #(
      .N(FB_ENTRIES)
  ) u_ret_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (ret_slots),
      .take_i(ret_slots != '0),
      .gnt_o (ret_gnt)
  );

  always_comb begin
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      for (int unsigned lane = 0; lane < NUM_LD_PORTS; lane++) begin
        slot_pick[slot][lane] = lowest_load(ret_mask_q[slot] & ret_lane_q[slot][lane]);
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LD_PORTS; lane++) begin : g_pick
    always_comb begin
      pick_d[lane] = '0;
      for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
        if (ret_gnt[slot]) begin
          pick_d[lane].valid = pick_d[lane].valid | (slot_pick[slot][lane] != '0);
          for (int unsigned load = 0; load < MAX_MERGED; load++) begin
            if (slot_pick[slot][lane][load]) begin
              pick_d[lane].ld = pick_d[lane].ld | ret_loads_q[slot][load];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      ret_mask_d[slot] = ret_mask_q[slot];
      if (ret_gnt[slot]) begin
        ret_mask_d[slot] = ret_mask_q[slot]
                         & ~(slot_pick[slot][0] | slot_pick[slot][1] | slot_pick[slot][2]);
      end
    end
    if (take_entry) begin
      ret_mask_d[s3_slot] = new_loads;
    end
  end

  // Read and correct
  for (genvar lane = 0; lane < NUM_LD_PORTS; lane++) begin : g_ret
    word_t               corrected;
    logic  [CHECK_W-1:0] syndrome;
    logic                correctable;
    logic                uncorrectable;

    assign ret_word_slot[lane] = pick_slot_q;
    assign ret_word_idx[lane]  = pick_q[lane].ld.word;

    /* verilator lint_off PINCONNECTEMPTY */
    mdl_secded_dec u_dec (
        .code_i    (ret_word_code[lane]),
        .data_o    (corrected),
        .syndrome_o(syndrome),
        .ce_o      (correctable),
        .ue_o      (uncorrectable),
        .poison_o  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_comb begin
      fill_ret_d[lane]       = '0;
      fill_ret_d[lane].valid = pick_q[lane].valid;
      fill_ret_d[lane].ld    = pick_q[lane].ld;
      fill_ret_d[lane].error = meta_q[pick_slot_q].error || uncorrectable;
      fill_ret_d[lane].data  = meta_q[pick_slot_q].error ? '0 : corrected;
      fill_ret_d[lane].slot  = pick_slot_q;
    end

    // A slot that answers ERROR for the whole line has logged its own record
    always_comb begin
      word_evt_d[lane] = '0;
      word_evt_d[lane].valid         = pick_q[lane].valid && !meta_q[pick_slot_q].error &&
          (correctable || uncorrectable);
      word_evt_d[lane].uncorrectable = uncorrectable;
      word_evt_d[lane].line = meta_q[pick_slot_q].line;
      word_evt_d[lane].word = pick_q[lane].ld.word;
      word_evt_d[lane].syndrome = syndrome;
      word_evt_d[lane].id = meta_q[pick_slot_q].id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_mask_q   <= '0;
      pick_q       <= '0;
      pick_slot_q  <= '0;
      pick_gnt_q   <= '0;
      merge_hold_q <= '0;
      fill_ret_q   <= '0;
      word_evt_q   <= '0;
    end else begin
      ret_mask_q   <= ret_mask_d;
      pick_q       <= pick_d;
      pick_slot_q  <= slot_index(ret_gnt);
      pick_gnt_q   <= (pick_d[0].valid || pick_d[1].valid || pick_d[2].valid) ? ret_gnt : '0;
      merge_hold_q <= (decide && merge_store) ? slot_mask_t'(1) << s3_slot : '0;
      fill_ret_q   <= fill_ret_d;
      word_evt_q   <= word_evt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    // Taken on every fill pass to keep the decision off this wide enable. A slot in a pass
    // has no load left to return, so an unused copy does no harm.
    if (s3_fill) begin
      ret_loads_q[s3_slot] <= view_i.loads;
      ret_lane_q[s3_slot]  <= new_lanes;
    end
  end

  assign fill_ret_o = fill_ret_q;
  assign word_evt_o = word_evt_q;

  // ---------------------------------------------------------------------------
  // Merged-load answers
  // ---------------------------------------------------------------------------

  // The CompAck and a release pass wait until every load of the slot is answered at its port.
  // A return reaches the port in S5 of its lane, or later when a corrected word takes its
  // response slot and it replays, so we count the returns read from the slot down at the
  // reports of the lanes, each given in the cycle before its answer. Both steps take at least
  // two more cycles to reach the request channel or the release.
  logic       [FB_ENTRIES-1:0][MERGED_CNT_W-1:0] unanswered_q;
  logic       [FB_ENTRIES-1:0][MERGED_CNT_W-1:0] unanswered_d;
  logic       [FB_ENTRIES-1:0][MERGED_CNT_W-1:0] answered;
  slot_mask_t                                    loads_open;

  always_comb begin
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      logic [MERGED_CNT_W-1:0] read;
      read           = '0;
      answered[slot] = '0;
      for (int unsigned lane = 0; lane < NUM_LD_PORTS; lane++) begin
        if (pick_q[lane].valid && (pick_slot_q == fb_idx_t'(slot))) begin
          read = read + 1'b1;
        end
        if (ret_done_i[lane].valid && (ret_done_i[lane].slot == fb_idx_t'(slot))) begin
          answered[slot] = answered[slot] + 1'b1;
        end
      end
      unanswered_d[slot] = unanswered_q[slot] + read - answered[slot];
      // Still open after this cycle's answers
      loads_open[slot] = (ret_mask_q[slot] != '0) || pick_holds[slot]
                      || (unanswered_q[slot] != answered[slot]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unanswered_q <= '0;
    end else begin
      unanswered_q <= unanswered_d;
    end
  end

  // Ways with loads open. Victim choice skips the way of every slot of the pass's set whose
  // merged loads are still on their way to the ports, so no fill evicts such a line. The mask
  // is built from registers only to keep it short ahead of the victim choice, so a slot still
  // counts as open in the cycle of its last answer.
  set_t       [FB_ENTRIES-1:0]                   slot_set_q;
  way_t       [FB_ENTRIES-1:0]                   slot_way_q;
  slot_mask_t                                    slot_held_q;
  slot_mask_t                                    open_q;

  always_ff @(posedge clk_i) begin
    if (s3_fill) begin
      slot_set_q[s3_slot]  <= m_s3_i.set;
      slot_way_q[s3_slot]  <= held_way;
      slot_held_q[s3_slot] <= decide && held;
    end
  end

  always_comb begin
    open_ways_o = '0;
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      open_q[slot] = (ret_mask_q[slot] != '0) || pick_gnt_q[slot] || (unanswered_q[slot] != '0);
      if (open_q[slot] && slot_held_q[slot] && (slot_set_q[slot] == m_s3_i.set)) begin
        open_ways_o = open_ways_o | (way_mask_t'(1) << slot_way_q[slot]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CompAck
  // ---------------------------------------------------------------------------

  logic       ack_valid_q;
  fb_idx_t    ack_slot_q;
  logic       ack_fire;
  logic       ack_load;
  slot_mask_t ack_held;
  slot_mask_t ack_gnt;

  assign ack_fire = ack_valid_q && ack_ready_i;
  assign ack_load = !ack_valid_q || ack_fire;
  assign ack_held = ack_valid_q ? slot_mask_t'(1) << ack_slot_q : '0;

  mdl_arb_rr #(
      .N(FB_ENTRIES)
  ) u_ack_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i ((ack_slots | enter_ack) & ~ack_held),
      .take_i(ack_load),
      .gnt_o (ack_gnt)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_slot_q  <= '0;
    end else if (ack_load) begin
      ack_valid_q <= ack_gnt != '0;
      ack_slot_q  <= slot_index(ack_gnt);
    end
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_id_o    = meta_q[ack_slot_q].id;

  // ---------------------------------------------------------------------------
  // Entry retire or reissue, then the slot frees
  // ---------------------------------------------------------------------------

  slot_mask_t finish_gnt;
  fb_idx_t    finish_slot;
  mshr_cmd_t  retire_q;
  mshr_cmd_t  reissue_q;

  // One entry command a cycle. A slot whose store was just answered goes first, so its entry
  // retires with the answer.
  assign finish_gnt  = st_fire ? slot_mask_t'(1) << st_slot_q : lowest_slot(entry_slots);
  assign finish_slot = slot_index(finish_gnt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q  <= '0;
      reissue_q <= '0;
    end else begin
      retire_q.valid  <= (finish_gnt != '0) && (finish_q[finish_slot] == FINISH_RETIRE);
      retire_q.idx    <= entry_q[finish_slot];
      reissue_q.valid <= (finish_gnt != '0) && (finish_q[finish_slot] == FINISH_REISSUE);
      reissue_q.idx   <= entry_q[finish_slot];
    end
  end

  assign fill_retire_o  = retire_q;
  assign fill_reissue_o = reissue_q;

  // ---------------------------------------------------------------------------
  // Slot state machine
  // ---------------------------------------------------------------------------

  // A slot can join the M-lane and CompAck requests in the cycle it gets there, and it frees at
  // its CompAck once its entry is done with. This keeps the residency per line short. An entry
  // retires once its pass is done and its loads have been read out of the slot, because the
  // busy line keeps every new miss off it until the CompAck is queued. One sent back to
  // request E waits for the CompAck, so its new read follows it.
  always_comb begin
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      free_slots[slot] = state_q[slot] == SLOT_FREE;
      ready_slots[slot] = state_q[slot] == SLOT_READY;
      ack_slots[slot] = state_q[slot] == SLOT_ACK;
      owes_store[slot] = st_pending_q && (st_slot_q == fb_idx_t'(slot));
      enter_ready[slot]   = (beat1_fire && (beat1_slot_q == fb_idx_t'(slot)))
                         || (beat0_fire && fill_i.flit.error && (alloc_slot == fb_idx_t'(slot)));
      done_now[slot]      = m_done_i.valid && (m_done_i.kind == MOP_FILL)
                         && (m_done_i.src == fb_idx_t'(slot));
      enter_ack[slot]     = (done_now[slot] || (state_q[slot] == SLOT_LOADS)) && !loads_open[slot]
                         && !(need_release_q[slot] && !release_pass_q[slot]);
      enter_release[slot] = (done_now[slot] || (state_q[slot] == SLOT_LOADS)) && !loads_open[slot]
                         && need_release_q[slot] && !release_pass_q[slot];
      entry_done[slot]    = passed_q[slot] && (ret_mask_q[slot] == '0) && !pick_gnt_q[slot];
      entry_slots[slot]   = ((finish_q[slot] == FINISH_RETIRE) && entry_done[slot]
                             && !owes_store[slot])
                         || ((finish_q[slot] == FINISH_REISSUE)
                             && ((state_q[slot] == SLOT_FINISH)
                              || (ack_fire && (ack_slot_q == fb_idx_t'(slot)))));
      free_now[slot]      = ((state_q[slot] == SLOT_FINISH)
                          || (ack_fire && (ack_slot_q == fb_idx_t'(slot))))
                         && ((finish_q[slot] == FINISH_NONE) || finish_gnt[slot]);
    end
  end

  always_comb begin
    state_d        = state_q;
    finish_d       = finish_q;
    entry_d        = entry_q;
    need_release_d = need_release_q;
    release_pass_d = release_pass_q;
    passed_d       = passed_q | done_now;

    // Intake
    if (beat0_fire) begin
      state_d[alloc_slot]        = fill_i.flit.error ? SLOT_READY : SLOT_BEAT1;
      finish_d[alloc_slot]       = FINISH_NONE;
      need_release_d[alloc_slot] = 1'b0;
      release_pass_d[alloc_slot] = 1'b0;
      passed_d[alloc_slot]       = 1'b0;
    end
    if (beat1_fire) begin
      state_d[beat1_slot_q] = SLOT_READY;
    end

    // M lane
    if (mreq_fire) begin
      state_d[mreq_slot_q] = SLOT_PASS;
    end
    if (s3_fill) begin
      state_d[s3_slot] = decide ? SLOT_MOVE : SLOT_READY;
    end
    if (take_entry) begin
      entry_d[s3_slot] = s3_entry;
      finish_d[s3_slot] = (s3_store && !s3_error && !merge_store) ? FINISH_REISSUE : FINISH_RETIRE;
      // Loads served without an install still need a release, after the loads
      need_release_d[s3_slot] = no_way && (new_loads != '0);
    end
    // Loads answered, then the release pass if one is owed, then the CompAck
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      if (enter_release[slot]) begin
        state_d[slot]        = SLOT_READY;
        release_pass_d[slot] = 1'b1;
      end else if (enter_ack[slot]) begin
        state_d[slot] = SLOT_ACK;
      end else if (done_now[slot]) begin
        state_d[slot] = SLOT_LOADS;
      end
    end

    if (ack_fire) begin
      state_d[ack_slot_q] = SLOT_FINISH;
    end
    if (finish_gnt != '0) begin
      finish_d[finish_slot] = FINISH_NONE;
    end
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      if (free_now[slot]) begin
        state_d[slot] = SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
        state_q[slot]  <= SLOT_FREE;
        finish_q[slot] <= FINISH_NONE;
      end
      entry_q        <= '0;
      need_release_q <= '0;
      release_pass_q <= '0;
      passed_q       <= '0;
    end else begin
      state_q        <= state_d;
      finish_q       <= finish_d;
      entry_q        <= entry_d;
      need_release_q <= need_release_d;
      release_pass_q <= release_pass_d;
      passed_q       <= passed_d;
    end
  end

  // Lane ops on a slot's line replay from the pass's S0 until its CompAck is queued, so no
  // load can adopt the request after the pass has looked for an entry.
  always_comb begin
    for (int unsigned slot = 0; slot < FB_ENTRIES; slot++) begin
      fill_busy_o[slot].valid = (state_q[slot] == SLOT_PASS) || (state_q[slot] == SLOT_MOVE)
                             || (state_q[slot] == SLOT_LOADS) || (state_q[slot] == SLOT_ACK)
                             || ((state_q[slot] == SLOT_READY) && release_pass_q[slot]);
      fill_busy_o[slot].line = meta_q[slot].line;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic ports_in_range;

  always_comb begin
    ports_in_range = 1'b1;
    for (int unsigned load = 0; load < MAX_MERGED; load++) begin
      if (new_loads[load] && (view_i.loads[load].port >= PORT_W'(NUM_LD_PORTS))) begin
        ports_in_range = 1'b0;
      end
    end
  end

  `MDL_ASSERT_HANDSHAKE(m_req_held, m_req_o.valid, m_ready_i, m_req_o)
  `MDL_ASSERT_HANDSHAKE(ack_held_stable, ack_valid_o, ack_ready_i, ack_id_o)
  `MDL_ASSERT_HANDSHAKE(st_done_held, st_done_o.valid, st_done_ready_i, st_done_o)
  `MDL_ASSERT(beat0_into_free_slot, beat0_fire |-> (state_q[alloc_slot] == SLOT_FREE))
  `MDL_ASSERT(beat1_into_waiting_slot,
              beat1_fire |-> (beat1_wait_q && (state_q[beat1_slot_q] == SLOT_BEAT1)))
  `MDL_ASSERT(beat0_not_while_beat1_due, beat_fire |-> (beat1_wait_q == fill_i.flit.beat))
  `MDL_ASSERT(pass_for_slot_in_lane, s3_fill |-> (state_q[s3_slot] == SLOT_PASS))
  `MDL_ASSERT(
      done_for_slot_moving,
      (m_done_i.valid && (m_done_i.kind == MOP_FILL)) |-> (state_q[m_done_i.src] == SLOT_MOVE))
  `MDL_ASSERT(ack_from_ack_state, ack_valid_o |-> (state_q[ack_slot_q] == SLOT_ACK))
  `MDL_ASSERT(entry_done_after_pass, (finish_gnt != '0) |-> entry_done[finish_slot])
  `MDL_ASSERT(reissue_after_ack,
              ((finish_gnt != '0) && (finish_q[finish_slot] == FINISH_REISSUE))
                  |-> ((state_q[finish_slot] == SLOT_FINISH)
                    || (ack_fire && (ack_slot_q == finish_slot))))
  `MDL_ASSERT(store_answered_before_retire,
              (finish_gnt != '0) |-> (!owes_store[finish_slot] || st_fire))
  `MDL_ASSERT(answered_store_retires, st_fire |-> (finish_q[st_slot_q] == FINISH_RETIRE))
  for (genvar slot = 0; slot < FB_ENTRIES; slot++) begin : g_free_check
    `MDL_ASSERT(slot_freed_after_ack,
                (state_d[slot] == SLOT_FREE) && (state_q[slot] != SLOT_FREE)
                    |-> ((state_q[slot] == SLOT_FINISH) || (ack_fire && (ack_slot_q == slot))))
    `MDL_ASSERT(slot_freed_without_entry,
                free_now[slot] |-> ((finish_q[slot] == FINISH_NONE) || finish_gnt[slot])
                                   && (!owes_store[slot] || st_fire))
  end
  `MDL_ASSERT(install_skips_open_ways,
              (decide && m_act_o.wr_line && !m_s3_i.hit)
                  |-> ((open_ways_o & (way_mask_t'(1) << m_act_o.wr_way)) == '0))
  `MDL_COVER(open_way_skipped, decide && m_act_o.wr_line && !m_s3_i.hit && (open_ways_o != '0))
  `MDL_ASSERT(merged_loads_to_load_lanes, (take_entry && !view_error_i) |-> ports_in_range)
  `MDL_ASSERT(one_pending_store, st_answer |-> !st_pending_q)
  for (genvar lane = 0; lane < NUM_LD_PORTS; lane++) begin : g_ret_check
    `MDL_ASSERT(fill_ret_own_lane,
                fill_ret_q[lane].valid |-> (fill_ret_q[lane].ld.port == PORT_W'(lane)))
  end
  `MDL_ASSERT(ack_after_answers,
              ack_valid_o |-> (unanswered_q[ack_slot_q] == '0) && (ret_mask_q[ack_slot_q] == '0)
                               && !pick_holds[ack_slot_q])
  `MDL_ASSERT(release_pass_after_answers,
              (m_req_o.valid && release_pass_q[mreq_slot_q]) |-> !loads_open[mreq_slot_q])
  for (genvar slot = 0; slot < FB_ENTRIES; slot++) begin : g_answer_check
    `MDL_ASSERT(answer_of_read_return, answered[slot] <= unanswered_q[slot])
    `MDL_ASSERT(answers_only_while_open,
                (unanswered_q[slot] != '0)
                    |-> ((state_q[slot] == SLOT_MOVE) || (state_q[slot] == SLOT_LOADS)))
    // A line that a fill evicts or drops has no merged load left to answer, and its way was
    // kept from the victim choice while it had
    `MDL_ASSERT(no_release_under_open_loads,
                (decide && m_act_o.release_line && (s3_slot != fb_idx_t'(slot))
                 && (m_act_o.rel_line == meta_q[slot].line)) |-> !loads_open[slot])
  end

endmodule
