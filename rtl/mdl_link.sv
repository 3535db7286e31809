// Request and response channels of the coherent link.
// Each request flit is built in an output register from up to three parts: a header (the
// only part that takes a credit), the oldest queued CompAck and a write-back beat. A
// WriteBack header carries its beat 0 in the same flit and beat 1 follows in the next flit.
// Headers go write-backs first, then the AMO sequencer's CMO, then the MSHR file.
// Responses pass one register and are routed by the ID table: Data to the fill unit, WbAck
// to the write-back buffer, L2Ack and CmoAck free their ID. The watchdog retires an ID by
// loading that register with a made-up error response, and the late response is dropped.
module mdl_link
  import mdl_pkg::*;
  import mdl_fill_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Request channel
    output logic      req_valid_o,
    input  logic      req_ready_i,
    output req_flit_t req_o,
    input  logic      req_credit_i,

    // Response channel
    input  logic      rsp_valid_i,
    output logic      rsp_ready_o,
    input  rsp_flit_t rsp_i,

    // MSHR file
    input  mshr_req_t                        mshr_req_i,
    output logic                             mshr_req_ready_o,
    output req_sent_t                        req_sent_o,
    output req_sent_t                        beat_arrive_o,
    output id_event_t                        beat_taken_o,
    output id_event_t                        beat_held_o,
    input  id_update_t  [NUM_MISS_PORTS-1:0] id_update_i,
    input  line_event_t [NUM_CORE_LANES-1:0] lane_line_i,
    output id_search_t  [NUM_CORE_LANES-1:0] lane_search_o,
    output id_event_t                        ack_queued_o,
    output logic        [            ID_W:0] untracked_cnt_o,
    output logic        [            ID_W:0] free_ids_o,
    output id_event_t                        id_done_o,

    // AMO sequencer. While a CBO holds its line, no read of that line is sent, and the
    // sequencer waits until none is outstanding before it acts on the line.
    input  link_cmo_t     cmo_req_i = '0,
    output logic          cmo_ready_o,
    output link_cmo_ack_t cmo_ack_o,
    input  line_event_t   cmo_hold_i = '0,
    output logic          cmo_busy_o,

    // Repair: a read of the line outstanding in the ID table
    input  line_t repair_line_i = '0,
    output logic  repair_read_o,

    // Watchdog retirement and software release of quarantined IDs
    input  id_event_t wd_retire_i = '0,
    output logic      wd_retire_ready_o,
    output line_t     wd_retire_line_o,
    input  id_event_t wd_release_i = '0,

    // Fill unit
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output fill_beat_t fill_o,
    input  logic       ack_valid_i,
    input  id_t        ack_id_i,
    output logic       ack_ready_o,

    // Write-back buffer
    input  wb_hdr_req_t                  wb_hdr_i,
    input  logic                         wb_hdr_clean_i = 1'b0,
    output logic                         wb_hdr_ready_o,
    output wb_idx_t                      wb_beat_slot_o,
    output logic                         wb_beat_sel_o,
    output logic                         wb_beat_take_o,
    input  logic        [    BEAT_W-1:0] wb_beat_data_i,
    input  logic        [BEAT_WORDS-1:0] wb_beat_poison_i,
    output wb_event_t                    wb_ack_o
);

  `include "mdl_assert.svh"

  localparam int unsigned ACK_DEPTH = 4;
  localparam int unsigned ACK_CNT_W = $clog2(ACK_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;

  // ID pool and table
  logic      free_valid;
  id_t       free_id;
  logic      alloc_valid;
  id_t       alloc_id;
  id_entry_t alloc_entry;
  id_t       lookup_id;
  id_state_e lookup_state;
  owner_e    lookup_owner;
  mshr_idx_t lookup_entry;
  logic      lookup_demand;
  logic      arrival_retired;
  logic      rsp_load;
  // Only the line and the kind of request of a retired ID matter
  /* verilator lint_off UNUSEDSIGNAL */
  id_entry_t retire_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  id_event_t data_event;
  id_event_t ack_queued;
  id_event_t ack_sent;
  id_event_t rsp_free;
  id_event_t retire_event;
  late_rsp_t late_event;
  id_event_t late_wait;
  id_event_t release_q;
  id_t       ack_pop_id;
  line_t     ack_line;
  logic      ack_wire;

  mdl_link_ids #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_ids (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .free_valid_o     (free_valid),
      .free_id_o        (free_id),
      .alloc_valid_i    (alloc_valid),
      .alloc_id_i       (alloc_id),
      .alloc_entry_i    (alloc_entry),
      .update_i         (id_update_i),
      .lookup_id_i      (lookup_id),
      .arrival_load_i   (rsp_load),
      .lookup_state_o   (lookup_state),
      .lookup_owner_o   (lookup_owner),
      .lookup_entry_o   (lookup_entry),
      .lookup_demand_o  (lookup_demand),
      .arrival_id_i     (rsp_i.id),
      .arrival_retired_o(arrival_retired),
      .ack_id_i         (ack_pop_id),
      .ack_line_o       (ack_line),
      .ack_wire_o       (ack_wire),
      .retire_id_i      (wd_retire_i.id),
      .retire_entry_o   (retire_entry),
      .data_i           (data_event),
      .ack_queued_i     (ack_queued),
      .ack_sent_i       (ack_sent),
      .rsp_free_i       (rsp_free),
      .retire_i         (retire_event),
      .late_i           (late_event),
      .late_wait_i      (late_wait),
      .release_i        (release_q),
      .lane_line_i      (lane_line_i),
      .lane_search_o    (lane_search_o),
      .untracked_cnt_o  (untracked_cnt_o),
      .free_ids_o       (free_ids_o),
      .id_done_o        (id_done_o),
      .hold_line_i      (cmo_hold_i.line),
      .hold_busy_o      (cmo_busy_o),
      .repair_line_i    (repair_line_i),
      .repair_read_o    (repair_read_o)
  );

  // ---------------------------------------------------------------------------
  // Response register
  // ---------------------------------------------------------------------------

  logic      awake_q;
  logic      rsp_valid_q;
  rsp_flit_t rsp_q;
  logic      rsp_made_q;
  logic      rsp_retired_q;
  logic      rsp_is_data;
  logic      rsp_first;
  logic      rsp_last;
  logic      rsp_late;
  logic      rsp_take;
  logic      rsp_drop;
  logic      rsp_pass;
  logic      rsp_frees;
  logic      beat1_expected_q;
  logic      beat1_due;
  id_t       beat1_id_q;
  logic      retire_take;
  rsp_flit_t made_flit;

  // No response is taken while the cache is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q <= 1'b0;
    end else begin
      awake_q <= 1'b1;
    end
  end

  // Response routing. Beat 1 keeps the owner seen by beat 0, so an adoption between the two
  // beats cannot split one response across two owners.
  owner_e    route_owner_q;
  mshr_idx_t route_entry_q;
  logic      route_demand_q;
  logic      route_late_q;

  assign lookup_id = rsp_q.id;

  // A response to a retired ID is the late one. It is taken off the channel and dropped,
  // and it never reaches the fill unit.
  assign rsp_is_data = rsp_q.op == RSP_DATA;
  assign rsp_first   = !(rsp_is_data && rsp_q.beat);
  assign rsp_last    = !rsp_is_data || rsp_q.beat || rsp_q.error;
  assign rsp_late    = rsp_first ? rsp_retired_q : route_late_q;

  // The last flit of a late Data for an ID in quarantine owes a CompAck, which waits in a
  // register of its own until the CompAck queue has room. Late flits stay in the response
  // register while that register is full.
  logic late_ack_valid_q;
  id_t  late_ack_id_q;
  logic late_ack_due;

  assign late_ack_due = rsp_is_data && rsp_last && (lookup_state == ID_QUAR);

  assign rsp_take = rsp_valid_q && !rsp_late && (!rsp_is_data || fill_ready_i);
  assign rsp_drop = rsp_valid_q && rsp_late && !late_ack_valid_q;
  assign rsp_pass = rsp_take || rsp_drop;
  assign rsp_frees = rsp_valid_q && !rsp_late && !rsp_is_data;

  // The watchdog retires an ID only between responses, and the channel is held off while it
  // offers one, so the retired ID is never answered in the same cycle. Beat 1 of a Data
  // response is still due on the channel from the cycle its beat 0 is in the register until
  // the beat itself is.
  assign beat1_due = (rsp_valid_q && rsp_is_data && !rsp_q.beat && !rsp_q.error)
                  || (beat1_expected_q && !(rsp_valid_q && rsp_is_data && rsp_q.beat));
  assign wd_retire_ready_o = awake_q && (!rsp_valid_q || rsp_pass) && !beat1_due;
  assign retire_take = wd_retire_i.valid && wd_retire_ready_o;
  assign rsp_ready_o = awake_q && (!rsp_valid_q || rsp_pass) && !(wd_retire_i.valid && !beat1_due);
  assign rsp_load = rsp_valid_i && rsp_ready_o;
  // A release reaches the ID table a cycle late. A late response's first flit taken in the
  // cycle the release came is then in the response register, where the table sees it from a
  // register rather than through the lookup of the channel's ID.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= wd_release_i;
    end
  end
  assign wd_retire_line_o = retire_entry.line;

  // Made-up answer of a retired ID, with error set
  always_comb begin
    made_flit       = '0;
    made_flit.id    = wd_retire_i.id;
    made_flit.line  = retire_entry.line;
    made_flit.error = 1'b1;
    if (retire_entry.owner == OWNER_L2) begin
      made_flit.op = RSP_L2_ACK;
    end else if (!retire_entry.read) begin
      made_flit.op = RSP_CMO_ACK;
    end else begin
      made_flit.op = RSP_DATA;
    end
  end

  // Whether a response is late is known when it is taken off the channel, because no ID
  // is retired or allocated while its response waits in the register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      rsp_made_q    <= 1'b0;
      rsp_retired_q <= 1'b0;
    end else if (rsp_load || retire_take) begin
      rsp_valid_q   <= 1'b1;
      rsp_made_q    <= retire_take;
      rsp_retired_q <= rsp_load && arrival_retired;
    end else if (rsp_pass) begin
      rsp_valid_q   <= 1'b0;
      rsp_made_q    <= 1'b0;
      rsp_retired_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_q <= rsp_i;
    end else if (retire_take) begin
      rsp_q <= made_flit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_owner_q  <= OWNER_MSHR;
      route_entry_q  <= '0;
      route_demand_q <= 1'b0;
      route_late_q   <= 1'b0;
    end else if (rsp_pass && rsp_is_data && !rsp_q.beat) begin
      route_owner_q  <= lookup_owner;
      route_entry_q  <= lookup_entry;
      route_demand_q <= lookup_demand;
      route_late_q   <= rsp_late;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat1_expected_q <= 1'b0;
      beat1_id_q       <= '0;
    end else if (rsp_pass && rsp_is_data) begin
      beat1_expected_q <= !rsp_q.beat && !rsp_q.error;
      beat1_id_q       <= rsp_q.id;
    end
  end

  always_comb begin
    fill_o.flit = rsp_q;
    if (rsp_q.beat) begin
      fill_o.owner  = route_owner_q;
      fill_o.entry  = route_entry_q;
      fill_o.demand = route_demand_q;
    end else begin
      fill_o.owner  = lookup_owner;
      fill_o.entry  = lookup_entry;
      fill_o.demand = lookup_demand;
    end
  end

  assign fill_valid_o = rsp_valid_q && rsp_is_data && !rsp_late;

  // The first beat of an MSHR-owned response makes its entry unreclaimable
  always_comb begin
    beat_arrive_o = '0;
    beat_arrive_o.valid = fill_valid_o && fill_ready_i && !rsp_q.beat
                       && (lookup_owner == OWNER_MSHR);
    beat_arrive_o.entry = lookup_entry;
    beat_arrive_o.id = rsp_q.id;
  end

  // A first Data beat keeps its entry from reclaim from the cycle the channel hands it over:
  // the beat taken now, and the beat that waits in the response register for the fill
  always_comb begin
    beat_taken_o       = '0;
    beat_taken_o.valid = rsp_load && (rsp_i.op == RSP_DATA) && !rsp_i.beat;
    beat_taken_o.id    = rsp_i.id;
    beat_held_o        = '0;
    beat_held_o.valid  = rsp_valid_q && rsp_is_data && !rsp_q.beat;
    beat_held_o.id     = rsp_q.id;
  end

  always_comb begin
    data_event         = '0;
    data_event.valid   = rsp_take && rsp_is_data && !rsp_q.beat;
    data_event.id      = rsp_q.id;
    rsp_free           = '0;
    rsp_free.valid     = rsp_frees;
    rsp_free.id        = rsp_q.id;
    retire_event       = '0;
    retire_event.valid = retire_take;
    retire_event.id    = wd_retire_i.id;
    late_event         = '0;
    late_event.valid   = rsp_drop;
    late_event.id      = rsp_q.id;
    late_event.data    = rsp_is_data;
    late_event.first   = rsp_first;
    late_wait          = '0;
    late_wait.valid    = rsp_valid_q && rsp_retired_q && rsp_first;
    late_wait.id       = rsp_q.id;
    wb_ack_o           = '0;
    wb_ack_o.valid     = rsp_take && (rsp_q.op == RSP_WB_ACK);
    wb_ack_o.slot      = wb_idx_t'(rsp_q.id - id_t'(WB_ID_BASE));
    cmo_ack_o          = '0;
    cmo_ack_o.valid    = rsp_take && (rsp_q.op == RSP_CMO_ACK);
    cmo_ack_o.error    = rsp_q.error;
  end

  // ---------------------------------------------------------------------------
  // CompAck queue
  // ---------------------------------------------------------------------------

  logic                 ack_push_valid;
  logic                 ack_push_ready;
  id_t                  ack_push_id;
  logic                 ack_pop_valid;
  logic [ACK_CNT_W-1:0] ack_count;
  logic                 ack_take;

  // A late CompAck goes in ahead of the fill unit's
  assign ack_push_valid = late_ack_valid_q || ack_valid_i;
  assign ack_push_id    = late_ack_valid_q ? late_ack_id_q : ack_id_i;
  assign ack_ready_o    = ack_push_ready && !late_ack_valid_q;

  mdl_fifo #(
      .WIDTH(ID_W),
      .DEPTH(ACK_DEPTH)
  ) u_ack_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ack_push_valid),
      .push_ready_o(ack_push_ready),
      .push_data_i (ack_push_id),
      .pop_valid_o (ack_pop_valid),
      .pop_ready_i (ack_take),
      .pop_data_o  (ack_pop_id),
      .count_o     (ack_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_ack_valid_q <= 1'b0;
      late_ack_id_q    <= '0;
    end else if (rsp_drop && late_ack_due) begin
      late_ack_valid_q <= 1'b1;
      late_ack_id_q    <= rsp_q.id;
    end else if (ack_push_ready) begin
      late_ack_valid_q <= 1'b0;
    end
  end

  always_comb begin
    ack_queued       = '0;
    ack_queued.valid = ack_valid_i && ack_ready_o;
    ack_queued.id    = ack_id_i;
  end

  assign ack_queued_o = ack_queued;

  // ---------------------------------------------------------------------------
  // Request flit
  // ---------------------------------------------------------------------------

  logic                     flit_valid_q;
  req_flit_t                flit_q;
  req_flit_t                flit_d;
  logic                     flit_load;
  logic      [CREDIT_W-1:0] credit_q;
  logic      [CREDIT_W-1:0] credit_d;
  logic                     credit_ok;
  logic                     order_ok;
  logic                     hdr_ok;
  logic                     ack_other_line;
  logic                     ack_hold;
  logic                     beat1_pending_q;
  wb_idx_t                  beat1_slot_q;
  logic                     wb_wants;
  logic                     wb_take;
  logic                     cmo_take;
  logic                     mshr_take;
  logic                     mshr_held;
  logic                     hdr_take;
  logic                     beat_take;

  assign flit_load = !flit_valid_q || req_ready_i;
  assign credit_ok = credit_q != '0;

  // A CompAck can free an ID only when no response frees one, because id_done carries one
  // ID. It also waits while a late response is under way, so that a retired ID's CompAck
  // sees the whole late Data.
  assign ack_hold = rsp_frees || rsp_drop || (beat1_expected_q && route_late_q);
  assign ack_take = flit_load && ack_pop_valid && !ack_hold;

  // A header never overtakes a queued CompAck. It may share the flit with the last one only
  // for another line, so the home node can take the parts of a flit in any order.
  assign wb_wants = wb_hdr_i.valid && !beat1_pending_q;
  assign ack_other_line = wb_wants ? (ack_line != wb_hdr_i.line)
                        : cmo_req_i.valid ? (ack_line != cmo_req_i.line)
                        : (ack_line != mshr_req_i.line);
  assign order_ok = (ack_count == '0) || ((ack_count == ACK_CNT_W'(1)) && ack_take && ack_other_line);

  assign hdr_ok = flit_load && credit_ok && order_ok;
  assign wb_take = hdr_ok && wb_wants;
  assign cmo_take = hdr_ok && !wb_wants && cmo_req_i.valid && free_valid;
  assign mshr_held = cmo_hold_i.valid && (mshr_req_i.line == cmo_hold_i.line);
  assign mshr_take = hdr_ok && !wb_wants && !cmo_req_i.valid && mshr_req_i.valid && free_valid &&
      !mshr_held;
  assign hdr_take = wb_take || cmo_take || mshr_take;
  assign beat_take = flit_load && (beat1_pending_q || wb_take);

  assign wb_hdr_ready_o = wb_take;
  assign cmo_ready_o = cmo_take;
  assign mshr_req_ready_o = mshr_take;

  // Write-back beats are read straight out of the buffer
  assign wb_beat_slot_o = beat1_pending_q ? beat1_slot_q : wb_hdr_i.slot;
  assign wb_beat_sel_o = beat1_pending_q;
  assign wb_beat_take_o = beat_take;

  always_comb begin
    flit_d = '0;
    if (wb_take) begin
      flit_d.hdr_valid = 1'b1;
      flit_d.hdr_id    = id_t'(WB_ID_BASE) + id_t'(wb_hdr_i.slot);
      flit_d.hdr_op    = wb_hdr_clean_i ? REQ_WRITE_CLEAN : REQ_WRITE_BACK;
      flit_d.hdr_line  = wb_hdr_i.line;
    end else if (cmo_take) begin
      flit_d.hdr_valid = 1'b1;
      flit_d.hdr_id    = free_id;
      flit_d.hdr_op    = cmo_req_i.op;
      flit_d.hdr_line  = cmo_req_i.line;
    end else if (mshr_take) begin
      flit_d.hdr_valid = 1'b1;
      flit_d.hdr_id    = free_id;
      flit_d.hdr_op    = mshr_req_i.op;
      flit_d.hdr_line  = mshr_req_i.line;
    end
    if (ack_take && ack_wire) begin
      flit_d.ack_valid = 1'b1;
      flit_d.ack_id    = ack_pop_id;
    end
    if (beat_take) begin
      flit_d.wb_valid  = 1'b1;
      flit_d.wb_id     = id_t'(WB_ID_BASE) + id_t'(wb_beat_slot_o);
      flit_d.wb_beat   = wb_beat_sel_o;
      flit_d.wb_data   = wb_beat_data_i;
      flit_d.wb_poison = wb_beat_poison_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q    <= 1'b0;
      flit_q          <= '0;
      beat1_pending_q <= 1'b0;
      beat1_slot_q    <= '0;
    end else begin
      if (flit_load) begin
        flit_valid_q <= flit_d.hdr_valid || flit_d.ack_valid || flit_d.wb_valid;
        flit_q       <= flit_d;
      end
      if (wb_take) begin
        beat1_pending_q <= 1'b1;
        beat1_slot_q    <= wb_hdr_i.slot;
      end else if (beat_take) begin
        beat1_pending_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = flit_valid_q;
  assign req_o       = flit_q;

  // Credits
  always_comb begin
    credit_d = credit_q;
    if (req_credit_i && !hdr_take) begin
      credit_d = credit_q + 1'b1;
    end else if (!req_credit_i && hdr_take) begin
      credit_d = credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_d;
    end
  end

  // ID allocation and release. A CMO holds its ID like a read, with no entry and no data.
  always_comb begin
    alloc_valid = hdr_take;
    alloc_id    = wb_take ? flit_d.hdr_id : free_id;
    alloc_entry = '0;
    if (wb_take) begin
      alloc_entry.line  = wb_hdr_i.line;
      alloc_entry.owner = OWNER_WB;
    end else if (cmo_take) begin
      alloc_entry.line   = cmo_req_i.line;
      alloc_entry.owner  = OWNER_MSHR;
      alloc_entry.demand = 1'b1;
    end else begin
      alloc_entry.line = mshr_req_i.line;
      alloc_entry.owner = mshr_req_i.owner;
      alloc_entry.entry = mshr_req_i.entry;
      alloc_entry.demand = mshr_req_i.demand;
      alloc_entry.want_unique = mshr_req_i.op == REQ_READ_UNIQUE;
      alloc_entry.read        = (mshr_req_i.op == REQ_READ_SHARED)
                             || (mshr_req_i.op == REQ_READ_UNIQUE)
                             || (mshr_req_i.op == REQ_READ_L2);
    end
  end

  always_comb begin
    req_sent_o       = '0;
    req_sent_o.valid = mshr_take;
    req_sent_o.entry = mshr_req_i.entry;
    req_sent_o.id    = free_id;
    ack_sent         = '0;
    ack_sent.valid   = ack_take;
    ack_sent.id      = ack_pop_id;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `MDL_ASSERT_HANDSHAKE(req_held, req_valid_o, req_ready_i, req_o)
  `MDL_ASSERT_HANDSHAKE(rsp_held, rsp_valid_i, rsp_ready_o, rsp_i)
  `MDL_ASSERT_HANDSHAKE(fill_held, fill_valid_o, fill_ready_i, fill_o.flit)
  `MDL_ASSERT_HANDSHAKE(ack_held, ack_valid_i, ack_ready_o, ack_id_i)
  `MDL_ASSERT_HANDSHAKE(cmo_held, cmo_req_i.valid, cmo_ready_o, cmo_req_i)
  `MDL_ASSERT_HANDSHAKE(retire_held, wd_retire_i.valid, wd_retire_ready_o, wd_retire_i)
  `MDL_ASSERT(header_has_credit, hdr_take |-> credit_ok)
  `MDL_ASSERT(credit_no_overflow, !(req_credit_i && !hdr_take && (credit_q == CREDIT_MAX)))
  `MDL_ASSERT(response_for_outstanding_id, (rsp_take && rsp_first) |-> (lookup_state == ID_SENT))
  `MDL_ASSERT(beat1_follows_beat0, rsp_pass |-> (beat1_expected_q == (rsp_is_data && rsp_q.beat)))
  `MDL_ASSERT(beat1_same_id, (rsp_pass && beat1_expected_q) |-> (rsp_q.id == beat1_id_q))
  `MDL_ASSERT(error_data_single_flit, (rsp_pass && rsp_is_data && rsp_q.error) |-> !rsp_q.beat)
  `MDL_ASSERT(wb_ack_on_wb_id,
              rsp_take |-> ((rsp_q.op == RSP_WB_ACK) == (rsp_q.id >= id_t'(WB_ID_BASE))))
  `MDL_ASSERT(
      data_for_read_owner,
      (rsp_take && rsp_is_data && !rsp_q.beat) |-> ((lookup_owner == OWNER_MSHR) || (lookup_owner == OWNER_UNTRACKED)))
  `MDL_ASSERT(l2_ack_for_l2_owner,
              (rsp_take && (rsp_q.op == RSP_L2_ACK)) |-> (lookup_owner == OWNER_L2))
  `MDL_ASSERT(
      mshr_entry_in_range,
      (mshr_take && (mshr_req_i.owner == OWNER_MSHR)) |-> (32'(mshr_req_i.entry) < MSHR_ENTRIES))
  `MDL_ASSERT(mshr_not_wb_owner, mshr_take |-> (mshr_req_i.owner != OWNER_WB))
  `MDL_ASSERT(mshr_not_write_back, mshr_take |-> (mshr_req_i.op != REQ_WRITE_BACK))
  `MDL_ASSERT(cmo_after_reads,
              cmo_take && cmo_hold_i.valid && (cmo_hold_i.line == cmo_req_i.line) |-> !cmo_busy_o)
  `MDL_ASSERT(cmo_op_is_cmo,
              cmo_take |-> (cmo_req_i.op inside {REQ_CLEAN_SHARED, REQ_CLEAN_INV, REQ_MAKE_INV}))
  `MDL_ASSERT(retire_of_read_id, wd_retire_i.valid |-> (wd_retire_i.id < id_t'(WB_ID_BASE)))
  `MDL_ASSERT(release_of_read_id, wd_release_i.valid |-> (wd_release_i.id < id_t'(WB_ID_BASE)))
  `MDL_ASSERT(made_response_has_error, rsp_made_q |-> (rsp_valid_q && rsp_q.error))
  `MDL_ASSERT(no_response_under_retire, retire_take |-> !rsp_load)
  `MDL_ASSERT(retired_id_not_answered,
              retire_take |-> !(rsp_valid_q && (rsp_q.id == wd_retire_i.id) && rsp_first))
  `MDL_COVER(late_data_dropped, rsp_drop && rsp_is_data && rsp_last)
  `MDL_COVER(late_ack_queued, late_ack_valid_q && ack_push_ready)

endmodule
