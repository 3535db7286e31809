// Reservation of freed MSHR entries for the retry queue.
// A freed or released entry first raises entry_freed, one a cycle, lowest first, and is then
// held for the oldest waiter if there is one. The hold ends when a retried miss takes the
// entry, when a retried miss completes without it, or when it times out.
module mdl_mshr_reserve
  import mdl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [MSHR_ENTRIES-1:0] valid_i,
    input logic [MSHR_ENTRIES-1:0] taken_i,
    input logic [MSHR_ENTRIES-1:0] retire_i,

    // Demands waiting for an entry, in the retry queue or pushed at this edge
    input logic                      rq_waiters_i,
    input logic [NUM_MISS_PORTS-1:0] waiter_pushed_i,

    // A retried miss that did not take its reserved entry, now or in S4
    input logic                      release_request_i,
    input logic [NUM_CORE_LANES-1:0] rq_hit_i,

    output logic      [MSHR_ENTRIES-1:0] free_open_o,
    output logic      [MSHR_ENTRIES-1:0] free_reserved_o,
    output mshr_cmd_t                    entry_freed_o
);

  `include "mdl_assert.svh"

  // A reserved entry whose retried demand has not come back after this many cycles is passed
  // on to the next waiter. The injection path of the retry queue is far shorter.
  localparam int unsigned HOLD_CYCLES = 64;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES);

  logic [MSHR_ENTRIES-1:0]             reserved_q;
  logic [MSHR_ENTRIES-1:0]             reserved_d;
  logic [MSHR_ENTRIES-1:0]             notify_q;
  logic [MSHR_ENTRIES-1:0]             notify_d;
  logic [MSHR_ENTRIES-1:0][HOLD_W-1:0] hold_q;
  logic [MSHR_ENTRIES-1:0][HOLD_W-1:0] hold_d;

  function automatic logic [MSHR_ENTRIES-1:0] onehot_of(logic enable, mshr_idx_t idx);
    logic [MSHR_ENTRIES-1:0] mask;
    mask = '0;
    if (enable && (32'(idx) < MSHR_ENTRIES)) begin
      mask[int'(idx)] = 1'b1;
    end
    return mask;
  endfunction

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      free_open_o[idx]     = !valid_i[idx] && !reserved_q[idx] && !notify_q[idx];
      free_reserved_o[idx] = !valid_i[idx] && reserved_q[idx] && !notify_q[idx];
    end
  end

  // Lowest entry to announce, and lowest reserved entry to release
  logic                         waiters;
  logic                         notify_found;
  mshr_idx_t                    notify_idx;
  logic                         release_found;
  mshr_idx_t                    release_idx;
  logic      [MSHR_ENTRIES-1:0] notify_now;
  logic      [MSHR_ENTRIES-1:0] release_now;

  always_comb begin
    waiters = rq_waiters_i || (waiter_pushed_i != '0);

    notify_found  = 1'b0;
    notify_idx    = '0;
    release_found = 1'b0;
    release_idx   = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      if (notify_q[idx]) begin
        notify_found = 1'b1;
        notify_idx   = mshr_idx_t'(idx);
      end
      if (free_reserved_o[idx] && !taken_i[idx]) begin
        release_found = 1'b1;
        release_idx   = mshr_idx_t'(idx);
      end
    end
    notify_now  = onehot_of(notify_found, notify_idx);
    release_now = onehot_of(release_found && (release_request_i || (rq_hit_i != '0)), release_idx);
  end

  // Hold state of each entry
  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      reserved_d[idx] = reserved_q[idx];
      notify_d[idx]   = notify_q[idx];
      hold_d[idx]     = hold_q[idx];
      if (reserved_q[idx]) begin
        hold_d[idx] = hold_q[idx] + 1'b1;
      end
      if (notify_now[idx]) begin
        notify_d[idx]   = 1'b0;
        reserved_d[idx] = waiters;
        hold_d[idx]     = '0;
      end
      if (free_reserved_o[idx] && !taken_i[idx]
          && (release_now[idx] || (hold_q[idx] == HOLD_W'(HOLD_CYCLES - 1)))) begin
        reserved_d[idx] = 1'b0;
        notify_d[idx]   = 1'b1;
      end
      if (taken_i[idx]) begin
        reserved_d[idx] = 1'b0;
      end
      if (retire_i[idx]) begin
        notify_d[idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      notify_q   <= '0;
      hold_q     <= '0;
    end else begin
      reserved_q <= reserved_d;
      notify_q   <= notify_d;
      hold_q     <= hold_d;
    end
  end

  always_comb begin
    entry_freed_o       = '0;
    entry_freed_o.valid = notify_found;
    entry_freed_o.idx   = notify_idx;
  end

  // Assertions
`ifndef SYNTHESIS
  `MDL_ASSERT(reserved_entry_free, (reserved_q & valid_i) == '0)
  `MDL_ASSERT(taken_entry_free, (taken_i & ~(free_open_o | free_reserved_o | valid_i)) == '0)
`endif

endmodule
