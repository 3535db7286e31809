// Victim selection and the eight-line write-back buffer.
// A dirty victim's eight code words are copied in by the line mover, and once the line is
// complete we offer a WriteBack header to the link, which then reads the two beats through
// the SECDED decoders. A slot leaves on its WbAck, or at once when a snoop takes the data
// before the link took the header, and every leave is broadcast on release_o.
module mdl_wb
  import mdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Maintenance lane
    // The pass's source and hit are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_s3_t                     m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  way_mask_t                 busy_ways_i,
    output victim_t                   victim_o,
    input  wb_alloc_t                 alloc_i,
    input  wb_event_t                 clean_i = '0,
    input  line_rd_t  [NUM_BANKS-1:0] line_rd_i,

    // Miss search with the S2 lines of the core lanes
    input  line_event_t [NUM_CORE_LANES-1:0] lane_line_i,
    output logic        [NUM_CORE_LANES-1:0] lane_hit_o,

    // Snoops
    output logic                           snp_hit_o,
    output wb_idx_t                        snp_slot_o,
    output logic                           snp_sent_o,
    input  wb_idx_t                        snp_rd_slot_i,
    output code_t     [WORDS_PER_LINE-1:0] snp_rd_data_o,
    input  wb_event_t                      snp_mark_i,

    // Link
    output wb_hdr_req_t                  hdr_o,
    output logic                         hdr_clean_o,
    input  logic                         hdr_ready_i,
    input  wb_idx_t                      beat_slot_i,
    input  logic                         beat_sel_i,
    output logic        [    BEAT_W-1:0] beat_data_o,
    output logic        [BEAT_WORDS-1:0] beat_poison_o,
    input  logic                         beat_take_i = 1'b0,
    output word_err_t                    word_evt_o,
    input  wb_event_t                    ack_i,
    output line_event_t                  release_o,

    // AMO sequencer, waiting for its line to leave
    input  line_t amo_line_i = '0,
    output logic  amo_hit_o,

    // Repair pass, which must not write back a line held here
    input  line_t repair_line_i = '0,
    output logic  repair_hit_o,

    // Error injection into the next word of the chosen bank written into a slot
    input  inj_t inj_i = '0,
    output logic inj_done_o
);

  `include "mdl_assert.svh"

  // A slot in RELEASE has left the protocol and waits for its turn on release_o
  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_FILL    = 3'd1,
    SLOT_WAIT    = 3'd2,
    SLOT_SENT    = 3'd3,
    SLOT_RELEASE = 3'd4
  } slot_state_e;

  typedef logic [WB_ENTRIES-1:0] slot_mask_t;
  typedef logic [WORDS_PER_LINE-1:0] word_mask_t;

  slot_state_e                                      state_q        [WB_ENTRIES];
  slot_state_e                                      state_d        [WB_ENTRIES];
  slot_mask_t                                       snooped_q;
  slot_mask_t                                       snooped_d;
  slot_mask_t                                       clean_q;
  slot_mask_t                                       clean_d;
  word_mask_t  [WB_ENTRIES-1:0]                     words_q;
  word_mask_t  [WB_ENTRIES-1:0]                     words_d;
  line_t       [WB_ENTRIES-1:0]                     line_q;
  code_t       [WB_ENTRIES-1:0][WORDS_PER_LINE-1:0] data_q;

  logic                                             hdr_valid_q;
  logic                                             hdr_valid_d;
  wb_idx_t                                          hdr_slot_q;
  wb_idx_t                                          hdr_slot_d;
  logic                                             hdr_fire;
  logic                                             hdr_load;
  logic                                             hdr_withdraw;
  slot_mask_t                                       hdr_candidates;
  slot_mask_t                                       hdr_gnt;

  slot_mask_t                                       busy;
  slot_mask_t                                       waiting;
  slot_mask_t                                       releasing;
  slot_mask_t                                       release_gnt;
  slot_mask_t                                       alloc_hit;
  slot_mask_t                                       clean_hit;
  slot_mask_t                                       mark_hit;
  slot_mask_t                                       ack_hit;
  slot_mask_t                                       presented;
  slot_mask_t                                       snp_match;
  word_mask_t  [WB_ENTRIES-1:0]                     word_in;

  function automatic wb_idx_t slot_index(slot_mask_t slots);
    wb_idx_t index;
    index = '0;
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      if (slots[slot]) begin
        index = wb_idx_t'(slot);
      end
    end
    return index;
  endfunction

  function automatic slot_mask_t lowest_slot(slot_mask_t slots);
    return slots & (~slots + 1'b1);
  endfunction

  // Victim
  mdl_victim u_victim (
      .ways_i       (m_s3_i.ways),
      .plru_i       (m_s3_i.plru),
      .set_i        (m_s3_i.set),
      .busy_ways_i  (busy_ways_i),
      .found_o      (victim_o.found),
      .way_o        (victim_o.way),
      .dirty_o      (victim_o.dirty),
      .line_o       (victim_o.line),
      .clean_found_o(victim_o.clean_found),
      .clean_way_o  (victim_o.clean_way)
  );

  // The slot allocated in S4 is still free in state_q, so it is hidden from the S3 choice
  slot_mask_t free_slots;

  always_comb begin
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      free_slots[slot] = (state_q[slot] == SLOT_FREE) && !alloc_hit[slot];
    end
  end

  assign victim_o.wb_free = free_slots != '0;
  assign victim_o.wb_slot = slot_index(lowest_slot(free_slots));

  // Per-slot events
  always_comb begin
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      busy[slot]      = state_q[slot] != SLOT_FREE;
      waiting[slot]   = state_q[slot] == SLOT_WAIT;
      releasing[slot] = state_q[slot] == SLOT_RELEASE;
      alloc_hit[slot] = alloc_i.valid && (alloc_i.slot == wb_idx_t'(slot));
      clean_hit[slot] = clean_i.valid && (clean_i.slot == wb_idx_t'(slot));
      mark_hit[slot]  = snp_mark_i.valid && (snp_mark_i.slot == wb_idx_t'(slot));
      ack_hit[slot]   = ack_i.valid && (ack_i.slot == wb_idx_t'(slot));
      presented[slot] = hdr_valid_q && (hdr_slot_q == wb_idx_t'(slot));
      for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
        word_in[slot][word] = line_rd_i[word].valid && (line_rd_i[word].dest == RD_TO_WB) &&
          (line_rd_i[word].slot == wb_idx_t'(slot));
      end
    end
  end

  // Release, one slot a cycle
  assign release_gnt     = lowest_slot(releasing);
  assign release_o.valid = releasing != '0;
  assign release_o.line  = line_q[slot_index(release_gnt)];

  // Slot state
  always_comb begin
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      state_d[slot]   = state_q[slot];
      snooped_d[slot] = snooped_q[slot];
      clean_d[slot]   = clean_q[slot];
      words_d[slot]   = words_q[slot] | word_in[slot];

      case (state_q[slot])
        SLOT_FREE: begin
          words_d[slot] = '0;
          if (alloc_hit[slot]) begin
            state_d[slot]   = SLOT_FILL;
            snooped_d[slot] = 1'b0;
            clean_d[slot]   = clean_hit[slot];
          end
        end

        SLOT_FILL: begin
          if (&words_d[slot]) begin
            state_d[slot] = SLOT_WAIT;
          end
        end

        // A snoop on an offered header that the link has not taken withdraws the offer,
        // so the WriteBack of a snooped slot goes out only when it was already on its way.
        SLOT_WAIT: begin
          if (presented[slot] && hdr_fire) begin
            state_d[slot] = SLOT_SENT;
            if (mark_hit[slot]) begin
              snooped_d[slot] = 1'b1;
            end
          end else if (mark_hit[slot]) begin
            state_d[slot] = SLOT_RELEASE;
          end
        end

        SLOT_SENT: begin
          if (ack_hit[slot]) begin
            state_d[slot] = SLOT_RELEASE;
          end
          if (mark_hit[slot]) begin
            snooped_d[slot] = 1'b1;
          end
        end

        SLOT_RELEASE: begin
          if (release_gnt[slot]) begin
            state_d[slot] = SLOT_FREE;
          end
        end

        default: begin
          state_d[slot] = SLOT_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
        state_q[slot] <= SLOT_FREE;
      end
      snooped_q <= '0;
      clean_q   <= '0;
      words_q   <= '0;
      line_q    <= '0;
    end else begin
      for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
        state_q[slot] <= state_d[slot];
        if (alloc_hit[slot]) begin
          line_q[slot] <= alloc_i.line;
        end
      end
      snooped_q <= snooped_d;
      clean_q   <= clean_d;
      words_q   <= words_d;
    end
  end

  // Line data, written one word per bank by the line mover
  logic                       inj_word;
  code_t [WORDS_PER_LINE-1:0] word_flip;

  assign inj_word = inj_i.arm && (inj_i.target == INJ_QUEUE) && (inj_i.target_queue == INJ_WB_BUFFER) &&
      line_rd_i[inj_i.bank].valid && (line_rd_i[inj_i.bank].dest == RD_TO_WB);
  assign inj_done_o = inj_word;

  always_comb begin
    word_flip = '0;
    word_flip[inj_i.bank] = inj_word ? (inj_i.double_bit ? code_t'(3) : code_t'(1)) : '0;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
        if (word_in[slot][word]) begin
          data_q[slot][word] <= line_rd_i[word].data ^ word_flip[word];
        end
      end
    end
  end

  // WriteBack header
  assign hdr_fire = hdr_valid_q && hdr_ready_i;
  assign hdr_withdraw = hdr_valid_q && !hdr_ready_i && snp_mark_i.valid &&
      (snp_mark_i.slot == hdr_slot_q);
  assign hdr_load = !hdr_valid_q || hdr_fire || hdr_withdraw;

  always_comb begin
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      hdr_candidates[slot] = waiting[slot] && !presented[slot] && !mark_hit[slot];
    end
  end

  mdl_arb_rr #(
      .N(WB_ENTRIES)
  ) u_hdr_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (hdr_candidates),
      .take_i(hdr_load),
      .gnt_o (hdr_gnt)
  );

  always_comb begin
    hdr_valid_d = hdr_valid_q && !hdr_fire && !hdr_withdraw;
    hdr_slot_d  = hdr_slot_q;
    if (hdr_load && (hdr_gnt != '0)) begin
      hdr_valid_d = 1'b1;
      hdr_slot_d  = slot_index(hdr_gnt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      hdr_slot_q  <= '0;
    end else begin
      hdr_valid_q <= hdr_valid_d;
      hdr_slot_q  <= hdr_slot_d;
    end
  end

  assign hdr_o.valid = hdr_valid_q;
  assign hdr_o.slot  = hdr_slot_q;
  assign hdr_o.line  = line_q[hdr_slot_q];

  // A CBO.CLEAN copy goes out as WRITE_CLEAN, which leaves the line with us
  assign hdr_clean_o = clean_q[hdr_slot_q];

  // Write-back beats, corrected on the way out
  logic [BEAT_WORDS-1:0]              beat_ce;
  logic [BEAT_WORDS-1:0][CHECK_W-1:0] beat_syndrome;

  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_beat
    code_t code;
    word_t corrected;
    logic  uncorrectable;

    assign code = data_q[beat_slot_i][{beat_sel_i, 2'(word)}];

    // ue_o already covers the poison code
    /* verilator lint_off PINCONNECTEMPTY */
    mdl_secded_dec u_dec (
        .code_i    (code),
        .data_o    (corrected),
        .syndrome_o(beat_syndrome[word]),
        .ce_o      (beat_ce[word]),
        .ue_o      (uncorrectable),
        .poison_o  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign beat_data_o[word*WORD_W+:WORD_W] = uncorrectable ? code[WORD_W-1:0] : corrected;
    assign beat_poison_o[word]              = uncorrectable;
  end

  // Corrected words are reported as the link takes their beat. A poisoned word is
  // seen by the error unit on the channel.
  word_err_t word_evt_d;
  word_err_t word_evt_q;

  always_comb begin
    word_evt_d       = '0;
    word_evt_d.valid = beat_take_i && (beat_ce != '0);
    word_evt_d.line  = line_q[beat_slot_i];
    word_evt_d.id    = id_t'(WB_ID_BASE) + id_t'(beat_slot_i);
    for (int word = BEAT_WORDS - 1; word >= 0; word--) begin
      if (beat_ce[word]) begin
        word_evt_d.word     = {beat_sel_i, 2'(word)};
        word_evt_d.syndrome = beat_syndrome[word];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_evt_q <= '0;
    end else begin
      word_evt_q <= word_evt_d;
    end
  end

  assign word_evt_o = word_evt_q;

  // A line leaving in this cycle is no longer found. One allocated in S3 of a lane op, after
  // its S2 search, is an eviction whose tag write replays that op.
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_CORE_LANES; lane++) begin
      lane_hit_o[lane] = lane_line_i[lane].valid && alloc_i.valid
                      && (alloc_i.line == lane_line_i[lane].line);
      for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
        if (lane_line_i[lane].valid && busy[slot] && !release_gnt[slot]
            && (line_q[slot] == lane_line_i[lane].line)) begin
          lane_hit_o[lane] = 1'b1;
        end
      end
    end
  end

  // Snoop lookup
  always_comb begin
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      snp_match[slot] = busy[slot] && !releasing[slot] && !snooped_q[slot] &&
        (line_q[slot] == m_s3_i.line);
    end
  end

  assign snp_hit_o     = snp_match != '0;
  assign snp_slot_o    = slot_index(snp_match);
  assign snp_sent_o    = state_q[snp_slot_o] == SLOT_SENT;
  assign snp_rd_data_o = data_q[snp_rd_slot_i];

  // AMO line search
  always_comb begin
    amo_hit_o = 1'b0;
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      if (busy[slot] && (line_q[slot] == amo_line_i)) begin
        amo_hit_o = 1'b1;
      end
    end
  end

  // Repair line search. A line leaving in this cycle is no longer found, and one
  // allocated by the pass ahead is found already.
  always_comb begin
    repair_hit_o = alloc_i.valid && (alloc_i.line == repair_line_i);
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      if (busy[slot] && !release_gnt[slot] && (line_q[slot] == repair_line_i)) begin
        repair_hit_o = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  slot_mask_t filling;
  slot_mask_t sent;
  slot_mask_t alloc_duplicate;
  slot_mask_t stray_words;
  slot_mask_t in_use_q;
  logic       mark_allowed;

  assign mark_allowed = (waiting[snp_mark_i.slot] || sent[snp_mark_i.slot]) &&
      !snooped_q[snp_mark_i.slot];

  always_comb begin
    for (int unsigned slot = 0; slot < WB_ENTRIES; slot++) begin
      filling[slot] = state_q[slot] == SLOT_FILL;
      sent[slot] = state_q[slot] == SLOT_SENT;
      alloc_duplicate[slot] = alloc_i.valid && busy[slot] && !release_gnt[slot] &&
        (line_q[slot] == alloc_i.line);
      stray_words[slot]     = (word_in[slot] != '0) &&
        (!filling[slot] || ((word_in[slot] & words_q[slot]) != '0));
    end
  end

  // Shadow of slot use, for the release-once check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= (in_use_q | alloc_hit) & ~release_gnt;
    end
  end

  // The header offer is held until taken, unless a snoop withdraws it
  `MDL_ASSERT(hdr_handshake,
              (hdr_o.valid && !hdr_ready_i && !hdr_withdraw) |=> (hdr_o.valid && $stable(hdr_o)))
  `MDL_ASSERT(clean_with_alloc, clean_i.valid |-> (alloc_i.valid && (alloc_i.slot == clean_i.slot)))
  `MDL_ASSERT(alloc_into_free_slot, alloc_i.valid |-> (state_q[alloc_i.slot] == SLOT_FREE))
  `MDL_ASSERT(alloc_line_not_held, alloc_duplicate == '0)
  `MDL_ASSERT(words_into_filling_slot, stray_words == '0)
  `MDL_ASSERT(alloc_once_per_use, (alloc_hit & in_use_q) == '0)
  `MDL_ASSERT(release_once_per_use, (release_gnt & ~in_use_q) == '0)
  `MDL_ASSERT(ack_for_sent_slot, ack_i.valid |-> sent[ack_i.slot])
  `MDL_ASSERT(mark_for_held_line, snp_mark_i.valid |-> mark_allowed)
  `MDL_ASSERT(snoop_hit_unique, $onehot0(snp_match))
  `MDL_ASSERT(snoop_never_on_filling_slot,
              (m_s3_i.valid && (m_s3_i.kind == MOP_SNOOP)) |-> ((snp_match & filling) == '0))
  `MDL_ASSERT(snooped_slot_was_sent, (snooped_q & busy & ~sent & ~releasing) == '0)
  `MDL_COVER(snoop_before_header,
             snp_mark_i.valid && waiting[snp_mark_i.slot] && !presented[snp_mark_i.slot])
  `MDL_COVER(snoop_withdraws_header, hdr_withdraw)
  `MDL_COVER(snoop_after_header, snp_mark_i.valid && sent[snp_mark_i.slot])
  `MDL_COVER(write_clean_sent, hdr_fire && hdr_clean_o)
  `MDL_COVER(snoop_on_write_clean, snp_mark_i.valid && clean_q[snp_mark_i.slot])
`endif

endmodule
