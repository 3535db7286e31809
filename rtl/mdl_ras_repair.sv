// Repair queue of the error unit: tag and state parity, clean lines with an
// uncorrectable word, and software releases of lost ways.
// Each entry asks for MOP_REPAIR passes. A parity entry fixes the lowest bad way
// of its set per pass and passes again until it finds the set clean. We decide
// from the tag entries that the pass read in S1, so the decision and its tag
// write are atomic against every other tag writer.
module mdl_ras_repair
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter  int unsigned NUM_PAR_SOURCES = NUM_CORE_LANES + 1,
    parameter  int unsigned NUM_UE_SOURCES  = NUM_CORE_LANES,
    localparam int unsigned IDX_W           = $clog2(REPAIR_ENTRIES),
    localparam int unsigned LOST_CNT_W      = $clog2(LOST_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Parity errors by set
    input  ras_par_evt_t [NUM_PAR_SOURCES-1:0] par_i,
    output logic         [NUM_PAR_SOURCES-1:0] par_new_o,

    // Uncorrectable words in clean lines
    input  logic [NUM_UE_SOURCES-1:0] ue_valid_i,
    input  set_t [NUM_UE_SOURCES-1:0] ue_set_i,
    input  way_t [NUM_UE_SOURCES-1:0] ue_way_i,
    input  tag_t [NUM_UE_SOURCES-1:0] ue_tag_i,
    output logic [NUM_UE_SOURCES-1:0] ue_new_o,

    // Lost-way release by software
    input  logic release_valid_i,
    input  set_t release_set_i,
    input  way_t release_way_i,
    output logic release_busy_o,

    // Pass request
    output logic                 req_valid_o,
    output logic  [FB_IDX_W-1:0] req_src_o,
    output line_t                req_line_o,
    input  logic                 req_take_i,

    // Tags of the pass in S2
    input tag_entry_t [NUM_WAYS-1:0] m_s2_ways_i,

    // S3 of a MOP_REPAIR pass. The victim is read only for its free buffer slot.
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_s3_t   m_s3_i,
    input  victim_t victim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output m_act_t  act_o,
    input  m_done_t m_done_i,

    // Searches for the line a write-back fix would move: the write-back buffer, a read
    // of the line outstanding or waiting to be sent, and the fill slots whose pass is under
    // way. Also the line of a CBO between its pass and its CmoAck.
    output line_t                        wb_line_o,
    input  logic                         wb_hit_i,
    input  logic                         read_busy_i,
    input  line_event_t [FB_ENTRIES-1:0] fill_busy_i,
    input  line_event_t                  cmo_line_i,

    // A dirty way whose tag went bad
    output logic lost_valid_o,
    output way_t lost_way_o,
    output tag_t lost_tag_o,

    output logic [LOST_CNT_W-1:0] lost_count_o
);

  `include "mdl_assert.svh"

  typedef struct packed {
    logic         valid;
    logic         issued;
    logic         finish;
    logic         rearm;
    repair_kind_e kind;
    set_t         set;
    way_t         way;
    tag_t         tag;
  } entry_t;

  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } lost_t;

  entry_t [REPAIR_ENTRIES-1:0] entry_q;
  entry_t [REPAIR_ENTRIES-1:0] entry_d;
  entry_t                      release_q;
  entry_t                      release_d;
  lost_t  [  LOST_ENTRIES-1:0] lost_q;
  lost_t  [  LOST_ENTRIES-1:0] lost_d;


  // ---------------------------------------------------------------------------
  // Request: a release first, then the lowest waiting entry
  // ---------------------------------------------------------------------------

  logic   [         IDX_W-1:0] req_idx;
  logic                        req_entry;

  always_comb begin
    req_entry = 1'b0;
    req_idx   = '0;
    for (int index = REPAIR_ENTRIES - 1; index >= 0; index--) begin
      if (entry_q[index].valid && !entry_q[index].issued) begin
        req_entry = 1'b1;
        req_idx   = IDX_W'(index);
      end
    end
  end

  logic req_release;

  assign req_release = release_q.valid && !release_q.issued;
  assign req_valid_o = req_release || req_entry;
  assign req_src_o = req_release ? FB_IDX_W'(RELEASE_SRC) : FB_IDX_W'(req_idx);
  assign req_line_o  = req_release ? {release_q.tag, release_q.set} :
      {entry_q[req_idx].tag, entry_q[req_idx].set};

  // ---------------------------------------------------------------------------
  // S2: line of the bad way
  // ---------------------------------------------------------------------------

  // The bad way's tag is picked in S2 from the same tags that S3 sees, so the line
  // searches of S3 start from a register
  tag_t s2_bad_tag;
  tag_t bad_tag_q;

  always_comb begin
    way_t s2_bad_way;
    s2_bad_way = first_way(tag_parity_bad(m_s2_ways_i) | state_parity_bad(m_s2_ways_i));
    s2_bad_tag = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (s2_bad_way == way_t'(way)) begin
        s2_bad_tag = m_s2_ways_i[way].tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_tag_q <= '0;
    end else begin
      bad_tag_q <= s2_bad_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // S3 decision
  // ---------------------------------------------------------------------------

  logic                   s3_mine;
  logic                   s3_release;
  logic       [IDX_W-1:0] s3_idx;
  // Entries and tag entries are read by field
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                 s3_entry;
  tag_entry_t             bad_entry;
  tag_entry_t             own_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  way_mask_t              tag_bad;
  way_mask_t              state_bad;
  way_mask_t              bad;
  way_t                   bad_way;
  logic                   bad_state_bad;
  logic                   own_bad;
  logic                   bad_tag_ok;
  logic                   bad_in_lost;
  logic                   duplicate;
  logic                   maybe_dirty;
  logic                   fix_relost;
  logic                   fix_write_back;
  logic                   fix_lost;
  logic                   fix_invalidate;
  logic                   drop_clean;
  logic                   free_lost;
  logic                   s3_replay;

  assign s3_mine    = m_s3_i.valid && (m_s3_i.kind == MOP_REPAIR);
  assign s3_release = s3_mine && (m_s3_i.src == FB_IDX_W'(RELEASE_SRC));
  assign s3_idx     = IDX_W'(m_s3_i.src);
  assign s3_entry   = s3_release ? release_q : entry_q[s3_idx];
  assign tag_bad    = tag_parity_bad(m_s3_i.ways);
  assign state_bad  = state_parity_bad(m_s3_i.ways);
  assign bad        = tag_bad | state_bad;
  assign bad_way    = first_way(bad);

  // Way numbers 12 to 15 select nothing
  always_comb begin
    bad_entry     = '0;
    bad_state_bad = 1'b0;
    own_entry     = '0;
    own_bad       = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (bad_way == way_t'(way)) begin
        bad_entry     = m_s3_i.ways[way];
        bad_state_bad = state_bad[way];
      end
      if (s3_entry.way == way_t'(way)) begin
        own_entry = m_s3_i.ways[way];
        own_bad   = bad[way];
      end
    end
  end

  always_comb begin
    bad_in_lost = 1'b0;
    for (int index = 0; index < LOST_ENTRIES; index++) begin
      bad_in_lost = bad_in_lost || (lost_q[index].valid && (lost_q[index].set == m_s3_i.set) &&
                                    (lost_q[index].way == bad_way));
    end
  end

  // A good copy of the same line elsewhere in the set makes the bad way stale
  always_comb begin
    duplicate = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      duplicate = duplicate || ((bad_way != way_t'(way)) && m_s3_i.ways[way].state.valid &&
                                !m_s3_i.ways[way].state.lost && !bad[way] &&
                                (m_s3_i.ways[way].tag == bad_entry.tag));
    end
  end

  // With a bad state any one bit may be the flipped one, so a way that reads
  // valid or dirty may hold dirty data
  assign bad_tag_ok = bad_entry.tag_par == tag_parity(bad_entry.tag);
  assign maybe_dirty = bad_state_bad ? (bad_entry.state.valid || bad_entry.state.dirty) :
      bad_entry.state.dirty;

  // A lost way whose state took one flip reads within one bit of LOST_STATE. It stays lost
  // even when the table is full and does not hold it, because its tag may be the corrupt one
  // and a write-back would go to another line. An invalid way whose lost bit flipped reads
  // the same as a lost way whose dirty bit flipped, so we keep that one lost only once a lost
  // way has found the table full. Until then every lost way is in the table.
  line_state_t lost_diff;
  logic        near_lost;
  logic        reads_invalid;
  logic        keep_lost;
  logic        untracked_q;
  logic        untracked_d;

  assign lost_diff     = bad_entry.state ^ LOST_STATE;
  assign near_lost     = (lost_diff & (lost_diff - 1'b1)) == '0;
  assign reads_invalid = !bad_entry.state.valid && !bad_entry.state.dirty;
  assign keep_lost     = near_lost && (!reads_invalid || untracked_q);

  // A CBO's pass has left its line clean or invalid until the CmoAck, so a bad state
  // there is dropped. A write-back would either give the line a second buffer slot
  // next to the WRITE_CLEAN copy or follow the line's own CMO, and a snoop replaying
  // on the bad way can hold that CmoAck at the home node.
  logic cmo_held;

  assign cmo_held = cmo_line_i.valid && (cmo_line_i.line == {bad_entry.tag, m_s3_i.set});

  // The cache reads only lines that it does not hold in E or M, so a bad state on a line
  // with a read in flight is clean and is dropped. A write-back there would reach the
  // home node ahead of the read's CompAck. Once the read's fill pass has decided, the
  // way may hold the fill's E or M line, so the write-back waits until the CompAck is
  // queued, which the link sends ahead of any later header of the line.
  line_t bad_line;
  logic  fill_seen;
  logic  read_open;

  assign bad_line = {bad_tag_q, m_s3_i.set};

  always_comb begin
    fill_seen = 1'b0;
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      fill_seen = fill_seen || (fill_busy_i[slot].valid && (fill_busy_i[slot].line == bad_line));
    end
  end

  assign read_open = read_busy_i && !fill_seen;

  always_comb begin
    fix_relost     = 1'b0;
    fix_write_back = 1'b0;
    fix_lost       = 1'b0;
    fix_invalidate = 1'b0;
    if (s3_mine && !s3_release && (s3_entry.kind == REPAIR_PARITY) && (bad != '0)) begin
      if (bad_state_bad && bad_in_lost) begin
        fix_relost = 1'b1;
      end else if (bad_state_bad && keep_lost) begin
        fix_lost = 1'b1;
      end else if (maybe_dirty && bad_tag_ok && !duplicate && !cmo_held && !read_open) begin
        fix_write_back = 1'b1;
      end else if (maybe_dirty && !bad_tag_ok) begin
        fix_lost = 1'b1;
      end else begin
        fix_invalidate = 1'b1;
      end
    end
  end

  assign drop_clean = s3_mine && !s3_release && (s3_entry.kind == REPAIR_INVALIDATE) &&
      own_entry.state.valid && !own_entry.state.dirty && !own_entry.state.lost &&
      (own_entry.tag == s3_entry.tag) && !own_bad;
  assign free_lost = s3_release && own_entry.state.lost;

  assign wb_line_o = bad_line;
  assign s3_replay = fix_write_back && (!victim_i.wb_free || wb_hit_i || fill_seen);

  always_comb begin
    act_o = '0;
    if (fix_relost || fix_write_back || fix_lost || fix_invalidate) begin
      act_o.replay  = s3_replay;
      act_o.tag_wr  = 1'b1;
      act_o.tag_way = bad_way;
      act_o.tag_val = make_tag_entry(bad_entry.tag, (fix_relost || fix_lost) ? LOST_STATE : '0);
    end
    // A clean way that may have held a line is released under its stored tag, which can differ
    // from the held line in the flipped bit
    if (fix_invalidate && (bad_entry.state.valid || bad_state_bad) && !duplicate) begin
      act_o.release_line = 1'b1;
      act_o.rel_line     = {bad_entry.tag, m_s3_i.set};
    end
    if (fix_write_back) begin
      act_o.rd_line      = 1'b1;
      act_o.rd_way       = bad_way;
      act_o.rd_dest      = RD_TO_WB;
      act_o.rd_slot      = victim_i.wb_slot;
      act_o.release_line = 1'b1;
      act_o.rel_line     = {bad_entry.tag, m_s3_i.set};
    end
    if (drop_clean || free_lost) begin
      act_o.tag_wr  = 1'b1;
      act_o.tag_way = s3_entry.way;
      act_o.tag_val = make_tag_entry(own_entry.tag, '0);
    end
    if (drop_clean) begin
      act_o.release_line = 1'b1;
      act_o.rel_line     = {own_entry.tag, m_s3_i.set};
    end
  end

  assign lost_valid_o = fix_lost;
  assign lost_way_o   = bad_way;
  assign lost_tag_o   = bad_entry.tag;

  // ---------------------------------------------------------------------------
  // Lost ways
  // ---------------------------------------------------------------------------

  always_comb begin
    logic placed;
    lost_d      = lost_q;
    untracked_d = untracked_q;
    placed      = 1'b0;
    if (s3_release) begin
      for (int index = 0; index < LOST_ENTRIES; index++) begin
        if (lost_q[index].valid && (lost_q[index].set == m_s3_i.set) &&
            (lost_q[index].way == s3_entry.way)) begin
          lost_d[index].valid = 1'b0;
        end
      end
    end

    // A full table still marks the way in the array, and the record reports it
    if (fix_lost && !bad_in_lost) begin
      for (int index = 0; index < LOST_ENTRIES; index++) begin
        if (!placed && !lost_q[index].valid) begin
          placed              = 1'b1;
          lost_d[index].valid = 1'b1;
          lost_d[index].set   = m_s3_i.set;
          lost_d[index].way   = bad_way;
        end
      end
      if (!placed) begin
        untracked_d = 1'b1;
      end
    end
  end

  always_comb begin
    lost_count_o = '0;
    for (int index = 0; index < LOST_ENTRIES; index++) begin
      lost_count_o = lost_count_o + LOST_CNT_W'(lost_q[index].valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  logic             done_mine;
  logic             done_release;
  logic [IDX_W-1:0] done_idx;

  assign done_mine    = m_done_i.valid && (m_done_i.kind == MOP_REPAIR);
  assign done_release = done_mine && (m_done_i.src == FB_IDX_W'(RELEASE_SRC));
  assign done_idx     = IDX_W'(m_done_i.src);

  // The pass's own outcome reaches its entry a cycle later, in its S4, which
  // keeps the parity and duplicate search of S3 off the entry flops. The
  // pass's completion comes no earlier than that cycle.
  logic             s4_valid_q;
  logic [IDX_W-1:0] s4_idx_q;
  logic             s4_replay_q;
  logic             s4_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_mine && !s3_release;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_idx_q    <= s3_idx;
    s4_replay_q <= s3_replay;
    s4_clean_q  <= (s3_entry.kind == REPAIR_PARITY) && (bad == '0);
  end

  always_comb begin
    logic [REPAIR_ENTRIES-1:0] taken;
    entry_d   = entry_q;
    release_d = release_q;
    taken     = '0;
    par_new_o = '0;
    ue_new_o  = '0;

    if (req_take_i) begin
      if (req_release) begin
        release_d.issued = 1'b1;
      end else begin
        entry_d[req_idx].issued = 1'b1;
      end
    end

    // A parity pass that found nothing left to fix ends its entry
    if (s4_valid_q) begin
      if (s4_replay_q) begin
        entry_d[s4_idx_q].issued = 1'b0;
      end else if (s4_clean_q) begin
        entry_d[s4_idx_q].finish = 1'b1;
      end
    end

    if (done_release) begin
      release_d = '0;
    end else if (done_mine) begin
      if ((entry_q[done_idx].kind == REPAIR_PARITY) &&
          !(entry_d[done_idx].finish && !entry_d[done_idx].rearm)) begin
        entry_d[done_idx].issued = 1'b0;
        entry_d[done_idx].finish = 1'b0;
        entry_d[done_idx].rearm  = 1'b0;
      end else begin
        entry_d[done_idx] = '0;
      end
    end

    if (release_valid_i && !release_q.valid) begin
      release_d.valid = 1'b1;
      release_d.kind  = REPAIR_RELEASE;
      release_d.set   = release_set_i;
      release_d.way   = release_way_i;
      release_d.tag   = '0;
    end

    // Parity by set, merged with a queued entry of the set or an earlier source
    for (int source = 0; source < NUM_PAR_SOURCES; source++) begin
      logic merged;
      logic placed;
      merged = 1'b0;
      placed = 1'b0;
      for (int index = 0; index < REPAIR_ENTRIES; index++) begin
        if (entry_q[index].valid && (entry_q[index].kind == REPAIR_PARITY) &&
            (entry_q[index].set == par_i[source].set)) begin
          merged = 1'b1;
          // A new report may follow the pass that found the set clean
          if (par_i[source].valid && entry_d[index].valid) begin
            entry_d[index].rearm = 1'b1;
          end
        end
      end
      for (int earlier = 0; earlier < source; earlier++) begin
        merged = merged || (par_i[earlier].valid && (par_i[earlier].set == par_i[source].set));
      end
      if (par_i[source].valid && !merged) begin
        for (int index = 0; index < REPAIR_ENTRIES; index++) begin
          if (!placed && !entry_q[index].valid && !taken[index]) begin
            placed = 1'b1;
            taken[index] = 1'b1;
            entry_d[index] = '{
                valid: 1'b1,
                issued: 1'b0,
                finish: 1'b0,
                rearm: 1'b0,
                kind: REPAIR_PARITY,
                set: par_i[source].set,
                way: '0,
                tag: '0
            };
          end
        end
      end
      par_new_o[source] = placed;
    end

    // Clean lines by way
    for (int source = 0; source < NUM_UE_SOURCES; source++) begin
      logic merged;
      logic placed;
      merged = 1'b0;
      placed = 1'b0;
      for (int index = 0; index < REPAIR_ENTRIES; index++) begin
        merged = merged || (entry_q[index].valid && (entry_q[index].kind == REPAIR_INVALIDATE) &&
                            (entry_q[index].set == ue_set_i[source]) &&
                            (entry_q[index].way == ue_way_i[source]));
      end
      for (int earlier = 0; earlier < source; earlier++) begin
        merged = merged || (ue_valid_i[earlier] && (ue_set_i[earlier] == ue_set_i[source]) &&
                            (ue_way_i[earlier] == ue_way_i[source]));
      end
      if (ue_valid_i[source] && !merged) begin
        for (int index = 0; index < REPAIR_ENTRIES; index++) begin
          if (!placed && !entry_q[index].valid && !taken[index]) begin
            placed = 1'b1;
            taken[index] = 1'b1;
            entry_d[index] = '{
                valid: 1'b1,
                issued: 1'b0,
                finish: 1'b0,
                rearm: 1'b0,
                kind: REPAIR_INVALIDATE,
                set: ue_set_i[source],
                way: ue_way_i[source],
                tag: ue_tag_i[source]
            };
          end
        end
      end
      ue_new_o[source] = placed;
    end
  end

  assign release_busy_o = release_q.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      release_q   <= '0;
      lost_q      <= '0;
      untracked_q <= 1'b0;
    end else begin
      entry_q     <= entry_d;
      release_q   <= release_d;
      lost_q      <= lost_d;
      untracked_q <= untracked_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(take_of_request, req_take_i |-> req_valid_o)
  `MDL_ASSERT(repair_pass_of_entry, s3_mine |-> s3_entry.valid && s3_entry.issued)
  `MDL_ASSERT(repair_done_of_entry,
              done_mine && !done_release |-> entry_q[done_idx].valid && entry_q[done_idx].issued)
  `MDL_ASSERT(release_done_of_entry, done_release |-> release_q.valid && release_q.issued)
  `MDL_ASSERT(src_in_range, s3_mine && !s3_release |-> 32'(m_s3_i.src) < REPAIR_ENTRIES)
  `MDL_ASSERT(one_fix, $onehot0({fix_relost, fix_write_back, fix_lost, fix_invalidate}))
  `MDL_ASSERT(pass_set_matches, s3_mine |-> m_s3_i.set == s3_entry.set)
  `MDL_ASSERT(bad_line_from_s2, s3_mine && (bad != '0) |-> bad_tag_q == bad_entry.tag)
  `MDL_ASSERT(own_way_in_range, s3_mine |-> s3_entry.way < way_t'(NUM_WAYS))
  for (genvar left = 0; left < LOST_ENTRIES; left++) begin : g_lost_unique
    for (genvar right = left + 1; right < LOST_ENTRIES; right++) begin : g_pair
      `MDL_ASSERT(one_record_per_lost_way,
                  !(lost_q[left].valid && lost_q[right].valid && lost_q[left].set == lost_q[right].set &&
                    lost_q[left].way == lost_q[right].way))
    end
  end
`endif

endmodule
