// S3 decision of a fill pass. We find the pass's MSHR entry (by ID for a tracked fill, by
// line for an adopted untracked one) and choose between install, upgrade in place, drop and
// replay, with the pending store merged only under an E grant. An error response, a lost
// way near the line or an entry that failed its parity check install nothing. We also name
// the way that holds the line after the pass, for the ways kept from later victim choices.
module mdl_ufill_decide
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_fill_pkg::*;
(
    // Assertions only
    input logic clk_i,
    input logic rst_ni,

    // The pass and its slot. Its PLRU bits and the set part of its line are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input m_s3_t      m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_meta_t meta_i,
    input logic       release_i,

    // Entry of the line and the pending store. Only the entry's ID and class, the
    // victim's ways and the store's entry are read here.
    input  logic       mshr_m_hit_i,
    input  mshr_idx_t  mshr_m_entry_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mshr_view_t view_i,
    input  logic       view_error_i,
    input  logic       snp_pending_i,
    input  victim_t    victim_i,
    input  pend_st_t   pend_st_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output mshr_idx_t  entry_o,

    // Decision
    output m_act_t m_act_o,
    output logic   fill_o,
    output logic   decide_o,
    output logic   take_o,
    output logic   error_o,
    output logic   store_o,
    output logic   merge_store_o,
    output logic   no_way_o,

    // Way that holds the line once the pass is applied
    output logic   held_o,
    output way_t   held_way_o
);

  `include "mdl_assert.svh"

  // Select by compare, because a way number can name a way past the twelfth
  function automatic tag_entry_t way_entry(tag_entry_t [NUM_WAYS-1:0] ways, way_t way);
    tag_entry_t entry;
    entry = '0;
    for (int unsigned index = 0; index < NUM_WAYS; index++) begin
      if (way == way_t'(index)) begin
        entry = entry | ways[index];
      end
    end
    return entry;
  endfunction

  // A lost way near a tag: its tag differs in at most one bit. The bits of the difference
  // are merged in a tree that tracks whether one or more than one is set.
  function automatic logic lost_way_near(tag_entry_t [NUM_WAYS-1:0] ways, tag_t tag);
    localparam int unsigned TREE_W = 64;
    logic near;
    near = 1'b0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      logic [TREE_W-1:0] any;
      logic [TREE_W-1:0] many;
      any  = TREE_W'(ways[way].tag ^ tag);
      many = '0;
      for (int unsigned width = TREE_W / 2; width >= 1; width = width >> 1) begin
        for (int unsigned index = 0; index < width; index++) begin
          many[index] = many[2*index] | many[2*index+1] | (any[2*index] & any[2*index+1]);
          any[index]  = any[2*index] | any[2*index+1];
        end
      end
      near = near | (ways[way].state.lost && !many[0]);
    end
    return near;
  endfunction

  logic        tracked;
  logic        adopted;
  logic        entry_known;
  logic        demand;
  logic        set_parity_bad;
  logic        lost_hit;
  tag_t        line_tag;
  // Only the tags and states of these two ways are read
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t  hit_entry;
  tag_entry_t  install_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        hit_writable;
  logic        hit_prefetch;
  logic        present_enough;
  logic        present_upgrade;
  logic        use_victim;
  logic        use_clean;
  way_t        install_way;
  logic        install_way_valid;
  logic        evict_dirty;
  logic        can_install;
  logic        do_upgrade;
  logic        do_install;
  logic        replay;
  line_state_t new_state;

  assign fill_o = m_s3_i.valid && (m_s3_i.kind == MOP_FILL);

  // Entry lookup
  assign tracked = meta_i.owner == OWNER_MSHR;
  assign entry_o = !fill_o ? '0 : tracked ? meta_i.entry : mshr_m_entry_i;
  // The ID of an entry that failed its parity check cannot be trusted, so its line alone
  // names it
  assign adopted = !tracked && mshr_m_hit_i && view_i.valid
                   && ((view_i.id == meta_i.id) || view_error_i);
  assign entry_known = tracked || adopted;
  assign store_o = entry_known && pend_st_i.valid && (pend_st_i.entry == entry_o);
  assign demand = entry_known ? view_i.demand : meta_i.demand;

  // Errors found in the pass. A way with a bad tag or state makes the pass replay while the
  // error unit repairs the set. A lost way within one bit of the line may hold its dirty
  // data, so the fill must not install a stale copy and answers ERROR instead.
  assign set_parity_bad = (tag_parity_bad(m_s3_i.ways) | state_parity_bad(m_s3_i.ways)) != '0;
  assign lost_hit = lost_way_near(m_s3_i.ways, m_s3_i.line[LINE_W-1-:TAG_W]);
  assign error_o = meta_i.error || lost_hit || (entry_known && view_error_i);

  // Line already present
  assign line_tag = meta_i.line[LINE_W-1-:TAG_W];
  assign hit_entry = way_entry(m_s3_i.ways, m_s3_i.hit_way);
  assign hit_writable = hit_entry.state.writable;
  assign hit_prefetch = hit_entry.state.prefetch;
  assign present_enough = m_s3_i.hit && (hit_writable || !meta_i.grant_unique);
  assign present_upgrade = m_s3_i.hit && !hit_writable && meta_i.grant_unique;

  // Way for an install. A dirty victim needs a write-back slot, else a clean way is used.
  assign use_victim = victim_i.found && (!victim_i.dirty || victim_i.wb_free);
  assign use_clean = !use_victim && victim_i.clean_found;
  assign install_way = use_victim ? victim_i.way : victim_i.clean_way;
  assign install_entry = way_entry(m_s3_i.ways, install_way);
  assign install_way_valid = install_entry.state.valid;
  assign evict_dirty = use_victim && victim_i.dirty;
  assign can_install = use_victim || use_clean;

  // A pending store goes into the line only under an E grant, and such a fill waits for a
  // way rather than drop the store. A release pass can come after the entry has retired, when
  // the pending store it finds belongs to another line.
  assign merge_store_o = store_o && !release_i && meta_i.grant_unique && !error_o && !present_enough
                    && (present_upgrade || can_install);
  assign replay      = !release_i && !meta_i.error
                    && (set_parity_bad
                     || (!error_o
                         && (snp_pending_i
                          || (store_o && meta_i.grant_unique && !m_s3_i.hit && !can_install))));
  assign decide_o = fill_o && !replay;
  assign take_o = decide_o && !release_i && entry_known;

  assign do_upgrade = !release_i && !error_o && present_upgrade;

  // An error response lets the home node drop the cache as a holder of the line, so an S copy
  // that the cache still holds is invalidated and released
  logic drop_shared;

  assign drop_shared = !release_i && meta_i.error && m_s3_i.hit && !hit_writable;

  assign do_install = !release_i && !error_o && !m_s3_i.hit && can_install;
  assign no_way_o = !release_i && !error_o && !m_s3_i.hit && !can_install;

  assign held_o     = !release_i && ((m_s3_i.hit && !drop_shared) || do_install);
  assign held_way_o = m_s3_i.hit ? m_s3_i.hit_way : install_way;

  always_comb begin
    new_state          = '0;
    new_state.valid    = 1'b1;
    new_state.writable = meta_i.grant_unique;
    new_state.dirty    = merge_store_o;
    new_state.prefetch = !demand;
  end

  always_comb begin
    m_act_o = '0;
    if (fill_o) begin
      m_act_o.replay = replay;
      if (release_i) begin
        m_act_o.release_line = 1'b1;
        m_act_o.rel_line     = meta_i.line;
      end else if (drop_shared) begin
        m_act_o.tag_wr       = 1'b1;
        m_act_o.tag_way      = m_s3_i.hit_way;
        m_act_o.tag_val      = make_tag_entry(hit_entry.tag, '0);
        m_act_o.release_line = 1'b1;
        m_act_o.rel_line     = meta_i.line;
      end else if (do_upgrade && merge_store_o) begin
        // The store's word changes, so the line is rewritten in its own way as M
        m_act_o.tag_wr     = !replay;
        m_act_o.tag_way    = m_s3_i.hit_way;
        m_act_o.tag_val    = make_tag_entry(hit_entry.tag, '0);
        m_act_o.wr_line    = !replay;
        m_act_o.wr_slot    = m_s3_i.src;
        m_act_o.wr_way     = m_s3_i.hit_way;
        m_act_o.wr_tag     = make_tag_entry(line_tag, new_state);
        m_act_o.plru_touch = !replay;
      end else if (do_upgrade) begin
        m_act_o.tag_wr = !replay;
        m_act_o.tag_way = m_s3_i.hit_way;
        m_act_o.tag_val = make_tag_entry(
          hit_entry.tag,
          '{valid: 1'b1, writable: 1'b1, dirty: 1'b0, prefetch: hit_prefetch, lost: 1'b0}
        );
      end else if (do_install) begin
        m_act_o.tag_wr       = !replay && install_way_valid;
        m_act_o.tag_way      = install_way;
        m_act_o.tag_val      = make_tag_entry(install_entry.tag, '0);
        m_act_o.rd_line      = !replay && evict_dirty;
        m_act_o.rd_way       = install_way;
        m_act_o.rd_dest      = RD_TO_WB;
        m_act_o.rd_slot      = victim_i.wb_slot;
        m_act_o.release_line = !replay && install_way_valid;
        m_act_o.rel_line     = {install_entry.tag, m_s3_i.set};
        m_act_o.wr_line      = !replay;
        m_act_o.wr_slot      = m_s3_i.src;
        m_act_o.wr_way       = install_way;
        m_act_o.wr_tag       = make_tag_entry(line_tag, new_state);
        m_act_o.plru_touch   = !replay;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(tracked_fill_not_writable,
              (decide_o && tracked && !meta_i.error && m_s3_i.hit) |-> !hit_writable)
  `MDL_ASSERT(
      tracked_entry_matches,
      (fill_o && tracked && !release_i && !view_error_i) |-> (view_i.valid && (view_i.id == meta_i.id)))
  `MDL_ASSERT(live_entry_adopted_fill,
              (fill_o && !tracked && !release_i && mshr_m_hit_i) |-> adopted)
  // The MSHR file stops merges into the fill's entry by comparing its line with the pass,
  // so the entry that the fill names must be the one that holds the line
  `MDL_ASSERT(
      entry_found_by_line,
      (fill_o && entry_known && !release_i && !view_error_i) |-> (mshr_m_hit_i && (mshr_m_entry_i == entry_o) && view_i.valid && (view_i.line == m_s3_i.line)))
  `MDL_ASSERT(
      error_fill_installs_nothing,
      (decide_o && error_o) |-> !(m_act_o.wr_line || m_act_o.rd_line) && !(m_act_o.tag_wr && m_act_o.tag_val.state.valid))
  `MDL_COVER(error_drops_shared, decide_o && drop_shared)
  `MDL_COVER(lost_way_fill, decide_o && !release_i && lost_hit)
  `MDL_COVER(bad_entry_fill, take_o && view_error_i)
  `MDL_COVER(parity_replay, fill_o && replay && set_parity_bad)
`endif

endmodule
