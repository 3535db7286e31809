// Next state of the MSHR entries and the fill unit's view of one of them.
// A decision writes an entry's valid bit, line, class and phase at the S3/S4 edge, and its
// merged loads and the pending store from registers one edge later. Until then we add the
// pending loads to the load count that the decision reads, and the view and the pending store
// show the merges that land at this edge.
module mdl_mshr_write
  import mdl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    input  mshr_view_t [MSHR_ENTRIES-1:0] entry_q_i,
    output mshr_view_t [MSHR_ENTRIES-1:0] entry_d_o,

    // Link and fill events, of which a first beat gives its valid bit and ID
    input req_sent_t                    sent_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input req_sent_t                    beat_arrive_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [MSHR_ENTRIES-1:0] arrive_i,
    input logic      [MSHR_ENTRIES-1:0] claim_i,
    input logic      [MSHR_ENTRIES-1:0] reissue_i,
    input logic      [MSHR_ENTRIES-1:0] retire_i,
    input mshr_cmd_t                    fill_retire_i,

    // Decisions of this cycle
    input miss_req_t  [NUM_MISS_PORTS-1:0]      miss_req_i,
    input mshr_idx_t  [NUM_MISS_PORTS-1:0]      entry_i,
    input logic       [NUM_MISS_PORTS-1:0]      take_i,
    input id_search_t [NUM_MISS_PORTS-1:0]      id_search_i,
    input logic       [NUM_MISS_PORTS-1:0]      add_load_i,
    input logic       [NUM_MISS_PORTS-1:0][2:0] load_slot_i,
    input logic       [NUM_MISS_PORTS-1:0]      add_store_i,

    // Entries that the takes and merges reach, and the ports that adopt if they take
    input logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] take_mask_i,
    input logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] merge_mask_i,
    input logic [NUM_MISS_PORTS-1:0]                   adopt_plan_i,

    // Entries with a merge landing at this edge, and the load counts that include it
    output logic [MSHR_ENTRIES-1:0]                   merge_pending_o,
    output logic [MSHR_ENTRIES-1:0][MERGED_CNT_W-1:0] loads_o,

    // Fill unit's view and the pending store miss
    input  mshr_idx_t  view_idx_i,
    output mshr_view_t view_o,
    output pend_st_t   pend_st_o
);

  `include "mdl_assert.svh"

  // Only the fields of a merged load are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic merged_ld_t merged_load(mem_op_t op);
    merged_ld_t load;
    load.port   = op.port;
    load.tag    = op.tag;
    load.word   = op.paddr[LINE_OFF_W-1:WORD_OFF_W];
    load.offset = op.paddr[WORD_OFF_W-1:0];
    load.size   = op.size;
    load.sign   = op.sign;
    return load;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Merges of the previous cycle
  logic      [NUM_MISS_PORTS-1:0]      merge_load_q;
  logic      [NUM_MISS_PORTS-1:0]      merge_store_q;
  mshr_idx_t [NUM_MISS_PORTS-1:0]      merge_entry_q;
  logic      [NUM_MISS_PORTS-1:0][2:0] merge_slot_q;
  mem_op_t   [NUM_MISS_PORTS-1:0]      merge_op_q;
  pend_st_t                            pend_q;
  pend_st_t                            pend_d;

  always_comb begin
    merge_pending_o = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      loads_o[idx] = entry_q_i[idx].num_loads;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if ((merge_load_q[port] || merge_store_q[port]) && (32'(merge_entry_q[port]) == idx)) begin
          merge_pending_o[idx] = 1'b1;
        end
        if (merge_load_q[port] && (32'(merge_entry_q[port]) == idx)) begin
          loads_o[idx] = loads_o[idx] + 1'b1;
        end
      end
    end
  end

  // Link and fill events, the merges of the previous cycle, then the takes and class changes
  // of this cycle's misses
  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      logic       [MERGED_CNT_W-1:0] added;
      mshr_view_t                    fresh;
      logic                          taken;
      entry_d_o[idx] = entry_q_i[idx];
      added          = '0;

      if (sent_i.valid && (32'(sent_i.entry) == idx)) begin
        entry_d_o[idx].phase = PHASE_SENT;
        entry_d_o[idx].id    = sent_i.id;
      end
      if (arrive_i[idx] && entry_q_i[idx].valid) begin
        entry_d_o[idx].phase = PHASE_ARRIVE;
      end
      if (claim_i[idx]) begin
        entry_d_o[idx].phase = PHASE_FILL;
      end
      if (reissue_i[idx]) begin
        entry_d_o[idx].phase     = PHASE_UNSENT;
        entry_d_o[idx].num_loads = '0;
        entry_d_o[idx].loads     = '0;
      end
      if (retire_i[idx]) begin
        entry_d_o[idx] = '0;
      end

      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (merge_load_q[port] && (32'(merge_entry_q[port]) == idx)) begin
          entry_d_o[idx].loads[merge_slot_q[port]] = merged_load(merge_op_q[port]);
          added = added + 1'b1;
        end
        if (merge_store_q[port] && (32'(merge_entry_q[port]) == idx)) begin
          entry_d_o[idx].has_store = 1'b1;
        end
      end
      entry_d_o[idx].num_loads = entry_d_o[idx].num_loads + added;

      // A take leaves the merged loads to the merges, which never meet a take, because no
      // reader looks past num_loads. The taken value comes from the port whose take mask names
      // this entry, and this cycle's merges go into it and into the entry as it stands, so the
      // late take only picks one of the two.
      fresh                    = '0;
      fresh.loads              = entry_d_o[idx].loads;
      fresh.valid              = 1'b1;
      fresh.phase              = PHASE_UNSENT;
      taken                    = 1'b0;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (take_mask_i[port][idx]) begin
          fresh.line        = line_of(miss_req_i[port].op.paddr);
          fresh.demand      = miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE};
          fresh.write       = miss_req_i[port].write;
          fresh.upgrade     = miss_req_i[port].upgrade;
          fresh.upgrade_way = miss_req_i[port].upgrade_way;
          if (adopt_plan_i[port]) begin
            fresh.id = id_search_i[port].id;
            fresh.phase = (beat_arrive_i.valid && (beat_arrive_i.id == id_search_i[port].id))
                        ? PHASE_ARRIVE : PHASE_SENT;
          end
        end
        taken = taken || (take_i[port] && take_mask_i[port][idx]);
      end

      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if ((add_load_i[port] || add_store_i[port]) && merge_mask_i[port][idx]) begin
          entry_d_o[idx].demand = 1'b1;
          fresh.demand          = 1'b1;
          if (add_store_i[port]) begin
            entry_d_o[idx].write = 1'b1;
            fresh.write          = 1'b1;
          end
          if (miss_req_i[port].upgrade && !entry_d_o[idx].upgrade) begin
            entry_d_o[idx].upgrade     = 1'b1;
            entry_d_o[idx].upgrade_way = miss_req_i[port].upgrade_way;
          end
          if (miss_req_i[port].upgrade && !fresh.upgrade) begin
            fresh.upgrade     = 1'b1;
            fresh.upgrade_way = miss_req_i[port].upgrade_way;
          end
        end
      end

      if (taken) begin
        entry_d_o[idx] = fresh;
      end
    end
  end

  // Pending store miss
  always_comb begin
    pend_d = pend_q;
    if (fill_retire_i.valid && (fill_retire_i.idx == pend_q.entry)) begin
      pend_d.valid = 1'b0;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (merge_store_q[port]) begin
        pend_d.valid = 1'b1;
        pend_d.entry = merge_entry_q[port];
        pend_d.port  = merge_op_q[port].port;
        pend_d.tag   = merge_op_q[port].tag;
        pend_d.paddr = merge_op_q[port].paddr;
        pend_d.data  = merge_op_q[port].data;
        pend_d.mask  = merge_op_q[port].mask;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_load_q  <= '0;
      merge_store_q <= '0;
      merge_entry_q <= '0;
      merge_slot_q  <= '0;
      merge_op_q    <= '0;
      pend_q        <= '0;
    end else begin
      merge_load_q  <= add_load_i;
      merge_store_q <= add_store_i;
      merge_entry_q <= entry_i;
      merge_slot_q  <= load_slot_i;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        merge_op_q[port] <= miss_req_i[port].op;
      end
      pend_q <= pend_d;
    end
  end

  localparam int unsigned VIEW_W = $clog2(MSHR_ENTRIES);

  logic [VIEW_W-1:0] view_at;
  logic              view_valid;

  assign view_at    = view_idx_i[VIEW_W-1:0];
  assign view_valid = (MSHR_ENTRIES == (1 << VIEW_W)) || (32'(view_at) < MSHR_ENTRIES);

  // The fill unit may view and claim an entry while last cycle's merge into it is still on its
  // way. Its index stays below MSHR_ENTRIES (view_in_range). So that every index reads a
  // defined value, the read takes only the index bits that an entry needs, and past the last
  // entry of a file whose size is no power of two it reads zero.
  always_comb begin
    logic [MERGED_CNT_W-1:0] added;
    view_o    = view_valid ? entry_q_i[int'(view_at)] : '0;
    pend_st_o = pend_q;
    added     = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (merge_load_q[port] && (merge_entry_q[port] == view_idx_i)) begin
        view_o.loads[merge_slot_q[port]] = merged_load(merge_op_q[port]);
        added = added + 1'b1;
      end
      if (merge_store_q[port] && (merge_entry_q[port] == view_idx_i)) begin
        view_o.has_store = 1'b1;
      end
      if (merge_store_q[port]) begin
        pend_st_o = pend_d;
      end
    end
    view_o.num_loads = view_o.num_loads + added;
  end

  // Assertions
`ifndef SYNTHESIS
  `MDL_ASSERT(single_store_miss, (add_store_i != '0) |-> !pend_q.valid && (merge_store_q == '0))
  `MDL_ASSERT(one_store_a_cycle, $onehot0(add_store_i))
  `MDL_ASSERT(view_in_range, 32'(view_idx_i) < MSHR_ENTRIES)
`endif

endmodule
