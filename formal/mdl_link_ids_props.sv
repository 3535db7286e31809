// ID table property, bound into mdl_link_ids
module mdl_link_ids_props
  import mdl_pkg::*;
  import mdl_fill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input id_state_e [NUM_IDS-1:0] state_q,
    input id_entry_t [NUM_IDS-1:0] table_q
);

  `include "mdl_assert.svh"

  localparam int unsigned READ_IDS = WB_ID_BASE;

  // At most one outstanding read per line
  logic [READ_IDS-1:0] read_open;
  logic                second_read;

  always_comb begin
    second_read = 1'b0;
    for (int id = 0; id < READ_IDS; id++) begin
      read_open[id] = ((state_q[id] == ID_SENT) || (state_q[id] == ID_DATA)) && table_q[id].read;
    end
    for (int id = 0; id < READ_IDS; id++) begin
      for (int other = id + 1; other < READ_IDS; other++) begin
        if (read_open[id] && read_open[other] && (table_q[id].line == table_q[other].line)) begin
          second_read = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      one_read_per_line : assert (!second_read);
    end
  end
`else
  `MDL_ASSERT(one_read_per_line, !second_read)
`endif

endmodule
