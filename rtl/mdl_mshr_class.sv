// Class of each miss port in its S3, from its own request and its own corrected searches.
// Nothing here depends on another port's decision: the only other ports read are the offered
// requests below and above this one, for the leader of a new line, the loads that lower ports
// merge into the same line, the prefetch-class misses that sit below a demand and the ports
// that a cancel on their line stops.
module mdl_mshr_class
  import mdl_pkg::*;
#(
    parameter int unsigned ONESHOT_ENTRIES = 4
) (
    // Clock and reset of the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // Offered misses and their searches
    // Only the valid bit, the kind and the retry flag of a miss are read
    /* verilator lint_off UNUSEDSIGNAL */
    input miss_req_t  [ NUM_MISS_PORTS-1:0]                      miss_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [ NUM_MISS_PORTS-1:0]                      hit_i,
    input logic       [ NUM_MISS_PORTS-1:0][   MERGED_CNT_W-1:0] hit_loads_i,
    input logic       [ NUM_MISS_PORTS-1:0]                      hit_waiting_i,
    input logic       [ NUM_MISS_PORTS-1:0]                      hit_no_merge_i,
    input logic       [ NUM_MISS_PORTS-1:0]                      fill_race_i,
    input logic       [ NUM_MISS_PORTS-1:0][ NUM_MISS_PORTS-1:0] same_line_i,
    input logic       [ NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] oneshot_hit_i,
    input logic       [ONESHOT_ENTRIES-1:0]                      oneshot_busy_i,
    input id_search_t [ NUM_MISS_PORTS-1:0]                      id_search_i,
    input logic       [ NUM_MISS_PORTS-1:0]                      wb_hit_i,

    // Late cancels of the lanes
    input logic [NUM_MISS_PORTS-1:0] cancel_i,

    output miss_class_e [NUM_MISS_PORTS-1:0]                     class_o,
    output logic        [NUM_MISS_PORTS-1:0]                     alive_o,
    output logic        [NUM_MISS_PORTS-1:0][NUM_MISS_PORTS-1:0] leader_o,
    output logic        [NUM_MISS_PORTS-1:0][  MERGED_CNT_W-1:0] load_slot_o,
    output logic        [NUM_MISS_PORTS-1:0]                     oneshot_waiting_o
);

  `include "mdl_assert.svh"

  logic [NUM_MISS_PORTS-1:0] valid;
  logic [NUM_MISS_PORTS-1:0] demand;
  logic [NUM_MISS_PORTS-1:0] store;
  logic [NUM_MISS_PORTS-1:0] oneshot_held;
  logic [NUM_MISS_PORTS-1:0] below_demand;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      valid[port]             = miss_req_i[port].valid;
      demand[port]            = miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE};
      store[port]             = miss_req_i[port].op.kind == OP_STORE;
      oneshot_waiting_o[port] = |(oneshot_hit_i[port] & ~oneshot_busy_i);
      oneshot_held[port]      = |(oneshot_hit_i[port] & oneshot_busy_i);
    end
  end

  // A port is alive unless its lane cancels it or a lower demand on its line is cancelled. The
  // second keeps a follower from merging into an entry that is not written, and keeps the load
  // slots of a line without gaps. Ports that are not alive take no part in the decision.
  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      alive_o[port] = valid[port] && !cancel_i[port];
      for (int other = 0; other < port; other++) begin
        if (same_line_i[port][other] && valid[other] && demand[other] && cancel_i[other]) begin
          alive_o[port] = 1'b0;
        end
      end
    end
  end

  // A prefetch on a port below a demand would be decided out of order, so it is dropped
  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      below_demand[port] = 1'b0;
      for (int other = port + 1; other < NUM_MISS_PORTS; other++) begin
        if (alive_o[other] && demand[other]) begin
          below_demand[port] = 1'b1;
        end
      end
    end
  end

  // Leader of a new line and the load slot of a merge. The loads of one line take their slots
  // in port order, so a load's slot counts the lower loads of its line whether or not they
  // merge: when a lower one cannot, neither can this one.
  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      logic [MERGED_CNT_W-1:0] lower_loads;
      logic                    found;
      leader_o[port] = '0;
      lower_loads    = '0;
      found          = 1'b0;
      for (int other = 0; other < port; other++) begin
        if (same_line_i[port][other] && alive_o[other] && (demand[other] || !demand[port])) begin
          if (!found) begin
            leader_o[port][other] = 1'b1;
          end
          found = 1'b1;
          if (demand[other] && !store[other]) begin
            lower_loads = lower_loads + 1'b1;
          end
        end
      end
      load_slot_o[port] = hit_i[port] ? hit_loads_i[port] + lower_loads : lower_loads;
    end
  end

  // Classes
  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      miss_class_e cls;
      if (!valid[port]) begin
        cls = CLASS_NONE;
      end else if (!demand[port] && below_demand[port]) begin
        cls = CLASS_DROP;
      end else if (fill_race_i[port] || (hit_i[port] && hit_no_merge_i[port])) begin
        // The line's fill is being claimed or installed
        cls = demand[port] ? CLASS_REPLAY : CLASS_DROP;
      end else if (hit_i[port]) begin
        if (!demand[port]) begin
          cls = CLASS_DROP;
        end else if (store[port] || (32'(load_slot_o[port]) < MAX_MERGED)) begin
          cls = CLASS_MERGE;
        end else if (hit_waiting_i[port]) begin
          // A ninth load waits for the entry's fill in the retry queue and then hits
          cls = CLASS_WAIT_HIT;
        end else begin
          cls = CLASS_REPLAY;
        end
      end else if (leader_o[port] != '0) begin
        cls = demand[port] ? CLASS_FOLLOW : CLASS_DROP;
      end else if (wb_hit_i[port]) begin
        cls = demand[port] ? CLASS_WAIT_LINE : CLASS_DROP;
      end else if (oneshot_held[port]) begin
        // The line's one-shot read is on the link and has no ID yet
        cls = demand[port] ? CLASS_REPLAY : CLASS_DROP;
      end else if (id_search_i[port].hit) begin
        if (!demand[port]) begin
          cls = CLASS_DROP;
        end else if (id_search_i[port].owner == OWNER_UNTRACKED) begin
          cls = CLASS_ADOPT;
        end else begin
          cls = CLASS_WAIT_ID;
        end
      end else if (!demand[port]) begin
        cls = oneshot_waiting_o[port] ? CLASS_DROP : CLASS_NEW_PREFETCH;
      end else begin
        cls = CLASS_NEW_DEMAND;
      end
      class_o[port] = cls;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_checks
    `MDL_ASSERT(one_leader, $onehot0(leader_o[port]))
    `MDL_ASSERT(follower_of_new_line, (class_o[port] == CLASS_FOLLOW) |-> !hit_i[port])
  end
`endif

endmodule
