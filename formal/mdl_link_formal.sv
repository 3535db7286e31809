// Formal top of the link with models of the home node, the MSHR file, the fill unit and
// the write-back buffer
module mdl_link_formal
  import mdl_pkg::*;
  import mdl_fill_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES = 4,
    parameter  int unsigned HOME_CREDITS = 4,
    localparam int unsigned LINE_SEL_W   = 2,
    localparam int unsigned NUM_LINES    = 2 ** LINE_SEL_W
) (
    input logic clk_i,

    // ID under watch, sampled in the reset cycle
    input id_t watch_id_i,

    // Home node
    input logic req_ready_i,
    input logic credit_fire_i,
    input logic rsp_fire_i,
    input id_t  rsp_id_i,
    input logic rsp_error_i,
    input logic rsp_unique_i,

    // MSHR file
    input logic                       mshr_fire_i,
    input owner_e                     mshr_owner_i,
    input logic                       mshr_unique_i,
    input logic      [LINE_SEL_W-1:0] mshr_line_i,
    input mshr_idx_t                  mshr_entry_i,

    // Fill unit
    input logic fill_ready_i,
    input logic ack_fire_i,
    input id_t  ack_id_i,

    // Write-back buffer
    input logic    wb_fire_i,
    input wb_idx_t wb_slot_i,
    input logic    wb_hold_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Lines differ in PA[12] and the set bit PA[6]
  function automatic line_t line_of_sel(logic [LINE_SEL_W-1:0] sel);
    paddr_t addr;
    addr     = '0;
    addr[12] = sel[1];
    addr[6]  = sel[0];
    return line_of(addr);
  endfunction

  function automatic logic [LINE_SEL_W-1:0] sel_of_line(line_t line);
    return {line[6], line[0]};
  endfunction

  id_t watch_id_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_id_q <= watch_id_i;
    end
  end

  // Device under proof
  logic                             req_valid;
  req_flit_t                        req;
  logic                             req_credit;
  logic                             rsp_valid;
  logic                             rsp_ready;
  rsp_flit_t                        rsp;
  mshr_req_t                        mshr_req;
  logic                             mshr_req_ready;
  req_sent_t                        req_sent;
  req_sent_t                        beat_arrive;
  id_update_t                       id_update;
  line_event_t [NUM_CORE_LANES-1:0] lane_line;
  id_search_t  [NUM_CORE_LANES-1:0] lane_search;
  logic        [            ID_W:0] untracked_cnt;
  logic        [            ID_W:0] free_ids;
  id_event_t                        id_done;
  logic                             fill_valid;
  fill_beat_t                       fill;
  logic                             ack_valid;
  id_t                              ack_id;
  logic                             ack_ready;
  wb_hdr_req_t                      wb_hdr;
  logic                             wb_hdr_ready;
  wb_idx_t                          wb_beat_slot;
  logic                             wb_beat_sel;
  wb_event_t                        wb_ack;

  mdl_link #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .req_valid_o     (req_valid),
      .req_ready_i     (req_ready_i),
      .req_o           (req),
      .req_credit_i    (req_credit),
      .rsp_valid_i     (rsp_valid),
      .rsp_ready_o     (rsp_ready),
      .rsp_i           (rsp),
      .mshr_req_i      (mshr_req),
      .mshr_req_ready_o(mshr_req_ready),
      .req_sent_o      (req_sent),
      .beat_arrive_o   (beat_arrive),
      .id_update_i     (id_update),
      .lane_line_i     (lane_line),
      .lane_search_o   (lane_search),
      .untracked_cnt_o (untracked_cnt),
      .free_ids_o      (free_ids),
      .id_done_o       (id_done),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready_i),
      .fill_o          (fill),
      .ack_valid_i     (ack_valid),
      .ack_id_i        (ack_id),
      .ack_ready_o     (ack_ready),
      .wb_hdr_i        (wb_hdr),
      .wb_hdr_ready_o  (wb_hdr_ready),
      .wb_beat_slot_o  (wb_beat_slot),
      .wb_beat_sel_o   (wb_beat_sel),
      .wb_beat_data_i  ('0),
      .wb_beat_poison_i('0),
      .wb_ack_o        (wb_ack)
  );

  // Owner changes and lane searches are left out. The searches only read the table.
  assign id_update = '0;
  assign lane_line = '0;

  // ---------------------------------------------------------------------------
  // Home node: requests it holds, credits it may still grant, responses
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    HOME_IDLE = 2'd0,
    HOME_OPEN = 2'd1,
    HOME_DATA = 2'd2
  } home_state_e;

  home_state_e [NUM_IDS-1:0] home_q;
  req_op_e     [NUM_IDS-1:0] home_op_q;
  logic        [        3:0] grants_left_q;
  logic                      beat1_due_q;
  id_t                       beat1_id_q;
  logic                      rsp_held_q;
  rsp_flit_t                 rsp_held_flit_q;
  logic                      req_fire;

  assign req_fire   = req_valid && req_ready_i;
  assign req_credit = rst_n && credit_fire_i && (grants_left_q != '0);

  function automatic rsp_op_e response_op(req_op_e op);
    case (op)
      REQ_WRITE_BACK, REQ_WRITE_CLEAN: return RSP_WB_ACK;
      REQ_READ_L2: return RSP_L2_ACK;
      REQ_READ_SHARED, REQ_READ_UNIQUE: return RSP_DATA;
      default: return RSP_CMO_ACK;
    endcase
  endfunction

  // A response waits until it is taken. A data response sends beat 1 right after beat 0.
  always_comb begin
    rsp_valid = 1'b0;
    rsp       = '0;
    if (rsp_held_q) begin
      rsp_valid = 1'b1;
      rsp       = rsp_held_flit_q;
    end else if (beat1_due_q) begin
      rsp_valid        = 1'b1;
      rsp.id           = beat1_id_q;
      rsp.op           = RSP_DATA;
      rsp.beat         = 1'b1;
      rsp.grant_unique = rsp_unique_i;
    end else if (rst_n && rsp_fire_i && (home_q[rsp_id_i] == HOME_OPEN)) begin
      rsp_valid        = 1'b1;
      rsp.id           = rsp_id_i;
      rsp.op           = response_op(home_op_q[rsp_id_i]);
      rsp.error        = rsp_error_i;
      rsp.grant_unique = rsp_unique_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      home_q          <= '{default: HOME_IDLE};
      home_op_q       <= '{default: REQ_READ_SHARED};
      grants_left_q   <= 4'(HOME_CREDITS);
      beat1_due_q     <= 1'b0;
      beat1_id_q      <= '0;
      rsp_held_q      <= 1'b0;
      rsp_held_flit_q <= '0;
    end else begin
      // Credits come back with each header taken
      grants_left_q <= grants_left_q - 4'(req_credit) + 4'(req_fire && req.hdr_valid);

      // CompAck first, then the header of the same flit
      if (req_fire && req.ack_valid) begin
        home_q[req.ack_id] <= HOME_IDLE;
      end
      if (req_fire && req.hdr_valid) begin
        home_q[req.hdr_id]    <= HOME_OPEN;
        home_op_q[req.hdr_id] <= req.hdr_op;
      end

      rsp_held_q      <= rsp_valid && !rsp_ready;
      rsp_held_flit_q <= rsp;
      if (rsp_valid && rsp_ready) begin
        beat1_due_q <= (rsp.op == RSP_DATA) && !rsp.beat && !rsp.error;
        beat1_id_q  <= rsp.id;
        if (!rsp.beat) begin
          home_q[rsp.id] <= (rsp.op == RSP_DATA) ? HOME_DATA : HOME_IDLE;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR file: one read header at a time, never for a line with a read outstanding
  // ---------------------------------------------------------------------------

  logic                      mshr_valid_q;
  mshr_req_t                 mshr_flit_q;
  logic      [NUM_LINES-1:0] line_busy_q;
  id_t       [NUM_LINES-1:0] line_id_q;

  always_comb begin
    mshr_req = '0;
    if (mshr_valid_q) begin
      mshr_req = mshr_flit_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      mshr_valid_q <= 1'b0;
      mshr_flit_q  <= '0;
      line_busy_q  <= '0;
      line_id_q    <= '0;
    end else begin
      if (mshr_valid_q && mshr_req_ready) begin
        mshr_valid_q <= 1'b0;
        line_busy_q[sel_of_line(mshr_flit_q.line)] <= 1'b1;
        line_id_q[sel_of_line(mshr_flit_q.line)] <= req_sent.id;
      end
      if (!mshr_valid_q && rst_n && mshr_fire_i && !line_busy_q[mshr_line_i]) begin
        mshr_valid_q <= 1'b1;
        mshr_flit_q.valid <= 1'b1;
        mshr_flit_q.owner <= (mshr_owner_i == OWNER_WB) ? OWNER_MSHR : mshr_owner_i;
        mshr_flit_q.op     <= (mshr_owner_i == OWNER_L2) ? REQ_READ_L2
                            : (mshr_unique_i ? REQ_READ_UNIQUE : REQ_READ_SHARED);
        mshr_flit_q.line <= line_of_sel(mshr_line_i);
        mshr_flit_q.demand <= mshr_owner_i == OWNER_MSHR;
        mshr_flit_q.entry <= mshr_idx_t'(mshr_entry_i[$clog2(MSHR_ENTRIES)-1:0]);
      end
      // The line is free again once its CompAck is queued or its L2Ack arrives
      for (int sel = 0; sel < NUM_LINES; sel++) begin
        if (line_busy_q[sel] && ack_valid && ack_ready && (ack_id == line_id_q[sel])) begin
          line_busy_q[sel] <= 1'b0;
        end
        if (line_busy_q[sel] && id_done.valid && (id_done.id == line_id_q[sel])) begin
          line_busy_q[sel] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fill unit: one CompAck for each data response, queued after its last flit while the
  // ID waits for it
  // ---------------------------------------------------------------------------

  logic [NUM_IDS-1:0] ack_owed_q;
  logic               ack_valid_q;
  id_t                ack_id_q;

  assign ack_valid = ack_valid_q;
  assign ack_id    = ack_id_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ack_owed_q  <= '0;
      ack_valid_q <= 1'b0;
      ack_id_q    <= '0;
    end else begin
      if (fill_valid && fill_ready_i && (fill.flit.beat || fill.flit.error)) begin
        ack_owed_q[fill.flit.id] <= 1'b1;
      end
      if (ack_valid_q && ack_ready) begin
        ack_valid_q <= 1'b0;
      end
      if ((!ack_valid_q || ack_ready) && ack_fire_i && ack_owed_q[ack_id_i]
          && (u_link.u_ids.state_q[ack_id_i] == ID_DATA)
          && !(ack_valid_q && (ack_id_q == ack_id_i))) begin
        ack_valid_q          <= 1'b1;
        ack_id_q             <= ack_id_i;
        ack_owed_q[ack_id_i] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back buffer: a full slot offers its header until the link takes it
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WB_IDLE = 2'd0,
    WB_FULL = 2'd1,
    WB_SENT = 2'd2
  } wb_state_e;

  wb_state_e [WB_ENTRIES-1:0] wb_q;
  logic                       wb_offer_q;
  wb_idx_t                    wb_offer_slot_q;

  always_comb begin
    wb_hdr       = '0;
    wb_hdr.valid = wb_offer_q;
    wb_hdr.slot  = wb_offer_slot_q;
    wb_hdr.line  = line_of_sel(LINE_SEL_W'(wb_offer_slot_q));
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wb_q            <= '{default: WB_IDLE};
      wb_offer_q      <= 1'b0;
      wb_offer_slot_q <= '0;
    end else begin
      if (rst_n && wb_fire_i && (wb_q[wb_slot_i] == WB_IDLE)) begin
        wb_q[wb_slot_i] <= WB_FULL;
      end
      if (wb_offer_q && wb_hdr_ready) begin
        wb_offer_q            <= 1'b0;
        wb_q[wb_offer_slot_q] <= WB_SENT;
      end else if (wb_offer_q && !wb_hold_i) begin
        // A snoop that takes the data withdraws an offer the link has not taken
        wb_offer_q            <= 1'b0;
        wb_q[wb_offer_slot_q] <= WB_IDLE;
      end else if (!wb_offer_q && (wb_q[wb_slot_i] == WB_FULL)) begin
        wb_offer_q      <= 1'b1;
        wb_offer_slot_q <= wb_slot_i;
      end
      if (wb_ack.valid) begin
        wb_q[wb_ack.slot] <= WB_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties at the ports that the models rely on
  // ---------------------------------------------------------------------------

  mdl_link_props #(
      .ALL_IDS(1'b0)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .watch_id_i      (watch_id_q),
      .req_valid_o     (req_valid),
      .req_ready_i     (req_ready_i),
      .req_o           (req),
      .req_credit_i    (req_credit),
      .rsp_valid_i     (rsp_valid),
      .rsp_ready_o     (rsp_ready),
      .rsp_i           (rsp),
      .wd_release_i    ('0),
      .hdr_take        (u_link.hdr_take),
      .alloc_id        (u_link.alloc_id),
      .rsp_take        (u_link.rsp_take),
      .rsp_q           (u_link.rsp_q),
      .ack_take        (u_link.ack_take),
      .ack_pop_id      (u_link.ack_pop_id),
      .credit_q        (u_link.credit_q),
      .rsp_valid_q     (u_link.rsp_valid_q),
      .rsp_retired_q   (u_link.rsp_retired_q),
      .beat1_expected_q(u_link.beat1_expected_q),
      .route_late_q    (u_link.route_late_q),
      .rsp_beat1_id_q  (u_link.beat1_id_q),
      .late_ack_valid_q(u_link.late_ack_valid_q),
      .late_ack_id_q   (u_link.late_ack_id_q),
      .retired_q       (u_link.u_ids.retired_q)
  );

  mdl_link_ids_props u_ids_props (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .state_q(u_link.u_ids.state_q),
      .table_now(u_link.u_ids.table_now),
      .retired_q(u_link.u_ids.retired_q),
      .late_q(u_link.u_ids.late_q),
      .released_q(u_link.u_ids.released_q),
      .untracked_cnt_o(u_link.u_ids.untracked_cnt_o),
      .free_ids_o(u_link.u_ids.free_ids_o)
  );

  // ---------------------------------------------------------------------------
  // Lemmas that make the properties inductive
  // ---------------------------------------------------------------------------

  localparam int unsigned READ_IDS = WB_ID_BASE;
  localparam int unsigned ACK_DEPTH = 4;

  function automatic logic model_line(line_t line);
    return line == line_of_sel(sel_of_line(line));
  endfunction

  id_state_e [NUM_IDS-1:0] id_state;
  id_entry_t [NUM_IDS-1:0] id_table;
  req_flit_t               flit;
  logic                    flit_valid;

  assign id_state   = u_link.u_ids.state_q;
  assign id_table   = u_link.u_ids.table_now;
  assign flit       = u_link.flit_q;
  assign flit_valid = u_link.flit_valid_q;

  // The MSHR model offers reads only
  logic mshr_request_bad;

  assign mshr_request_bad = mshr_valid_q
      && (!mshr_flit_q.valid
          || !(mshr_flit_q.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})
          || ((mshr_flit_q.op == REQ_READ_L2) != (mshr_flit_q.owner == OWNER_L2))
          || (mshr_flit_q.owner == OWNER_WB));

  // Outstanding reads are the ones the MSHR model holds its line busy for
  logic read_bad;

  always_comb begin
    read_bad = mshr_valid_q &&
        (!model_line(mshr_flit_q.line) || line_busy_q[sel_of_line(mshr_flit_q.line)]);
    // The link reports an ID as done in the cycle after it frees it
    if (id_done.valid && (id_state[id_done.id] != ID_FREE)) begin
      read_bad = 1'b1;
    end
    for (int id = 0; id < READ_IDS; id++) begin
      if (((id_state[id] == ID_SENT) || (id_state[id] == ID_DATA)) && id_table[id].read) begin
        if (!model_line(
                id_table[id].line
            ) || !line_busy_q[sel_of_line(
                id_table[id].line
            )] || (32'(line_id_q[sel_of_line(
                id_table[id].line
            )]) != id)) begin
          read_bad = 1'b1;
        end
      end
    end
  end

  // CompAck queue: in order, distinct, each ID waiting in ID_ACKQ
  logic ack_queue_bad;

  always_comb begin
    logic [1:0] slot;
    logic [1:0] other;
    slot = '0;
    other = '0;
    ack_queue_bad = (u_link.u_ack_fifo.write_ptr_q
                     != 2'(u_link.u_ack_fifo.read_ptr_q + u_link.u_ack_fifo.count_q))
                 || (u_link.u_ack_fifo.count_q > 3'(ACK_DEPTH));
    for (int index = 0; index < ACK_DEPTH; index++) begin
      slot = u_link.u_ack_fifo.read_ptr_q + 2'(index);
      if (32'(u_link.u_ack_fifo.count_q) > index) begin
        if (id_state[u_link.u_ack_fifo.storage_q[slot]] != ID_ACKQ) begin
          ack_queue_bad = 1'b1;
        end
        for (int later = index + 1; later < ACK_DEPTH; later++) begin
          other = u_link.u_ack_fifo.read_ptr_q + 2'(later);
          if ((32'(u_link.u_ack_fifo.count_q) > later)
              && (u_link.u_ack_fifo.storage_q[slot] == u_link.u_ack_fifo.storage_q[other])) begin
            ack_queue_bad = 1'b1;
          end
        end
      end
    end
  end

  // Request flits: valid parts, a WriteBack header with beat 0, beat 1 in the next flit
  logic flit_bad;

  always_comb begin
    flit_bad = flit_valid != (flit.hdr_valid || flit.ack_valid || flit.wb_valid);
    if (flit.hdr_valid && (flit.hdr_op == REQ_WRITE_BACK)) begin
      flit_bad = flit_bad || !flit.wb_valid || flit.wb_beat || (flit.wb_id != flit.hdr_id);
    end
    if (flit.hdr_valid && ((flit.hdr_op == REQ_WRITE_BACK) != (flit.hdr_id >= id_t'(WB_ID_BASE)))) begin
      flit_bad = 1'b1;
    end
    if (flit.hdr_valid && (flit.hdr_op != REQ_WRITE_BACK)
        && !(flit.hdr_op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})) begin
      flit_bad = 1'b1;
    end
    if (flit.wb_valid && (flit.wb_id < id_t'(WB_ID_BASE))) begin
      flit_bad = 1'b1;
    end
    if (flit.wb_valid && !flit.wb_beat) begin
      flit_bad = flit_bad || !flit.hdr_valid || (flit.hdr_op != REQ_WRITE_BACK);
    end
    if (u_link.beat1_pending_q != (flit_valid && flit.wb_valid && !flit.wb_beat)) begin
      flit_bad = 1'b1;
    end
    if (u_link.beat1_pending_q
        && (flit.wb_id != (id_t'(WB_ID_BASE) + id_t'(u_link.beat1_slot_q)))) begin
      flit_bad = 1'b1;
    end
    if (u_props.beat1_due_q != (flit_valid && flit.wb_valid && flit.wb_beat)) begin
      flit_bad = 1'b1;
    end
    if (u_props.beat1_due_q && (u_props.beat1_id_q != flit.wb_id)) begin
      flit_bad = 1'b1;
    end
  end

  // Credits held by the home node, the link and the header in the flit register
  logic credit_bad;

  assign credit_bad = (8'(grants_left_q) + 8'(u_link.credit_q) + 8'(flit_valid && flit.hdr_valid))
                   != 8'(HOME_CREDITS);

  // Life of the watched ID at the home node and in the link
  logic watch_bad;

  always_comb begin
    logic link_live;
    logic answered;
    logic home_live;
    logic first_in_link;
    link_live = u_props.g_watch[0].link_live_q;
    answered = u_props.g_watch[0].answered_q;
    home_live = u_props.g_watch[0].home_live_q;
    first_in_link = u_link.rsp_valid_q && (u_link.rsp_q.id == watch_id_q)
                 && !((u_link.rsp_q.op == RSP_DATA) && u_link.rsp_q.beat);
    watch_bad = link_live != (id_state[watch_id_q] != ID_FREE);
    if (link_live && (answered != (id_state[watch_id_q] inside {ID_DATA, ID_ACKQ}))) begin
      watch_bad = 1'b1;
    end
    if (home_live != (home_q[watch_id_q] != HOME_IDLE)) begin
      watch_bad = 1'b1;
    end
    if (home_live && (id_state[watch_id_q] == ID_FREE)
        && !(flit_valid && flit.ack_valid && (flit.ack_id == watch_id_q))) begin
      watch_bad = 1'b1;
    end
    if ((home_q[watch_id_q] == HOME_OPEN)
        && ((id_state[watch_id_q] != ID_SENT) || first_in_link)) begin
      watch_bad = 1'b1;
    end
    if (first_in_link && ((id_state[watch_id_q] != ID_SENT) || answered)) begin
      watch_bad = 1'b1;
    end
    if (rsp_held_q && !rsp_held_flit_q.beat && (rsp_held_flit_q.id == watch_id_q)
        && (home_q[watch_id_q] != HOME_OPEN)) begin
      watch_bad = 1'b1;
    end
  end

  // Every ID: the home node's view against the link's, with the flits in between
  logic home_bad;

  always_comb begin
    logic link_first;
    logic link_beat1;
    logic held_first;
    logic hdr_in_flit;
    logic ack_in_flit;
    home_bad = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      link_first  = u_link.rsp_valid_q && (32'(u_link.rsp_q.id) == id)
                 && !((u_link.rsp_q.op == RSP_DATA) && u_link.rsp_q.beat);
      link_beat1  = u_link.rsp_valid_q && (32'(u_link.rsp_q.id) == id)
                 && (u_link.rsp_q.op == RSP_DATA) && u_link.rsp_q.beat;
      held_first = rsp_held_q && (32'(rsp_held_flit_q.id) == id) && !rsp_held_flit_q.beat;
      hdr_in_flit = flit_valid && flit.hdr_valid && (32'(flit.hdr_id) == id);
      ack_in_flit = flit_valid && flit.ack_valid && (32'(flit.ack_id) == id);
      case (id_state[id])
        ID_FREE: begin
          home_bad = home_bad || link_first || link_beat1 || hdr_in_flit
                  || (beat1_due_q && (32'(beat1_id_q) == id))
                  || ((home_q[id] != HOME_IDLE) && !((home_q[id] == HOME_DATA) && ack_in_flit));
        end
        ID_SENT: begin
          home_bad = home_bad || link_beat1 || ack_in_flit
                  || ((home_q[id] == HOME_IDLE) && !hdr_in_flit
                      && !(link_first && (u_link.rsp_q.op != RSP_DATA)))
                  || (hdr_in_flit && (link_first || (home_q[id] != HOME_IDLE)))
                  || ((home_q[id] == HOME_OPEN) && (hdr_in_flit || link_first))
                  || ((home_q[id] == HOME_DATA)
                      && !(link_first && (u_link.rsp_q.op == RSP_DATA)));
        end
        default: begin
          home_bad = home_bad || link_first || hdr_in_flit || ack_in_flit
                  || (home_q[id] != HOME_DATA)
                  || ((id_state[id] == ID_ACKQ)
                      && (link_beat1 || (beat1_due_q && (32'(beat1_id_q) == id))));
        end
      endcase

      // A CompAck is owed or waiting only for an ID in ID_DATA whose last flit is in
      if ((ack_owed_q[id] || (ack_valid_q && (32'(ack_id_q) == id)))
          && ((id_state[id] != ID_DATA) || link_beat1
              || (beat1_due_q && (32'(beat1_id_q) == id)))) begin
        home_bad = 1'b1;
      end
      if (ack_owed_q[id] && ack_valid_q && (32'(ack_id_q) == id)) begin
        home_bad = 1'b1;
      end
      if (held_first && ((home_q[id] != HOME_OPEN) || (rsp_held_flit_q.op != response_op(
              home_op_q[id]
          )))) begin
        home_bad = 1'b1;
      end
      if (link_first && (u_link.rsp_q.op != response_op(home_op_q[id]))) begin
        home_bad = 1'b1;
      end
      if (!(home_q[id] inside {HOME_IDLE, HOME_OPEN, HOME_DATA})) begin
        home_bad = 1'b1;
      end

      // Write-back IDs follow their buffer slot and get only a WbAck. Read IDs carry reads.
      if (id >= READ_IDS) begin
        if (!(id_state[id] inside {ID_FREE, ID_SENT})
            || ((id_state[id] == ID_SENT) != (wb_q[id-READ_IDS] == WB_SENT))
            || (home_q[id] == HOME_DATA)
            || (((home_q[id] != HOME_IDLE) || link_first || held_first)
                && (home_op_q[id] != REQ_WRITE_BACK))) begin
          home_bad = 1'b1;
        end
      end else if (((home_q[id] != HOME_IDLE) || link_first || held_first)
                   && !(home_op_q[id] inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})) begin
        home_bad = 1'b1;
      end else if ((home_q[id] == HOME_DATA) && (home_op_q[id] == REQ_READ_L2)) begin
        home_bad = 1'b1;
      end else if ((home_q[id] != HOME_IDLE) && hdr_in_flit) begin
        home_bad = 1'b1;
      end
    end
    if (wb_offer_q && (wb_q[wb_offer_slot_q] != WB_FULL)) begin
      home_bad = 1'b1;
    end
    for (int slot = 0; slot < WB_ENTRIES; slot++) begin
      if (!(wb_q[slot] inside {WB_IDLE, WB_FULL, WB_SENT})) begin
        home_bad = 1'b1;
      end
    end
    if (beat1_due_q && (home_q[beat1_id_q] != HOME_DATA)) begin
      home_bad = 1'b1;
    end

    // Beat 1 is due exactly while beat 0 of a data response without error is the last flit
    // sent, and the link holds at most that beat 0
    if (beat1_due_q && rsp_held_q && !rsp_held_flit_q.beat) begin
      home_bad = 1'b1;
    end
    if (u_link.rsp_valid_q && (u_link.rsp_q.op == RSP_DATA) && !u_link.rsp_q.beat
        && !u_link.rsp_q.error && !(beat1_due_q && (u_link.rsp_q.id == beat1_id_q))) begin
      home_bad = 1'b1;
    end
    if (beat1_due_q && u_link.rsp_valid_q
        && !((u_link.rsp_q.id == beat1_id_q) && (u_link.rsp_q.op == RSP_DATA)
             && !u_link.rsp_q.beat && !u_link.rsp_q.error)) begin
      home_bad = 1'b1;
    end
    if (rsp_held_q && rsp_held_flit_q.beat
        && (!beat1_due_q || (rsp_held_flit_q.id != beat1_id_q)
            || (rsp_held_flit_q.op != RSP_DATA) || rsp_held_flit_q.error)) begin
      home_bad = 1'b1;
    end
    if (u_link.rsp_valid_q && u_link.rsp_q.beat
        && ((u_link.rsp_q.op != RSP_DATA) || u_link.rsp_q.error)) begin
      home_bad = 1'b1;
    end
  end

  // The watchdog ports are left at their defaults, so no ID is ever retired
  logic retire_bad;

  assign retire_bad = u_link.u_ids.retired_q != '0;

  always_comb begin
    if (rst_n) begin
      nothing_retired : assert (!retire_bad);
      home_matches_link : assert (!home_bad);
      mshr_request_legal : assert (!mshr_request_bad);
      reads_held_busy : assert (!read_bad);
      ack_queue_consistent : assert (!ack_queue_bad);
      flit_consistent : assert (!flit_bad);
      credits_conserved : assert (!credit_bad);
      watched_id_consistent : assert (!watch_bad);
    end
  end

endmodule
