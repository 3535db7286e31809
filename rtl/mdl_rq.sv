// Retry queue of demands waiting for an MSHR entry, a transaction ID or a write-back release.
// Entries are flops kept in age order, oldest at index 0, and the queue closes up behind the
// one entry that leaves each cycle. An entry wakes on its event, or, for a STORE, when a fill
// installs its line writable. A load then moves, oldest awake first, to a two-entry output
// buffer for the load lanes, and a STORE to a register of its own for the store lanes, and
// each is injected into its lane with retried set. An entry that fails its parity check on
// the way out is injected marked, for an ERROR answer. Write-back releases and installs are
// registered before they wake entries, which keeps the line compares off the write-back
// buffer's acknowledge path and off the fill decision.
module mdl_rq
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter int unsigned RQ_ENTRIES = RQ_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    input  rq_push_t [NUM_MISS_PORTS-1:0] push_i,
    output logic     [        RQ_IDX_W:0] free_cnt_o,
    output logic                          waiters_o,

    // Wake-up events
    // The queue wakes its oldest waiter and has no use for the entry number
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_cmd_t   entry_freed_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input id_event_t   id_done_i,
    input line_event_t line_release_i,

    // Fill passes in the M lane's S3, for their installs
    /* verilator lint_off UNUSEDSIGNAL */
    input m_s3_t  m_s3_i       = '0,
    input m_act_t m_fill_act_i = '0,
    /* verilator lint_on UNUSEDSIGNAL */

    // Injection into the load lanes
    output rq_inj_t inj_o,
    output logic    inj_error_o,
    input  logic    inj_ready_i,

    // Injection into the store lanes
    output rq_inj_t st_inj_o,
    output logic    st_inj_error_o,
    input  logic    st_inj_ready_i,

    output ras_entry_evt_t ras_par_o,

    // Error injection into the check bit of the next push
    /* verilator lint_off UNUSEDSIGNAL */
    input  inj_t inj_i = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic inj_done_o
);

  `include "mdl_assert.svh"

  localparam int unsigned CNT_W = RQ_IDX_W + 1;
  localparam int unsigned POS_W = $clog2(RQ_ENTRIES);
  localparam logic [LANE_W-1:0] STORE_LANE = LANE_W'(NUM_LD_PORTS);

  rq_entry_t      [RQ_ENTRIES-1:0] entry_q;
  rq_entry_t      [RQ_ENTRIES-1:0] entry_d;
  logic           [RQ_ENTRIES-1:0] awake_q;
  logic           [RQ_ENTRIES-1:0] awake_d;
  logic           [     CNT_W-1:0] count_q;
  logic           [     CNT_W-1:0] count_d;
  logic           [     CNT_W-1:0] free_q;
  logic           [     CNT_W-1:0] free_d;
  rq_inj_t        [           1:0] out_q;
  rq_inj_t        [           1:0] out_d;
  logic           [           1:0] out_error_q;
  logic           [           1:0] out_error_d;
  rq_inj_t                         st_out_q;
  rq_inj_t                         st_out_d;
  logic                            st_out_error_q;
  logic                            st_out_error_d;
  ras_entry_evt_t                  ras_par_q;
  ras_entry_evt_t                  ras_par_d;
  id_event_t                       id_done_q;
  line_event_t                     release_q;
  line_event_t                     install_q;
  line_event_t                     install_d;

  // Occupancy
  logic           [RQ_ENTRIES-1:0] valid;
  logic           [RQ_ENTRIES-1:0] waiting_entry;

  always_comb begin
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      valid[i]         = CNT_W'(i) < count_q;
      waiting_entry[i] = valid[i] && !awake_q[i] && (entry_q[i].wait_kind == WAIT_ENTRY);
    end
  end

  // Oldest entry waiting for a freed MSHR entry
  logic             oldest_waiter_found;
  logic [POS_W-1:0] oldest_waiter;

  always_comb begin
    oldest_waiter_found = 1'b0;
    oldest_waiter       = '0;
    for (int i = RQ_ENTRIES - 1; i >= 0; i--) begin
      if (waiting_entry[i]) begin
        oldest_waiter_found = 1'b1;
        oldest_waiter       = POS_W'(i);
      end
    end
  end

  // Writable installs of a line by a fill pass, new or upgraded in place. A STORE waiter,
  // which is also how the line request of an AMO, LR or CBO.ZERO waits, passes again once
  // its line is installed writable, whatever it waits for, because an ordered op's lock
  // starts with that install and its answer must not wait for a freed entry or ID. Loads
  // keep to their own events, since waking them early only adds passes.
  always_comb begin
    logic new_line;
    logic upgrade;

    new_line = m_fill_act_i.wr_line && m_fill_act_i.wr_tag.state.valid
            && m_fill_act_i.wr_tag.state.writable;
    upgrade  = m_fill_act_i.tag_wr && m_fill_act_i.tag_val.state.valid
            && m_fill_act_i.tag_val.state.writable;

    install_d.valid = m_s3_i.valid && (m_s3_i.kind == MOP_FILL) && !m_fill_act_i.replay
                   && (new_line || upgrade);
    install_d.line = m_s3_i.line;
  end

  function automatic logic installed(op_kind_e kind, paddr_t paddr);
    return install_q.valid && (kind == OP_STORE) && (install_q.line == line_of(paddr));
  endfunction

  // Wake-up of queued entries
  logic [RQ_ENTRIES-1:0] wake;
  logic [RQ_ENTRIES-1:0] install_wake;

  always_comb begin
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      wake[i]         = 1'b0;
      install_wake[i] = 1'b0;
      if (valid[i] && !awake_q[i]) begin
        unique case (entry_q[i].wait_kind)
          WAIT_ENTRY:
          wake[i] = entry_freed_i.valid && oldest_waiter_found && (oldest_waiter == POS_W'(i));
          WAIT_ID: wake[i] = id_done_i.valid && (id_done_i.id == entry_q[i].wait_id);
          WAIT_LINE:
          wake[i] = release_q.valid && (release_q.line == line_of(entry_q[i].op.paddr));
          WAIT_NONE: wake[i] = 1'b1;
        endcase
        install_wake[i] = installed(entry_q[i].op.kind, entry_q[i].op.paddr);
        wake[i]         = wake[i] || install_wake[i];
      end
    end
  end

  // Pushes, packed in port order behind the queue
  logic [NUM_MISS_PORTS-1:0]            push_valid;
  logic [NUM_MISS_PORTS-1:0][CNT_W-1:0] push_rank;
  logic [NUM_MISS_PORTS-1:0]            push_awake;
  logic [         CNT_W-1:0]            push_count;

  // An event in this or the previous cycle may already be the one a new entry waits for,
  // because the miss was decided against the state of the previous cycle. Releases and
  // installs are seen a cycle late by every entry, so a push checks only the registered one.
  always_comb begin
    logic entry_taken;
    entry_taken = oldest_waiter_found;
    push_count  = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      push_valid[port] = push_i[port].valid;
      push_rank[port]  = push_count;
      push_awake[port] = 1'b0;
      if (push_valid[port]) begin
        push_count = push_count + 1'b1;
        unique case (push_i[port].entry.wait_kind)
          WAIT_ENTRY: begin
            push_awake[port] = entry_freed_i.valid && !entry_taken;
            entry_taken      = entry_taken || entry_freed_i.valid;
          end
          WAIT_ID: begin
            push_awake[port] = (id_done_i.valid && (id_done_i.id == push_i[port].entry.wait_id))
                            || (id_done_q.valid && (id_done_q.id == push_i[port].entry.wait_id));
          end
          WAIT_LINE: begin
            push_awake[port] = release_q.valid &&
                (release_q.line == line_of(push_i[port].entry.op.paddr));
          end
          WAIT_NONE: push_awake[port] = 1'b1;
        endcase
        push_awake[port] = push_awake[port]
                        || installed(push_i[port].entry.op.kind, push_i[port].entry.op.paddr);
      end
    end
  end

  // Oldest awake entry of each kind to its output place. A STORE, which is also how the line
  // request of an ordered op waits here, has a place of its own, because a load at the head
  // of the load buffer can wait long for its lane behind replays and merged-load returns,
  // while the op's answer is bounded from its install.
  logic                  store_found;
  logic      [POS_W-1:0] store_pos;
  logic                  load_found;
  logic      [POS_W-1:0] load_pos;
  logic                  store_take;
  logic                  load_take;
  logic      [POS_W-1:0] take_pos;
  logic                  out_accept;
  logic                  out_load;
  rq_entry_t             taken_entry;
  logic                  taken_bad;
  rq_inj_t               taken_inj;

  always_comb begin
    store_found = 1'b0;
    store_pos   = '0;
    load_found  = 1'b0;
    load_pos    = '0;
    for (int i = RQ_ENTRIES - 1; i >= 0; i--) begin
      if (valid[i] && awake_q[i]) begin
        if (entry_q[i].op.kind == OP_STORE) begin
          store_found = 1'b1;
          store_pos   = POS_W'(i);
        end else begin
          load_found = 1'b1;
          load_pos   = POS_W'(i);
        end
      end
    end
  end

  // One entry leaves a cycle. Each place takes one whenever it is free, so the queue never
  // waits for a lane's ready, which arrives late in the cycle.
  assign store_take = store_found && !st_out_q.valid;
  assign load_take  = load_found && !out_q[1].valid && !store_take;
  assign take_pos   = store_take ? store_pos : load_pos;

  logic st_accept;

  assign out_accept  = out_q[0].valid && inj_ready_i;
  assign st_accept   = st_out_q.valid && st_inj_ready_i;
  assign out_load    = store_take || load_take;
  assign taken_entry = entry_q[take_pos];
  assign taken_bad   = ^taken_entry;

  always_comb begin
    taken_inj = '0;
    taken_inj.valid = 1'b1;
    taken_inj.op = taken_entry.op;
    taken_inj.op.retried = 1'b1;
    taken_inj.lane = store_take ? STORE_LANE : LANE_W'(taken_entry.op.port);
  end

  always_comb begin
    out_d          = out_q;
    out_error_d    = out_error_q;
    st_out_d       = st_out_q;
    st_out_error_d = st_out_error_q;
    if (out_accept) begin
      out_d[0]       = out_q[1];
      out_d[1]       = '0;
      out_error_d[0] = out_error_q[1];
      out_error_d[1] = 1'b0;
    end
    if (st_accept) begin
      st_out_d       = '0;
      st_out_error_d = 1'b0;
    end
    if (store_take) begin
      st_out_d       = taken_inj;
      st_out_error_d = taken_bad;
    end
    if (load_take) begin
      if (!out_d[0].valid) begin
        out_d[0]       = taken_inj;
        out_error_d[0] = taken_bad;
      end else begin
        out_d[1]       = taken_inj;
        out_error_d[1] = taken_bad;
      end
    end

    ras_par_d       = '0;
    ras_par_d.valid = out_load && taken_bad;
    ras_par_d.index = INFO_W'(take_pos);
    ras_par_d.line  = line_of(taken_entry.op.paddr);
  end

  // Injection inverts the check bit of the first push of the cycle
  logic      inj_push;
  rq_entry_t first_push;

  assign inj_push = inj_i.arm && (inj_i.target == INJ_QUEUE) && (inj_i.target_queue == INJ_RQ) &&
      push_valid[0];

  always_comb begin
    first_push     = push_i[0].entry;
    first_push.par = push_i[0].entry.par ^ inj_push;
  end

  assign inj_done_o = inj_push;

  // Close up behind the entry taken, then append the pushes
  logic [CNT_W-1:0] base;

  assign base = count_q - CNT_W'(out_load);

  always_comb begin
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      if (out_load && (i >= int'(take_pos)) && (i + 1 < RQ_ENTRIES)) begin
        entry_d[i] = entry_q[i+1];
        awake_d[i] = awake_q[i+1] || wake[i+1];
      end else begin
        entry_d[i] = entry_q[i];
        awake_d[i] = awake_q[i] || wake[i];
      end
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (push_valid[port] && (CNT_W'(i) == base + push_rank[port])) begin
          entry_d[i] = (port == 0) ? first_push : push_i[port].entry;
          awake_d[i] = push_awake[port];
        end
      end
    end
    count_d = base + push_count;
    free_d  = CNT_W'(RQ_ENTRIES) - count_d - CNT_W'(out_d[0].valid) - CNT_W'(out_d[1].valid)
            - CNT_W'(st_out_d.valid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q     <= '0;
      count_q     <= '0;
      free_q      <= CNT_W'(RQ_ENTRIES);
      out_q       <= '0;
      out_error_q <= '0;
      st_out_q    <= '0;
      st_out_error_q <= 1'b0;
      ras_par_q   <= '0;
      id_done_q   <= '0;
      release_q   <= '0;
      install_q   <= '0;
    end else begin
      awake_q     <= awake_d;
      count_q     <= count_d;
      free_q      <= free_d;
      out_q       <= out_d;
      out_error_q <= out_error_d;
      st_out_q    <= st_out_d;
      st_out_error_q <= st_out_error_d;
      ras_par_q   <= ras_par_d;
      id_done_q   <= id_done_i;
      release_q   <= line_release_i;
      install_q   <= install_d;
    end
  end

  // Queue payload is not reset
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign free_cnt_o  = free_q;
  assign waiters_o   = |waiting_entry;
  assign inj_o       = out_q[0];
  assign inj_error_o = out_error_q[0];
  assign st_inj_o       = st_out_q;
  assign st_inj_error_o = st_out_error_q;
  assign ras_par_o   = ras_par_q;

  // Assertions
`ifndef SYNTHESIS
  logic [CNT_W-1:0] out_count;

  assign out_count = CNT_W'(out_q[0].valid) + CNT_W'(out_q[1].valid) + CNT_W'(st_out_q.valid);

  `MDL_ASSERT_HANDSHAKE(inj_handshake, inj_o.valid, inj_ready_i, {inj_o, inj_error_o})
  `MDL_ASSERT_HANDSHAKE(st_inj_handshake, st_inj_o.valid, st_inj_ready_i,
                        {st_inj_o, st_inj_error_o})
  `MDL_ASSERT(loads_to_load_lanes, inj_o.valid |-> (inj_o.lane != STORE_LANE))
  `MDL_ASSERT(stores_to_store_lanes, st_inj_o.valid |-> (st_inj_o.lane == STORE_LANE))
  `MDL_COVER(store_passes_waiting_load, st_inj_o.valid && inj_o.valid && !inj_ready_i)
  `MDL_ASSERT(push_fits, push_count <= free_q)
  `MDL_ASSERT(count_in_range, (count_q + out_count) <= CNT_W'(RQ_ENTRIES))
  `MDL_ASSERT(free_matches, free_q == (CNT_W'(RQ_ENTRIES) - count_q - out_count))
  `MDL_ASSERT(buffer_packed, out_q[1].valid |-> out_q[0].valid)
  `MDL_COVER(bad_entry_injected, inj_o.valid && inj_error_o)
  `MDL_COVER(woken_by_install, install_wake != '0)
  `MDL_ASSERT(pushes_packed, (!push_valid[1] || push_valid[0]) && (!push_valid[2] || push_valid[1]))

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_push_checks
    `MDL_ASSERT(only_demands,
                push_valid[port] |-> (push_i[port].entry.op.kind inside {OP_LOAD, OP_STORE}))
  end
`endif

endmodule
