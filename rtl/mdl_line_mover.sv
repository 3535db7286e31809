// Line moves of the maintenance lane: victim and snoop reads, fill writes.
// Moves wait in order. The oldest one asks for the banks it still needs, reads
// before writes on each bank, and is done when every word has moved. The cycle
// of its last write also carries the final tag write and the PLRU touch.
module mdl_line_mover
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
  import mdl_amo_pkg::*;
#(
    parameter  int unsigned NUM_SETS = NUM_SETS_DEF,
    localparam int unsigned PTR_W    = $clog2(MOVE_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // New moves from S4 of the maintenance lane
    input  logic                     push_valid_i,
    input  move_t                    push_i,
    output logic  [MOVE_COUNT_W-1:0] inflight_o,
    output logic  [  MOVE_DEPTH-1:0] busy_valid_o,
    output set_t  [  MOVE_DEPTH-1:0] busy_set_o,

    // Bank slots for the next cycle
    output logic      [NUM_BANKS-1:0] rd_want_o,
    output logic      [NUM_BANKS-1:0] wr_want_o,
    input  logic      [NUM_BANKS-1:0] rd_gnt_i,
    input  logic      [NUM_BANKS-1:0] wr_gnt_i,
    output bank_acc_t [NUM_BANKS-1:0] acc_o,
    input  code_t     [NUM_BANKS-1:0] bank_rdata_i,

    // Fill buffer and write-back buffer
    output fb_idx_t                  fb_rd_slot_o,
    input  code_t    [NUM_BANKS-1:0] fb_rd_data_i,
    output line_rd_t [NUM_BANKS-1:0] line_rd_o,

    // Word access of the AMO sequencer
    input  code_t   amo_wdata_i,
    output amo_rd_t amo_rd_o,

    // Completion
    output tag_wr_t   tag_wr_o,
    output set_t      tag_wr_next_set_o,
    output lane_hit_t plru_touch_o,
    output m_done_t   done_o
);

  `include "mdl_assert.svh"

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(MOVE_DEPTH - 1);

  function automatic row_t row_of(way_t way, set_t set);
    return row_t'(way) * row_t'(NUM_SETS) + row_t'(set);
  endfunction

  function automatic logic [NUM_BANKS-1:0] bank_bit(logic [BANK_W-1:0] bank);
    return NUM_BANKS'(1) << bank;
  endfunction

  move_t    [  MOVE_DEPTH-1:0] moves_q;
  logic     [       PTR_W-1:0] head_q;
  logic     [       PTR_W-1:0] tail_q;
  logic     [MOVE_COUNT_W-1:0] count_q;
  logic                        started_q;
  logic     [   NUM_BANKS-1:0] rd_left_q;
  logic     [   NUM_BANKS-1:0] wr_left_q;

  // Accesses presented this cycle
  logic     [   NUM_BANKS-1:0] plan_rd_q;
  logic     [   NUM_BANKS-1:0] plan_wr_q;
  logic                        plan_last_q;
  move_t                       plan_q;

  // Read data arriving this cycle
  logic     [   NUM_BANKS-1:0] ret_rd_q;
  rd_dest_e                    ret_dest_q;
  wb_idx_t                     ret_slot_q;
  logic                        ret_word_q;
  logic     [      BANK_W-1:0] ret_bank_q;
  m_done_t                     done_q;

  // ---------------------------------------------------------------------------
  // Head move
  // ---------------------------------------------------------------------------

  logic                        head_valid;
  move_t                       head;
  logic     [   NUM_BANKS-1:0] rd_left;
  logic     [   NUM_BANKS-1:0] wr_left;
  logic     [   NUM_BANKS-1:0] rd_left_next;
  logic     [   NUM_BANKS-1:0] wr_left_next;
  logic                        last;

  assign head_valid = (count_q != '0);
  assign head = moves_q[head_q];
  assign rd_left = started_q ? rd_left_q : ({NUM_BANKS{head.rd_valid}} |
                                            ({NUM_BANKS{head.word_rd}} & bank_bit(
      head.word_bank
  )));
  assign wr_left = started_q ? wr_left_q : ({NUM_BANKS{head.wr_valid}} | head.word_wr);

  // A bank is written only after its read was presented
  assign rd_want_o = head_valid ? rd_left : '0;
  assign wr_want_o = head_valid ? (wr_left & ~rd_left) : '0;

  assign rd_left_next = rd_left & ~rd_gnt_i;
  assign wr_left_next = wr_left & ~wr_gnt_i;
  assign last = head_valid && (rd_left_next == '0) && (wr_left_next == '0);

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + PTR_W'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      started_q <= 1'b0;
      rd_left_q <= '0;
      wr_left_q <= '0;
    end else begin
      if (push_valid_i) begin
        tail_q <= next_ptr(tail_q);
      end
      if (last) begin
        head_q <= next_ptr(head_q);
      end
      count_q   <= count_q + MOVE_COUNT_W'(push_valid_i) - MOVE_COUNT_W'(last);
      started_q <= head_valid && !last;
      rd_left_q <= rd_left_next;
      wr_left_q <= wr_left_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      moves_q[tail_q] <= push_i;
    end
  end

  always_comb begin
    for (int entry = 0; entry < MOVE_DEPTH; entry++) begin
      logic [MOVE_COUNT_W-1:0] distance;
      distance = (entry >= int'(head_q)) ? MOVE_COUNT_W'(entry - int'(head_q)) :
          MOVE_COUNT_W'(entry + MOVE_DEPTH - int'(head_q));
      busy_valid_o[entry] = (distance < count_q);
      busy_set_o[entry] = moves_q[entry].set;
    end
  end

  assign inflight_o   = count_q + MOVE_COUNT_W'(plan_last_q) + MOVE_COUNT_W'(done_q.valid);

  // ---------------------------------------------------------------------------
  // Accesses, final tag write and read returns
  // ---------------------------------------------------------------------------

  assign fb_rd_slot_o = plan_q.wr_slot;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      acc_o[bank] = '0;
      acc_o[bank].en = plan_rd_q[bank] || plan_wr_q[bank];
      acc_o[bank].we = plan_wr_q[bank];
      acc_o[bank].bank = BANK_W'(bank);
      acc_o[bank].row = plan_wr_q[bank] ? row_of(plan_q.wr_way, plan_q.set) :
          row_of(plan_q.rd_way, plan_q.set);
      acc_o[bank].wdata = (plan_q.word_wr != '0) ? amo_wdata_i : fb_rd_data_i[bank];
    end
  end

  always_comb begin
    tag_wr_o           = '0;
    tag_wr_o.valid     = plan_last_q && plan_q.wr_valid;
    tag_wr_o.set       = plan_q.set;
    tag_wr_o.way       = plan_q.wr_way;
    tag_wr_o.entry     = plan_q.wr_tag;

    plru_touch_o       = '0;
    plru_touch_o.valid = plan_last_q && plan_q.wr_valid && plan_q.plru_touch;
    plru_touch_o.set   = plan_q.set;
    plru_touch_o.way   = plan_q.wr_way;
  end

  assign tag_wr_next_set_o = head_valid ? head.set : plan_q.set;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line_rd_o[bank].valid = ret_rd_q[bank] && !ret_word_q;
      line_rd_o[bank].dest  = ret_dest_q;
      line_rd_o[bank].slot  = ret_slot_q;
      line_rd_o[bank].data  = bank_rdata_i[bank];
    end
  end

  assign amo_rd_o.valid = ret_word_q && (ret_rd_q != '0);
  assign amo_rd_o.data = bank_rdata_i[ret_bank_q];

  assign done_o = done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_rd_q   <= '0;
      plan_wr_q   <= '0;
      plan_last_q <= 1'b0;
      ret_rd_q    <= '0;
      ret_word_q  <= 1'b0;
      done_q      <= '0;
    end else begin
      plan_rd_q    <= rd_gnt_i;
      plan_wr_q    <= wr_gnt_i;
      plan_last_q  <= last;
      ret_rd_q     <= plan_rd_q;
      ret_word_q   <= plan_q.word_rd && (plan_rd_q != '0);
      done_q.valid <= plan_last_q;
      done_q.kind  <= plan_q.kind;
      done_q.src   <= plan_q.src;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_valid) begin
      plan_q <= head;
    end
    ret_dest_q <= plan_q.rd_dest;
    ret_slot_q <= plan_q.rd_slot;
    ret_bank_q <= plan_q.word_bank;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(move_no_overflow, push_valid_i |-> count_q < MOVE_COUNT_W'(MOVE_DEPTH) || last)
  `MDL_ASSERT(plan_read_wanted, plan_rd_q != '0 |-> plan_q.rd_valid || plan_q.word_rd)
  `MDL_ASSERT(
      move_has_work,
      push_valid_i |-> push_i.rd_valid || push_i.wr_valid || push_i.word_rd || (push_i.word_wr != '0))
  `MDL_ASSERT(
      word_move_alone,
      push_valid_i && (push_i.word_rd || (push_i.word_wr != '0)) |-> !push_i.rd_valid && !push_i.wr_valid && !(push_i.word_rd && (push_i.word_wr != '0)))
  `MDL_ASSERT(grants_wanted, ((rd_gnt_i & ~rd_want_o) == '0) && ((wr_gnt_i & ~wr_want_o) == '0))
  `MDL_ASSERT(read_before_write, (rd_gnt_i & wr_gnt_i) == '0)
  `MDL_ASSERT_KNOWN(done_known, done_o.valid)
`endif

endmodule
