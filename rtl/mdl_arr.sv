// Tag, state and PLRU flops and the eight SECDED data banks of the cache.
// Tags and states are read combinationally by set on six lane ports. Hits from
// the lanes touch the tree-PLRU and may mark a line dirty or clear its prefetch
// bit, all applied in lane order at the clock edge, and the two tag write ports
// land after them so that port 1 wins. An armed injection flips bits in the next
// write to its target and reports it on inj_done_o.
module mdl_arr
  import mdl_pkg::*;
#(
    parameter  int unsigned NUM_SETS  = NUM_SETS_DEF,
    localparam int unsigned SET_IDX_W = (NUM_SETS > 1) ? $clog2(NUM_SETS) : 1,
    localparam int unsigned NUM_ROWS  = NUM_SETS * NUM_WAYS,
    localparam int unsigned ADDR_W    = $clog2(NUM_ROWS)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  set_t       [NUM_LANES-1:0]               tag_rd_set_i,
    output tag_entry_t [NUM_LANES-1:0][NUM_WAYS-1:0] tag_rd_ways_o,
    input  set_t                                     plru_rd_set_i,
    output plru_t                                    plru_rd_o,
    input  lane_hit_t  [NUM_LANES-1:0]               lane_hit_i,
    input  tag_wr_t    [          1:0]               tag_wr_i,
    input  bank_req_t  [NUM_BANKS-1:0]               bank_req_i,
    output code_t      [NUM_BANKS-1:0]               bank_rdata_o,
    // The queue targets belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  inj_t                                     inj_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     inj_done_o
);

  `include "mdl_assert.svh"

  typedef logic [SET_IDX_W-1:0] set_idx_t;

  typedef struct packed {
    tag_t tag;
    logic par;
  } tag_field_t;

  typedef struct packed {
    line_state_t state;
    logic        par;
  } state_field_t;


  // Injected flips: the low one or two bits of the tag, the state or the code word
  localparam tag_t TAG_FLIP_SINGLE = tag_t'(1);
  localparam tag_t TAG_FLIP_DOUBLE = tag_t'(3);
  localparam line_state_t STATE_FLIP_SINGLE = line_state_t'(1);
  localparam line_state_t STATE_FLIP_DOUBLE = line_state_t'(3);
  localparam code_t CODE_FLIP_SINGLE = code_t'(1);
  localparam code_t CODE_FLIP_DOUBLE = code_t'(3);

  tag_field_t   [NUM_SETS-1:0][NUM_WAYS-1:0] tag_q;
  state_field_t [NUM_SETS-1:0][NUM_WAYS-1:0] state_q;
  plru_t        [NUM_SETS-1:0]               plru_q;

  // At reduced sizes the upper set bits are zero, which the assertions check
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_idx_t set_idx(set_t set);
    return set[SET_IDX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tag_entry_t make_read_entry(tag_field_t tag, state_field_t state);
    tag_entry_t entry;
    entry.tag       = tag.tag;
    entry.tag_par   = tag.par;
    entry.state     = state.state;
    entry.state_par = state.par;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_read
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      assign tag_rd_ways_o[lane][way] = make_read_entry(
          tag_q[set_idx(tag_rd_set_i[lane])][way], state_q[set_idx(tag_rd_set_i[lane])][way]
      );
    end
  end

  assign plru_rd_o = plru_q[set_idx(plru_rd_set_i)];

  // ---------------------------------------------------------------------------
  // Injection targets
  // ---------------------------------------------------------------------------

  logic                        inj_tag;
  logic                        inj_state;
  logic                        inj_data;
  logic        [          1:0] tag_wr_tag_inj;
  logic        [          1:0] tag_wr_state_inj;
  logic        [NUM_LANES-1:0] lane_state_inj;
  logic        [NUM_BANKS-1:0] bank_inj;
  logic        [NUM_LANES-1:0] lane_state_wr;
  tag_t                        tag_flip;
  line_state_t                 state_flip;
  code_t                       code_flip;

  assign inj_tag    = inj_i.arm && (inj_i.target == INJ_TAG);
  assign inj_state  = inj_i.arm && (inj_i.target == INJ_STATE);
  assign inj_data   = inj_i.arm && (inj_i.target == INJ_DATA);
  assign tag_flip   = inj_i.double_bit ? TAG_FLIP_DOUBLE : TAG_FLIP_SINGLE;
  assign state_flip = inj_i.double_bit ? STATE_FLIP_DOUBLE : STATE_FLIP_SINGLE;
  assign code_flip  = inj_i.double_bit ? CODE_FLIP_DOUBLE : CODE_FLIP_SINGLE;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_state_wr
    assign lane_state_wr[lane] = lane_hit_i[lane].valid &&
        (lane_hit_i[lane].set_dirty || lane_hit_i[lane].clear_prefetch);
  end

  // A tag write takes a tag injection, port 1 first. A state injection goes to
  // the first state write of the cycle: tag port 1, tag port 0, then the lanes.
  always_comb begin
    tag_wr_tag_inj   = '0;
    tag_wr_state_inj = '0;
    lane_state_inj   = '0;
    if (inj_tag) begin
      if (tag_wr_i[1].valid) begin
        tag_wr_tag_inj[1] = 1'b1;
      end else if (tag_wr_i[0].valid) begin
        tag_wr_tag_inj[0] = 1'b1;
      end
    end
    if (inj_state) begin
      if (tag_wr_i[1].valid) begin
        tag_wr_state_inj[1] = 1'b1;
      end else if (tag_wr_i[0].valid) begin
        tag_wr_state_inj[0] = 1'b1;
      end else begin
        lane_state_inj = lane_state_wr & (~lane_state_wr + 1'b1);
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_inj
    assign bank_inj[bank] = inj_data && (inj_i.bank == BANK_W'(bank)) &&
        bank_req_i[bank].en && bank_req_i[bank].we;
  end

  assign inj_done_o = (|tag_wr_tag_inj) || (|tag_wr_state_inj) || (|lane_state_inj) || (|bank_inj);

  // ---------------------------------------------------------------------------
  // Tag write values
  // ---------------------------------------------------------------------------

  tag_field_t   [1:0] wr_tag;
  state_field_t [1:0] wr_state;

  for (genvar port = 0; port < 2; port++) begin : g_wr_value
    assign wr_tag[port].tag = tag_wr_i[port].entry.tag ^ (tag_wr_tag_inj[port] ? tag_flip : '0);
    assign wr_tag[port].par = tag_wr_i[port].entry.tag_par;
    assign wr_state[port].state = tag_wr_i[port].entry.state ^
        (tag_wr_state_inj[port] ? state_flip : '0);
    assign wr_state[port].par = tag_wr_i[port].entry.state_par;
  end

  // ---------------------------------------------------------------------------
  // Lane updates
  // ---------------------------------------------------------------------------

  // Each set and each entry works out its own next value from the lane hits that
  // name it, so no 64-to-1 read sits between a lane hit and the flops. The PLRU
  // touches chain in lane order. Dirty and prefetch updates commute, so their
  // order does not matter.
  logic         [NUM_LANES-1:0][NUM_SETS-1:0] lane_on_set;
  plru_t        [ NUM_SETS-1:0]               plru_d;
  state_field_t [ NUM_SETS-1:0][NUM_WAYS-1:0] state_d;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int set = 0; set < NUM_SETS; set++) begin
        lane_on_set[lane][set] = lane_hit_i[lane].valid &&
            (set_idx(lane_hit_i[lane].set) == set_idx_t'(set));
      end
    end
  end

  // Per lane, the ways it marks dirty, clears the prefetch bit of or flips
  way_mask_t [NUM_LANES-1:0] lane_dirty_ways;
  way_mask_t [NUM_LANES-1:0] lane_clear_ways;
  way_mask_t [NUM_LANES-1:0] lane_flip_ways;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      way_mask_t way_onehot;
      way_onehot = '0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        way_onehot[way] = (lane_hit_i[lane].way == way_t'(way));
      end
      lane_dirty_ways[lane] = lane_hit_i[lane].set_dirty ? way_onehot : '0;
      lane_clear_ways[lane] = lane_hit_i[lane].clear_prefetch ? way_onehot : '0;
      lane_flip_ways[lane]  = lane_state_inj[lane] ? way_onehot : '0;
    end
  end

  for (genvar set = 0; set < NUM_SETS; set++) begin : g_set_update
    way_mask_t dirty_ways;
    way_mask_t clear_ways;
    way_mask_t flip_ways;

    always_comb begin
      plru_d[set] = plru_q[set];
      dirty_ways  = '0;
      clear_ways  = '0;
      flip_ways   = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_on_set[lane][set]) begin
          plru_d[set] = plru_touch(plru_d[set], lane_hit_i[lane].way);
          dirty_ways  = dirty_ways | lane_dirty_ways[lane];
          clear_ways  = clear_ways | lane_clear_ways[lane];
          flip_ways   = flip_ways | lane_flip_ways[lane];
        end
      end

      for (int way = 0; way < NUM_WAYS; way++) begin
        line_state_t old_state;
        line_state_t new_state;
        old_state = state_q[set][way].state;
        new_state = old_state;
        if (dirty_ways[way]) begin
          new_state.writable = 1'b1;
          new_state.dirty    = 1'b1;
        end
        if (clear_ways[way]) begin
          new_state.prefetch = 1'b0;
        end

        // Parity follows the change alone, so a bad state stays detectable
        state_d[set][way].state = new_state ^ (flip_ways[way] ? state_flip : '0);
        state_d[set][way].par   = state_q[set][way].par ^ (^(old_state ^ new_state));
      end

      // Tag writes last, port 1 winning
      for (int port = 0; port < 2; port++) begin
        if (tag_wr_i[port].valid && (set_idx(tag_wr_i[port].set) == set_idx_t'(set))) begin
          for (int way = 0; way < NUM_WAYS; way++) begin
            if (tag_wr_i[port].way == way_t'(way)) begin
              state_d[set][way] = wr_state[port];
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  // Tags are not reset. An invalid way is never compared.
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < 2; port++) begin
      if (tag_wr_i[port].valid) begin
        tag_q[set_idx(tag_wr_i[port].set)][tag_wr_i[port].way] <= wr_tag[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      plru_q  <= '0;
    end else begin
      state_q <= state_d;
      plru_q  <= plru_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Data banks
  // ---------------------------------------------------------------------------

  // A bank of 768 x 72 maps onto three fakeram_256x64 and two fakeram_512x8
  // macros, 4% of the macro bits unused.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    code_t wdata;
    assign wdata = bank_req_i[bank].wdata ^ (bank_inj[bank] ? code_flip : '0);

    mdl_ram_1p #(
        .DEPTH(NUM_ROWS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (bank_req_i[bank].en),
        .we_i   (bank_req_i[bank].we),
        .addr_i (bank_req_i[bank].row[ADDR_W-1:0]),
        .wdata_i(wdata),
        .rdata_o(bank_rdata_o[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Ranges
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    `MDL_ASSERT(hit_way_in_range,
                lane_hit_i[lane].valid |-> lane_hit_i[lane].way < way_t'(NUM_WAYS))
    `MDL_ASSERT(dirty_line_valid,
                lane_hit_i[lane].valid && lane_hit_i[lane].set_dirty |-> state_q[set_idx(
                    lane_hit_i[lane].set
                )][lane_hit_i[lane].way].state.valid)
    if (NUM_SETS < 2 ** SET_W) begin : g_set_range
      // Tags are read every cycle, also for an idle lane whose set is still unknown after reset
      `MDL_ASSERT(read_set_in_range,
                  !$isunknown(tag_rd_set_i[lane]) |-> tag_rd_set_i[lane] < set_t'(NUM_SETS))
      `MDL_ASSERT(hit_set_in_range,
                  lane_hit_i[lane].valid |-> lane_hit_i[lane].set < set_t'(NUM_SETS))
    end

    // A tag write and a state update never meet on one way
    for (genvar port = 0; port < 2; port++) begin : g_port
      `MDL_ASSERT(no_state_update_under_tag_write,
                  !(lane_state_wr[lane] && tag_wr_i[port].valid &&
                    lane_hit_i[lane].set == tag_wr_i[port].set &&
                    lane_hit_i[lane].way == tag_wr_i[port].way))
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_tag_wr_check
    `MDL_ASSERT(tag_wr_way_in_range, tag_wr_i[port].valid |-> tag_wr_i[port].way < way_t'(NUM_WAYS))
    if (NUM_SETS < 2 ** SET_W) begin : g_set_range
      `MDL_ASSERT(tag_wr_set_in_range,
                  tag_wr_i[port].valid |-> tag_wr_i[port].set < set_t'(NUM_SETS))
    end

    // Writers send clean parity
    `MDL_ASSERT(tag_wr_tag_parity,
                tag_wr_i[port].valid |-> tag_wr_i[port].entry.tag_par == tag_parity(
                    tag_wr_i[port].entry.tag
                ))
    `MDL_ASSERT(tag_wr_state_parity,
                tag_wr_i[port].valid |-> tag_wr_i[port].entry.state_par == state_parity(
                    tag_wr_i[port].entry.state
                ))

    // At most one copy of a line per set
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      `MDL_ASSERT(single_copy,
                  tag_wr_i[port].valid && tag_wr_i[port].entry.state.valid &&
                  !tag_wr_i[port].entry.state.lost && tag_wr_i[port].way != way |->
                  !(state_q[set_idx(
                      tag_wr_i[port].set
                  )][way].state.valid && !state_q[set_idx(
                      tag_wr_i[port].set
                  )][way].state.lost && tag_q[set_idx(
                      tag_wr_i[port].set
                  )][way].tag == tag_wr_i[port].entry.tag &&
                      !(tag_wr_i[1-port].valid && tag_wr_i[1-port].set == tag_wr_i[port].set &&
                        tag_wr_i[1-port].way == way)))
    end
  end

  // A lane update keeps the parity it found, unless it carried the injection
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_parity
    `MDL_ASSERT(lane_state_parity,
                lane_state_wr[lane] && !(|lane_state_inj) && state_q[set_idx(
                    lane_hit_i[lane].set
                )][lane_hit_i[lane].way].par == state_parity(
                    state_q[set_idx(lane_hit_i[lane].set)][lane_hit_i[lane].way].state
                ) |-> state_d[set_idx(
                    lane_hit_i[lane].set
                )][lane_hit_i[lane].way].par == state_parity(
                    state_d[set_idx(lane_hit_i[lane].set)][lane_hit_i[lane].way].state
                ))
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    `MDL_ASSERT(bank_row_in_range, bank_req_i[bank].en |-> bank_req_i[bank].row < row_t'(NUM_ROWS))
  end

  // Injection
  `MDL_ASSERT(inj_done_when_armed, inj_done_o |-> inj_i.arm)
  `MDL_ASSERT(inj_single_target, $onehot0({|tag_wr_tag_inj, |tag_wr_state_inj, |lane_state_inj,
                                           |bank_inj}))
  `MDL_ASSERT(inj_own_target, inj_done_o |-> inj_i.target != INJ_QUEUE)
  `MDL_ASSERT(inj_lane_onehot, $onehot0(lane_state_inj))
  `MDL_ASSERT(inj_bank_onehot, $onehot0(bank_inj))
`endif

endmodule
