// S3 decision of an AMO sequencer pass.
// We check the way that the pass hit and choose its tag write and word access: a read pass
// reads the op's word, a write pass writes the word and marks the line dirty, and a CBO pass
// cleans or drops the line, moving a dirty one to the write-back buffer. A CBO pass that
// needs a write-back slot and finds none replays. We also spot the fill that grants the
// sequencer its line.
module mdl_amo_pass
  import mdl_pkg::*;
  import mdl_amo_pkg::*;
(
    // Assertions only
    input logic clk_i,
    input logic rst_ni,
    input logic repaired_i,

    // Pass in S3 and the sequencer's op. The set, PLRU bits and source of a pass are not
    // needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input m_s3_t     m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      wait_i,
    input amo_pass_e pass_i,
    input st_op_e    op_i,
    input paddr_t    paddr_i,
    input code_t     wdata_i,

    // Of the victim only the write-back slot, and of the fill's answer only what grants
    // the line
    /* verilator lint_off UNUSEDSIGNAL */
    input victim_t victim_i,
    input m_act_t  m_fill_act_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Decision
    output logic      mine_o,
    output m_act_t    m_act_o,
    output amo_word_t word_o,
    output wb_event_t clean_o,
    output logic      replay_o,
    output logic      fine_o,
    output logic      writable_o,
    output logic      dirty_o,

    // Fill that makes the op's line writable
    output logic fill_grant_o,
    output way_t fill_way_o
);

  `include "mdl_assert.svh"

  line_t line;
  logic  mine;

  assign line = line_of(paddr_i);
  assign mine = m_s3_i.valid && (m_s3_i.kind == MOP_CBO);

  // A fill that makes our line writable is our grant, and the lock starts with its pass
  always_comb begin
    fill_grant_o = 1'b0;
    fill_way_o   = m_fill_act_i.tag_way;
    if (m_s3_i.valid && (m_s3_i.kind == MOP_FILL) && (m_s3_i.line == line) &&
        !m_fill_act_i.replay) begin
      if (m_fill_act_i.wr_line && m_fill_act_i.wr_tag.state.valid &&
          m_fill_act_i.wr_tag.state.writable) begin
        fill_grant_o = 1'b1;
        fill_way_o   = m_fill_act_i.wr_way;
      end else if (m_fill_act_i.tag_wr && m_fill_act_i.tag_val.state.valid &&
                   m_fill_act_i.tag_val.state.writable) begin
        fill_grant_o = 1'b1;
      end
    end
  end

  // Hit way
  tag_entry_t  hit_entry;
  line_state_t hit_state;
  logic        hit_bad;
  logic        hit_good;
  logic        hit_writable;
  logic        needs_slot;
  logic        pass_replay;
  logic        pass_fine;
  line_state_t clean_state;
  line_state_t dirty_state;

  // Way numbers 12 to 15 select nothing
  always_comb begin
    hit_entry = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (m_s3_i.hit_way == way_t'(way)) begin
        hit_entry = m_s3_i.ways[way];
      end
    end
  end

  assign hit_state = hit_entry.state;
  assign hit_bad = m_s3_i.hit && ((hit_entry.tag_par != tag_parity(
      hit_entry.tag
  )) || (hit_entry.state_par != state_parity(
      hit_state
  )) || hit_state.lost);
  assign hit_good = m_s3_i.hit && hit_state.valid && !hit_bad;
  assign hit_writable = hit_good && hit_state.writable;

  // CBO.INVAL writes a dirty line back like CBO.FLUSH
  assign needs_slot = hit_good && hit_state.dirty && (op_i != ST_OP_CBO_ZERO);
  assign pass_replay = (pass_i == PASS_CBO) && needs_slot && !victim_i.wb_free;
  assign pass_fine = (pass_i == PASS_CBO) ? !hit_bad : hit_writable;

  always_comb begin
    clean_state          = hit_state;
    clean_state.dirty    = 1'b0;
    dirty_state          = '0;
    dirty_state.valid    = 1'b1;
    dirty_state.writable = 1'b1;
    dirty_state.dirty    = 1'b1;
  end

  // Tag write and word access
  always_comb begin
    m_act_o      = '0;
    word_o       = '0;
    word_o.wdata = wdata_i;
    clean_o      = '0;
    if (mine && wait_i) begin
      word_o.way = m_s3_i.hit_way;
      case (pass_i)
        PASS_READ: begin
          word_o.rd      = hit_writable;
          word_o.rd_bank = bank_of(paddr_i);
        end

        PASS_WRITE: begin
          m_act_o.tag_wr  = hit_writable;
          m_act_o.tag_way = m_s3_i.hit_way;
          m_act_o.tag_val = make_tag_entry(hit_entry.tag, dirty_state);
          if (hit_writable) begin
            word_o.wr_mask = (op_i == ST_OP_CBO_ZERO) ? '1 : NUM_BANKS'(1) << bank_of(paddr_i);
          end
        end

        default: begin
          m_act_o.replay   = pass_replay;
          m_act_o.tag_way  = m_s3_i.hit_way;
          m_act_o.rd_way   = m_s3_i.hit_way;
          m_act_o.rd_dest  = RD_TO_WB;
          m_act_o.rd_slot  = victim_i.wb_slot;
          m_act_o.rel_line = m_s3_i.line;
          if (!pass_replay) begin
            m_act_o.rd_line = needs_slot;
            if (op_i == ST_OP_CBO_CLEAN) begin
              m_act_o.tag_wr  = needs_slot;
              m_act_o.tag_val = make_tag_entry(hit_entry.tag, clean_state);
              clean_o.valid   = needs_slot;
              clean_o.slot    = victim_i.wb_slot;
            end else begin
              m_act_o.tag_wr       = hit_good;
              m_act_o.tag_val      = make_tag_entry(hit_entry.tag, '0);
              m_act_o.release_line = hit_good;
            end
          end
        end
      endcase
    end
  end

  assign mine_o     = mine;
  assign replay_o   = pass_replay;
  assign fine_o     = pass_fine;
  assign writable_o = hit_writable;
  assign dirty_o    = hit_state.dirty;

  // Assertions
`ifndef SYNTHESIS
  // With the lock held, only a parity error or a lost way can take the line away. Its repair
  // may invalidate the way before our pass, and the error is then no longer visible.
  `MDL_ASSERT(locked_line_held,
              mine && (pass_i != PASS_CBO) |-> hit_writable || hit_bad || repaired_i)
  `MDL_ASSERT(slot_for_write_back, m_act_o.rd_line |-> victim_i.wb_free)
  `MDL_ASSERT(replay_writes_nothing, m_act_o.replay |-> !m_act_o.tag_wr && !m_act_o.rd_line)
  `MDL_ASSERT(fill_not_our_pass, fill_grant_o |-> !mine)
`endif

endmodule
