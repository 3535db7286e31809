// Properties of the write-back buffer, bound into mdl_wb
module mdl_wb_props
  import mdl_pkg::*;
#(
    // The formal top watches one symbolic slot, the simulation every slot
    parameter bit ALL_SLOTS = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input wb_idx_t watch_slot_i,

    input wb_alloc_t                    alloc_i,
    input line_event_t                  release_o,
    input logic        [WB_ENTRIES-1:0] busy,
    input logic        [WB_ENTRIES-1:0] release_gnt,
    input line_t       [WB_ENTRIES-1:0] line_q
);

  `include "mdl_assert.svh"

  localparam int unsigned NUM_WATCH = ALL_SLOTS ? WB_ENTRIES : 1;

  // A line sits in at most one busy slot
  logic duplicate_line;

  always_comb begin
    duplicate_line = 1'b0;
    for (int slot = 0; slot < WB_ENTRIES; slot++) begin
      for (int other = slot + 1; other < WB_ENTRIES; other++) begin
        if (busy[slot] && busy[other] && (line_q[slot] == line_q[other])) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  // Each use of a slot, from its allocation, ends in exactly one release with its own line
  logic [NUM_WATCH-1:0] alloc_in_use;
  logic [NUM_WATCH-1:0] release_unused;
  logic [NUM_WATCH-1:0] release_wrong_line;

  for (genvar watch = 0; watch < NUM_WATCH; watch++) begin : g_watch
    wb_idx_t watch_slot;
    logic    in_use_q;
    line_t   line_q_shadow;
    logic    alloc_now;
    logic    release_now;

    assign watch_slot = ALL_SLOTS ? wb_idx_t'(watch) : watch_slot_i;
    assign alloc_now = alloc_i.valid && (alloc_i.slot == watch_slot);
    assign release_now = release_gnt[watch_slot];

    assign alloc_in_use[watch] = alloc_now && in_use_q;
    assign release_unused[watch] = release_now && !in_use_q;
    assign release_wrong_line[watch] = release_now && release_o.valid
                                    && (release_o.line != line_q_shadow);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_use_q      <= 1'b0;
        line_q_shadow <= '0;
      end else begin
        if (release_now) begin
          in_use_q <= 1'b0;
        end
        if (alloc_now) begin
          in_use_q      <= 1'b1;
          line_q_shadow <= alloc_i.line;
        end
      end
    end
  end

  // Releases leave one at a time on release_o
  logic release_mismatch;

  assign release_mismatch = (release_o.valid != (release_gnt != '0)) 
      || ((release_gnt & (release_gnt - 1'b1)) != '0);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      line_once_in_buffer : assert (!duplicate_line);
      alloc_of_released_slot : assert (alloc_in_use == '0);
      release_once_per_use : assert (release_unused == '0);
      release_with_own_line : assert (release_wrong_line == '0);
      one_release_a_cycle : assert (!release_mismatch);
    end
  end
`else
  `MDL_ASSERT(line_once_in_buffer, !duplicate_line)
  `MDL_ASSERT(alloc_of_released_slot, alloc_in_use == '0)
  `MDL_ASSERT(release_once_per_use, release_unused == '0)
  `MDL_ASSERT(release_with_own_line, release_wrong_line == '0)
  `MDL_ASSERT(one_release_a_cycle, !release_mismatch)
`endif

endmodule
