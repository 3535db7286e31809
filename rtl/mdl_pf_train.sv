// IP-stride training. One load a cycle is picked round-robin from the load
// lanes, its PC-indexed entry is read from the stride table in the next cycle,
// updated in the cycle after, and written back while the prefetch targets of a
// confident stride are formed. Reads that race the two writes still in flight
// take the entry from those writes instead of the macro.
module mdl_pf_train
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input pf_train_t [NUM_LD_PORTS-1:0] train_i,

    output pf_push_t push_o
);

  `include "mdl_assert.svh"

  localparam int unsigned TARGET_W = PAGE_OFF_W + 3;
  localparam logic signed [TARGET_W-1:0] LINE_BYTES = TARGET_W'(1 << LINE_OFF_W);

  typedef logic signed [TARGET_W-1:0] target_t;

  typedef struct packed {
    logic      valid;
    pf_index_t index;
    pf_tag_t   tag;
    paddr_t    paddr;
  } lookup_t;

  typedef struct packed {
    logic      valid;
    pf_index_t index;
    pf_entry_t entry;
    logic      trigger;
    paddr_t    paddr;
  } update_t;

  typedef struct packed {
    logic      valid;
    pf_index_t index;
    pf_entry_t entry;
  } written_t;

  lookup_t pick_d;
  lookup_t pick_q;
  lookup_t lookup_q;
  update_t write_d;
  update_t write_q;
  written_t last_write_q;
  pf_push_t push_d;
  pf_push_t push_q;

  // Lane pick
  logic [NUM_LD_PORTS-1:0] lane_valid;
  logic [NUM_LD_PORTS-1:0] lane_gnt;

  for (genvar lane = 0; lane < NUM_LD_PORTS; lane++) begin : g_lane_valid
    assign lane_valid[lane] = enable_i && train_i[lane].valid;
  end

  mdl_arb_rr #(
      .N(NUM_LD_PORTS)
  ) u_lane_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (lane_valid),
      .take_i(1'b1),
      .gnt_o (lane_gnt)
  );

  always_comb begin
    pick_d = '0;
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      if (lane_gnt[lane]) begin
        pick_d.valid = 1'b1;
        pick_d.index = pf_index_of(train_i[lane].pc);
        pick_d.tag   = pf_tag_of(train_i[lane].pc);
        pick_d.paddr = train_i[lane].paddr;
      end
    end
  end

  // Stride table
  pf_entry_t                        table_rdata;
  logic      [PF_TABLE_ENTRIES-1:0] table_valid_q;
  logic      [PF_TABLE_ENTRIES-1:0] table_valid_d;

  mdl_ram_2p #(
      .DEPTH(PF_TABLE_ENTRIES),
      .WIDTH(PF_ENTRY_W)
  ) u_table (
      .clk_i  (clk_i),
      .ren_i  (pick_q.valid),
      .raddr_i(pick_q.index),
      .rdata_o(table_rdata),
      .wen_i  (write_q.valid),
      .waddr_i(write_q.index),
      .wdata_i(write_q.entry)
  );

  // The macros are not cleared at reset, so a flop per entry says whether it
  // has been written since.
  always_comb begin
    table_valid_d = table_valid_q;
    if (write_q.valid) begin
      table_valid_d[write_q.index] = 1'b1;
    end
  end

  // Entry bypass. The sources are chosen while the read is in flight, so
  // the lookup cycle has only the macro read, a mux and the stride update.
  logic      bypass_write_d;
  logic      bypass_write_q;
  logic      bypass_last_write_d;
  logic      bypass_last_write_q;
  logic      stored_valid_q;
  logic      entry_valid;
  pf_entry_t entry;

  assign bypass_write_d      = lookup_q.valid && (lookup_q.index == pick_q.index);
  assign bypass_last_write_d = write_q.valid && (write_q.index == pick_q.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_write_q      <= 1'b0;
      bypass_last_write_q <= 1'b0;
      stored_valid_q      <= 1'b0;
    end else begin
      bypass_write_q      <= bypass_write_d;
      bypass_last_write_q <= bypass_last_write_d;
      stored_valid_q      <= table_valid_q[pick_q.index];
    end
  end

  assign entry_valid = bypass_write_q || bypass_last_write_q || stored_valid_q;

  always_comb begin
    if (bypass_write_q) begin
      entry = write_q.entry;
    end else if (bypass_last_write_q) begin
      entry = last_write_q.entry;
    end else begin
      entry = table_rdata;
    end
  end

  // Entry update
  pf_offset_t offset;
  pf_stride_t delta;
  logic       entry_hit;

  assign offset    = lookup_q.paddr[PAGE_OFF_W-1:0];
  assign delta     = pf_stride_t'(offset - entry.last);
  assign entry_hit = entry_valid && (entry.tag == lookup_q.tag);

  always_comb begin
    write_d         = '0;
    write_d.valid   = lookup_q.valid;
    write_d.index   = lookup_q.index;
    write_d.paddr   = lookup_q.paddr;
    write_d.entry   = entry;
    write_d.trigger = 1'b0;

    if (!entry_hit) begin
      write_d.entry.tag    = lookup_q.tag;
      write_d.entry.last   = offset;
      write_d.entry.stride = '0;
      write_d.entry.conf   = '0;
    end else if (delta != '0) begin
      write_d.entry.last = offset;
      if (delta == entry.stride) begin
        if (entry.conf != PF_CONF_MAX) begin
          write_d.entry.conf = entry.conf + 1'b1;
        end
        write_d.trigger = (write_d.entry.conf >= PF_CONF_TRIGGER);
      end else if (entry.conf != '0) begin
        // A stray access costs confidence before it replaces the stride
        write_d.entry.conf = entry.conf - 1'b1;
      end else begin
        write_d.entry.stride = delta;
      end
    end
  end

  // Prefetch targets. Strides under a line step one line, so every target
  // is a line other than the trigger's.
  pf_stride_t                 stride;
  logic                       stride_small;
  target_t                    step;
  target_t                    step_twice;
  target_t                    step_thrice;
  target_t                    base;
  target_t    [PF_DEGREE-1:0] target;

  assign stride = write_q.entry.stride;
  assign stride_small = (stride[PF_STRIDE_W-1:LINE_OFF_W] == '0)
      || (stride[PF_STRIDE_W-1:LINE_OFF_W] == '1);

  always_comb begin
    if (!stride_small) begin
      step = {{(TARGET_W - PF_STRIDE_W) {stride[PF_STRIDE_W-1]}}, stride};
    end else if (stride[PF_STRIDE_W-1]) begin
      step = -LINE_BYTES;
    end else begin
      step = LINE_BYTES;
    end
  end

  assign step_twice  = step <<< 1;
  assign step_thrice = step + step_twice;
  assign base        = target_t'({3'b000, write_q.paddr[PAGE_OFF_W-1:0]});
  assign target[0]   = base + step;
  assign target[1]   = base + step_twice;
  assign target[2]   = base + step_thrice;

  always_comb begin
    push_d = '0;
    for (int k = 0; k < PF_DEGREE; k++) begin
      push_d.valid[k] = write_q.valid && write_q.trigger
          && (target[k][TARGET_W-1:PAGE_OFF_W] == '0);
      push_d.line[k] = {write_q.paddr[PA_W-1:PAGE_OFF_W], target[k][PAGE_OFF_W-1:LINE_OFF_W]};
    end
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q        <= '0;
      lookup_q      <= '0;
      write_q       <= '0;
      last_write_q  <= '0;
      push_q        <= '0;
      table_valid_q <= '0;
    end else begin
      pick_q        <= pick_d;
      lookup_q      <= pick_q;
      write_q       <= write_d;
      last_write_q  <= written_t'{valid: write_q.valid, index: write_q.index, entry: write_q.entry};
      push_q        <= push_d;
      table_valid_q <= table_valid_d;
    end
  end

  assign push_o = push_q;

  // Bypass and push invariants
  `MDL_ASSERT(
      read_write_race_bypassed,
      (pick_q.valid && write_q.valid && (pick_q.index == write_q.index)) |=> (lookup_q.valid && bypass_last_write_q))
  `MDL_ASSERT(
      bypass_write_matches,
      lookup_q.valid |-> (bypass_write_q == (write_q.valid && (write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      bypass_last_write_matches,
      lookup_q.valid |-> (bypass_last_write_q == (last_write_q.valid && (last_write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      macro_read_known,
      (lookup_q.valid && entry_valid && !bypass_write_q && !bypass_last_write_q) |-> !$isunknown
      (table_rdata))
  `MDL_ASSERT(push_nearest_first,
              (!push_q.valid[2] || push_q.valid[1]) && (!push_q.valid[1] || push_q.valid[0]))
  `MDL_ASSERT(
      push_lines_distinct,
      (!push_q.valid[1] || (push_q.line[1] != push_q.line[0])) && (!push_q.valid[2] || ((push_q.line[2] != push_q.line[1]) && (push_q.line[2] != push_q.line[0]))))
  `MDL_ASSERT(
      trigger_confident,
      write_q.trigger |-> (write_q.entry.conf >= PF_CONF_TRIGGER) && (write_q.entry.stride != '0))
  `MDL_ASSERT_KNOWN(push_valid_known, push_q.valid)

endmodule
