// Line searches of the MSHR file for the misses of a cycle.
// Every core lane's S2 line is compared with the entries and the one-shot queue, and these
// results, with the lane's ID-table and write-back searches, are registered for its S3. In S3
// they are corrected by records of the previous cycle's decisions instead of searching again,
// and each miss port takes the results of the lane that it names.
module mdl_mshr_search
  import mdl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter int unsigned ONESHOT_ENTRIES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // S2 lines of the lanes and their searches outside the file, and the same lines in S3
    input line_event_t [NUM_CORE_LANES-1:0] lane_line_i,
    input id_search_t  [NUM_CORE_LANES-1:0] lane_id_search_i,
    input logic        [NUM_CORE_LANES-1:0] lane_wb_hit_i,
    input id_event_t                        ack_queued_i,
    input line_event_t [NUM_CORE_LANES-1:0] lane_line_q_i,

    // Header handed to the link now, of which the ID, line, owner and kind are read
    /* verilator lint_off UNUSEDSIGNAL */
    input req_sent_t req_sent_i,
    input mshr_req_t header_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entries and one-shot requests
    input logic  [   MSHR_ENTRIES-1:0]                   valid_i,
    input line_t [   MSHR_ENTRIES-1:0]                   line_i,
    input logic  [   MSHR_ENTRIES-1:0]                   write_i,
    input logic  [   MSHR_ENTRIES-1:0]                   no_merge_i,
    input logic  [   MSHR_ENTRIES-1:0][MERGED_CNT_W-1:0] loads_i,
    input logic  [   MSHR_ENTRIES-1:0]                   waiting_i,
    input id_t   [   MSHR_ENTRIES-1:0]                   id_i,
    input logic  [ONESHOT_ENTRIES-1:0]                   oneshot_valid_i,
    input line_t [ONESHOT_ENTRIES-1:0]                   oneshot_line_i,
    input logic  [ONESHOT_ENTRIES-1:0]                   oneshot_pushed_i,

    // Fill pass of the maintenance lane in S3
    input logic  fill_in_s3_i,
    input line_t fill_line_i,

    // Misses of this cycle and their decision, recorded for the next cycle
    input miss_req_t  [NUM_MISS_PORTS-1:0] miss_req_i,
    input logic       [NUM_MISS_PORTS-1:0] take_i,
    input logic       [NUM_MISS_PORTS-1:0] adopt_i,
    input logic       [NUM_MISS_PORTS-1:0] reclaim_i,
    input mshr_idx_t  [NUM_MISS_PORTS-1:0] entry_i,
    input id_update_t [NUM_MISS_PORTS-1:0] id_update_i,

    // Corrected results of each miss port
    output logic       [NUM_MISS_PORTS-1:0][   MSHR_ENTRIES-1:0] port_entry_hit_o,
    output logic       [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] port_oneshot_hit_o,
    output logic       [NUM_MISS_PORTS-1:0][ NUM_MISS_PORTS-1:0] port_same_line_o,
    output logic       [NUM_MISS_PORTS-1:0]                      port_fill_race_o,
    output id_search_t [NUM_MISS_PORTS-1:0]                      port_id_search_o,
    output logic       [NUM_MISS_PORTS-1:0]                      port_wb_hit_o,

    // The entry that each port's line holds
    output logic      [NUM_MISS_PORTS-1:0]                   hit_o,
    output mshr_idx_t [NUM_MISS_PORTS-1:0]                   hit_idx_o,
    output logic      [NUM_MISS_PORTS-1:0][MERGED_CNT_W-1:0] hit_loads_o,
    output logic      [NUM_MISS_PORTS-1:0]                   hit_waiting_o,
    output id_t       [NUM_MISS_PORTS-1:0]                   hit_id_o,
    output logic      [NUM_MISS_PORTS-1:0]                   hit_no_merge_o,

    // Reclaims that moved a sent ID to untracked, and adoptions, in the previous cycle
    output logic [NUM_MISS_PORTS-1:0] reclaimed_sent_o,
    output logic [NUM_MISS_PORTS-1:0] adopted_o
);

  `include "mdl_assert.svh"

  function automatic logic [MSHR_ENTRIES-1:0] onehot_of(logic enable, mshr_idx_t idx);
    logic [MSHR_ENTRIES-1:0] mask;
    mask = '0;
    if (enable && (32'(idx) < MSHR_ENTRIES)) begin
      mask[int'(idx)] = 1'b1;
    end
    return mask;
  endfunction

  line_t [NUM_MISS_PORTS-1:0] miss_line;

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_miss_line
    assign miss_line[port] = line_of(miss_req_i[port].op.paddr);
  end

  // S2 searches, and the lanes' lines compared with each other. Events that a registered input
  // already shows are folded in here: an ID whose CompAck is queued is no longer found, and a
  // one-shot header sent now is found by its new ID.
  logic       [NUM_CORE_LANES-1:0][   MSHR_ENTRIES-1:0] lane_entry_q;
  logic       [NUM_CORE_LANES-1:0][   MSHR_ENTRIES-1:0] lane_entry_d;
  logic       [NUM_CORE_LANES-1:0][ONESHOT_ENTRIES-1:0] lane_oneshot_q;
  logic       [NUM_CORE_LANES-1:0][ONESHOT_ENTRIES-1:0] lane_oneshot_d;
  id_search_t [NUM_CORE_LANES-1:0]                      lane_id_q;
  id_search_t [NUM_CORE_LANES-1:0]                      lane_id_d;
  logic       [NUM_CORE_LANES-1:0]                      lane_wb_q;
  logic       [NUM_CORE_LANES-1:0]                      lane_wb_d;
  logic       [NUM_CORE_LANES-1:0][ NUM_CORE_LANES-1:0] lane_same_q;
  logic       [NUM_CORE_LANES-1:0][ NUM_CORE_LANES-1:0] lane_same_d;

  always_comb begin
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      logic lane_valid;
      lane_valid = lane_line_i[lane].valid;
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        lane_entry_d[lane][idx] = lane_valid && valid_i[idx] && (line_i[idx] == lane_line_i[lane].line);
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        lane_oneshot_d[lane][slot] = lane_valid && oneshot_valid_i[slot]
                                  && (oneshot_line_i[slot] == lane_line_i[lane].line);
      end

      lane_id_d[lane] = lane_id_search_i[lane];
      if (ack_queued_i.valid && (ack_queued_i.id == lane_id_search_i[lane].id)) begin
        lane_id_d[lane].hit = 1'b0;
      end
      if (req_sent_i.valid && (header_i.owner != OWNER_MSHR)
          && (header_i.line == lane_line_i[lane].line)) begin
        lane_id_d[lane]              = '0;
        lane_id_d[lane].hit          = 1'b1;
        lane_id_d[lane].id           = req_sent_i.id;
        lane_id_d[lane].owner        = header_i.owner;
        lane_id_d[lane].grant_unique = header_i.op == REQ_READ_UNIQUE;
      end
      lane_id_d[lane].hit = lane_id_d[lane].hit && lane_valid;
      lane_wb_d[lane]     = lane_valid && lane_wb_hit_i[lane];
      for (int other = 0; other < NUM_CORE_LANES; other++) begin
        lane_same_d[lane][other] = lane_line_i[lane].line == lane_line_i[other].line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_entry_q   <= '0;
      lane_oneshot_q <= '0;
      lane_id_q      <= '0;
      lane_wb_q      <= '0;
      lane_same_q    <= '0;
    end else begin
      lane_entry_q   <= lane_entry_d;
      lane_oneshot_q <= lane_oneshot_d;
      lane_id_q      <= lane_id_d;
      lane_wb_q      <= lane_wb_d;
      lane_same_q    <= lane_same_d;
    end
  end

  // Records of the previous cycle's decisions. An entry taken then is found by the line of the
  // miss that took it, a hit on a reclaimed prefetch becomes a hit on its now untracked ID,
  // and a one-shot pushed then is found by its line.
  logic      [ NUM_MISS_PORTS-1:0] rec_take_q;
  logic      [ NUM_MISS_PORTS-1:0] rec_adopt_q;
  logic      [ NUM_MISS_PORTS-1:0] rec_reclaim_q;
  mshr_idx_t [ NUM_MISS_PORTS-1:0] rec_entry_q;
  line_t     [ NUM_MISS_PORTS-1:0] rec_line_q;
  logic      [ NUM_MISS_PORTS-1:0] rec_victim_sent_q;
  id_t       [ NUM_MISS_PORTS-1:0] rec_victim_id_q;
  logic      [ NUM_MISS_PORTS-1:0] rec_victim_write_q;
  logic      [ NUM_MISS_PORTS-1:0] rec_take_d;
  logic      [ NUM_MISS_PORTS-1:0] rec_adopt_d;
  logic      [ NUM_MISS_PORTS-1:0] rec_reclaim_d;
  logic      [ NUM_MISS_PORTS-1:0] rec_victim_sent_d;
  id_t       [ NUM_MISS_PORTS-1:0] rec_victim_id_d;
  logic      [ NUM_MISS_PORTS-1:0] rec_victim_write_d;
  logic      [ONESHOT_ENTRIES-1:0] rec_pushed_q;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      rec_take_d[port]         = take_i[port];
      rec_adopt_d[port]        = take_i[port] && adopt_i[port];
      rec_reclaim_d[port]      = take_i[port] && reclaim_i[port];
      rec_victim_sent_d[port]  = take_i[port] && reclaim_i[port] && id_update_i[port].valid;
      rec_victim_id_d[port]    = id_update_i[port].id;
      rec_victim_write_d[port] = write_i[int'(entry_i[port])];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_take_q         <= '0;
      rec_adopt_q        <= '0;
      rec_reclaim_q      <= '0;
      rec_entry_q        <= '0;
      rec_line_q         <= '0;
      rec_victim_sent_q  <= '0;
      rec_victim_id_q    <= '0;
      rec_victim_write_q <= '0;
      rec_pushed_q       <= '0;
    end else begin
      rec_take_q         <= rec_take_d;
      rec_adopt_q        <= rec_adopt_d;
      rec_reclaim_q      <= rec_reclaim_d;
      rec_entry_q        <= entry_i;
      rec_line_q         <= miss_line;
      rec_victim_sent_q  <= rec_victim_sent_d;
      rec_victim_id_q    <= rec_victim_id_d;
      rec_victim_write_q <= rec_victim_write_d;
      rec_pushed_q       <= oneshot_pushed_i;
    end
  end

  assign reclaimed_sent_o = rec_victim_sent_q;
  assign adopted_o        = rec_adopt_q;

  // S3 results of each lane, corrected by the records
  logic       [  MSHR_ENTRIES-1:0]                      rewritten;
  logic       [NUM_CORE_LANES-1:0][   MSHR_ENTRIES-1:0] lane_entry_hit;
  logic       [NUM_CORE_LANES-1:0][ONESHOT_ENTRIES-1:0] lane_oneshot_hit;
  id_search_t [NUM_CORE_LANES-1:0]                      lane_id_hit;
  logic       [NUM_CORE_LANES-1:0]                      lane_fill_race;

  always_comb begin
    rewritten = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      rewritten = rewritten | onehot_of(rec_take_q[port], rec_entry_q[port]);
    end

    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      lane_entry_hit[lane] = lane_entry_q[lane] & valid_i & ~rewritten;
      lane_id_hit[lane]    = lane_id_q[lane];
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (rec_take_q[port] && (rec_line_q[port] == lane_line_q_i[lane].line)) begin
          lane_entry_hit[lane] = lane_entry_hit[lane] | onehot_of(1'b1, rec_entry_q[port]);
        end
        if (rec_reclaim_q[port] && lane_entry_q[lane][int'(rec_entry_q[port])]) begin
          lane_id_hit[lane] = '0;
          if (rec_victim_sent_q[port]) begin
            lane_id_hit[lane].hit          = 1'b1;
            lane_id_hit[lane].id           = rec_victim_id_q[port];
            lane_id_hit[lane].owner        = OWNER_UNTRACKED;
            lane_id_hit[lane].grant_unique = rec_victim_write_q[port];
          end
        end
      end

      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        lane_oneshot_hit[lane][slot] = oneshot_valid_i[slot] && (rec_pushed_q[slot]
            ? (lane_line_q_i[lane].valid && (oneshot_line_i[slot] == lane_line_q_i[lane].line))
            : lane_oneshot_q[lane][slot]);
      end

      lane_fill_race[lane] = fill_in_s3_i && (fill_line_i == lane_line_q_i[lane].line);
    end
  end

  // Each port takes its lane's results
  logic [NUM_MISS_PORTS-1:0][NUM_CORE_LANES-1:0] port_lane;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        port_lane[port][lane] = miss_req_i[port].lane == LANE_W'(lane);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      port_entry_hit_o[port]   = '0;
      port_oneshot_hit_o[port] = '0;
      port_fill_race_o[port]   = 1'b0;
      port_id_search_o[port]   = '0;
      port_wb_hit_o[port]      = 1'b0;
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        if (port_lane[port][lane]) begin
          port_entry_hit_o[port]   = port_entry_hit_o[port] | lane_entry_hit[lane];
          port_oneshot_hit_o[port] = port_oneshot_hit_o[port] | lane_oneshot_hit[lane];
          port_fill_race_o[port]   = port_fill_race_o[port] | lane_fill_race[lane];
          port_id_search_o[port]   = port_id_search_o[port] | lane_id_hit[lane];
          port_wb_hit_o[port]      = port_wb_hit_o[port] | lane_wb_q[lane];
        end
      end
      for (int other = 0; other < NUM_MISS_PORTS; other++) begin
        port_same_line_o[port][other] = 1'b0;
        for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
          for (int other_lane = 0; other_lane < NUM_CORE_LANES; other_lane++) begin
            if (port_lane[port][lane] && port_lane[other][other_lane]
                && lane_same_q[lane][other_lane]) begin
              port_same_line_o[port][other] = 1'b1;
            end
          end
        end
      end
    end
  end

  // What each lane's line holds in the file, found before the ports take their lanes so that
  // the reductions over the entries stay off the port choice
  logic      [NUM_CORE_LANES-1:0]                   lane_hit;
  mshr_idx_t [NUM_CORE_LANES-1:0]                   lane_hit_idx;
  logic      [NUM_CORE_LANES-1:0][MERGED_CNT_W-1:0] lane_hit_loads;
  logic      [NUM_CORE_LANES-1:0]                   lane_hit_waiting;
  id_t       [NUM_CORE_LANES-1:0]                   lane_hit_id;
  logic      [NUM_CORE_LANES-1:0]                   lane_hit_no_merge;

  always_comb begin
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      lane_hit[lane]          = lane_entry_hit[lane] != '0;
      lane_hit_idx[lane]      = '0;
      lane_hit_loads[lane]    = '0;
      lane_hit_waiting[lane]  = 1'b0;
      lane_hit_id[lane]       = '0;
      lane_hit_no_merge[lane] = (lane_entry_hit[lane] & no_merge_i) != '0;
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (lane_entry_hit[lane][idx]) begin
          lane_hit_idx[lane]     = lane_hit_idx[lane] | mshr_idx_t'(idx);
          lane_hit_loads[lane]   = lane_hit_loads[lane] | loads_i[idx];
          lane_hit_waiting[lane] = lane_hit_waiting[lane] | waiting_i[idx];
          lane_hit_id[lane]      = lane_hit_id[lane] | id_i[idx];
        end
      end
    end

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      hit_o[port]          = 1'b0;
      hit_idx_o[port]      = '0;
      hit_loads_o[port]    = '0;
      hit_waiting_o[port]  = 1'b0;
      hit_id_o[port]       = '0;
      hit_no_merge_o[port] = 1'b0;
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        if (port_lane[port][lane]) begin
          hit_o[port]          = hit_o[port] | lane_hit[lane];
          hit_idx_o[port]      = hit_idx_o[port] | lane_hit_idx[lane];
          hit_loads_o[port]    = hit_loads_o[port] | lane_hit_loads[lane];
          hit_waiting_o[port]  = hit_waiting_o[port] | lane_hit_waiting[lane];
          hit_id_o[port]       = hit_id_o[port] | lane_hit_id[lane];
          hit_no_merge_o[port] = hit_no_merge_o[port] | lane_hit_no_merge[lane];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // The corrected results equal a search of the file as it is now
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_search_check
    logic [   MSHR_ENTRIES-1:0] direct_entry;
    logic [ONESHOT_ENTRIES-1:0] direct_oneshot;
    logic [         LANE_W-1:0] lane_of_port;

    assign lane_of_port = miss_req_i[port].lane;

    always_comb begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        direct_entry[idx] = valid_i[idx] && (line_i[idx] == miss_line[port]);
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        direct_oneshot[slot] = oneshot_valid_i[slot] && (oneshot_line_i[slot] == miss_line[port]);
      end
    end

    `MDL_ASSERT(lane_line_known,
                miss_req_i[port].valid |-> lane_line_q_i[lane_of_port].valid
                                           && (lane_line_q_i[lane_of_port].line == miss_line[port]))
    `MDL_ASSERT(corrected_entry_search,
                miss_req_i[port].valid |-> (port_entry_hit_o[port] == direct_entry))
    `MDL_ASSERT(corrected_oneshot_search,
                miss_req_i[port].valid |-> (port_oneshot_hit_o[port] == direct_oneshot))

    for (genvar other = 0; other < NUM_MISS_PORTS; other++) begin : g_same_line
      `MDL_ASSERT(same_line_registered,
                  miss_req_i[port].valid && miss_req_i[other].valid
                  |-> port_same_line_o[port][other] == (miss_line[port] == miss_line[other]))
    end

    // The records read an entry by its index only after a take
    `MDL_ASSERT(taken_entry_in_range, take_i[port] |-> (32'(entry_i[port]) < MSHR_ENTRIES))

    // Every answer names an entry of the file, with or without a take
    `MDL_ASSERT(answer_entry_in_range, 32'(entry_i[port]) < MSHR_ENTRIES)
  end

  // A lane's line never holds a live entry and an ID outside the file at once, because a
  // demand adopts such an ID and the one-shot reads of a line give way to its entry. A
  // lane's ID search is therefore empty whenever its entry search hits.
  for (genvar lane = 0; lane < NUM_CORE_LANES; lane++) begin : g_lane_check
    logic header_on_line;

    assign header_on_line = req_sent_i.valid && (header_i.owner != OWNER_MSHR)
                         && (header_i.line == lane_line_i[lane].line);

    `MDL_ASSERT(no_outside_id_on_entry_line,
                (lane_entry_d[lane] != '0) |-> (lane_id_search_i[lane] == '0) && !header_on_line)
  end
`endif

endmodule
