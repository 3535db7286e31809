// Transaction ID pool and ID table of the link.
// Every outstanding request holds one of 64 IDs. IDs 0 to 55 serve reads and CMOs and are
// handed out lowest first, and 56 to 63 belong to the write-back slots. An ID goes from
// sent to data when its Data response arrives, to ack-queued when the fill unit queues its
// CompAck, and back to free when the CompAck leaves or a WbAck, L2Ack or CmoAck arrives.
module mdl_link_ids
  import mdl_pkg::*;
  import mdl_fill_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation when a header is sent
    output logic      free_valid_o,
    output id_t       free_id_o,
    input  logic      alloc_valid_i,
    input  id_t       alloc_id_i,
    input  id_entry_t alloc_entry_i,

    input id_update_t [NUM_MISS_PORTS-1:0] update_i,

    // Response lookup
    input  id_t       lookup_id_i,
    output id_state_e lookup_state_o,
    output owner_e    lookup_owner_o,
    output mshr_idx_t lookup_entry_o,
    output logic      lookup_demand_o,

    // Line of the oldest queued CompAck
    input  id_t   ack_id_i,
    output line_t ack_line_o,

    // State changes
    input id_event_t data_i,
    input id_event_t ack_queued_i,
    input id_event_t ack_sent_i,
    input id_event_t rsp_free_i,

    // Lane searches over untracked and L2-only requests
    input  line_t      [NUM_MISS_PORTS-1:0] search_line_i,
    output id_search_t [NUM_MISS_PORTS-1:0] search_o,

    output logic      [ID_W:0] untracked_cnt_o,
    output logic      [ID_W:0] free_ids_o,
    output id_event_t          id_done_o
);

  `include "mdl_assert.svh"

  localparam int unsigned READ_IDS = WB_ID_BASE;

  id_state_e [NUM_IDS-1:0] state_q;
  id_state_e [NUM_IDS-1:0] state_d;
  id_entry_t [NUM_IDS-1:0] table_q;
  logic      [     ID_W:0] untracked_cnt_q;
  logic      [     ID_W:0] untracked_cnt_d;
  // The owner updates arrive late in the cycle, so they are summed apart and added last
  logic      [     ID_W:0] untracked_base;
  logic      [     ID_W:0] untracked_delta;
  logic      [     ID_W:0] free_ids_q;
  logic      [     ID_W:0] free_ids_d;
  id_event_t               id_done_q;
  id_event_t               id_done_d;

  function automatic logic off_entry(owner_e owner);
    return (owner == OWNER_UNTRACKED) || (owner == OWNER_L2);
  endfunction

  function automatic logic outstanding(id_state_e state);
    return (state == ID_SENT) || (state == ID_DATA);
  endfunction

  // Lowest free read ID
  always_comb begin
    free_valid_o = 1'b0;
    free_id_o    = '0;
    for (int id = READ_IDS - 1; id >= 0; id--) begin
      if (state_q[id] == ID_FREE) begin
        free_valid_o = 1'b1;
        free_id_o    = id_t'(id);
      end
    end
  end

  // Lookup
  always_comb begin
    lookup_state_o  = state_q[lookup_id_i];
    lookup_owner_o  = table_q[lookup_id_i].owner;
    lookup_entry_o  = table_q[lookup_id_i].entry;
    lookup_demand_o = table_q[lookup_id_i].demand;
  end

  assign ack_line_o = table_q[ack_id_i].line;

  // Next state
  logic ack_sent_frees;
  logic rsp_frees;

  assign ack_sent_frees = ack_sent_i.valid;
  assign rsp_frees      = rsp_free_i.valid;

  always_comb begin
    state_d = state_q;
    if (alloc_valid_i) begin
      state_d[alloc_id_i] = ID_SENT;
    end
    if (data_i.valid) begin
      state_d[data_i.id] = ID_DATA;
    end
    if (ack_queued_i.valid) begin
      state_d[ack_queued_i.id] = ID_ACKQ;
    end
    if (ack_sent_frees) begin
      state_d[ack_sent_i.id] = ID_FREE;
    end
    if (rsp_frees) begin
      state_d[rsp_free_i.id] = ID_FREE;
    end
  end

  // Counters
  logic                      untracked_alloc;
  logic [NUM_MISS_PORTS-1:0] untracked_gain;
  logic [NUM_MISS_PORTS-1:0] untracked_loss;
  logic                      untracked_free_ack;
  logic                      untracked_free_rsp;
  logic                      read_alloc;
  logic                      read_free_ack;
  logic                      read_free_rsp;

  assign untracked_alloc = alloc_valid_i && off_entry(alloc_entry_i.owner);
  // An update always moves an ID between an MSHR entry and the untracked class (adopt or
  // reclaim), so the new owner alone tells the change. This keeps the late update off a
  // table read.
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_update
    assign untracked_gain[port] = update_i[port].valid && off_entry(update_i[port].owner);
    assign untracked_loss[port] = update_i[port].valid && !off_entry(update_i[port].owner);
  end
  assign untracked_free_ack = ack_sent_frees && off_entry(table_q[ack_sent_i.id].owner);
  assign untracked_free_rsp = rsp_frees && off_entry(table_q[rsp_free_i.id].owner);

  assign read_alloc = alloc_valid_i && (alloc_id_i < id_t'(READ_IDS));
  assign read_free_ack = ack_sent_frees && (ack_sent_i.id < id_t'(READ_IDS));
  assign read_free_rsp = rsp_frees && (rsp_free_i.id < id_t'(READ_IDS));

  always_comb begin
    untracked_base = untracked_cnt_q
                   + (ID_W + 1)'(untracked_alloc)
                   - (ID_W + 1)'(untracked_free_ack)
                   - (ID_W + 1)'(untracked_free_rsp);
    untracked_delta = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      untracked_delta = untracked_delta
                      + (ID_W + 1)'(untracked_gain[port])
                      - (ID_W + 1)'(untracked_loss[port]);
    end
    untracked_cnt_d = untracked_base + untracked_delta;
    free_ids_d      = free_ids_q
                    - (ID_W + 1)'(read_alloc)
                    + (ID_W + 1)'(read_free_ack)
                    + (ID_W + 1)'(read_free_rsp);
  end

  // The link frees at most one ID a cycle
  always_comb begin
    id_done_d = '0;
    if (ack_sent_frees) begin
      id_done_d.valid = 1'b1;
      id_done_d.id    = ack_sent_i.id;
    end else if (rsp_frees) begin
      id_done_d.valid = 1'b1;
      id_done_d.id    = rsp_free_i.id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        state_q[id] <= ID_FREE;
      end
      untracked_cnt_q <= '0;
      free_ids_q      <= (ID_W + 1)'(READ_IDS);
      id_done_q       <= '0;
    end else begin
      state_q         <= state_d;
      untracked_cnt_q <= untracked_cnt_d;
      free_ids_q      <= free_ids_d;
      id_done_q       <= id_done_d;
    end
  end

  // Table, valid only while the ID is not free
  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      table_q[alloc_id_i] <= alloc_entry_i;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (update_i[port].valid) begin
        table_q[update_i[port].id].owner <= update_i[port].owner;
        table_q[update_i[port].id].entry <= update_i[port].entry;
      end
    end
  end

  assign untracked_cnt_o = untracked_cnt_q;
  assign free_ids_o      = free_ids_q;
  assign id_done_o       = id_done_q;

  // Lane searches
  logic [NUM_MISS_PORTS-1:0][NUM_IDS-1:0] search_match;

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_search
    logic [1:0] owner_bits;

    // At most one ID matches, so the fields are OR-ed together
    always_comb begin
      search_o[port] = '0;
      owner_bits     = '0;
      for (int id = 0; id < READ_IDS; id++) begin
        search_match[port][id] = outstanding(state_q[id]) && off_entry(table_q[id].owner) &&
            (table_q[id].line == search_line_i[port]);
        if (search_match[port][id]) begin
          search_o[port].hit          = 1'b1;
          search_o[port].id           = search_o[port].id | id_t'(id);
          search_o[port].grant_unique = search_o[port].grant_unique | table_q[id].want_unique;
          owner_bits                  = owner_bits | table_q[id].owner;
        end
      end
      search_o[port].owner = owner_e'(owner_bits);
      for (int id = READ_IDS; id < NUM_IDS; id++) begin
        search_match[port][id] = 1'b0;
      end
    end

    `MDL_ASSERT(search_one_hit, $onehot0(search_match[port]))
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_IDS-1:0] duplicate_read;
  logic [     ID_W:0] untracked_count;
  logic [     ID_W:0] free_count;

  always_comb begin
    untracked_count = '0;
    free_count      = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      duplicate_read[id] = outstanding(state_q[id]) && table_q[id].read && alloc_entry_i.read &&
          (table_q[id].line == alloc_entry_i.line);
      if ((state_q[id] != ID_FREE) && off_entry(table_q[id].owner)) begin
        untracked_count = untracked_count + 1'b1;
      end
      if ((state_q[id] == ID_FREE) && (id < READ_IDS)) begin
        free_count = free_count + 1'b1;
      end
    end
  end

  `MDL_ASSERT(no_second_read_for_line, alloc_valid_i |-> (duplicate_read == '0))
  `MDL_ASSERT(alloc_of_free_id, alloc_valid_i |-> (state_q[alloc_id_i] == ID_FREE))
  `MDL_ASSERT(data_for_sent_id, data_i.valid |-> (state_q[data_i.id] == ID_SENT))
  `MDL_ASSERT(ack_queued_after_data, ack_queued_i.valid |-> (state_q[ack_queued_i.id] == ID_DATA))
  `MDL_ASSERT(ack_sent_after_queued, ack_sent_i.valid |-> (state_q[ack_sent_i.id] == ID_ACKQ))
  `MDL_ASSERT(response_for_sent_id, rsp_free_i.valid |-> (state_q[rsp_free_i.id] == ID_SENT))
  `MDL_ASSERT(one_free_per_cycle, !(ack_sent_frees && rsp_frees))
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_update_check
    `MDL_ASSERT(update_of_outstanding_read,
                update_i[port].valid |-> (outstanding(
                    state_q[update_i[port].id]
                ) && (update_i[port].id < id_t'(READ_IDS))))
    `MDL_ASSERT(update_not_freed,
                update_i[port].valid |-> !((ack_sent_frees && (ack_sent_i.id == update_i[port].id))
                                        || (rsp_frees && (rsp_free_i.id == update_i[port].id))))
    `MDL_ASSERT(update_changes_class,
                update_i[port].valid |-> (off_entry(
                    update_i[port].owner
                ) != off_entry(
                    table_q[update_i[port].id].owner
                )))
    `MDL_ASSERT(update_entry_in_range,
                (update_i[port].valid && (update_i[port].owner == OWNER_MSHR))
                |-> (32'(update_i[port].entry) < MSHR_ENTRIES))
    for (genvar other = port + 1; other < NUM_MISS_PORTS; other++) begin : g_pair
      `MDL_ASSERT(updates_distinct,
                  (update_i[port].valid && update_i[other].valid)
                  |-> (update_i[port].id != update_i[other].id))
    end
  end
  `MDL_ASSERT(untracked_count_matches, untracked_cnt_q == untracked_count)
  `MDL_ASSERT(free_count_matches, free_ids_q == free_count)
  `MDL_ASSERT(untracked_within_cap, untracked_cnt_q <= (ID_W + 1)'(READ_IDS))
`endif

endmodule
