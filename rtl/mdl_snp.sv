// Snoop queue, MESI transitions and snoop responses.
// Every snoop waits in one of eight entries, takes one maintenance-lane pass and answers
// in S3 with the state change, a dirty-line read or a copy from the write-back buffer.
// Snoops to one line pass in arrival order, and the response leaves once the pass is done.
// Dirty data are kept as code words and corrected as each beat of the response is built.
module mdl_snp
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_secded_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Snoop channel
    input  logic      snp_valid_i,
    output logic      snp_ready_o,
    input  snp_flit_t snp_i,
    output logic      snp_credit_o,

    // Snoop response channel
    output logic       srsp_valid_o,
    input  logic       srsp_ready_i,
    output srsp_flit_t srsp_o,

    // Corrected word of the response flit taken in this cycle
    output word_err_t word_evt_o,

    // Maintenance lane
    output m_req_t                   m_req_o,
    input  logic                     m_ready_i,
    // The snoop answer does not need the PLRU
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_s3_t                    m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output m_act_t                   m_act_o,
    input  m_done_t                  m_done_i,
    input  line_rd_t [NUM_BANKS-1:0] line_rd_i,
    output logic                     pending_o,

    // Line locked by the AMO sequencer
    input line_event_t lock_i = '0,

    // Write-back buffer
    input  logic                           wb_hit_i,
    input  wb_idx_t                        wb_slot_i,
    input  logic                           wb_sent_i,
    output wb_idx_t                        wb_rd_slot_o,
    input  code_t     [WORDS_PER_LINE-1:0] wb_rd_data_i,
    output wb_event_t                      wb_mark_o
);

  `include "mdl_assert.svh"

  localparam int unsigned COUNT_W = $clog2(SNPQ_ENTRIES + 1);

  typedef enum logic [2:0] {
    ENTRY_FREE    = 3'd0,
    ENTRY_QUEUED  = 3'd1,
    ENTRY_ISSUED  = 3'd2,
    ENTRY_PASSED  = 3'd3,
    ENTRY_RESPOND = 3'd4,
    ENTRY_SENDING = 3'd5
  } entry_state_e;

  typedef logic [SNPQ_ENTRIES-1:0] entry_mask_t;
  typedef logic [SNPQ_IDX_W-1:0] entry_idx_t;
  typedef logic [WORDS_PER_LINE-1:0] word_mask_t;

  entry_state_e                                        state_q       [SNPQ_ENTRIES];
  entry_state_e                                        state_d       [SNPQ_ENTRIES];
  snp_flit_t    [SNPQ_ENTRIES-1:0]                     snoop_q;
  entry_mask_t  [SNPQ_ENTRIES-1:0]                     block_q;
  entry_mask_t  [SNPQ_ENTRIES-1:0]                     block_d;
  entry_mask_t                                         shared_q;
  entry_mask_t                                         shared_d;
  entry_mask_t                                         has_data_q;
  entry_mask_t                                         has_data_d;
  word_mask_t   [SNPQ_ENTRIES-1:0]                     words_q;
  word_mask_t   [SNPQ_ENTRIES-1:0]                     words_d;
  code_t        [SNPQ_ENTRIES-1:0][WORDS_PER_LINE-1:0] data_q;
  word_mask_t   [SNPQ_ENTRIES-1:0]                     poison_q;

  entry_mask_t                                         free;
  entry_mask_t                                         queued;
  entry_mask_t                                         outstanding;
  entry_mask_t                                         alloc_gnt;
  entry_mask_t                                         arrival_match;
  entry_mask_t                                         pending_match;
  entry_mask_t                                         done_clear;
  word_mask_t   [SNPQ_ENTRIES-1:0]                     word_in;

  logic                                                alive_q;
  logic                                                snp_fire;

  function automatic entry_idx_t entry_index(entry_mask_t entries);
    entry_idx_t index;
    index = '0;
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      if (entries[entry]) begin
        index = entry_idx_t'(entry);
      end
    end
    return index;
  endfunction

  function automatic entry_mask_t entry_onehot(entry_idx_t index);
    return entry_mask_t'(1) << index;
  endfunction

  // Entry classes
  always_comb begin
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      free[entry] = state_q[entry] == ENTRY_FREE;
      queued[entry] = state_q[entry] == ENTRY_QUEUED;
      outstanding[entry]   = (state_q[entry] == ENTRY_QUEUED) ||
        (state_q[entry] == ENTRY_ISSUED) || (state_q[entry] == ENTRY_PASSED);
      arrival_match[entry] = outstanding[entry] && (snoop_q[entry].line == snp_i.line);
      pending_match[entry] = outstanding[entry] && (snoop_q[entry].line == m_s3_i.line);
      for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
        word_in[entry][word] = line_rd_i[word].valid && (line_rd_i[word].dest == RD_TO_SNP) &&
          (line_rd_i[word].slot == wb_idx_t'(entry));
      end
    end
  end

  assign pending_o = pending_match != '0;

  // Arrival
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Credits guarantee a free entry for every snoop
  assign snp_ready_o = alive_q;
  assign snp_fire    = snp_valid_i && snp_ready_o;
  assign alloc_gnt   = free & (~free + 1'b1);

  // Maintenance-lane request
  logic        req_valid_q;
  logic        req_valid_d;
  entry_idx_t  req_idx_q;
  entry_idx_t  req_idx_d;
  logic        req_fire;
  logic        req_load;
  entry_mask_t req_candidates;
  entry_mask_t req_gnt;
  entry_mask_t parity_wait_q;

  assign req_fire = req_valid_q && m_ready_i;
  assign req_load = !req_valid_q || req_fire;

  // A snoop to the locked line stays queued until the lock ends
  always_comb begin
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      req_candidates[entry] = queued[entry] && (block_q[entry] == '0) && !parity_wait_q[entry] &&
        !(req_valid_q && (req_idx_q == entry_idx_t'(entry))) &&
        !(lock_i.valid && (snoop_q[entry].line == lock_i.line));
    end
  end

  mdl_arb_rr #(
      .N(SNPQ_ENTRIES)
  ) u_req_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (req_candidates),
      .take_i(req_load),
      .gnt_o (req_gnt)
  );

  always_comb begin
    req_valid_d = req_valid_q && !req_fire;
    req_idx_d   = req_idx_q;
    if (req_load && (req_gnt != '0)) begin
      req_valid_d = 1'b1;
      req_idx_d   = entry_index(req_gnt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_idx_q   <= '0;
    end else begin
      req_valid_q <= req_valid_d;
      req_idx_q   <= req_idx_d;
    end
  end

  assign m_req_o.valid = req_valid_q;
  assign m_req_o.kind  = MOP_SNOOP;
  assign m_req_o.src   = FB_IDX_W'(req_idx_q);
  assign m_req_o.line  = snoop_q[req_idx_q].line;

  // Pass in S3
  logic        s3_mine;
  entry_idx_t  s3_idx;
  logic        s3_unique;
  tag_t        hit_tag;
  line_state_t hit_state;
  line_state_t next_state;
  logic        take_array;
  logic        take_buffer;
  logic        take_lost;
  logic        mark_buffer;
  logic        change_state;
  logic        set_parity_bad;
  logic        s3_locked;
  logic        s3_replay;

  assign s3_mine        = m_s3_i.valid && (m_s3_i.kind == MOP_SNOOP);
  assign s3_idx         = entry_idx_t'(m_s3_i.src);
  assign s3_unique      = snoop_q[s3_idx].op == SNP_UNIQUE;

  // A set with a bad tag or state is left alone until the error unit has repaired it
  assign set_parity_bad = (tag_parity_bad(m_s3_i.ways) | state_parity_bad(m_s3_i.ways)) != '0;
  // A pass that entered before its line was locked goes back to the queue
  assign s3_locked      = s3_mine && lock_i.valid && (m_s3_i.line == lock_i.line);
  assign s3_replay      = s3_mine && (set_parity_bad || s3_locked);

  // Way numbers 12 to 15 select nothing
  always_comb begin
    hit_tag   = '0;
    hit_state = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (m_s3_i.hit_way == way_t'(way)) begin
        hit_tag   = m_s3_i.ways[way].tag;
        hit_state = m_s3_i.ways[way].state;
      end
    end
  end

  // A lost way may hold this very line under a tag that lost one bit, and the home node's
  // copy of it is stale. So a snoop within one bit of a lost tag is answered with every word
  // poisoned and drops any copy that is present, even a good one in another way or in the
  // write-back buffer.
  assign take_lost = !set_parity_bad && (lost_near(
      m_s3_i.ways, m_s3_i.line[LINE_W-1-:TAG_W]
  ) != '0);

  // The buffer can also hold a present line, when a CBO.CLEAN left it clean in the array
  // with its WRITE_CLEAN still waiting. The buffered data are then the newest unless a
  // store has dirtied the line again.
  assign take_array = !set_parity_bad && !take_lost && m_s3_i.hit && hit_state.dirty;
  assign take_buffer = !set_parity_bad && !take_lost && !take_array && wb_hit_i;
  assign mark_buffer = s3_mine && !s3_replay && wb_hit_i;

  // SnpUnique drops any copy, SnpShared turns E or M into clean S
  assign change_state = !set_parity_bad && m_s3_i.hit &&
      (s3_unique || hit_state.writable || take_lost);

  always_comb begin
    next_state = '0;
    if (!s3_unique && !take_lost) begin
      next_state.valid    = 1'b1;
      next_state.prefetch = hit_state.prefetch;
    end
  end

  always_comb begin
    m_act_o = '0;
    if (s3_mine) begin
      m_act_o.replay = s3_replay;
      if (change_state) begin
        m_act_o.tag_wr  = 1'b1;
        m_act_o.tag_way = m_s3_i.hit_way;
        m_act_o.tag_val = make_tag_entry(hit_tag, next_state);
      end
      m_act_o.release_line = change_state || take_lost;
      m_act_o.rel_line     = m_s3_i.line;
      if (take_array) begin
        m_act_o.rd_line = 1'b1;
        m_act_o.rd_way  = m_s3_i.hit_way;
        m_act_o.rd_dest = RD_TO_SNP;
        m_act_o.rd_slot = wb_idx_t'(s3_idx);
      end
    end
  end

  // Parity hold. A snoop that replayed on a parity error waits for the error unit's repair
  // pass of its set. Asking again at once, it would win the maintenance lane over the repair
  // every time and never see the set repaired. The hold also ends when the timer runs out,
  // because a full repair queue drops the report and only a new pass reports the set again.
  localparam int unsigned PARITY_HOLD_W = 5;

  entry_mask_t                     parity_wait_d;
  set_t        [ SNPQ_ENTRIES-1:0] parity_set_q;
  logic        [PARITY_HOLD_W-1:0] parity_hold_q;
  logic        [PARITY_HOLD_W-1:0] parity_hold_d;
  logic                            repair_s3;
  entry_mask_t                     repaired;

  assign repair_s3 = m_s3_i.valid && (m_s3_i.kind == MOP_REPAIR);

  always_comb begin
    parity_hold_d = parity_hold_q;
    if (s3_replay && !s3_locked) begin
      parity_hold_d = '1;
    end else if (parity_hold_q != '0) begin
      parity_hold_d = parity_hold_q - 1'b1;
    end
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      repaired[entry] = repair_s3 && (m_s3_i.set == parity_set_q[entry]);
      parity_wait_d[entry] = parity_wait_q[entry] && (parity_hold_q != '0) && !repaired[entry];
      if (s3_replay && !s3_locked && (s3_idx == entry_idx_t'(entry))) begin
        parity_wait_d[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_wait_q <= '0;
      parity_set_q  <= '0;
      parity_hold_q <= '0;
    end else begin
      parity_wait_q <= parity_wait_d;
      parity_hold_q <= parity_hold_d;
      if (s3_replay && !s3_locked) begin
        parity_set_q[s3_idx] <= m_s3_i.set;
      end
    end
  end

  assign wb_rd_slot_o    = wb_slot_i;
  assign wb_mark_o.valid = mark_buffer;
  assign wb_mark_o.slot  = wb_slot_i;

  // Pass done
  logic       done_mine;
  entry_idx_t done_idx;

  assign done_mine  = m_done_i.valid && (m_done_i.kind == MOP_SNOOP);
  assign done_idx   = entry_idx_t'(m_done_i.src);
  assign done_clear = done_mine ? entry_onehot(done_idx) : '0;

  // Response, decoded into a registered flit so srsp_o leaves straight from flops
  logic                         out_valid_q;
  logic                         out_valid_d;
  srsp_flit_t                   out_q;
  srsp_flit_t                   out_d;
  entry_idx_t                   out_idx_q;
  entry_idx_t                   out_idx_d;
  logic                         out_last_q;
  logic                         out_last_d;
  logic                         beat1_pending_q;
  logic                         beat1_pending_d;
  logic                         out_load;
  logic                         resp_done;
  logic                         resp_take;
  entry_idx_t                   next_idx;
  entry_mask_t                  next_sel;
  logic                         next_beat;
  logic                         next_has_data;
  entry_mask_t                  resp_candidates;
  entry_mask_t                  resp_gnt;
  logic        [    BEAT_W-1:0] beat_data;
  logic        [BEAT_WORDS-1:0] beat_poison;
  logic        [BEAT_WORDS-1:0] beat_stored_poison;

  assign out_load  = !out_valid_q || srsp_ready_i;
  assign resp_done = out_valid_q && srsp_ready_i && out_last_q;
  assign resp_take = out_load && !beat1_pending_q;

  always_comb begin
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      resp_candidates[entry] = state_q[entry] == ENTRY_RESPOND;
    end
  end

  mdl_arb_rr #(
      .N(SNPQ_ENTRIES)
  ) u_resp_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (resp_candidates),
      .take_i(resp_take),
      .gnt_o (resp_gnt)
  );

  // Beat 1 of the line in flight goes ahead of any new response. The beat's words and
  // flags are picked with the one-hot grant, so the grant does not pass an encoder first.
  assign next_idx      = beat1_pending_q ? out_idx_q : entry_index(resp_gnt);
  assign next_sel      = beat1_pending_q ? entry_onehot(out_idx_q) : resp_gnt;
  assign next_beat     = beat1_pending_q;
  assign next_has_data = (has_data_q & next_sel) != '0;

  // Words are kept as code words and corrected on the way out. A word that cannot
  // be corrected keeps its raw data and is sent poisoned.
  logic [BEAT_WORDS-1:0][CHECK_W-1:0] beat_syndrome;

  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_beat
    code_t code;
    logic  poisoned;
    word_t corrected;
    logic  uncorrectable;

    always_comb begin
      code     = '0;
      poisoned = 1'b0;
      for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
        code     = code | (data_q[entry][{next_beat, 2'(word)}] & {CODE_W{next_sel[entry]}});
        poisoned = poisoned | (poison_q[entry][{next_beat, 2'(word)}] && next_sel[entry]);
      end
    end

    // ue_o already covers the poison code
    /* verilator lint_off PINCONNECTEMPTY */
    mdl_secded_dec u_dec (
        .code_i    (code),
        .data_o    (corrected),
        .syndrome_o(beat_syndrome[word]),
        .ce_o      (),
        .ue_o      (uncorrectable),
        .poison_o  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign beat_data[word*WORD_W+:WORD_W] = uncorrectable ? code[WORD_W-1:0] : corrected;
    assign beat_stored_poison[word] = poisoned;
    assign beat_poison[word] = uncorrectable || poisoned;
  end

  // The beat's syndromes wait beside the output register, and its corrected words are
  // found after it, which keeps the error report off the decoders' path. A lost line's
  // words hold no data, only poison, and are not reported.
  logic [BEAT_WORDS-1:0][CHECK_W-1:0] out_syndrome_q;
  logic [BEAT_WORDS-1:0][CHECK_W-1:0] out_syndrome_d;
  logic [BEAT_WORDS-1:0]              out_lost_q;
  logic [BEAT_WORDS-1:0]              out_lost_d;

  always_comb begin
    out_valid_d     = out_valid_q && !srsp_ready_i;
    out_d           = out_q;
    out_idx_d       = out_idx_q;
    out_last_d      = out_last_q;
    beat1_pending_d = beat1_pending_q;
    if (out_load && (beat1_pending_q || (resp_gnt != '0))) begin
      out_valid_d     = 1'b1;
      out_idx_d       = next_idx;
      out_last_d      = next_beat || !next_has_data;
      beat1_pending_d = !next_beat && next_has_data;
      out_d.sid       = snoop_q[next_idx].sid;
      out_d.shared    = shared_q[next_idx];
      out_d.has_data  = next_has_data;
      out_d.beat      = next_beat;
      out_d.data      = next_has_data ? beat_data : '0;
      out_d.poison    = next_has_data ? beat_poison : '0;
    end
  end

  always_comb begin
    out_syndrome_d = out_syndrome_q;
    out_lost_d     = out_lost_q;
    if (out_load && (beat1_pending_q || (resp_gnt != '0))) begin
      out_syndrome_d = next_has_data ? beat_syndrome : '0;
      out_lost_d     = beat_stored_poison;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_syndrome_q <= '0;
      out_lost_q     <= '0;
    end else begin
      out_syndrome_q <= out_syndrome_d;
      out_lost_q     <= out_lost_d;
    end
  end

  always_comb begin
    word_evt_o      = '0;
    word_evt_o.line = snoop_q[out_idx_q].line;
    word_evt_o.id   = id_t'(out_q.sid);
    for (int word = BEAT_WORDS - 1; word >= 0; word--) begin
      if (correctable(out_syndrome_q[word]) && !out_lost_q[word]) begin
        word_evt_o.valid    = out_valid_q && srsp_ready_i;
        word_evt_o.word     = {out_q.beat, 2'(word)};
        word_evt_o.syndrome = out_syndrome_q[word];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      out_q           <= '0;
      out_idx_q       <= '0;
      out_last_q      <= 1'b0;
      beat1_pending_q <= 1'b0;
    end else begin
      out_valid_q     <= out_valid_d;
      out_q           <= out_d;
      out_idx_q       <= out_idx_d;
      out_last_q      <= out_last_d;
      beat1_pending_q <= beat1_pending_d;
    end
  end

  assign srsp_valid_o = out_valid_q;
  assign srsp_o       = out_q;

  // Entry state
  always_comb begin
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      state_d[entry]    = state_q[entry];
      block_d[entry]    = block_q[entry] & ~done_clear;
      shared_d[entry]   = shared_q[entry];
      has_data_d[entry] = has_data_q[entry];
      words_d[entry]    = words_q[entry] | word_in[entry];

      case (state_q[entry])
        ENTRY_FREE: begin
          if (snp_fire && alloc_gnt[entry]) begin
            state_d[entry] = ENTRY_QUEUED;
            block_d[entry] = arrival_match & ~done_clear;
            words_d[entry] = '0;
          end
        end

        ENTRY_QUEUED: begin
          if (req_fire && (req_idx_q == entry_idx_t'(entry))) begin
            state_d[entry] = ENTRY_ISSUED;
          end
        end

        ENTRY_ISSUED: begin
          if (s3_replay && (s3_idx == entry_idx_t'(entry))) begin
            state_d[entry] = ENTRY_QUEUED;
          end else if (s3_mine && (s3_idx == entry_idx_t'(entry))) begin
            state_d[entry]    = ENTRY_PASSED;
            shared_d[entry]   = m_s3_i.hit && !s3_unique && !take_lost;
            has_data_d[entry] = take_array || take_buffer || take_lost;
            if (take_buffer || take_lost) begin
              words_d[entry] = '1;
            end
          end
        end

        ENTRY_PASSED: begin
          if (done_clear[entry]) begin
            state_d[entry] = ENTRY_RESPOND;
          end
        end

        ENTRY_RESPOND: begin
          if (resp_take && resp_gnt[entry]) begin
            state_d[entry] = ENTRY_SENDING;
          end
        end

        ENTRY_SENDING: begin
          if (resp_done && (out_idx_q == entry_idx_t'(entry))) begin
            state_d[entry] = ENTRY_FREE;
          end
        end

        default: begin
          state_d[entry] = ENTRY_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
        state_q[entry] <= ENTRY_FREE;
      end
      snoop_q    <= '0;
      block_q    <= '0;
      shared_q   <= '0;
      has_data_q <= '0;
      words_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
        state_q[entry] <= state_d[entry];
        if (snp_fire && alloc_gnt[entry]) begin
          snoop_q[entry] <= snp_i;
        end
      end
      block_q    <= block_d;
      shared_q   <= shared_d;
      has_data_q <= has_data_d;
      words_q    <= words_d;
    end
  end

  // Line data from the line mover or the write-back buffer, kept as code words. A
  // lost line has no data and every word is marked poisoned.
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
        if (word_in[entry][word]) begin
          data_q[entry][word]   <= line_rd_i[word].data;
          poison_q[entry][word] <= 1'b0;
        end else if (s3_mine && (s3_idx == entry_idx_t'(entry)) && (take_buffer || take_lost)) begin
          data_q[entry][word]   <= take_lost ? '0 : wb_rd_data_i[word];
          poison_q[entry][word] <= take_lost;
        end
      end
    end
  end

  // Snoop credits, one a cycle, starting with a full queue's worth after reset
  logic [COUNT_W-1:0] owed_q;
  logic [COUNT_W-1:0] owed_d;
  logic               credit_q;
  logic               credit_give;

  assign credit_give = owed_q != '0;

  always_comb begin
    owed_d = owed_q;
    if (credit_give && !resp_done) begin
      owed_d = owed_q - 1'b1;
    end else if (!credit_give && resp_done) begin
      owed_d = owed_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= COUNT_W'(SNPQ_ENTRIES);
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_d;
      credit_q <= credit_give;
    end
  end

  assign snp_credit_o = credit_q;

`ifndef SYNTHESIS
  // Credits the home node holds
  logic        [COUNT_W-1:0] held_q;
  logic        [  COUNT_W:0] credit_total;
  entry_mask_t               sid_match;
  entry_mask_t               stray_words;
  logic                      first_beat_fire;

  assign first_beat_fire = srsp_valid_o && srsp_ready_i && srsp_o.has_data && !srsp_o.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(credit_q) - COUNT_W'(snp_fire);
    end
  end

  always_comb begin
    credit_total = (COUNT_W + 1)'(owed_q) + (COUNT_W + 1)'(credit_q) + (COUNT_W + 1)'(held_q);
    for (int unsigned entry = 0; entry < SNPQ_ENTRIES; entry++) begin
      credit_total += (COUNT_W + 1)'(!free[entry]);
      sid_match[entry] = !free[entry] && (snoop_q[entry].sid == snp_i.sid);
      stray_words[entry] = (word_in[entry] != '0) && ((state_q[entry] != ENTRY_PASSED) ||
        !has_data_q[entry] || ((word_in[entry] & words_q[entry]) != '0));
    end
  end

  `MDL_ASSERT_HANDSHAKE(m_req_handshake, m_req_o.valid, m_ready_i, m_req_o)
  `MDL_ASSERT_HANDSHAKE(srsp_handshake, srsp_valid_o, srsp_ready_i, srsp_o)
  `MDL_ASSERT(snoop_has_credit, snp_valid_i |-> (held_q != '0))
  `MDL_ASSERT(snoop_finds_free_entry, snp_valid_i |-> (free != '0))
  `MDL_ASSERT(credits_conserved, credit_total == (COUNT_W + 1)'(SNPQ_ENTRIES))
  `MDL_ASSERT(snoop_id_unique, snp_fire |-> (sid_match == '0))
  `MDL_ASSERT(pass_in_line_order, req_fire |-> (block_q[req_idx_q] == '0))
  `MDL_ASSERT(s3_for_issued_entry, s3_mine |-> (state_q[s3_idx] == ENTRY_ISSUED))
  `MDL_ASSERT(lost_line_answered_poisoned, take_lost |-> !take_array && !take_buffer)
  `MDL_ASSERT(one_data_source, !(take_array && take_buffer))
  `MDL_ASSERT(parity_wait_on_queued, (parity_wait_q & ~queued) == '0)
  `MDL_ASSERT(done_for_passed_entry, done_mine |-> (state_q[done_idx] == ENTRY_PASSED))
  // The last word may arrive in the cycle of m_done
  `MDL_ASSERT(data_complete_at_done,
              (done_mine && has_data_q[done_idx]) |-> (&(words_q[done_idx] | word_in[done_idx])))
  `MDL_ASSERT(words_for_dirty_read, stray_words == '0)
  `MDL_ASSERT(response_from_sending_entry, srsp_valid_o |-> (state_q[out_idx_q] == ENTRY_SENDING))
  `MDL_ASSERT(beats_in_order, first_beat_fire |=> (srsp_valid_o && srsp_o.beat && $stable
                              (srsp_o.sid)))
  `MDL_ASSERT(hit_way_valid, (s3_mine && !s3_replay && m_s3_i.hit) |-> hit_state.valid)
  `MDL_ASSERT(hit_way_not_lost, (s3_mine && !s3_replay && m_s3_i.hit) |-> !hit_state.lost)
  `MDL_ASSERT(dirty_line_writable,
              (s3_mine && !s3_replay && m_s3_i.hit && hit_state.dirty) |-> hit_state.writable)
  `MDL_COVER(snoop_takes_unsent_writeback, wb_mark_o.valid && !wb_sent_i)
  `MDL_COVER(snoop_takes_sent_writeback, wb_mark_o.valid && wb_sent_i)
  `MDL_COVER(snoop_near_lost_way, s3_mine && take_lost)
  `MDL_COVER(snoop_replays_on_parity, s3_replay && !s3_locked)
  `MDL_COVER(snoop_replays_on_lock, s3_locked)
  `MDL_COVER(snoop_waits_for_lock, lock_i.valid && ((queued & ~req_candidates) != '0))
  `MDL_COVER(snoop_near_lost_way_present, s3_mine && take_lost && (m_s3_i.hit || wb_hit_i))
  `MDL_COVER(snoop_in_array_and_buffer, s3_mine && m_s3_i.hit && wb_hit_i)
  `MDL_COVER(parity_wait_ended_by_repair, (parity_wait_q & repaired) != '0)
`endif

endmodule
