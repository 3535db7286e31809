// Per-ID watchdog over the read IDs of the link.
// A read header stamps its ID with a free-running cycle count and the first
// flit of its response clears it. The scan reads one ID a cycle and compares
// its age in the next, so an ID is offered for retirement at most READ_IDS + 1
// cycles after it reached the limit, unless another offer is still up then. A
// retired ID stays quarantined until its late response arrives or software
// releases it.
module mdl_ras_watchdog
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [15:0] limit_i,

    // Request and response channel events
    input id_event_t sent_i,
    input id_event_t answered_i,

    // Retirement offered to the link
    output id_event_t retire_o,
    input  logic      retire_ready_i,

    // Release of a quarantined ID by software
    input  id_event_t release_i,
    output id_event_t release_o,

    output logic [READ_IDS-1:0] quarantine_o
);

  `include "mdl_assert.svh"

  typedef logic [STAMP_W-1:0] stamp_t;

  localparam id_t LAST_ID = id_t'(READ_IDS - 1);

  stamp_t                   now_q;
  logic      [READ_IDS-1:0] timing_q;
  logic      [READ_IDS-1:0] timing_d;
  logic      [READ_IDS-1:0] quarantine_q;
  logic      [READ_IDS-1:0] quarantine_d;
  stamp_t    [READ_IDS-1:0] stamp_q;
  id_t                      scan_q;
  id_event_t                offer_q;
  id_event_t                offer_d;
  id_event_t                release_q;
  id_event_t                release_d;

  logic                     sent_read;
  logic                     answered_read;

  assign sent_read     = sent_i.valid && (sent_i.id < id_t'(READ_IDS));
  assign answered_read = answered_i.valid && (answered_i.id < id_t'(READ_IDS));

  // ---------------------------------------------------------------------------
  // Scan
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic   valid;
    id_t    id;
    stamp_t stamp;
  } probe_t;

  stamp_t age;
  logic   expired;
  logic   load_offer;
  logic   take;

  stamp_t scan_stamp;
  logic   scan_timing;
  logic   release_quarantined;
  probe_t probe_q;
  probe_t probe_d;

  // Picked by one-hot selects ORed together, since READ_IDS is not a power of
  // two. Written as a chain of compares, synthesis kept the chain.
  always_comb begin
    scan_stamp          = '0;
    scan_timing         = 1'b0;
    release_quarantined = 1'b0;
    for (int id = 0; id < READ_IDS; id++) begin
      scan_stamp = scan_stamp | (stamp_q[id] & {STAMP_W{scan_q == id_t'(id)}});
      scan_timing = scan_timing | (timing_q[id] && (scan_q == id_t'(id)));
      release_quarantined = release_quarantined |
          (quarantine_q[id] && release_i.valid && (release_i.id == id_t'(id)));
    end
  end

  // The read stage drops an ID that is sent, answered or retired in its cycle,
  // so the stamp it carries is still the ID's own in the compare stage
  always_comb begin
    probe_d       = '0;
    probe_d.valid = scan_timing && !(answered_read && (answered_i.id == scan_q)) &&
        !(sent_read && (sent_i.id == scan_q)) && !(take && (offer_q.id == scan_q));
    probe_d.id    = scan_q;
    probe_d.stamp = scan_stamp;
  end

  // An expired ID that finds an offer still up waits for its next visit
  assign age = now_q - probe_q.stamp;
  assign expired = probe_q.valid && (limit_i != '0) && (age >= stamp_t'(limit_i)) &&
      !(answered_read && (answered_i.id == probe_q.id));
  assign load_offer = expired && !offer_q.valid;
  assign take = offer_q.valid && retire_ready_i;

  always_comb begin
    offer_d = offer_q;
    if (take) begin
      offer_d.valid = 1'b0;
    end
    if (load_offer) begin
      offer_d.valid = 1'b1;
      offer_d.id    = probe_q.id;
    end
  end

  assign retire_o = offer_q;

  // ---------------------------------------------------------------------------
  // Per-ID state
  // ---------------------------------------------------------------------------

  always_comb begin
    timing_d     = timing_q;
    quarantine_d = quarantine_q;
    release_d    = '0;

    if (take) begin
      timing_d[offer_q.id]     = 1'b0;
      quarantine_d[offer_q.id] = 1'b1;
    end

    // A response to a quarantined ID is the late one, which the link discards
    if (answered_read) begin
      timing_d[answered_i.id]     = 1'b0;
      quarantine_d[answered_i.id] = 1'b0;
    end

    if (release_quarantined) begin
      quarantine_d[release_i.id] = 1'b0;
      release_d                  = release_i;
    end

    if (sent_read) begin
      timing_d[sent_i.id]     = 1'b1;
      quarantine_d[sent_i.id] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q        <= '0;
      timing_q     <= '0;
      quarantine_q <= '0;
      scan_q       <= '0;
      probe_q      <= '0;
      offer_q      <= '0;
      release_q    <= '0;
    end else begin
      now_q        <= now_q + stamp_t'(1);
      timing_q     <= timing_d;
      quarantine_q <= quarantine_d;
      probe_q      <= probe_d;
      offer_q      <= offer_d;
      release_q    <= release_d;
      scan_q       <= (scan_q == LAST_ID) ? '0 : scan_q + id_t'(1);
    end
  end

  // Stamps mean nothing while their ID is not timed
  always_ff @(posedge clk_i) begin
    if (sent_read) begin
      stamp_q[sent_i.id] <= now_q;
    end
  end

  assign release_o    = release_q;
  assign quarantine_o = quarantine_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT_HANDSHAKE(retire_hs, retire_o.valid, retire_ready_i, retire_o)
  `MDL_ASSERT(scan_in_range, scan_q <= LAST_ID)
  `MDL_ASSERT(offer_is_timed, offer_q.valid |-> timing_q[offer_q.id])
  // The link holds off the response channel while an offer is up, so the
  // offered ID cannot be answered in between
  `MDL_ASSERT(no_answer_under_offer,
              offer_q.valid |-> !(answered_read && (answered_i.id == offer_q.id)))
  `MDL_ASSERT(send_of_idle_id, sent_read |-> !timing_q[sent_i.id] && !quarantine_q[sent_i.id])
  `MDL_ASSERT(timed_or_quarantined, (timing_q & quarantine_q) == '0)
`endif

endmodule
