// Line copies in the tag array, bound into mdl_arr
module mdl_arr_props
  import mdl_pkg::*;
#(
    parameter  int unsigned NUM_SETS = NUM_SETS_DEF,
    localparam int unsigned STATE_W  = $bits(line_state_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tag entries are {tag, parity} and state entries {state, parity}
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_SETS-1:0][NUM_WAYS-1:0][  TAG_W:0] tag_q,
    input logic [NUM_SETS-1:0][NUM_WAYS-1:0][STATE_W:0] state_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "mdl_assert.svh"

  // At most one valid way of a set holds a tag
  logic second_copy;

  // The valid bit leads the state fields
  always_comb begin
    second_copy = 1'b0;
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        for (int other = way + 1; other < NUM_WAYS; other++) begin
          if (state_q[set][way][STATE_W] && state_q[set][other][STATE_W]
              && (tag_q[set][way][TAG_W:1] == tag_q[set][other][TAG_W:1])) begin
            second_copy = 1'b1;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      one_copy_per_set : assert (!second_copy);
    end
  end
`else
  `MDL_ASSERT(one_copy_per_set, !second_copy)
`endif

endmodule
