// Request issue of the MSHR file: one read header a cycle to the link.
// Candidates are the entries that have not sent yet and a small queue of one-shot requests
// (untracked reads and READ_L2) that belong to no entry. Demand requests go before
// prefetch-class ones. The chosen request is copied into an output register and held there
// until the link takes it, so its payload never changes while it waits. The one exception is a
// read of a line that a CBO holds: it is taken back out of the register and waits among the
// candidates, so reads of other lines can pass it.
module mdl_mshr_issue
  import mdl_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter  int unsigned ONESHOT_ENTRIES = 4,
    localparam int unsigned ONESHOT_IDX_W   = $clog2(ONESHOT_ENTRIES),
    localparam int unsigned ONESHOT_CNT_W   = $clog2(ONESHOT_ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries waiting to send
    input  logic      [MSHR_ENTRIES-1:0] unsent_i,
    input  logic      [MSHR_ENTRIES-1:0] demand_i,
    input  logic      [MSHR_ENTRIES-1:0] write_i,
    input  line_t     [MSHR_ENTRIES-1:0] line_i,
    output logic      [MSHR_ENTRIES-1:0] entry_held_o,
    input  logic      [MSHR_ENTRIES-1:0] entry_taken_i,
    output req_sent_t                    sent_o,

    // One-shot requests
    input  mshr_req_t [ NUM_MISS_PORTS-1:0]      oneshot_push_i,
    input  logic      [ONESHOT_ENTRIES-1:0]      oneshot_cancel_i,
    output logic      [ONESHOT_ENTRIES-1:0]      oneshot_valid_o,
    output logic      [ONESHOT_ENTRIES-1:0]      oneshot_busy_o,
    output line_t     [ONESHOT_ENTRIES-1:0]      oneshot_line_o,
    output logic      [  ONESHOT_CNT_W-1:0]      oneshot_free_o,
    output logic      [ONESHOT_ENTRIES-1:0]      oneshot_pushed_o,

    // Line held by the AMO sequencer's CBO
    input line_event_t cmo_hold_i,

    // Link
    output mshr_req_t          mshr_req_o,
    input  logic               mshr_req_ready_i,
    input  req_sent_t          req_sent_i,
    input  logic      [ID_W:0] free_ids_i,

    // Headers sent, for the counters
    output logic untracked_sent_o,
    output logic l2_sent_o,
    output logic d2p_sent_o
);

  `include "mdl_assert.svh"

  typedef enum logic [1:0] {
    SRC_NONE    = 2'd0,
    SRC_ENTRY   = 2'd1,
    SRC_ONESHOT = 2'd2
  } source_e;

  // One-shot queue
  mshr_req_t [ONESHOT_ENTRIES-1:0]                      oneshot_q;
  mshr_req_t [ONESHOT_ENTRIES-1:0]                      oneshot_d;
  logic      [ONESHOT_ENTRIES-1:0][ONESHOT_ENTRIES-1:0] older_q;
  logic      [ONESHOT_ENTRIES-1:0][ONESHOT_ENTRIES-1:0] older_d;

  // Output register
  mshr_req_t                                            req_q;
  mshr_req_t                                            req_d;
  source_e                                              src_q;
  source_e                                              src_d;
  mshr_idx_t                                            src_idx_q;
  mshr_idx_t                                            src_idx_d;

  logic                                                 accept;

  assign accept = req_q.valid && mshr_req_ready_i;

  // Reads of a CBO's line. We register the candidates' compares because the choice feeds the
  // victim drops of the miss decision, the slowest path of the file. A candidate whose line
  // became held or was written in the last cycle can still be loaded. The link refuses it,
  // and it leaves the register at the next edge.
  logic [   MSHR_ENTRIES-1:0] entry_cmo_q;
  logic [ONESHOT_ENTRIES-1:0] oneshot_cmo_q;
  logic                       withdraw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_cmo_q   <= '0;
      oneshot_cmo_q <= '0;
    end else begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        entry_cmo_q[idx] <= cmo_hold_i.valid && (line_i[idx] == cmo_hold_i.line);
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        oneshot_cmo_q[slot] <= cmo_hold_i.valid && (oneshot_q[slot].line == cmo_hold_i.line);
      end
    end
  end

  assign withdraw = req_q.valid && cmo_hold_i.valid && (req_q.line == cmo_hold_i.line);

  // Requests already in the output register
  logic [MSHR_ENTRIES-1:0]    entry_held;
  logic [ONESHOT_ENTRIES-1:0] oneshot_held;

  always_comb begin
    entry_held   = '0;
    oneshot_held = '0;
    if (req_q.valid && (src_q == SRC_ENTRY)) begin
      entry_held[int'(src_idx_q)] = 1'b1;
    end
    if (req_q.valid && (src_q == SRC_ONESHOT)) begin
      oneshot_held[int'(src_idx_q)] = 1'b1;
    end
  end

  // Candidates
  logic [MSHR_ENTRIES-1:0]    entry_demand;
  logic [MSHR_ENTRIES-1:0]    entry_prefetch;
  logic [ONESHOT_ENTRIES-1:0] oneshot_waiting;
  logic [ONESHOT_ENTRIES-1:0] oneshot_demand;
  logic [ONESHOT_ENTRIES-1:0] oneshot_pool;

  always_comb begin
    entry_demand   = unsent_i & ~entry_held & ~entry_cmo_q & demand_i;
    entry_prefetch = unsent_i & ~entry_held & ~entry_cmo_q & ~demand_i;
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      oneshot_waiting[slot] = oneshot_q[slot].valid && !oneshot_held[slot] && !oneshot_cmo_q[slot];
      oneshot_demand[slot]  = oneshot_waiting[slot] && oneshot_q[slot].demand;
    end
    oneshot_pool = (oneshot_demand != '0) ? oneshot_demand : oneshot_waiting;
  end

  // Lowest-numbered entry of each class
  logic      entry_demand_found;
  mshr_idx_t entry_demand_idx;
  logic      entry_prefetch_found;
  mshr_idx_t entry_prefetch_idx;

  always_comb begin
    entry_demand_found   = 1'b0;
    entry_demand_idx     = '0;
    entry_prefetch_found = 1'b0;
    entry_prefetch_idx   = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      if (entry_demand[idx]) begin
        entry_demand_found = 1'b1;
        entry_demand_idx   = mshr_idx_t'(idx);
      end
      if (entry_prefetch[idx]) begin
        entry_prefetch_found = 1'b1;
        entry_prefetch_idx   = mshr_idx_t'(idx);
      end
    end
  end

  // Oldest one-shot of the pool
  logic                     oneshot_found;
  logic [ONESHOT_IDX_W-1:0] oneshot_idx;

  always_comb begin
    logic younger;
    oneshot_found = 1'b0;
    oneshot_idx   = '0;
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      younger = 1'b0;
      if (oneshot_pool[slot]) begin
        for (int other = 0; other < ONESHOT_ENTRIES; other++) begin
          if (oneshot_pool[other] && older_q[other][slot]) begin
            younger = 1'b1;
          end
        end
        if (!younger) begin
          oneshot_found = 1'b1;
          oneshot_idx   = ONESHOT_IDX_W'(slot);
        end
      end
    end
  end

  // Choice: demand entries, demand one-shots, prefetch entries, prefetch one-shots
  source_e   choice;
  mshr_idx_t choice_idx;
  mshr_req_t choice_req;

  always_comb begin
    choice     = SRC_NONE;
    choice_idx = '0;
    if (entry_demand_found) begin
      choice     = SRC_ENTRY;
      choice_idx = entry_demand_idx;
    end else if (oneshot_found && oneshot_q[oneshot_idx].demand) begin
      choice     = SRC_ONESHOT;
      choice_idx = mshr_idx_t'(oneshot_idx);
    end else if (entry_prefetch_found) begin
      choice     = SRC_ENTRY;
      choice_idx = entry_prefetch_idx;
    end else if (oneshot_found) begin
      choice     = SRC_ONESHOT;
      choice_idx = mshr_idx_t'(oneshot_idx);
    end

    choice_req = '0;
    if (choice == SRC_ENTRY) begin
      choice_req.valid  = 1'b1;
      choice_req.op     = write_i[int'(choice_idx)] ? REQ_READ_UNIQUE : REQ_READ_SHARED;
      choice_req.line   = line_i[int'(choice_idx)];
      choice_req.demand = demand_i[int'(choice_idx)];
      choice_req.owner  = OWNER_MSHR;
      choice_req.entry  = choice_idx;
    end else if (choice == SRC_ONESHOT) begin
      choice_req       = oneshot_q[int'(choice_idx)];
      choice_req.entry = '0;
    end
  end

  // A chosen one-shot counts as held from this cycle on when the register can take it now,
  // whether or not an ID is free for it. A chosen entry stays reclaimable until it is in the
  // register.
  logic place_open;

  assign entry_held_o = entry_held;
  assign place_open   = !req_q.valid || mshr_req_ready_i || withdraw;

  always_comb begin
    oneshot_busy_o = oneshot_held;
    if ((choice == SRC_ONESHOT) && place_open) begin
      oneshot_busy_o[int'(choice_idx)] = 1'b1;
    end
  end

  // Output register, loaded only when an ID is free for it
  logic          load;
  logic          load_reclaimed;
  logic [ID_W:0] free_ids_left;

  assign free_ids_left = free_ids_i - (ID_W + 1)'(accept);
  assign load          = (choice != SRC_NONE) && (!req_q.valid || accept || withdraw)
                      && (free_ids_left != '0);

  assign load_reclaimed = (choice == SRC_ENTRY) && entry_taken_i[int'(choice_idx)];

  always_comb begin
    req_d     = req_q;
    src_d     = src_q;
    src_idx_d = src_idx_q;
    if (accept || withdraw) begin
      req_d.valid = 1'b0;
      src_d       = SRC_NONE;
    end
    if (load) begin
      req_d     = choice_req;
      src_d     = choice;
      src_idx_d = choice_idx;
    end

    // A demand that reclaims the chosen entry at this edge keeps it out. Only the valid bit
    // and the source wait for the late take, so the payload mux stays off that path.
    if (load && load_reclaimed) begin
      req_d.valid = 1'b0;
      src_d       = SRC_NONE;
    end
  end

  // One-shot pushes go to the lowest free slots, in port order
  logic [ NUM_MISS_PORTS-1:0][ONESHOT_IDX_W-1:0] push_slot;
  logic [ NUM_MISS_PORTS-1:0]                    push_placed;
  logic [ONESHOT_ENTRIES-1:0]                    pushed;
  logic [ONESHOT_ENTRIES-1:0][              1:0] push_order;

  always_comb begin
    logic [ONESHOT_ENTRIES-1:0] taken;
    taken       = '0;
    push_slot   = '0;
    push_placed = '0;
    pushed      = '0;
    push_order  = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (oneshot_push_i[port].valid) begin
        for (int slot = ONESHOT_ENTRIES - 1; slot >= 0; slot--) begin
          if (!oneshot_q[slot].valid && !taken[slot]) begin
            push_slot[port] = ONESHOT_IDX_W'(slot);
          end
        end
        if (!oneshot_q[push_slot[port]].valid && !taken[push_slot[port]]) begin
          push_placed[port]           = 1'b1;
          taken[push_slot[port]]      = 1'b1;
          pushed[push_slot[port]]     = 1'b1;
          push_order[push_slot[port]] = 2'(port);
        end
      end
    end
  end

  always_comb begin
    oneshot_d = oneshot_q;
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      if (oneshot_cancel_i[slot]) begin
        oneshot_d[slot].valid = 1'b0;
      end
      if (accept && (src_q == SRC_ONESHOT) && (int'(src_idx_q) == slot)) begin
        oneshot_d[slot].valid = 1'b0;
      end
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (push_placed[port]) begin
        oneshot_d[push_slot[port]] = oneshot_push_i[port];
      end
    end
  end

  // Age of the one-shots. A new slot is younger than every slot already there, and pushes of
  // one cycle are ordered by port.
  always_comb begin
    older_d = older_q;
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      for (int other = 0; other < ONESHOT_ENTRIES; other++) begin
        if (pushed[slot] && pushed[other]) begin
          older_d[slot][other] = push_order[slot] < push_order[other];
        end else if (pushed[slot]) begin
          older_d[slot][other] = 1'b0;
        end else if (pushed[other]) begin
          older_d[slot][other] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        oneshot_q[slot] <= '0;
      end
      older_q   <= '0;
      req_q     <= '0;
      src_q     <= SRC_NONE;
      src_idx_q <= '0;
    end else begin
      oneshot_q <= oneshot_d;
      older_q   <= older_d;
      req_q     <= req_d;
      src_q     <= src_d;
      src_idx_q <= src_idx_d;
    end
  end

  // Outputs
  always_comb begin
    oneshot_free_o = '0;
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      oneshot_valid_o[slot] = oneshot_q[slot].valid;
      oneshot_line_o[slot]  = oneshot_q[slot].line;
      oneshot_free_o        = oneshot_free_o + ONESHOT_CNT_W'(!oneshot_q[slot].valid);
    end
  end

  assign mshr_req_o          = req_q;
  assign oneshot_pushed_o    = pushed;

  always_comb begin
    sent_o       = '0;
    sent_o.valid = accept && (src_q == SRC_ENTRY);
    sent_o.entry = req_q.entry;
    sent_o.id    = req_sent_i.id;
  end

  assign untracked_sent_o = accept && (req_q.owner == OWNER_UNTRACKED);
  assign l2_sent_o        = accept && (req_q.owner == OWNER_L2);
  assign d2p_sent_o       = accept && (src_q == SRC_ONESHOT) && req_q.demand;

  // Assertions
`ifndef SYNTHESIS
  logic [ONESHOT_CNT_W-1:0] push_count;

  always_comb begin
    push_count = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      push_count = push_count + ONESHOT_CNT_W'(oneshot_push_i[port].valid);
    end
  end

  // Valid and payload are held until the link takes the request or it is withdrawn
  `MDL_ASSERT(request_handshake,
              (mshr_req_o.valid && !mshr_req_ready_i && !withdraw)
              |=> (mshr_req_o.valid && $stable(mshr_req_o)))
  `MDL_ASSERT(withdrawn_not_taken, withdraw |-> !mshr_req_ready_i)
  `MDL_COVER(held_read_withdrawn, withdraw)
  `MDL_ASSERT(sent_with_handshake, req_sent_i.valid == accept)
  `MDL_ASSERT(sent_entry_matches, accept |-> (req_sent_i.entry == req_q.entry))
  `MDL_ASSERT(oneshot_pushes_fit, push_count <= oneshot_free_o)
  `MDL_ASSERT(oneshot_not_held_when_cancelled, (oneshot_cancel_i & oneshot_busy_o) == '0)
  `MDL_ASSERT(oneshot_cancel_of_valid, (oneshot_cancel_i & ~oneshot_valid_o) == '0)
  `MDL_ASSERT(
      oneshot_not_tracked,
      mshr_req_o.valid && (src_q == SRC_ONESHOT) |-> mshr_req_o.owner inside {OWNER_UNTRACKED, OWNER_L2})
  `MDL_ASSERT(held_entry_unsent, (entry_held & ~unsent_i) == '0)
  // An entry reclaimed at the edge of its load would still be unsent, so check its line too
  `MDL_ASSERT(held_entry_line,
              req_q.valid && (src_q == SRC_ENTRY) |-> (line_i[int'(src_idx_q)] == req_q.line))
`endif

endmodule
