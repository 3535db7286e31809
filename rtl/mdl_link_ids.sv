// Transaction ID pool and ID table of the link.
// Every outstanding request holds one of 64 IDs. IDs 0 to 55 serve reads and CMOs and are
// handed out lowest first, and 56 to 63 belong to the write-back slots. An ID goes from
// sent to data when its Data response arrives, to ack-queued when the fill unit queues its
// CompAck, and back to free when the CompAck leaves or a WbAck, L2Ack or CmoAck arrives.
// An ID retired by the watchdog is answered with a made-up error response and then waits
// in quarantine until its late response has been taken or software releases it.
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

    // Response lookup, and whether a response now taken off the channel is a late one
    input  id_t       lookup_id_i,
    input  logic      arrival_load_i,
    output id_state_e lookup_state_o,
    output owner_e    lookup_owner_o,
    output mshr_idx_t lookup_entry_o,
    output logic      lookup_demand_o,
    input  id_t       arrival_id_i,
    output logic      arrival_retired_o,

    // Oldest queued CompAck: its line, and whether it goes out on the channel
    input  id_t   ack_id_i,
    output line_t ack_line_o,
    output logic  ack_wire_o,

    // Entry of the ID offered for retirement
    input  id_t       retire_id_i,
    output id_entry_t retire_entry_o,

    // State changes
    input id_event_t data_i,
    input id_event_t ack_queued_i,
    input id_event_t ack_sent_i,
    input id_event_t rsp_free_i,
    input id_event_t retire_i,
    input late_rsp_t late_i,
    input id_event_t late_wait_i,
    input id_event_t release_i,

    // Searches over untracked and L2-only requests with the S2 lines of the core lanes
    input  line_event_t [NUM_CORE_LANES-1:0] lane_line_i,
    output id_search_t  [NUM_CORE_LANES-1:0] lane_search_o,

    output logic      [ID_W:0] untracked_cnt_o,
    output logic      [ID_W:0] free_ids_o,
    output id_event_t          id_done_o,

    // A read of the line of a CBO, until its CompAck leaves
    input  line_t hold_line_i,
    output logic  hold_busy_o,

    // A read of the line of a repair's bad way, until its Data or answer is taken
    input  line_t repair_line_i = '0,
    output logic  repair_read_o
);

  `include "mdl_assert.svh"

  localparam int unsigned READ_IDS = WB_ID_BASE;
  localparam int unsigned CNT_W = ID_W + 1;

  // In one cycle the untracked count rises by at most one allocation and falls by at most
  // one free from the channels and one release, and the owner change of each miss port
  // moves it by one either way
  localparam int unsigned EARLY_RISE = 1;
  localparam int unsigned EARLY_FALL = 2;
  localparam int unsigned SWING = NUM_MISS_PORTS;
  localparam int unsigned NUM_EARLY = EARLY_RISE + EARLY_FALL + 1;
  localparam int unsigned NUM_SWING = 2 * SWING + 1;
  localparam int unsigned FALL = EARLY_FALL + SWING;
  localparam int unsigned NUM_CAND = NUM_EARLY + NUM_SWING - 1;

  id_state_e  [       NUM_IDS-1:0] state_q;
  id_state_e  [       NUM_IDS-1:0] state_d;
  id_entry_t  [       NUM_IDS-1:0] table_q;
  logic       [      READ_IDS-1:0] retired_q;
  logic       [      READ_IDS-1:0] retired_d;
  logic       [      READ_IDS-1:0] late_q;
  logic       [      READ_IDS-1:0] late_d;
  logic       [      READ_IDS-1:0] released_q;
  logic       [      READ_IDS-1:0] released_d;
  id_update_t [NUM_MISS_PORTS-1:0] update_q;
  logic       [         CNT_W-1:0] free_ids_q;
  logic       [         CNT_W-1:0] free_ids_d;
  id_event_t                       id_done_q;
  id_event_t                       id_done_d;

  function automatic logic off_entry(owner_e owner);
    return (owner == OWNER_UNTRACKED) || (owner == OWNER_L2);
  endfunction

  function automatic logic outstanding(id_state_e state);
    return (state == ID_SENT) || (state == ID_DATA);
  endfunction

  // ---------------------------------------------------------------------------
  // Owners
  // ---------------------------------------------------------------------------

  // An allocation is decided by the channel's ready, too late to fan out to the whole table, so
  // it is registered and written one cycle later. The searches take it from the register until
  // then. No response, CompAck, retirement or free can name an ID in the cycle after its header
  // left, so the single reads use the table alone.
  logic                      alloc_valid_q;
  id_t                       alloc_id_q;
  id_entry_t                 alloc_entry_q;
  id_entry_t [NUM_IDS-1:0]   table_now;

  always_comb begin
    table_now = table_q;
    if (alloc_valid_q) begin
      table_now[alloc_id_q] = alloc_entry_q;
    end
  end

  // Owner changes arrive late in the cycle from the miss decision. They are registered and
  // reach the table one cycle later, and until then every read of the table takes them from
  // the register. A single read compares its ID with the register beside the table read.
  owner_e [NUM_IDS-1:0] owner_now;

  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      owner_now[id] = table_now[id].owner;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (update_q[port].valid && (update_q[port].id == id_t'(id))) begin
          owner_now[id] = update_q[port].owner;
        end
      end
    end
  end

  function automatic owner_e owner_of(id_t id, id_entry_t [NUM_IDS-1:0] entries,
                                      id_update_t [NUM_MISS_PORTS-1:0] updates);
    owner_e owner;
    owner = entries[id].owner;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (updates[port].valid && (updates[port].id == id)) begin
        owner = updates[port].owner;
      end
    end
    return owner;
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

  // Response lookup, read a cycle ahead
  //
  // The response register's ID fans out to the whole table too late for the first beat's
  // claim on its entry, so the owner, entry and demand are registered here for the ID that
  // the response register holds next, with this cycle's table writes applied. The register
  // is reloaded every cycle, so it always equals the table at that ID. Only the owner
  // updates that reach the table at the next edge are compared at the output.
  function automatic id_entry_t written(id_t id, id_entry_t stored);
    id_entry_t entry;
    entry = stored;
    if (alloc_valid_q && (alloc_id_q == id)) begin
      entry = alloc_entry_q;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (update_q[port].valid && (update_q[port].id == id)) begin
        entry.owner = update_q[port].owner;
        entry.entry = update_q[port].entry;
      end
    end
    return entry;
  endfunction

  // Only the owner, entry and demand are kept
  /* verilator lint_off UNUSEDSIGNAL */
  id_entry_t lookup_next;
  /* verilator lint_on UNUSEDSIGNAL */
  owner_e    lookup_owner_q;
  mshr_idx_t lookup_entry_q;
  logic      lookup_demand_q;

  always_comb begin
    if (arrival_load_i) begin
      lookup_next = written(arrival_id_i, table_q[arrival_id_i]);
    end else if (retire_i.valid) begin
      lookup_next = written(retire_id_i, table_q[retire_id_i]);
    end else begin
      lookup_next = written(lookup_id_i, table_q[lookup_id_i]);
    end
  end

  // Not reset, like the table
  always_ff @(posedge clk_i) begin
    lookup_owner_q  <= lookup_next.owner;
    lookup_entry_q  <= lookup_next.entry;
    lookup_demand_q <= lookup_next.demand;
  end

  always_comb begin
    lookup_state_o = state_q[lookup_id_i];
    lookup_owner_o = lookup_owner_q;
    lookup_entry_o = lookup_entry_q;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (update_q[port].valid && (update_q[port].id == lookup_id_i)) begin
        lookup_owner_o = update_q[port].owner;
        lookup_entry_o = update_q[port].entry;
      end
    end
    lookup_demand_o   = lookup_demand_q;
    arrival_retired_o = 1'b0;
    for (int id = 0; id < READ_IDS; id++) begin
      if (arrival_id_i == id_t'(id)) begin
        arrival_retired_o = retired_q[id];
      end
    end
  end

  assign ack_line_o     = table_q[ack_id_i].line;
  assign retire_entry_o = table_q[retire_id_i];

  // A retired ID's CompAck goes out only when it acknowledges the late Data, and a CompAck
  // queued for an ID in quarantine is always that one
  logic ack_retired;
  logic ack_late;
  logic ack_released;

  always_comb begin
    ack_retired  = 1'b0;
    ack_late     = 1'b0;
    ack_released = 1'b0;
    for (int id = 0; id < READ_IDS; id++) begin
      if (ack_id_i == id_t'(id)) begin
        ack_retired  = retired_q[id];
        ack_late     = late_q[id];
        ack_released = released_q[id];
      end
    end
    ack_released = ack_released || (release_i.valid && (release_i.id == ack_id_i));
  end

  assign ack_wire_o = (state_q[ack_id_i] == ID_QUAR) || !ack_retired || ack_late;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  // A late response marks its ID from its first flit on. Software can then no longer
  // release the ID, because the CompAck or the late response itself frees it. The mark is
  // made as the flit leaves the response register, so a release also waits for a late
  // first flit that still sits in the register. Otherwise the ID could be handed out again
  // before the late Data's CompAck.
  logic ack_of_quarantine;
  logic ack_to_quarantine;
  logic rsp_retired;
  logic rsp_released;
  logic rsp_to_quarantine;
  logic late_frees;
  logic late_marks;
  logic release_retired;
  logic release_late;
  logic release_frees;
  logic release_marks;

  always_comb begin
    rsp_retired     = 1'b0;
    rsp_released    = 1'b0;
    release_retired = 1'b0;
    release_late    = 1'b0;
    for (int id = 0; id < READ_IDS; id++) begin
      if (rsp_free_i.id == id_t'(id)) begin
        rsp_retired  = retired_q[id];
        rsp_released = released_q[id];
      end
      if (release_i.id == id_t'(id)) begin
        release_retired = retired_q[id];
        release_late    = late_q[id];
      end
    end
    rsp_released = rsp_released || (release_i.valid && (release_i.id == rsp_free_i.id));
    release_late = release_late || (late_i.valid && (late_i.id == release_i.id))
                || (late_wait_i.valid && (late_wait_i.id == release_i.id));
  end

  assign ack_of_quarantine = ack_sent_i.valid && (state_q[ack_sent_i.id] == ID_QUAR);
  assign ack_to_quarantine = ack_sent_i.valid && !ack_of_quarantine && ack_retired && !ack_late
                          && !ack_released;
  assign rsp_to_quarantine = rsp_free_i.valid && rsp_retired && !rsp_released;
  assign late_frees = late_i.valid && !late_i.data && (state_q[late_i.id] == ID_QUAR);
  assign late_marks = late_i.valid && late_i.first;
  assign release_frees = release_i.valid && (state_q[release_i.id] == ID_QUAR) && !release_late;
  assign release_marks = release_i.valid && release_retired && !release_late
                      && (state_q[release_i.id] inside {ID_SENT, ID_DATA, ID_ACKQ});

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
    if (ack_sent_i.valid) begin
      state_d[ack_sent_i.id] = ack_to_quarantine ? ID_QUAR : ID_FREE;
    end
    if (rsp_free_i.valid) begin
      state_d[rsp_free_i.id] = rsp_to_quarantine ? ID_QUAR : ID_FREE;
    end
    if (late_frees) begin
      state_d[late_i.id] = ID_FREE;
    end
    if (release_frees) begin
      state_d[release_i.id] = ID_FREE;
    end
  end

  // Retirement flags of the read IDs, cleared when the ID is handed out again
  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      logic fresh;
      fresh = alloc_valid_i && (alloc_id_i == id_t'(id));
      retired_d[id] = (retired_q[id] || (retire_i.valid && (retire_i.id == id_t'(id)))) && !fresh;
      late_d[id] = (late_q[id] || (late_marks && (late_i.id == id_t'(id)))) && !fresh;
      released_d[id] = (released_q[id] || (release_marks && (release_i.id == id_t'(id)))) && !fresh;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic                      ack_frees;
  logic                      rsp_frees;
  logic                      untracked_alloc;
  logic [NUM_MISS_PORTS-1:0] untracked_gain;
  logic [NUM_MISS_PORTS-1:0] untracked_loss;
  logic                      untracked_free_ack;
  logic                      untracked_free_rsp;
  logic                      untracked_free_late;
  logic                      untracked_free_release;
  logic                      read_alloc;
  logic                      read_free_ack;
  logic                      read_free_rsp;

  assign ack_frees = ack_sent_i.valid && !ack_to_quarantine;
  assign rsp_frees = rsp_free_i.valid && !rsp_to_quarantine;

  assign untracked_alloc = alloc_valid_i && off_entry(alloc_entry_i.owner);
  assign untracked_free_ack = ack_frees && off_entry(owner_of(ack_sent_i.id, table_q, update_q));
  assign untracked_free_rsp = rsp_frees && off_entry(owner_of(rsp_free_i.id, table_q, update_q));
  assign untracked_free_late = late_frees && off_entry(owner_of(late_i.id, table_q, update_q));
  assign untracked_free_release = release_frees && off_entry(
      owner_of(release_i.id, table_q, update_q)
  );

  // An update always moves an ID between an MSHR entry and the untracked class (adopt or
  // reclaim), so the new owner alone tells the change. The count takes it from the register,
  // with the table write, because the decision sends it too late in the cycle for the select.
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_update
    assign untracked_gain[port] = update_q[port].valid && off_entry(update_q[port].owner);
    assign untracked_loss[port] = update_q[port].valid && !off_entry(update_q[port].owner);
  end

  assign read_alloc = alloc_valid_i && (alloc_id_i < id_t'(READ_IDS));
  assign read_free_ack = ack_frees && (ack_sent_i.id < id_t'(READ_IDS));
  assign read_free_rsp = rsp_frees && (rsp_free_i.id < id_t'(READ_IDS));

  // The untracked count is kept as candidates, one for each net change that a cycle can
  // make, and a registered one-hot select picks the current one. The allocation, the frees
  // and the late owner updates then only form the select, and the count leaves through a
  // small mux with no adder behind it.
  logic [NUM_CAND-1:0]            count_sel_q;
  logic [NUM_CAND-1:0]            count_sel_d;
  logic [NUM_CAND-1:0][CNT_W-1:0] count_cand_q;
  logic [NUM_CAND-1:0][CNT_W-1:0] count_cand_d;
  logic [   CNT_W-1:0]            untracked_now;

  always_comb begin
    untracked_now = '0;
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      untracked_now = untracked_now | (count_cand_q[cand] & {CNT_W{count_sel_q[cand]}});
    end
    for (int cand = 0; cand < NUM_CAND; cand++) begin
      count_cand_d[cand] = untracked_now + CNT_W'(cand) - CNT_W'(FALL);
    end
  end

  // The select is the sum of the early change and the owner updates' swing, formed from
  // one-hot codes of the two so that the late updates pass only a decode and an AND-OR
  logic [NUM_EARLY-1:0] early_sel;
  logic [NUM_SWING-1:0] swing_sel;

  // One-hot count of the set bits, by shifting
  localparam int unsigned COUNT_IN = 4;

  function automatic logic [COUNT_IN:0] ones(logic [COUNT_IN-1:0] bits);
    logic [COUNT_IN:0] count;
    count = (COUNT_IN + 1)'(1);
    for (int index = 0; index < COUNT_IN; index++) begin
      if (bits[index]) begin
        count = count << 1;
      end
    end
    return count;
  endfunction

  always_comb begin
    logic [COUNT_IN:0] frees;
    logic [COUNT_IN:0] gains;
    logic [COUNT_IN:0] losses;
    frees =
        ones({untracked_free_ack, untracked_free_rsp, untracked_free_late, untracked_free_release});
    early_sel = '0;
    for (int fall = 0; fall <= EARLY_FALL; fall++) begin
      early_sel[EARLY_FALL-fall] = early_sel[EARLY_FALL-fall] | (!untracked_alloc && frees[fall]);
      early_sel[EARLY_FALL-fall+1] = early_sel[EARLY_FALL-fall+1] | (untracked_alloc && frees[fall]);
    end
    gains     = ones(COUNT_IN'(untracked_gain));
    losses    = ones(COUNT_IN'(untracked_loss));
    swing_sel = '0;
    for (int gain = 0; gain <= int'(NUM_MISS_PORTS); gain++) begin
      for (int loss = 0; loss <= int'(NUM_MISS_PORTS); loss++) begin
        swing_sel[SWING+gain-loss] = swing_sel[SWING+gain-loss] | (gains[gain] & losses[loss]);
      end
    end
    count_sel_d = '0;
    for (int index = 0; index < NUM_EARLY; index++) begin
      for (int other = 0; other < NUM_SWING; other++) begin
        count_sel_d[index+other] = count_sel_d[index+other] | (early_sel[index] & swing_sel[other]);
      end
    end
  end

  // The CompAck's free comes last, so it only selects between two sums
  logic [CNT_W-1:0] free_ids_base;

  always_comb begin
    free_ids_base = free_ids_q
                  - CNT_W'(read_alloc)
                  + CNT_W'(read_free_rsp)
                  + CNT_W'(late_frees)
                  + CNT_W'(release_frees);
    free_ids_d = read_free_ack ? (free_ids_base + 1'b1) : free_ids_base;
  end

  // The link frees at most one ID a cycle by CompAck or response. Leaving quarantine
  // pulses nothing, because the retirement already did.
  always_comb begin
    id_done_d = '0;
    if (ack_sent_i.valid && !ack_of_quarantine) begin
      id_done_d.valid = 1'b1;
      id_done_d.id    = ack_sent_i.id;
    end else if (rsp_free_i.valid) begin
      id_done_d.valid = 1'b1;
      id_done_d.id    = rsp_free_i.id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        state_q[id] <= ID_FREE;
      end
      retired_q    <= '0;
      late_q       <= '0;
      released_q   <= '0;
      update_q     <= '0;
      count_sel_q  <= NUM_CAND'(1) << FALL;
      count_cand_q <= '0;
      free_ids_q   <= CNT_W'(READ_IDS);
      id_done_q    <= '0;
    end else begin
      state_q      <= state_d;
      retired_q    <= retired_d;
      late_q       <= late_d;
      released_q   <= released_d;
      update_q     <= update_i;
      count_sel_q  <= count_sel_d;
      count_cand_q <= count_cand_d;
      free_ids_q   <= free_ids_d;
      id_done_q    <= id_done_d;
    end
  end

  // Table, valid only while the ID is not free
  always_ff @(posedge clk_i) begin
    if (alloc_valid_q) begin
      table_q[alloc_id_q] <= alloc_entry_q;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (update_q[port].valid) begin
        table_q[update_q[port].id].owner <= update_q[port].owner;
        table_q[update_q[port].id].entry <= update_q[port].entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_id_q    <= '0;
      alloc_entry_q <= '0;
    end else begin
      alloc_valid_q <= alloc_valid_i;
      alloc_id_q    <= alloc_id_i;
      alloc_entry_q <= alloc_entry_i;
    end
  end

  assign untracked_cnt_o = untracked_now;
  assign free_ids_o      = free_ids_q;
  assign id_done_o       = id_done_q;

  // ---------------------------------------------------------------------------
  // Searches
  // ---------------------------------------------------------------------------

  // IDs an untracked or L2-only search can find
  logic [READ_IDS-1:0] searchable;

  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      searchable[id] = outstanding(state_q[id]) && off_entry(owner_now[id]);
    end
  end

  logic [READ_IDS-1:0] hold_match;

  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      hold_match[id] = ((state_q[id] == ID_SENT) || (state_q[id] == ID_DATA) ||
                        (state_q[id] == ID_ACKQ)) && table_now[id].read &&
          (table_now[id].line == hold_line_i);
    end
  end

  assign hold_busy_o = |hold_match;

  logic [READ_IDS-1:0] repair_match;

  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      repair_match[id] = outstanding(state_q[id]) && table_now[id].read &&
          (table_now[id].line == repair_line_i);
    end
  end

  assign repair_read_o = |repair_match;

  logic [READ_IDS-1:0] want_unique;

  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      want_unique[id] = table_now[id].want_unique;
    end
  end

  // At most one ID matches, so the fields are OR-ed together
  function automatic id_search_t search_result(
      logic [READ_IDS-1:0] match, owner_e [NUM_IDS-1:0] owners, logic [READ_IDS-1:0] unique_wanted);
    id_search_t result;
    logic [1:0] owner_bits;
    result     = '0;
    owner_bits = '0;
    for (int id = 0; id < READ_IDS; id++) begin
      if (match[id]) begin
        result.hit          = 1'b1;
        result.id           = result.id | id_t'(id);
        result.grant_unique = result.grant_unique | unique_wanted[id];
        owner_bits          = owner_bits | owners[id];
      end
    end
    result.owner = owner_e'(owner_bits);
    return result;
  endfunction

  // The results are registered in the MSHR file and used one cycle later, so an ID that a
  // response frees in this cycle is not found
  logic [NUM_CORE_LANES-1:0][READ_IDS-1:0] lane_match;
  logic [      READ_IDS-1:0]               freeing;

  always_comb begin
    for (int id = 0; id < READ_IDS; id++) begin
      freeing[id] = rsp_free_i.valid && (rsp_free_i.id == id_t'(id));
    end
  end

  for (genvar lane = 0; lane < NUM_CORE_LANES; lane++) begin : g_lane
    always_comb begin
      for (int id = 0; id < READ_IDS; id++) begin
        lane_match[lane][id] = lane_line_i[lane].valid && searchable[id] && !freeing[id]
                            && (table_now[id].line == lane_line_i[lane].line);
      end
      lane_search_o[lane] = search_result(lane_match[lane], owner_now, want_unique);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NUM_IDS-1:0] duplicate_read;
  logic [  CNT_W-1:0] untracked_count;
  logic [  CNT_W-1:0] free_count;

  always_comb begin
    untracked_count = '0;
    free_count      = '0;
    for (int id = 0; id < NUM_IDS; id++) begin
      duplicate_read[id] = outstanding(state_q[id]) && table_now[id].read && alloc_entry_i.read &&
          (table_now[id].line == alloc_entry_i.line);
      if ((state_q[id] != ID_FREE) && off_entry(table_now[id].owner)) begin
        untracked_count = untracked_count + 1'b1;
      end
      if ((state_q[id] == ID_FREE) && (id < READ_IDS)) begin
        free_count = free_count + 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < NUM_CORE_LANES; lane++) begin : g_lane_check
    `MDL_ASSERT(lane_search_one_hit, $onehot0(lane_match[lane]))
  end

  `MDL_ASSERT(no_second_read_for_line, alloc_valid_i |-> (duplicate_read == '0))
  `MDL_ASSERT(
      no_single_read_of_new_id,
      alloc_valid_q |-> !(data_i.valid && (data_i.id == alloc_id_q)) && !(retire_i.valid && (retire_i.id == alloc_id_q)) && !(ack_sent_i.valid && (ack_sent_i.id == alloc_id_q)) && !(rsp_free_i.valid && (rsp_free_i.id == alloc_id_q)) && !(release_i.valid && (release_i.id == alloc_id_q)))
  `MDL_ASSERT(alloc_of_free_id, alloc_valid_i |-> (state_q[alloc_id_i] == ID_FREE))
  `MDL_ASSERT(data_for_sent_id, data_i.valid |-> (state_q[data_i.id] == ID_SENT))
  `MDL_ASSERT(ack_queued_after_data, ack_queued_i.valid |-> (state_q[ack_queued_i.id] == ID_DATA))
  `MDL_ASSERT(ack_sent_after_queued,
              ack_sent_i.valid |-> (state_q[ack_sent_i.id] inside {ID_ACKQ, ID_QUAR}))
  `MDL_ASSERT(response_for_sent_id, rsp_free_i.valid |-> (state_q[rsp_free_i.id] == ID_SENT))
  `MDL_ASSERT(one_free_per_cycle, !(ack_sent_i.valid && rsp_free_i.valid))
  `MDL_ASSERT(
      retire_of_sent_read,
      retire_i.valid |-> (state_q[retire_i.id] == ID_SENT) && (retire_i.id < id_t'(READ_IDS)))
  `MDL_ASSERT(
      late_for_retired_id,
      late_i.valid |-> (late_i.id < id_t'(READ_IDS)) && retired_q[late_i.id] && (state_q[late_i.id] inside {ID_DATA, ID_ACKQ, ID_QUAR}))
  `MDL_ASSERT(late_answer_of_own_kind,
              late_i.valid && (state_q[late_i.id] != ID_QUAR) |-> late_i.data)
  `MDL_ASSERT(late_ack_owed, ack_of_quarantine |-> ack_late)
  `MDL_ASSERT(no_late_ack_and_free, !(late_i.valid && (ack_sent_i.valid || rsp_free_i.valid)))
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_update_check
    `MDL_ASSERT(update_of_outstanding_read,
                update_i[port].valid |-> (outstanding(
                    state_q[update_i[port].id]
                ) && (update_i[port].id < id_t'(READ_IDS))))
    `MDL_ASSERT(update_not_freed,
                update_i[port].valid |-> !((ack_sent_i.valid && (ack_sent_i.id == update_i[port].id))
                                        || (rsp_free_i.valid && (rsp_free_i.id == update_i[port].id))))
    `MDL_ASSERT(update_changes_class,
                update_i[port].valid |-> (off_entry(
                    update_i[port].owner
                ) != off_entry(
                    owner_now[update_i[port].id]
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
  `MDL_ASSERT(
      lookup_matches_table,
      (state_q[lookup_id_i] != ID_FREE) |-> (lookup_owner_q == table_q[lookup_id_i].owner) && (lookup_entry_q == table_q[lookup_id_i].entry) && (lookup_demand_q == table_q[lookup_id_i].demand))
  `MDL_ASSERT(untracked_count_matches, untracked_now == untracked_count)
  `MDL_ASSERT(count_select_onehot, $onehot(count_sel_q))
  `MDL_ASSERT(free_count_matches, free_ids_q == free_count)
  `MDL_ASSERT(untracked_within_cap, untracked_now <= CNT_W'(READ_IDS))
`endif

endmodule
