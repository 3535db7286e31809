// ID table properties, bound into mdl_link_ids
module mdl_link_ids_props
  import mdl_pkg::*;
  import mdl_fill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input id_state_e [   NUM_IDS-1:0] state_q,
    input id_entry_t [   NUM_IDS-1:0] table_now,
    input logic      [WB_ID_BASE-1:0] retired_q,
    input logic      [WB_ID_BASE-1:0] late_q,
    input logic      [WB_ID_BASE-1:0] released_q,
    input logic      [        ID_W:0] untracked_cnt_o,
    input logic      [        ID_W:0] free_ids_o
);

  `include "mdl_assert.svh"

  localparam int unsigned READ_IDS = WB_ID_BASE;
  localparam int unsigned CNT_W = ID_W + 1;

  // At most one outstanding read per line
  logic [READ_IDS-1:0] read_open;
  logic                second_read;

  always_comb begin
    second_read = 1'b0;
    for (int id = 0; id < READ_IDS; id++) begin
      read_open[id] = ((state_q[id] == ID_SENT) || (state_q[id] == ID_DATA)) && table_now[id].read;
    end
    for (int id = 0; id < READ_IDS; id++) begin
      for (int other = id + 1; other < READ_IDS; other++) begin
        if (read_open[id] && read_open[other] && (table_now[id].line == table_now[other].line)) begin
          second_read = 1'b1;
        end
      end
    end
  end

  // Legal states. A write-back ID is only ever free or sent, and quarantine, a late answer
  // and a software release all follow a retirement, whose flag stays set until the ID is
  // handed out again.
  logic state_bad;

  always_comb begin
    state_bad = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      if (!(state_q[id] inside {ID_FREE, ID_SENT, ID_DATA, ID_ACKQ, ID_QUAR})) begin
        state_bad = 1'b1;
      end
      if ((id >= READ_IDS) && !(state_q[id] inside {ID_FREE, ID_SENT})) begin
        state_bad = 1'b1;
      end
    end
    for (int id = 0; id < READ_IDS; id++) begin
      if ((late_q[id] || released_q[id] || (state_q[id] == ID_QUAR)) && !retired_q[id]) begin
        state_bad = 1'b1;
      end
    end
  end

  // Counts kept beside the table: free read IDs, and live IDs held off an MSHR entry. An
  // owner update reaches the untracked count with its table write, so the count is taken
  // from the table and not from the owners seen by the searches.
  logic [CNT_W-1:0] free_count;
  logic [CNT_W-1:0] untracked_count;

  always_comb begin
    free_count      = '0;
    untracked_count = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      if ((id < READ_IDS) && (state_q[id] == ID_FREE)) begin
        free_count = free_count + 1'b1;
      end
      if ((state_q[id] != ID_FREE)
          && ((table_now[id].owner == OWNER_UNTRACKED) || (table_now[id].owner == OWNER_L2))) begin
        untracked_count = untracked_count + 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      one_read_per_line : assert (!second_read);
      id_states_legal : assert (!state_bad);
      free_ids_counted : assert (free_ids_o == free_count);
      untracked_ids_counted : assert (untracked_cnt_o == untracked_count);
    end
  end
`else
  `MDL_ASSERT(one_read_per_line, !second_read)
  `MDL_ASSERT(id_states_legal, !state_bad)
  `MDL_ASSERT(free_ids_counted, free_ids_o == free_count)
  `MDL_ASSERT(untracked_ids_counted, untracked_cnt_o == untracked_count)
`endif

endmodule
