// Formal top of the whole cache at 2 sets and 4 MSHR entries, with a core that issues loads
// and stores on eight lines and a home node that answers every request
module mdl_l1d_formal
  import mdl_pkg::*;
#(
    parameter  int unsigned NUM_SETS     = 2,
    parameter  int unsigned MSHR_ENTRIES = 4,
    parameter  int unsigned RQ_ENTRIES   = RQ_ENTRIES_MIN,
    // An accepted load is answered within this many cycles
    parameter  int unsigned ANSWER_LIMIT = 24,
    localparam int unsigned HOME_CREDITS = 4,
    localparam int unsigned LINE_SEL_W   = 3,
    localparam int unsigned NUM_LINES    = 2 ** LINE_SEL_W,
    localparam int unsigned COUNT_TAG_W  = 5,
    localparam int unsigned AGE_W        = 6
) (
    input logic clk_i,

    // Load tag whose answers are counted, sampled in the reset cycle
    input logic [LD_TAG_W-1:0] answer_tag_i,

    // Core
    input logic [NUM_LD_PORTS-1:0]                 ld_valid_i,
    input logic [NUM_LD_PORTS-1:0][LINE_SEL_W-1:0] ld_line_i,
    input logic [NUM_LD_PORTS-1:0][WORD_OFF_W-1:0] ld_word_i,
    input logic [NUM_ST_PORTS-1:0]                 st_valid_i,
    input logic [NUM_ST_PORTS-1:0]                 st_rfo_i,
    input logic [NUM_ST_PORTS-1:0][LINE_SEL_W-1:0] st_line_i,
    input logic [NUM_ST_PORTS-1:0][WORD_OFF_W-1:0] st_word_i,
    input logic [NUM_ST_PORTS-1:0]                 st_restart_i,

    // Home node
    input logic                     req_ready_i,
    input logic                     credit_fire_i,
    input logic                     rsp_fire_i,
    input id_t                      rsp_id_i,
    input logic                     rsp_unique_i,
    input logic                     rsp_error_i,
    input logic                     snp_fire_i,
    input logic    [  SNP_ID_W-1:0] snp_sid_i,
    input snp_op_e                  snp_op_i,
    input logic    [LINE_SEL_W-1:0] snp_line_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  logic [LD_TAG_W-1:0] answer_tag_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      answer_tag_q <= answer_tag_i;
    end
  end

  // Assumption: addresses differ in PA[13:12] and in the set bit PA[6]. PA[11:7] are zero,
  // as they must be at 2 sets, and so are the bits above PA[13].
  function automatic paddr_t addr_of(logic [LINE_SEL_W-1:0] sel, logic [WORD_OFF_W-1:0] word);
    paddr_t addr;
    addr                          = '0;
    addr[13]                      = sel[2];
    addr[12]                      = sel[1];
    addr[6]                       = sel[0];
    addr[LINE_OFF_W-1:WORD_OFF_W] = word;
    return addr;
  endfunction

  function automatic logic [LINE_SEL_W-1:0] sel_of_line(line_t line);
    return {line[7], line[6], line[0]};
  endfunction

  // Ports of the device
  logic       [NUM_LD_PORTS-1:0] ld_req_valid;
  logic       [NUM_LD_PORTS-1:0] ld_req_ready;
  ld_req_t    [NUM_LD_PORTS-1:0] ld_req;
  logic       [NUM_LD_PORTS-1:0] ld_resp_valid;
  ld_resp_t   [NUM_LD_PORTS-1:0] ld_resp;
  logic       [NUM_LD_PORTS-1:0] tlb_req_valid;
  tlb_req_t   [NUM_LD_PORTS-1:0] tlb_req;
  tlb_resp_t  [NUM_LD_PORTS-1:0] tlb_resp;
  logic       [NUM_ST_PORTS-1:0] st_req_valid;
  logic       [NUM_ST_PORTS-1:0] st_req_ready;
  st_req_t    [NUM_ST_PORTS-1:0] st_req;
  logic       [NUM_ST_PORTS-1:0] st_resp_valid;
  st_resp_t   [NUM_ST_PORTS-1:0] st_resp;
  logic                          rel_valid;
  line_t                         rel_line;
  logic                          req_valid;
  req_flit_t                     req;
  logic                          req_credit;
  logic                          rsp_valid;
  logic                          rsp_ready;
  rsp_flit_t                     rsp;
  logic                          snp_valid;
  logic                          snp_ready;
  snp_flit_t                     snp;
  logic                          snp_credit;
  logic                          srsp_valid;
  srsp_flit_t                    srsp;
  logic                          pready;
  logic       [  APB_DATA_W-1:0] prdata;
  logic                          pslverr;
  logic                          irq;

  // Assumption: no register access, so the cache runs in its reset mode (reclaim) with the
  // reset watermark
  mdl_l1d #(
      .NUM_SETS    (NUM_SETS),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .RQ_ENTRIES  (RQ_ENTRIES)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .ld_req_valid_i (ld_req_valid),
      .ld_req_ready_o (ld_req_ready),
      .ld_req_i       (ld_req),
      .ld_resp_valid_o(ld_resp_valid),
      .ld_resp_o      (ld_resp),
      .tlb_req_valid_o(tlb_req_valid),
      .tlb_req_o      (tlb_req),
      .tlb_resp_i     (tlb_resp),
      .st_req_valid_i (st_req_valid),
      .st_req_ready_o (st_req_ready),
      .st_req_i       (st_req),
      .st_resp_valid_o(st_resp_valid),
      .st_resp_o      (st_resp),
      .rel_valid_o    (rel_valid),
      .rel_line_o     (rel_line),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready_i),
      .req_o          (req),
      .req_credit_i   (req_credit),
      .rsp_valid_i    (rsp_valid),
      .rsp_ready_o    (rsp_ready),
      .rsp_i          (rsp),
      .snp_valid_i    (snp_valid),
      .snp_ready_o    (snp_ready),
      .snp_i          (snp),
      .snp_credit_o   (snp_credit),
      .srsp_valid_o   (srsp_valid),
      .srsp_ready_i   (1'b1),
      .srsp_o         (srsp),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        ('0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------------------
  // Core: loads hold until taken and carry a new tag each, stores likewise
  // ---------------------------------------------------------------------------

  // Assumption: loads are 8-byte, and the store ports carry only full 8-byte stores of zero
  // data and RFOs (no AMO, LR, SC or CBO), with any restart bit

  logic    [NUM_LD_PORTS-1:0]                  ld_hold_q;
  ld_req_t [NUM_LD_PORTS-1:0]                  ld_hold_req_q;
  logic    [NUM_LD_PORTS-1:0][COUNT_TAG_W-1:0] ld_count_q;
  logic    [NUM_ST_PORTS-1:0]                  st_hold_q;
  st_req_t [NUM_ST_PORTS-1:0]                  st_hold_req_q;
  logic    [NUM_ST_PORTS-1:0][COUNT_TAG_W-1:0] st_count_q;

  always_comb begin
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      ld_req[port] = '0;
      ld_req[port].tag = LD_TAG_W'(ld_count_q[port]);
      ld_req[port].vaddr = addr_of(ld_line_i[port], ld_word_i[port]);
      ld_req[port].size = SIZE_D;
      ld_req_valid[port] = rst_n && (ld_hold_q[port]
                                  || (ld_valid_i[port] && (ld_count_q[port] != '1)));
      if (ld_hold_q[port]) begin
        ld_req[port] = ld_hold_req_q[port];
      end
    end
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      st_req[port] = '0;
      st_req[port].tag = ST_TAG_W'(st_count_q[port]);
      st_req[port].op = st_rfo_i[port] ? ST_OP_RFO : ST_OP_STORE;
      st_req[port].paddr = addr_of(st_line_i[port], st_word_i[port]);
      st_req[port].data = '0;
      st_req[port].mask = '1;
      st_req[port].restart = st_restart_i[port];
      st_req_valid[port]   = rst_n && (st_hold_q[port]
                                    || (st_valid_i[port] && (st_count_q[port] != '1)));
      if (st_hold_q[port]) begin
        st_req[port] = st_hold_req_q[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ld_hold_q     <= '0;
      ld_hold_req_q <= '0;
      ld_count_q    <= '0;
      st_hold_q     <= '0;
      st_hold_req_q <= '0;
      st_count_q    <= '0;
    end else begin
      for (int port = 0; port < NUM_LD_PORTS; port++) begin
        ld_hold_q[port]     <= ld_req_valid[port] && !ld_req_ready[port];
        ld_hold_req_q[port] <= ld_req[port];
        if (ld_req_valid[port] && ld_req_ready[port]) begin
          ld_count_q[port] <= ld_count_q[port] + 1'b1;
        end
      end
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        st_hold_q[port]     <= st_req_valid[port] && !st_req_ready[port];
        st_hold_req_q[port] <= st_req[port];
        if (st_req_valid[port] && st_req_ready[port]) begin
          st_count_q[port] <= st_count_q[port] + 1'b1;
        end
      end
    end
  end

  // Assumption: the TLB hits in the cycle after each request with the identity mapping
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tlb_resp <= '0;
    end else begin
      for (int port = 0; port < NUM_LD_PORTS; port++) begin
        tlb_resp[port].hit   <= 1'b1;
        tlb_resp[port].fault <= 1'b0;
        tlb_resp[port].ppn   <= tlb_req[port].vpn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Home node
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    HOME_IDLE = 2'd0,
    HOME_OPEN = 2'd1,
    HOME_DATA = 2'd2,
    HOME_BEAT = 2'd3
  } home_state_e;

  home_state_e [     NUM_IDS-1:0]                 home_q;
  req_op_e     [     NUM_IDS-1:0]                 home_op_q;
  logic        [     NUM_IDS-1:0][LINE_SEL_W-1:0] home_line_q;
  logic        [             3:0]                 grants_left_q;
  logic                                           beat1_due_q;
  id_t                                            beat1_id_q;
  logic                                           rsp_held_q;
  rsp_flit_t                                      rsp_held_flit_q;
  logic        [             3:0]                 snp_credits_q;
  logic        [SNPQ_ENTRIES-1:0]                 snp_open_q;
  logic        [SNPQ_ENTRIES-1:0][LINE_SEL_W-1:0] snp_line_q;
  logic                                           req_fire;

  assign req_fire   = req_valid && req_ready_i;
  assign req_credit = rst_n && credit_fire_i && (grants_left_q != '0);

  // Lines with a snoop open, or with data sent and no CompAck back
  logic [NUM_LINES-1:0] line_snooped;
  logic [NUM_LINES-1:0] line_filling;

  always_comb begin
    line_snooped = '0;
    line_filling = '0;
    for (int sid = 0; sid < SNPQ_ENTRIES; sid++) begin
      if (snp_open_q[sid]) begin
        line_snooped[snp_line_q[sid]] = 1'b1;
      end
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      if (home_q[id] == HOME_DATA) begin
        line_filling[home_line_q[id]] = 1'b1;
      end
    end
  end

  // Responses wait until taken and a data response sends beat 1 right after beat 0. A read
  // is answered only while no snoop of its line is open, because the home node serializes
  // a line's transactions. ReadUnique is granted E.
  logic rsp_start;

  assign rsp_start = rst_n && rsp_fire_i && (home_q[rsp_id_i] == HOME_OPEN)
                  && !(home_op_q[rsp_id_i] inside {REQ_READ_SHARED, REQ_READ_UNIQUE}
                       && line_snooped[home_line_q[rsp_id_i]]);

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
      rsp.line         = line_of(addr_of(home_line_q[beat1_id_q], '0));
      rsp.grant_unique = (home_op_q[beat1_id_q] == REQ_READ_UNIQUE) || rsp_unique_i;
    end else if (rsp_start) begin
      rsp_valid = 1'b1;
      rsp.id    = rsp_id_i;
      rsp.line  = line_of(addr_of(home_line_q[rsp_id_i], '0));
      case (home_op_q[rsp_id_i])
        REQ_WRITE_BACK, REQ_WRITE_CLEAN: rsp.op = RSP_WB_ACK;
        REQ_READ_L2: rsp.op = RSP_L2_ACK;
        REQ_READ_SHARED, REQ_READ_UNIQUE: rsp.op = RSP_DATA;
        default: rsp.op = RSP_CMO_ACK;
      endcase
      rsp.error        = rsp_error_i;
      rsp.grant_unique = (home_op_q[rsp_id_i] == REQ_READ_UNIQUE) || rsp_unique_i;
    end
  end

  // A snoop needs a credit and a free snoop ID, and waits for the CompAck of any fill of
  // its line
  always_comb begin
    snp = '0;
    snp.sid = snp_sid_i;
    snp.op = snp_op_i;
    snp.line = line_of(addr_of(snp_line_i, '0));
    snp_valid = rst_n && snp_fire_i && (snp_credits_q != '0) && !snp_open_q[snp_sid_i]
             && !line_filling[snp_line_i];
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      home_q          <= '{default: HOME_IDLE};
      home_op_q       <= '{default: REQ_READ_SHARED};
      home_line_q     <= '0;
      grants_left_q   <= 4'(HOME_CREDITS);
      beat1_due_q     <= 1'b0;
      beat1_id_q      <= '0;
      rsp_held_q      <= 1'b0;
      rsp_held_flit_q <= '0;
      snp_credits_q   <= '0;
      snp_open_q      <= '0;
      snp_line_q      <= '0;
    end else begin
      grants_left_q <= grants_left_q - 4'(req_credit) + 4'(req_fire && req.hdr_valid);

      // CompAck, then the header, then the write-back beat of a flit. A WriteBack is
      // answered only once both beats are in.
      if (req_fire && req.ack_valid) begin
        home_q[req.ack_id] <= HOME_IDLE;
      end
      if (req_fire && req.hdr_valid) begin
        home_q[req.hdr_id]      <= (req.hdr_op == REQ_WRITE_BACK) ? HOME_BEAT : HOME_OPEN;
        home_op_q[req.hdr_id]   <= req.hdr_op;
        home_line_q[req.hdr_id] <= sel_of_line(req.hdr_line);
      end
      if (req_fire && req.wb_valid && req.wb_beat) begin
        home_q[req.wb_id] <= HOME_OPEN;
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

      snp_credits_q <= snp_credits_q + 4'(snp_credit) - 4'(snp_valid && snp_ready);
      if (srsp_valid && (srsp.beat || !srsp.has_data)) begin
        snp_open_q[srsp.sid] <= 1'b0;
      end
      if (snp_valid && snp_ready) begin
        snp_open_q[snp_sid_i] <= 1'b1;
        snp_line_q[snp_sid_i] <= snp_line_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  mdl_arr_props #(
      .NUM_SETS(NUM_SETS)
  ) u_arr_props (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .tag_q  (u_dut.u_arr.tag_q),
      .state_q(u_dut.u_arr.state_q)
  );

  mdl_l1d_props #(
      .ALL_TAGS(1'b0)
  ) u_l1d_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .watch_tag_i    (answer_tag_q),
      .ld_req_valid_i (ld_req_valid),
      .ld_req_ready_o (ld_req_ready),
      .ld_req_i       (ld_req),
      .ld_resp_valid_o(ld_resp_valid),
      .ld_resp_o      (ld_resp)
  );

  // The first load accepted is answered within ANSWER_LIMIT cycles
  logic                    watch_armed_q;
  logic                    watch_open_q;
  logic [      PORT_W-1:0] watch_port_q;
  logic [    LD_TAG_W-1:0] watch_tag_q;
  logic [       AGE_W-1:0] watch_age_q;
  logic [NUM_LD_PORTS-1:0] accepted;
  logic                    first_found;
  logic [      PORT_W-1:0] first_port;

  always_comb begin
    first_found = 1'b0;
    first_port  = '0;
    for (int port = NUM_LD_PORTS - 1; port >= 0; port--) begin
      accepted[port] = ld_req_valid[port] && ld_req_ready[port];
      if (accepted[port]) begin
        first_found = 1'b1;
        first_port  = PORT_W'(port);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed_q <= 1'b0;
      watch_open_q  <= 1'b0;
      watch_port_q  <= '0;
      watch_tag_q   <= '0;
      watch_age_q   <= '0;
    end else begin
      if (watch_open_q && (watch_age_q != '1)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
      if (watch_open_q && ld_resp_valid[watch_port_q]
          && (ld_resp[watch_port_q].tag == watch_tag_q)) begin
        watch_open_q <= 1'b0;
      end
      if (!watch_armed_q && first_found) begin
        watch_armed_q <= 1'b1;
        watch_open_q  <= 1'b1;
        watch_port_q  <= first_port;
        watch_tag_q   <= ld_req[first_port].tag;
        watch_age_q   <= '0;
      end
    end
  end

`ifdef FAIR_HOME
  // Assumptions of the answer check: loads only, and a home node that takes every flit,
  // returns credits at once, answers its lowest open ID in every cycle and sends no snoop
  logic open_found;
  id_t  open_id;

  always_comb begin
    open_found = 1'b0;
    open_id    = '0;
    for (int id = NUM_IDS - 1; id >= 0; id--) begin
      if (home_q[id] == HOME_OPEN) begin
        open_found = 1'b1;
        open_id    = id_t'(id);
      end
    end
  end

  always_comb begin
    fair_core : assume (st_valid_i == '0);
    fair_request : assume (req_ready_i && credit_fire_i && !snp_fire_i);
    fair_response : assume (rsp_fire_i && (!open_found || (rsp_id_i == open_id)));
  end
`endif

  always_comb begin
    if (rst_n) begin
      load_answered_in_time : assert (!(watch_open_q && (32'(watch_age_q) >= ANSWER_LIMIT)));
    end
  end

`ifdef INSTALL_PROBE
  // Reachability probe, used only by hand: fails at the first cycle any way is valid
  logic any_valid;

  always_comb begin
    any_valid = 1'b0;
    for (int set = 0; set < NUM_SETS; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (u_dut.u_arr.state_q[set][way][$bits(line_state_t)]) begin
          any_valid = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      install_probe : assert (!any_valid);
    end
  end
`endif

endmodule
