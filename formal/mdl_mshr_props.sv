// Properties of the MSHR file, bound into mdl_mshr
module mdl_mshr_props
  import mdl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter int unsigned ONESHOT_ENTRIES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the mode, the kinds and lines of misses and the entry numbers are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                              cfg_i,
    input miss_req_t   [ NUM_MISS_PORTS-1:0] miss_req_i,
    input logic        [ NUM_MISS_PORTS-1:0] miss_cancel_i,
    input miss_rsp_t   [ NUM_MISS_PORTS-1:0] miss_rsp_o,
    input id_search_t  [ NUM_MISS_PORTS-1:0] port_id_search,
    input logic        [ NUM_MISS_PORTS-1:0] port_wb_hit,
    input m_s3_t                             m_s3_i,
    input line_event_t [ NUM_CORE_LANES-1:0] lane_line_q,
    input req_sent_t                         beat_arrive_i,
    input id_event_t                         beat_taken_i,
    input id_event_t                         beat_held_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input mshr_cmd_t                         fill_claim_i,
    input mshr_view_t  [   MSHR_ENTRIES-1:0] entry_q,
    input logic        [ NUM_MISS_PORTS-1:0] take,
    input logic        [ NUM_MISS_PORTS-1:0] reclaim,
    input miss_rsp_t   [ NUM_MISS_PORTS-1:0] decide_rsp,
    input logic        [ONESHOT_ENTRIES-1:0] oneshot_valid,
    input line_t       [ONESHOT_ENTRIES-1:0] oneshot_line
);

  `include "mdl_assert.svh"

  function automatic logic names_entry(logic valid, mshr_idx_t idx, int unsigned entry);
    return valid && (32'(idx) == entry);
  endfunction

  // The link has taken the first Data beat of a sent entry's ID, in this cycle or earlier
  function automatic logic first_beat_taken(mshr_view_t entry);
    return (entry.phase == PHASE_SENT)
        && ((beat_taken_i.valid && (beat_taken_i.id == entry.id))
            || (beat_held_i.valid && (beat_held_i.id == entry.id)));
  endfunction

  // Lines held inside the file: live entries and queued one-shot requests
  logic duplicate_entry;
  logic duplicate_request;

  always_comb begin
    duplicate_entry   = 1'b0;
    duplicate_request = 1'b0;
    for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
      for (int other = entry + 1; other < MSHR_ENTRIES; other++) begin
        if (entry_q[entry].valid && entry_q[other].valid
            && (entry_q[entry].line == entry_q[other].line)) begin
          duplicate_entry = 1'b1;
        end
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        if (entry_q[entry].valid && oneshot_valid[slot]
            && (entry_q[entry].line == oneshot_line[slot])) begin
          duplicate_request = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      for (int other = slot + 1; other < ONESHOT_ENTRIES; other++) begin
        if (oneshot_valid[slot] && oneshot_valid[other]
            && (oneshot_line[slot] == oneshot_line[other])) begin
          duplicate_request = 1'b1;
        end
      end
    end
  end

  // Reclaim victims: prefetch class, response not started, not being claimed
  logic [NUM_MISS_PORTS-1:0] bad_reclaim;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      bad_reclaim[port] = 1'b0;
      if (take[port] && reclaim[port]) begin
        for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
          if (32'(decide_rsp[port].entry) == entry) begin
            bad_reclaim[port] = !entry_q[entry].valid || entry_q[entry].demand
                             || !(entry_q[entry].phase inside {PHASE_UNSENT, PHASE_SENT})
                             || names_entry(beat_arrive_i.valid, beat_arrive_i.entry, entry)
                             || first_beat_taken(entry_q[entry])
                             || names_entry(fill_claim_i.valid, fill_claim_i.idx, entry);
          end
        end
        if (32'(decide_rsp[port].entry) >= MSHR_ENTRIES) begin
          bad_reclaim[port] = 1'b1;
        end
      end
    end
  end

  // A demand that must reclaim: reclaim mode, every entry a prefetch, one of them sent and
  // reclaimable. Lines that the file, the ID table, the write-back buffer, a one-shot or a
  // fill already hold take other paths, so they are left out here, and so is a miss that its
  // lane cancels. Besides an entry whose first beat has arrived, been taken by the link or whose
  // fill is claimed, an entry is kept from reclaim only while a demand of the same cycle asks
  // for its line.
  logic [NUM_MISS_PORTS-1:0] fast_demand;

  always_comb begin
    logic  all_prefetch;
    logic  earlier_demand;
    logic  victim_open;
    logic  line_known;
    logic  victim_hit;
    line_t miss_line;

    all_prefetch = 1'b1;
    for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
      if (!entry_q[entry].valid || entry_q[entry].demand) begin
        all_prefetch = 1'b0;
      end
    end

    earlier_demand = 1'b0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      miss_line = line_of(miss_req_i[port].op.paddr);
      line_known = port_id_search[port].hit || port_wb_hit[port]
                || (m_s3_i.valid && (m_s3_i.kind == MOP_FILL) && (m_s3_i.line == miss_line));
      for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
        if (entry_q[entry].line == miss_line) begin
          line_known = 1'b1;
        end
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        if (oneshot_valid[slot] && (oneshot_line[slot] == miss_line)) begin
          line_known = 1'b1;
        end
      end

      victim_open = 1'b0;
      for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
        victim_hit = 1'b0;
        for (int other = 0; other < NUM_MISS_PORTS; other++) begin
          if (miss_req_i[other].valid && (miss_req_i[other].op.kind inside {OP_LOAD, OP_STORE})
              && (line_of(miss_req_i[other].op.paddr) == entry_q[entry].line)) begin
            victim_hit = 1'b1;
          end
        end
        if ((entry_q[entry].phase == PHASE_SENT) && !names_entry(
                beat_arrive_i.valid, beat_arrive_i.entry, entry
            ) && !first_beat_taken(
                entry_q[entry]
            ) && !names_entry(
                fill_claim_i.valid, fill_claim_i.idx, entry
            ) && !victim_hit) begin
          victim_open = 1'b1;
        end
      end

      fast_demand[port] = miss_req_i[port].valid && !miss_cancel_i[port]
                       && (miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE})
                       && !earlier_demand && (cfg_i.mode == MODE_RECLAIM) && all_prefetch
                       && victim_open && !line_known;

      if (miss_req_i[port].valid && (miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE})) begin
        earlier_demand = 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Registered views for the immediate form
  logic [NUM_MISS_PORTS-1:0] miss_valid_q;
  logic [NUM_MISS_PORTS-1:0] fast_demand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_q  <= '0;
      fast_demand_q <= '0;
    end else begin
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        miss_valid_q[port] <= miss_req_i[port].valid;
      end
      fast_demand_q <= fast_demand;
    end
  end

  always_comb begin
    if (rst_ni) begin
      one_entry_per_line : assert (!duplicate_entry);
      one_request_per_line : assert (!duplicate_request);
    end
  end
`else
  `MDL_ASSERT(one_entry_per_line, !duplicate_entry)
  `MDL_ASSERT(one_request_per_line, !duplicate_request)
`endif

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_port
`ifdef FORMAL
    always_comb begin
      if (rst_ni) begin
        reclaim_takes_open_prefetch : assert (!bad_reclaim[port]);
        one_response_per_miss : assert (miss_rsp_o[port].valid == miss_valid_q[port]);
      end
    end
    always_comb begin
      if (rst_ni) begin
        demand_allocates_within_two :
        assert (!fast_demand_q[port] || (miss_rsp_o[port].valid && (miss_rsp_o[port].act == MISS_ALLOCATED)));
      end
    end
`else
    `MDL_ASSERT(reclaim_takes_open_prefetch, !bad_reclaim[port])
    `MDL_ASSERT(one_response_per_miss, miss_rsp_o[port].valid == $past(miss_req_i[port].valid))
    `MDL_ASSERT(
        demand_allocates_within_two,
        fast_demand[port] |=> miss_rsp_o[port].valid && (miss_rsp_o[port].act == MISS_ALLOCATED))
`endif
  end

endmodule
