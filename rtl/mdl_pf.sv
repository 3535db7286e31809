// Prefetcher. Every accepted load trains a 1,024-entry stride table and a
// delta-pattern table through a small training queue, as PF_CTRL.ENGINE
// selects, and a confident stride or a locked pattern sends up to three new
// lines of the load's own page, up to the programmed distance ahead, to the
// prefetch queue. With both engines on, a stride trigger goes first. The queue
// offers one prefetch a cycle to the load lanes, and a registered credit forces
// a lane slot for a head that has waited, one every few cycles and on an idle
// port where there is one. Issued lines are kept in the prefetch history table,
// which counts late prefetches. Useful prefetches are counted by the pipe, not
// here.
module mdl_pf
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
#(
    parameter int unsigned PFQ_ENTRIES      = PFQ_ENTRIES_DEF,
    parameter int unsigned PF_DELTA_ENTRIES = PF_DELTA_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the prefetcher fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Training from the load lanes in S2
    input pf_train_t [NUM_LD_PORTS-1:0] train_i,

    // Prefetch ops to the load lanes, and the forced slot of each port
    output logic                       pf_valid_o,
    input  logic                       pf_ready_i,
    output mem_op_t                    pf_op_o,
    output logic    [NUM_LD_PORTS-1:0] pf_force_o,

    // Whether a prefetch-class miss would now find room in the MSHR file
    input logic pf_room_i,

    // Demand misses in S3 and fill passes, for the history table
    input miss_req_t [NUM_MISS_PORTS-1:0] miss_req_i,
    input pf_fill_t                       fill_i,

    output perf_evt_t perf_o
);

  `include "mdl_assert.svh"

  localparam int unsigned SINCE_W = $clog2(PF_FORCE_PERIOD);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(PF_FORCE_PERIOD - 1);
  localparam int unsigned PORT_IDX_W = $clog2(NUM_LD_PORTS);

  pf_push_t          push;
  pf_push_t          stride_push;
  pf_push_t          delta_push;
  pf_train_t         next_load;
  pf_train_t         head_load;
  logic              stride_enable;
  logic              delta_enable;
  logic              stride_trigger;
  logic              delta_trigger;
  line_t             pf_line;
  logic        [1:0] train_drop;
  logic        [1:0] queue_drop;
  logic              head_waited;
  logic              stale;
  line_event_t       issue;
  logic              late;
  perf_evt_t         perf_d;
  perf_evt_t         perf_q;

  // Engines
  assign stride_enable = cfg_i.pf_enable &&
      ((cfg_i.pf_engine == PF_ENGINE_STRIDE) || (cfg_i.pf_engine == PF_ENGINE_BOTH));
  assign delta_enable = cfg_i.pf_enable &&
      ((cfg_i.pf_engine == PF_ENGINE_DELTA) || (cfg_i.pf_engine == PF_ENGINE_BOTH));

  mdl_pf_train u_train (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.pf_enable),
      .stride_enable_i (stride_enable),
      .distance_i      (cfg_i.pf_distance),
      .train_i         (train_i),
      .next_o          (next_load),
      .head_o          (head_load),
      .stride_trigger_o(stride_trigger),
      .push_o          (stride_push),
      .drop_o          (train_drop)
  );

  mdl_pf_delta #(
      .ENTRIES(PF_DELTA_ENTRIES)
  ) u_delta (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (delta_enable),
      .distance_i      (cfg_i.pf_distance),
      .next_i          (next_load),
      .head_i          (head_load),
      .stride_trigger_i(stride_trigger),
      .trigger_o       (delta_trigger),
      .push_o          (delta_push)
  );

  // A stride trigger silences the delta engine for its load, so at most one
  // engine offers lines in a cycle
  assign push = (stride_push.valid != '0) ? stride_push : delta_push;

  mdl_pf_queue #(
      .ENTRIES(PFQ_ENTRIES)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (cfg_i.pf_enable),
      .push_i       (push),
      .pop_valid_o  (pf_valid_o),
      .pop_ready_i  (pf_ready_i),
      .pop_line_o   (pf_line),
      .head_waited_o(head_waited),
      .stale_o      (stale),
      .drop_o       (queue_drop)
  );

  // Prefetch op
  always_comb begin
    pf_op_o       = '0;
    pf_op_o.kind  = OP_PREFETCH;
    pf_op_o.paddr = {pf_line, {LINE_OFF_W{1'b0}}};
    pf_op_o.size  = SIZE_D;
  end

  // Forced slots. The grant is decided from registered state only, so a
  // port's ready never waits on any valid of its own cycle. The slot goes to
  // the first port, counting from the one after the last forced port, whose
  // lane sent no load for training in the last 63 cycles. A port forced in
  // the last five cycles is passed over, which keeps the bound of one forced
  // cycle in six on every port. While an idle port is held that way we force
  // nothing, because its free slots take the queue's head anyway, and only
  // when every port is busy does the slot go to a busy one. The idle window
  // is long so that ports sharing a stream, whose loads stall unevenly, still
  // count as busy and keep the plain rotation.
  localparam int unsigned QUIET_W = 6;
  localparam logic [QUIET_W-1:0] QUIET_FULL = '1;
  localparam int unsigned HOLD_W = 3;
  localparam logic [HOLD_W-1:0] HOLD_FULL = HOLD_W'(PF_FORCE_PERIOD * NUM_LD_PORTS - 2);

  logic [     SINCE_W-1:0]              since_q;
  logic [     SINCE_W-1:0]              since_d;
  logic [  PORT_IDX_W-1:0]              port_q;
  logic [  PORT_IDX_W-1:0]              port_d;
  logic                                 forced_q;
  logic                                 force_d;
  logic [NUM_LD_PORTS-1:0]              force_q;
  logic [NUM_LD_PORTS-1:0][QUIET_W-1:0] quiet_q;
  logic [NUM_LD_PORTS-1:0][ HOLD_W-1:0] hold_q;
  logic [NUM_LD_PORTS-1:0]              port_idle;
  logic [NUM_LD_PORTS-1:0]              port_free;
  logic [  PORT_IDX_W-1:0]              pick;
  logic                                 pick_allowed;

  function automatic logic [PORT_IDX_W-1:0] port_after(logic [PORT_IDX_W-1:0] port,
                                                      logic [PORT_IDX_W-1:0] by);
    logic [PORT_IDX_W:0] sum;
    sum = {1'b0, port} + {1'b0, by};
    if (sum >= (PORT_IDX_W + 1)'(NUM_LD_PORTS)) begin
      sum = sum - (PORT_IDX_W + 1)'(NUM_LD_PORTS);
    end
    return sum[PORT_IDX_W-1:0];
  endfunction

  assign forced_q = |force_q;
  assign pick_allowed = ((port_free & port_idle) != '0) || (port_idle == '0);
  assign force_d = cfg_i.pf_enable && head_waited && pf_room_i && (since_q == SINCE_FULL) && !forced_q
      && pick_allowed;

  for (genvar port = 0; port < NUM_LD_PORTS; port++) begin : g_port_state
    assign port_idle[port] = (quiet_q[port] == QUIET_FULL);
    assign port_free[port] = (hold_q[port] == '0);
  end

  // Port pick, an idle port first
  always_comb begin
    logic                  found;
    logic [PORT_IDX_W-1:0] candidate;
    pick  = port_q;
    found = 1'b0;
    for (int k = 0; k < NUM_LD_PORTS; k++) begin
      candidate = port_after(port_q, PORT_IDX_W'(k));
      if (!found && port_free[candidate] && port_idle[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
    for (int k = 0; k < NUM_LD_PORTS; k++) begin
      candidate = port_after(port_q, PORT_IDX_W'(k));
      if (!found && port_free[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
  end

  always_comb begin
    since_d = (since_q == SINCE_FULL) ? since_q : since_q + 1'b1;
    port_d  = port_q;
    if (forced_q) begin
      since_d = SINCE_W'(1);
    end
    if (force_d) begin
      port_d = port_after(pick, PORT_IDX_W'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= SINCE_FULL;
      port_q  <= '0;
      force_q <= '0;
      quiet_q <= {NUM_LD_PORTS{QUIET_FULL}};
      hold_q  <= '0;
    end else begin
      since_q <= since_d;
      port_q  <= port_d;
      for (int port = 0; port < NUM_LD_PORTS; port++) begin
        force_q[port] <= force_d && (pick == PORT_IDX_W'(port));
        if (train_i[port].valid) begin
          quiet_q[port] <= '0;
        end else if (quiet_q[port] != QUIET_FULL) begin
          quiet_q[port] <= quiet_q[port] + 1'b1;
        end
        if (force_q[port]) begin
          hold_q[port] <= HOLD_FULL;
        end else if (hold_q[port] != '0) begin
          hold_q[port] <= hold_q[port] - 1'b1;
        end
      end
    end
  end

  assign pf_force_o  = force_q;

  // History table
  assign issue.valid = pf_valid_o && pf_ready_i;
  assign issue.line  = pf_line;

  mdl_pf_pht u_pht (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .issue_i   (issue),
      .miss_req_i(miss_req_i),
      .fill_i    (fill_i),
      .late_o    (late)
  );

  // Events
  function automatic logic [1:0] line_count(logic [PF_DEGREE-1:0] valid);
    logic [1:0] count;
    count = '0;
    for (int k = 0; k < PF_DEGREE; k++) begin
      count = count + 2'(valid[k]);
    end
    return count;
  endfunction

  always_comb begin
    perf_d                 = '0;
    perf_d.pf_queue_drop   = queue_drop;
    perf_d.pf_train_drop   = train_drop;
    perf_d.pf_stale        = stale;
    perf_d.pf_issue        = issue.valid;
    perf_d.pf_forced       = forced_q;
    perf_d.pf_late         = late;
    perf_d.pf_stride_lines = line_count(stride_push.valid);
    perf_d.pf_delta_lines  = line_count(delta_push.valid);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_d;
    end
  end

  assign perf_o = perf_q;

  // A prefetch offered to the lanes stays until taken, unless it goes stale or
  // the prefetcher is turned off, which empties the queue
  `MDL_ASSERT(pf_held,
              (pf_valid_o && !pf_ready_i && !stale) |=> (!cfg_i.pf_enable || (pf_valid_o && $stable
              (pf_op_o))))
  `MDL_ASSERT(pf_off_quiet, !cfg_i.pf_enable |-> !pf_valid_o)
  `MDL_ASSERT(one_engine_sends, (stride_push.valid == '0) || (delta_push.valid == '0))
  `MDL_ASSERT(losing_delta_trigger_quiet,
              (stride_trigger && delta_trigger) |-> ##2 (delta_push.valid == '0))
  `MDL_ASSERT(force_one_port, $onehot0(force_q))
  `MDL_ASSERT(force_apart, forced_q |=> !forced_q [* (PF_FORCE_PERIOD - 1)])
  `MDL_ASSERT(force_port_free, force_d |-> port_free[pick])
  `MDL_ASSERT(force_idle_port, force_d |-> (port_idle[pick] || (port_idle == '0)))
  for (genvar port = 0; port < NUM_LD_PORTS; port++) begin : g_force_spacing
    `MDL_ASSERT(force_port_spaced,
                force_q[port] |=> !force_q[port] [* (PF_FORCE_PERIOD * NUM_LD_PORTS - 1)])
  end
  `MDL_ASSERT_KNOWN(pf_valid_known, pf_valid_o)
  `MDL_ASSERT_KNOWN(force_known, force_q)
  `MDL_ASSERT_KNOWN(perf_known, perf_o)

endmodule
