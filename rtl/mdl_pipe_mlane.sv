// The maintenance lane carries AMO passes, snoops, fills, scrubs and repairs, one pass a
// cycle. A pass reads its set's tags and PLRU in S1, compares in S2 and is
// offered to its owner in S3, whose answer we apply from S4: a tag write, a
// release, a write-back slot, a scrub write, and a line move handed to the line
// mover. A pass enters only when no other pass, line move or store holds its set.
module mdl_pipe_mlane
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_amo_pkg::*;
#(
    parameter  int unsigned NUM_SETS = NUM_SETS_DEF,
    localparam int unsigned PTR_W    = $clog2(MOVE_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input  m_req_t m_amo_req_i,
    output logic   m_amo_ready_o,
    input  m_req_t m_fill_req_i,
    output logic   m_fill_ready_o,
    input  m_req_t m_snp_req_i,
    output logic   m_snp_ready_o,
    input  m_req_t m_ras_req_i,
    output logic   m_ras_ready_o,

    // Sets held elsewhere
    input logic [NUM_ST_PORTS-1:0][3:0] st_busy_valid_i,
    input set_t [NUM_ST_PORTS-1:0][3:0] st_busy_set_i,
    input logic [  MOVE_DEPTH-1:0]      move_busy_valid_i,
    input set_t [  MOVE_DEPTH-1:0]      move_busy_set_i,
    input logic [MOVE_COUNT_W-1:0]      move_inflight_i,

    // Sets held by this lane in S1 to S4
    output logic [3:0] busy_valid_o,
    output set_t [3:0] busy_set_o,

    // Arrays
    output set_t                      tag_rd_set_o,
    input  tag_entry_t [NUM_WAYS-1:0] tag_rd_ways_i,
    output set_t                      plru_rd_set_o,
    input  plru_t                     plru_rd_i,
    output tag_wr_t                   tag_wr_o,
    output set_t                      tag_wr_next_set_o,

    // Owners
    output tag_entry_t [NUM_WAYS-1:0] m_s2_ways_o,
    output m_s3_t m_s3_o,
    input m_act_t m_fill_act_i,
    input m_act_t m_snp_act_i,
    input m_act_t m_ras_act_i,
    input m_act_t m_amo_act_i,
    input amo_word_t m_amo_word_i,

    // Scrub write, asked for in S3 and made in S4
    input  ras_scrub_wr_t scrub_i,
    output bank_wr_req_t  scrub_req_o,
    input  logic          scrub_gnt_i,
    output bank_acc_t     scrub_acc_o,

    // S4 results
    output wb_alloc_t wb_alloc_o,
    output logic      rel_valid_o,
    output line_t     rel_line_o,
    output logic      move_valid_o,
    output move_t     move_o,

    // Completions
    input  m_done_t move_done_i,
    output m_done_t m_done_o
);

  `include "mdl_assert.svh"

  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(MOVE_DEPTH - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of_line(line_t line);
    return line[SET_W-1:0] & SET_MASK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic                valid;
    mop_kind_e           kind;
    logic [FB_IDX_W-1:0] src;
    line_t               line;
    set_t                set;
  } pass_t;

  typedef struct packed {
    pass_t                     pass;
    tag_entry_t [NUM_WAYS-1:0] ways;
    plru_t                     plru;
  } s2_t;

  typedef struct packed {
    pass_t                     pass;
    logic                      hit;
    way_t                      hit_way;
    tag_entry_t [NUM_WAYS-1:0] ways;
    plru_t                     plru;
  } s3_t;

  // The tags travel to S4, where the owner's read way picks the victim's tag. In
  // S3 that pick would sit behind the owner's victim choice.
  typedef struct packed {
    pass_t               pass;
    m_act_t              act;
    amo_word_t           word;
    tag_t [NUM_WAYS-1:0] tags;
    ras_scrub_wr_t       scrub;
  } s4_t;

  logic active_q;
  pass_t s1_q, s1_d;
  s2_t s2_q, s2_d;
  s3_t s3_q, s3_d;
  s4_t s4_q, s4_d;

  // ---------------------------------------------------------------------------
  // S0: entry
  // ---------------------------------------------------------------------------

  logic [MOVE_COUNT_W+1:0] held;
  logic [MOVE_COUNT_W-1:0] done_count;
  logic                    room;
  logic                    amo_free;
  logic                    snp_free;
  logic                    fill_free;
  logic                    ras_free;
  logic                    amo_take;
  logic                    snp_take;
  logic                    fill_take;
  logic                    ras_take;

  // Sets held by passes, line moves and stores
  localparam int unsigned NUM_HOLDERS = 4 + 4 * NUM_ST_PORTS + MOVE_DEPTH;

  logic [NUM_HOLDERS-1:0] holder_valid;
  set_t [NUM_HOLDERS-1:0] holder_set;

  always_comb begin
    holder_valid[3:0] = busy_valid_o;
    holder_set[3:0]   = busy_set_o;
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      for (int stage = 0; stage < 4; stage++) begin
        holder_valid[4+4*port+stage] = st_busy_valid_i[port][stage];
        holder_set[4+4*port+stage]   = st_busy_set_i[port][stage];
      end
    end
    for (int entry = 0; entry < MOVE_DEPTH; entry++) begin
      holder_valid[4+4*NUM_ST_PORTS+entry] = move_busy_valid_i[entry];
      holder_set[4+4*NUM_ST_PORTS+entry]   = move_busy_set_i[entry];
    end
  end

  function automatic logic set_free(set_t set, logic [NUM_HOLDERS-1:0] valid,
                                    set_t [NUM_HOLDERS-1:0] sets);
    logic busy;
    busy = 1'b0;
    for (int holder = 0; holder < NUM_HOLDERS; holder++) begin
      busy = busy || (valid[holder] && (sets[holder] == set));
    end
    return !busy;
  endfunction

  // Every pass accepted has a place until its completion is reported
  assign held = (MOVE_COUNT_W + 2)'(s1_q.valid) + (MOVE_COUNT_W + 2)'(s2_q.pass.valid) +
      (MOVE_COUNT_W + 2)'(s3_q.pass.valid) + (MOVE_COUNT_W + 2)'(s4_q.pass.valid) +
      (MOVE_COUNT_W + 2)'(move_inflight_i) + (MOVE_COUNT_W + 2)'(done_count);
  assign room = active_q && (held < (MOVE_COUNT_W + 2)'(MOVE_DEPTH));

  assign amo_free = set_free(set_of_line(m_amo_req_i.line), holder_valid, holder_set);
  assign snp_free = set_free(set_of_line(m_snp_req_i.line), holder_valid, holder_set);
  assign fill_free = set_free(set_of_line(m_fill_req_i.line), holder_valid, holder_set);
  assign ras_free = set_free(set_of_line(m_ras_req_i.line), holder_valid, holder_set);

  // The AMO sequencer first, since its line is locked against snoops meanwhile,
  // then snoops, fills, and the error unit's scrubs and repairs. A fill yields to
  // an error-unit pass for its own set, because it would only replay on the bad
  // way and could keep the repair out for good.
  logic ras_same_set;

  assign ras_same_set = m_ras_req_i.valid && (set_of_line(
      m_ras_req_i.line
  ) == set_of_line(
      m_fill_req_i.line
  ));
  assign m_amo_ready_o = room && amo_free;
  assign amo_take = m_amo_req_i.valid && m_amo_ready_o;
  assign m_snp_ready_o = room && snp_free && !amo_take;
  assign snp_take = m_snp_req_i.valid && m_snp_ready_o;
  assign m_fill_ready_o = room && fill_free && !amo_take && !snp_take && !ras_same_set;
  assign fill_take = m_fill_req_i.valid && m_fill_ready_o;
  assign m_ras_ready_o = room && ras_free && !amo_take && !snp_take && !fill_take;
  assign ras_take = m_ras_req_i.valid && m_ras_ready_o;

  always_comb begin
    s1_d = '0;
    if (amo_take) begin
      s1_d.valid = 1'b1;
      s1_d.kind  = m_amo_req_i.kind;
      s1_d.src   = m_amo_req_i.src;
      s1_d.line  = m_amo_req_i.line;
      s1_d.set   = set_of_line(m_amo_req_i.line);
    end else if (snp_take) begin
      s1_d.valid = 1'b1;
      s1_d.kind  = m_snp_req_i.kind;
      s1_d.src   = m_snp_req_i.src;
      s1_d.line  = m_snp_req_i.line;
      s1_d.set   = set_of_line(m_snp_req_i.line);
    end else if (fill_take) begin
      s1_d.valid = 1'b1;
      s1_d.kind  = m_fill_req_i.kind;
      s1_d.src   = m_fill_req_i.src;
      s1_d.line  = m_fill_req_i.line;
      s1_d.set   = set_of_line(m_fill_req_i.line);
    end else if (ras_take) begin
      s1_d.valid = 1'b1;
      s1_d.kind  = m_ras_req_i.kind;
      s1_d.src   = m_ras_req_i.src;
      s1_d.line  = m_ras_req_i.line;
      s1_d.set   = set_of_line(m_ras_req_i.line);
    end
  end

  // ---------------------------------------------------------------------------
  // S1 and S2: tags, PLRU, compare
  // ---------------------------------------------------------------------------

  assign tag_rd_set_o  = s1_q.set;
  assign plru_rd_set_o = s1_q.set;

  always_comb begin
    s2_d.pass = s1_q;
    s2_d.ways = tag_rd_ways_i;
    s2_d.plru = plru_rd_i;
  end

  // The owners judge parity and lost ways themselves
  way_mask_t s2_match;
  way_t      s2_way;

  always_comb begin
    s2_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      s2_match[way] = s2_q.ways[way].state.valid &&
          (s2_q.ways[way].tag == s2_q.pass.line[LINE_W-1:SET_W]);
      if (s2_match[way]) begin
        s2_way = way_t'(way);
      end
    end
  end

  assign m_s2_ways_o = s2_q.ways;

  always_comb begin
    s3_d.pass    = s2_q.pass;
    s3_d.hit     = |s2_match;
    s3_d.hit_way = s2_way;
    s3_d.ways    = s2_q.ways;
    s3_d.plru    = s2_q.plru;
  end

  // ---------------------------------------------------------------------------
  // S3: offered to the owner
  // ---------------------------------------------------------------------------

  m_act_t    s3_act;
  amo_word_t s3_word;
  logic      s3_scrub;

  always_comb begin
    m_s3_o         = '0;
    m_s3_o.valid   = s3_q.pass.valid;
    m_s3_o.kind    = s3_q.pass.kind;
    m_s3_o.src     = s3_q.pass.src;
    m_s3_o.line    = s3_q.pass.line;
    m_s3_o.set     = s3_q.pass.set;
    m_s3_o.hit     = s3_q.hit;
    m_s3_o.hit_way = s3_q.hit_way;
    m_s3_o.ways    = s3_q.ways;
    m_s3_o.plru    = s3_q.plru;
  end

  always_comb begin
    case (s3_q.pass.kind)
      MOP_SNOOP:             s3_act = m_snp_act_i;
      MOP_SCRUB, MOP_REPAIR: s3_act = m_ras_act_i;
      MOP_CBO:               s3_act = m_amo_act_i;
      default:               s3_act = m_fill_act_i;
    endcase
  end

  always_comb begin
    s3_word = '0;
    if (s3_q.pass.valid && (s3_q.pass.kind == MOP_CBO)) begin
      s3_word = m_amo_word_i;
    end
  end

  // The scrub's bank slot is granted in the same cycle, and a pass that gets
  // none is replayed by its owner
  assign s3_scrub = s3_q.pass.valid && (s3_q.pass.kind == MOP_SCRUB) && scrub_i.valid;
  assign scrub_req_o.valid = s3_scrub;
  assign scrub_req_o.bank = scrub_i.bank;

  always_comb begin
    s4_d.pass        = s3_q.pass;
    s4_d.act         = s3_act;
    s4_d.word        = s3_word;
    s4_d.scrub       = scrub_i;
    s4_d.scrub.valid = s3_scrub && scrub_gnt_i && !scrub_i.skip;
    for (int way = 0; way < NUM_WAYS; way++) begin
      s4_d.tags[way] = s3_q.ways[way].tag;
    end
  end

  // ---------------------------------------------------------------------------
  // S4: apply
  // ---------------------------------------------------------------------------

  logic s4_apply;
  logic s4_word;
  logic s4_move;
  logic s4_done;
  tag_t s4_rd_tag;

  // Way picks are one-hot selects ORed together, which synthesis keeps flat
  always_comb begin
    s4_rd_tag = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      s4_rd_tag = s4_rd_tag | (s4_q.tags[way] & {TAG_W{s4_q.act.rd_way == way_t'(way)}});
    end
  end

  assign s4_apply = s4_q.pass.valid && !s4_q.act.replay;
  assign s4_word  = s4_q.word.rd || (s4_q.word.wr_mask != '0);
  assign s4_move  = s4_apply && (s4_q.act.rd_line || s4_q.act.wr_line || s4_word);
  assign s4_done  = s4_apply && !s4_move;

  // The check bits are made here from the registered entry, off the owners'
  // late answers. A repair rewrites the tag its way already holds, so that tag
  // is taken from the ones S4 carries rather than through the repair's choice
  // of way.
  tag_entry_t s4_tag_val;

  always_comb begin
    s4_tag_val = s4_q.act.tag_val;
    if (s4_q.pass.kind == MOP_REPAIR) begin
      s4_tag_val.tag = '0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        s4_tag_val.tag = s4_tag_val.tag |
            (s4_q.tags[way] & {TAG_W{s4_q.act.tag_way == way_t'(way)}});
      end
    end
    s4_tag_val.tag_par   = tag_parity(s4_tag_val.tag);
    s4_tag_val.state_par = state_parity(s4_tag_val.state);
  end

  always_comb begin
    tag_wr_o       = '0;
    tag_wr_o.valid = s4_apply && s4_q.act.tag_wr;
    tag_wr_o.set   = s4_q.pass.set;
    tag_wr_o.way   = s4_q.act.tag_way;
    tag_wr_o.entry = s4_tag_val;
  end

  // The pass in S3 is the only one that can write tags in the next cycle
  assign tag_wr_next_set_o = s3_q.pass.set;

  always_comb begin
    wb_alloc_o       = '0;
    wb_alloc_o.valid = s4_apply && s4_q.act.rd_line && (s4_q.act.rd_dest == RD_TO_WB);
    wb_alloc_o.slot  = s4_q.act.rd_slot;
    wb_alloc_o.line  = {s4_rd_tag, s4_q.pass.line[SET_W-1:0]};
  end

  assign rel_valid_o = s4_apply && s4_q.act.release_line;
  assign rel_line_o  = s4_q.act.rel_line;

  always_comb begin
    scrub_acc_o       = '0;
    scrub_acc_o.en    = s4_apply && s4_q.scrub.valid;
    scrub_acc_o.we    = 1'b1;
    scrub_acc_o.bank  = s4_q.scrub.bank;
    scrub_acc_o.row   = s4_q.scrub.row;
    scrub_acc_o.wdata = s4_q.scrub.code;
  end

  always_comb begin
    move_o            = '0;
    move_o.set        = s4_q.pass.set;
    move_o.rd_valid   = s4_q.act.rd_line;
    move_o.rd_way     = s4_word ? s4_q.word.way : s4_q.act.rd_way;
    move_o.rd_dest    = s4_q.act.rd_dest;
    move_o.rd_slot    = s4_q.act.rd_slot;
    move_o.wr_valid   = s4_q.act.wr_line;
    move_o.wr_slot    = s4_q.act.wr_slot;
    move_o.wr_way     = s4_word ? s4_q.word.way : s4_q.act.wr_way;
    move_o.wr_tag     = s4_q.act.wr_tag;
    move_o.plru_touch = s4_q.act.plru_touch;
    move_o.word_rd    = s4_q.word.rd;
    move_o.word_bank  = s4_q.word.rd_bank;
    move_o.word_wr    = s4_q.word.wr_mask;
    move_o.kind       = s4_q.pass.kind;
    move_o.src        = s4_q.pass.src;
  end

  assign move_valid_o = s4_move;

  // Sets held in S1 to S4
  assign busy_valid_o = {s4_q.pass.valid, s3_q.pass.valid, s2_q.pass.valid, s1_q.valid};
  assign busy_set_o   = {s4_q.pass.set, s3_q.pass.set, s2_q.pass.set, s1_q.set};

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  // A pass without a line move and a finished line move can complete in the
  // same cycle, so the later one waits here
  m_done_t [MOVE_DEPTH-1:0] done_fifo_q;
  logic [PTR_W-1:0] done_head_q;
  logic [PTR_W-1:0] done_tail_q;
  logic [MOVE_COUNT_W-1:0] done_count_q;
  m_done_t s4_done_evt;
  logic [1:0] done_push;
  m_done_t [1:0] done_push_data;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign done_count = done_count_q;

  always_comb begin
    s4_done_evt       = '0;
    s4_done_evt.valid = s4_done;
    s4_done_evt.kind  = s4_q.pass.kind;
    s4_done_evt.src   = s4_q.pass.src;
  end

  always_comb begin
    m_done_o          = '0;
    done_push         = '0;
    done_push_data[0] = move_done_i;
    done_push_data[1] = s4_done_evt;
    if (done_count_q != '0) begin
      m_done_o  = done_fifo_q[done_head_q];
      done_push = {s4_done_evt.valid, move_done_i.valid};
    end else if (move_done_i.valid) begin
      m_done_o     = move_done_i;
      done_push[1] = s4_done_evt.valid;
    end else begin
      m_done_o = s4_done_evt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_head_q  <= '0;
      done_tail_q  <= '0;
      done_count_q <= '0;
    end else begin
      logic [PTR_W-1:0] tail;
      tail = done_tail_q;
      for (int port = 0; port < 2; port++) begin
        if (done_push[port]) begin
          tail = next_ptr(tail);
        end
      end
      done_tail_q <= tail;
      if (done_count_q != '0) begin
        done_head_q <= next_ptr(done_head_q);
      end
      done_count_q <= done_count_q + MOVE_COUNT_W'(done_push[0]) + MOVE_COUNT_W'(done_push[1]) -
          MOVE_COUNT_W'(done_count_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [PTR_W-1:0] tail;
    tail = done_tail_q;
    for (int port = 0; port < 2; port++) begin
      if (done_push[port]) begin
        done_fifo_q[tail] <= done_push_data[port];
        tail = next_ptr(tail);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      s1_q     <= '0;
      s2_q     <= '0;
      s3_q     <= '0;
      s4_q     <= '0;
    end else begin
      active_q <= 1'b1;
      s1_q     <= s1_d;
      s2_q     <= s2_d;
      s3_q     <= s3_d;
      s4_q     <= s4_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT_HANDSHAKE(amo_req_hs, m_amo_req_i.valid, m_amo_ready_o, m_amo_req_i)
  `MDL_ASSERT_HANDSHAKE(snp_req_hs, m_snp_req_i.valid, m_snp_ready_o, m_snp_req_i)
  `MDL_ASSERT_HANDSHAKE(fill_req_hs, m_fill_req_i.valid, m_fill_ready_o, m_fill_req_i)
  `MDL_ASSERT_HANDSHAKE(ras_req_hs, m_ras_req_i.valid, m_ras_ready_o, m_ras_req_i)
  `MDL_ASSERT(snp_kind, m_snp_req_i.valid |-> m_snp_req_i.kind == MOP_SNOOP)
  `MDL_ASSERT(fill_kind, m_fill_req_i.valid |-> m_fill_req_i.kind == MOP_FILL)
  `MDL_ASSERT(ras_kind, m_ras_req_i.valid |-> m_ras_req_i.kind inside {MOP_SCRUB, MOP_REPAIR})
  `MDL_ASSERT(amo_kind, m_amo_req_i.valid |-> m_amo_req_i.kind == MOP_CBO)
  `MDL_ASSERT(one_entry, $onehot0({amo_take, snp_take, fill_take, ras_take}))
  `MDL_ASSERT(word_without_line_move, s4_word |-> !s4_q.act.rd_line && !s4_q.act.wr_line)
  `MDL_ASSERT(scrub_in_scrub_pass, scrub_acc_o.en |-> s4_q.pass.kind == MOP_SCRUB)
  `MDL_ASSERT(scrub_without_move, s4_q.scrub.valid |-> !s4_move)
  `MDL_ASSERT(done_no_overflow, done_count_q <= MOVE_COUNT_W'(MOVE_DEPTH))
  `MDL_ASSERT(held_bound, held <= (MOVE_COUNT_W + 2)'(MOVE_DEPTH))
  // A way gets new data only after its old tag was invalidated
  `MDL_ASSERT(
      fill_way_free,
      s4_move && s4_q.act.wr_line |-> !s4_q.act.tag_wr || s4_q.act.tag_way != s4_q.act.wr_way || !s4_q.act.tag_val.state.valid)
  `MDL_ASSERT(tag_wr_parity, s4_apply && s4_q.act.tag_wr |-> s4_q.act.tag_val.tag_par == tag_parity(
                             s4_q.act.tag_val.tag))
  `MDL_ASSERT(repair_keeps_tag,
              s4_apply && s4_q.act.tag_wr && s4_q.pass.kind == MOP_REPAIR |-> s4_tag_val.tag == s4_q.act.tag_val.tag)
`endif

endmodule
