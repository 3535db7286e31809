// Error unit of the cache: error collection, scrub and repair passes, the
// per-ID watchdog and the error records.
// Lanes, the MSHR file and the retry queue report events, and we watch the link
// channels and the bank writes at the block boundary. Correctable words are
// scrubbed and bad tag entries repaired through the maintenance lane. Records
// and counters are read in our own APB window, which mdl_csr maps.
module mdl_ras
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter int unsigned NUM_SETS = NUM_SETS_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the watchdog limit is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Events
    input ras_data_evt_t  [NUM_CORE_LANES-1:0] data_evt_i,
    input ras_data_evt_t                       m_data_evt_i = '0,
    input word_err_t      [  NUM_LD_PORTS-1:0] fill_evt_i = '0,
    input word_err_t                           fill_merge_evt_i = '0,
    input word_err_t                           wb_evt_i = '0,
    input word_err_t                           snp_evt_i = '0,
    input ras_par_evt_t   [NUM_CORE_LANES-1:0] par_evt_i,
    input ras_entry_evt_t                      mshr_par_i,
    input ras_entry_evt_t                      rq_par_i,
    input bank_req_t      [     NUM_BANKS-1:0] bank_req_i,

    // Maintenance lane. The lane decides hits and PLRU itself, and the
    // write-back buffer's victim is read only for its free slot.
    output m_req_t        m_req_o,
    input  logic          m_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tag_entry_t    [NUM_WAYS-1:0] m_s2_ways_i,
    input  m_s3_t         m_s3_i,
    input  victim_t       victim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output m_act_t        m_act_o,
    output ras_scrub_wr_t m_scrub_o,
    input  logic          m_scrub_gnt_i,
    input  m_done_t       m_done_i,
    output line_t         wb_repair_line_o,
    input  logic          wb_repair_hit_i,
    input  logic          repair_read_i,
    input  line_event_t   [FB_ENTRIES-1:0] fill_busy_i,
    input  line_event_t   cmo_line_i,

    // Link channels as seen at the ports, headers and error flags only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       req_valid_i,
    input logic       req_ready_i,
    input req_flit_t  req_i,
    input logic       rsp_valid_i,
    input logic       rsp_ready_i,
    input rsp_flit_t  rsp_i,
    input logic       snp_valid_i,
    input logic       snp_ready_i,
    input snp_flit_t  snp_i,
    input logic       srsp_valid_i,
    input logic       srsp_ready_i,
    input srsp_flit_t srsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Watchdog retirement and release
    output id_event_t wd_retire_o,
    input  logic      wd_retire_ready_i,
    input  line_t     wd_retire_line_i,
    output id_event_t wd_release_o,

    // APB window, decoded from the block's APB inputs
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    // Fields sit in the two low bytes
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    apb_mapped_o,
    output logic [  APB_DATA_W-1:0] apb_rdata_o,

    output logic [RAS_IRQ_W-1:0] irq_cause_o
);

  `include "mdl_assert.svh"

  // The sequencer's reads through the maintenance lane are the last data source
  localparam int unsigned NUM_LANE_SOURCES = NUM_CORE_LANES + 1;
  localparam int unsigned M_DATA_SOURCE = NUM_CORE_LANES;
  localparam int unsigned NUM_PAR_SOURCES = NUM_CORE_LANES + 1;
  localparam int unsigned M_PAR_SOURCE = NUM_CORE_LANES;
  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);

  // Record candidates, the lowest index wins the record queue
  localparam int unsigned CAND_LOST = 0;
  localparam int unsigned CAND_WATCHDOG = 1;
  localparam int unsigned CAND_RESPONSE = 2;
  localparam int unsigned CAND_MSHR = 3;
  localparam int unsigned CAND_RQ = 4;
  localparam int unsigned CAND_PARITY = 5;
  localparam int unsigned CAND_DATA = CAND_PARITY + NUM_PAR_SOURCES;
  localparam int unsigned CAND_WB_POISON = CAND_DATA + NUM_LANE_SOURCES;
  localparam int unsigned CAND_SNP_POISON = CAND_WB_POISON + 1;
  localparam int unsigned CAND_FILL = CAND_SNP_POISON + 1;
  localparam int unsigned CAND_FILL_MERGE = CAND_FILL + NUM_LD_PORTS;
  localparam int unsigned CAND_WB_WORD = CAND_FILL_MERGE + 1;
  localparam int unsigned CAND_SNP_WORD = CAND_WB_WORD + 1;
  localparam int unsigned NUM_CANDIDATES = CAND_SNP_WORD + 1;

  localparam int unsigned LEVEL_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned LOST_CNT_W = $clog2(LOST_ENTRIES + 1);

  typedef struct packed {
    logic valid;
    id_t id;
    line_t line;
    logic [WORD_OFF_W-1:0] word;
  } link_evt_t;

  typedef struct packed {
    logic valid;
    way_t way;
    set_t set;
    tag_t tag;
  } lost_evt_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(paddr_t addr);
    return addr[LINE_OFF_W+:SET_W] & SET_MASK;
  endfunction

  function automatic ras_record_t link_record(err_class_e cls, err_unit_e unit, link_evt_t event_q);
    ras_record_t record;
    record      = '0;
    record.cls  = cls;
    record.unit = unit;
    record.addr = {event_q.line, event_q.word, 3'b000};
    record.info = INFO_W'(event_q.id);
    return record;
  endfunction

  function automatic ras_record_t word_record(err_unit_e unit, word_err_t event_q);
    ras_record_t record;
    record          = '0;
    record.cls      = event_q.uncorrectable ? ERR_UNCORRECTABLE : ERR_CORRECTABLE;
    record.unit     = unit;
    record.addr     = {event_q.line, event_q.word, 3'b000};
    record.set      = event_q.line[SET_W-1:0] & SET_MASK;
    record.syndrome = event_q.syndrome;
    record.info     = INFO_W'(event_q.id);
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic row_t row_of(way_t way, set_t set);
    return row_t'(way) * row_t'(NUM_SETS) + row_t'(set);
  endfunction

  function automatic logic [1:0] first_word(logic [BEAT_WORDS-1:0] poison);
    logic [1:0] word;
    word = '0;
    for (int index = BEAT_WORDS - 1; index >= 0; index--) begin
      if (poison[index]) begin
        word = 2'(index);
      end
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel monitors
  // ---------------------------------------------------------------------------

  logic      req_fire;
  logic      rsp_fire;
  logic      snp_fire;
  logic      srsp_fire;
  id_event_t sent;
  id_event_t answered;

  assign req_fire  = req_valid_i && req_ready_i;
  assign rsp_fire  = rsp_valid_i && rsp_ready_i;
  assign snp_fire  = snp_valid_i && snp_ready_i;
  assign srsp_fire = srsp_valid_i && srsp_ready_i;

  always_comb begin
    sent           = '0;
    sent.valid     = req_fire && req_i.hdr_valid;
    sent.id        = req_i.hdr_id;
    answered       = '0;
    answered.valid = rsp_fire && !rsp_i.beat;
    answered.id    = rsp_i.id;
  end

  // Lines of the write-back slots and the snoops in flight
  line_t   [  WB_ENTRIES-1:0] wb_line_q;
  line_t   [SNPQ_ENTRIES-1:0] snp_line_q;
  wb_idx_t                    wb_hdr_slot;
  wb_idx_t                    wb_beat_slot;
  logic                       wb_hdr_fire;

  assign wb_hdr_fire  = req_fire && req_i.hdr_valid && (req_i.hdr_id >= id_t'(WB_ID_BASE));
  assign wb_hdr_slot  = wb_idx_t'(req_i.hdr_id - id_t'(WB_ID_BASE));
  assign wb_beat_slot = wb_idx_t'(req_i.wb_id - id_t'(WB_ID_BASE));

  always_ff @(posedge clk_i) begin
    if (wb_hdr_fire) begin
      wb_line_q[wb_hdr_slot] <= req_i.hdr_line;
    end
    if (snp_fire) begin
      snp_line_q[snp_i.sid] <= snp_i.line;
    end
  end

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  ras_data_evt_t  [NUM_LANE_SOURCES-1:0] data_q;
  ras_par_evt_t   [ NUM_PAR_SOURCES-1:0] par_q;
  ras_par_evt_t                          m_par_d;
  ras_entry_evt_t                        mshr_par_q;
  ras_entry_evt_t                        rq_par_q;
  link_evt_t                             rsp_err_q;
  link_evt_t                             rsp_err_d;
  link_evt_t                             wb_poison_q;
  link_evt_t                             wb_poison_d;
  link_evt_t                             snp_poison_q;
  link_evt_t                             snp_poison_d;
  link_evt_t                             retired_q;
  link_evt_t                             retired_d;
  word_err_t      [    NUM_LD_PORTS-1:0] fill_word_q;
  word_err_t                             fill_merge_q;
  word_err_t                             wb_word_q;
  word_err_t                             snp_word_q;
  lost_evt_t                             lost_q;
  lost_evt_t                             lost_d;

  // Our own repair passes are not checked, because they are the repair
  always_comb begin
    m_par_d = '0;
    m_par_d.set = m_s3_i.set;
    m_par_d.tag_bad = tag_parity_bad(m_s3_i.ways);
    m_par_d.state_bad = state_parity_bad(m_s3_i.ways);
    m_par_d.valid     = m_s3_i.valid && (m_s3_i.kind != MOP_REPAIR) &&
        ((m_par_d.tag_bad | m_par_d.state_bad) != '0);
  end

  always_comb begin
    rsp_err_d = '0;
    rsp_err_d.valid = rsp_fire && rsp_i.error;
    rsp_err_d.id = rsp_i.id;
    rsp_err_d.line = rsp_i.line;

    wb_poison_d = '0;
    wb_poison_d.valid = req_fire && req_i.wb_valid && (req_i.wb_poison != '0);
    wb_poison_d.id = req_i.wb_id;
    wb_poison_d.line  = (wb_hdr_fire && (wb_hdr_slot == wb_beat_slot)) ? req_i.hdr_line :
        wb_line_q[wb_beat_slot];
    wb_poison_d.word = {req_i.wb_beat, first_word(req_i.wb_poison)};

    snp_poison_d = '0;
    snp_poison_d.valid = srsp_fire && srsp_i.has_data && (srsp_i.poison != '0);
    snp_poison_d.id = id_t'(srsp_i.sid);
    snp_poison_d.line = snp_line_q[srsp_i.sid];
    snp_poison_d.word = {srsp_i.beat, first_word(srsp_i.poison)};

    retired_d = '0;
    retired_d.valid = wd_retire_o.valid && wd_retire_ready_i;
    retired_d.id = wd_retire_o.id;
    retired_d.line = wd_retire_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q       <= '0;
      par_q        <= '0;
      mshr_par_q   <= '0;
      rq_par_q     <= '0;
      rsp_err_q    <= '0;
      wb_poison_q  <= '0;
      snp_poison_q <= '0;
      retired_q    <= '0;
      lost_q       <= '0;
      fill_word_q  <= '0;
      fill_merge_q <= '0;
      wb_word_q    <= '0;
      snp_word_q   <= '0;
    end else begin
      data_q                    <= {m_data_evt_i, data_evt_i};
      par_q[NUM_CORE_LANES-1:0] <= par_evt_i;
      par_q[M_PAR_SOURCE]       <= m_par_d;
      mshr_par_q                <= mshr_par_i;
      rq_par_q                  <= rq_par_i;
      rsp_err_q                 <= rsp_err_d;
      wb_poison_q               <= wb_poison_d;
      snp_poison_q              <= snp_poison_d;
      retired_q                 <= retired_d;
      lost_q                    <= lost_d;
      fill_word_q               <= fill_evt_i;
      fill_merge_q              <= fill_merge_evt_i;
      wb_word_q                 <= wb_evt_i;
      snp_word_q                <= snp_evt_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Data words
  // ---------------------------------------------------------------------------

  word_t [NUM_LANE_SOURCES-1:0]              corrected;
  logic  [NUM_LANE_SOURCES-1:0][CHECK_W-1:0] syndrome;
  logic  [NUM_LANE_SOURCES-1:0]              correctable;
  logic  [NUM_LANE_SOURCES-1:0]              uncorrectable;
  logic  [NUM_LANE_SOURCES-1:0]              poisoned;
  logic  [NUM_LANE_SOURCES-1:0]              ce_valid;
  logic  [NUM_LANE_SOURCES-1:0]              ue_clean;
  logic  [NUM_LANE_SOURCES-1:0]              ue_kept;
  logic  [NUM_LANE_SOURCES-1:0][ BANK_W-1:0] data_bank;
  row_t  [NUM_LANE_SOURCES-1:0]              data_row;
  set_t  [NUM_LANE_SOURCES-1:0]              data_set;
  way_t  [NUM_LANE_SOURCES-1:0]              data_way;
  tag_t  [NUM_LANE_SOURCES-1:0]              data_tag;
  line_t [NUM_LANE_SOURCES-1:0]              data_line;

  for (genvar source = 0; source < NUM_LANE_SOURCES; source++) begin : g_data
    mdl_secded_dec u_dec (
        .code_i    (data_q[source].code),
        .data_o    (corrected[source]),
        .syndrome_o(syndrome[source]),
        .ce_o      (correctable[source]),
        .ue_o      (uncorrectable[source]),
        .poison_o  (poisoned[source])
    );

    // A raw double-bit error in a clean line is refetched. Poison and dirty
    // lines keep the word and answer ERROR, and so does the sequencer, which
    // holds its line locked.
    assign ce_valid[source] = data_q[source].valid && correctable[source];
    assign ue_clean[source]  = data_q[source].valid && uncorrectable[source] &&
        !poisoned[source] && !data_q[source].dirty && (source != M_DATA_SOURCE);
    assign ue_kept[source] = data_q[source].valid && uncorrectable[source] && !ue_clean[source];
    assign data_bank[source] = bank_of(data_q[source].paddr);
    assign data_set[source] = set_of(data_q[source].paddr);
    assign data_way[source] = data_q[source].way;
    assign data_row[source] = row_of(data_q[source].way, data_set[source]);
    assign data_tag[source] = tag_of(data_q[source].paddr);
    assign data_line[source] = line_of(data_q[source].paddr);
  end

  // ---------------------------------------------------------------------------
  // Scrub and repair queues
  // ---------------------------------------------------------------------------

  logic   [NUM_LANE_SOURCES-1:0] ce_new;
  logic   [NUM_LANE_SOURCES-1:0] ue_new;
  logic   [ NUM_PAR_SOURCES-1:0] par_new;
  logic                          scrub_req_valid;
  logic   [        FB_IDX_W-1:0] scrub_req_src;
  line_t                         scrub_req_line;
  logic                          scrub_take;
  logic                          scrub_replay;
  logic                          repair_req_valid;
  logic   [        FB_IDX_W-1:0] repair_req_src;
  line_t                         repair_req_line;
  logic                          repair_take;
  m_act_t                        repair_act;
  logic                          release_valid;
  set_t                          release_set;
  way_t                          release_way;
  logic                          release_busy;
  logic   [      LOST_CNT_W-1:0] lost_count;

  mdl_ras_scrub #(
      .NUM_SOURCES(NUM_LANE_SOURCES)
  ) u_scrub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ce_valid_i (ce_valid),
      .ce_bank_i  (data_bank),
      .ce_row_i   (data_row),
      .ce_line_i  (data_line),
      .ce_data_i  (corrected),
      .ce_new_o   (ce_new),
      .bank_req_i (bank_req_i),
      .req_valid_o(scrub_req_valid),
      .req_src_o  (scrub_req_src),
      .req_line_o (scrub_req_line),
      .req_take_i (scrub_take),
      .m_s3_i     (m_s3_i),
      .scrub_o    (m_scrub_o),
      .scrub_gnt_i(m_scrub_gnt_i),
      .replay_o   (scrub_replay),
      .m_done_i   (m_done_i)
  );

  mdl_ras_repair #(
      .NUM_PAR_SOURCES(NUM_PAR_SOURCES),
      .NUM_UE_SOURCES (NUM_LANE_SOURCES)
  ) u_repair (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .par_i          (par_q),
      .par_new_o      (par_new),
      .ue_valid_i     (ue_clean),
      .ue_set_i       (data_set),
      .ue_way_i       (data_way),
      .ue_tag_i       (data_tag),
      .ue_new_o       (ue_new),
      .release_valid_i(release_valid),
      .release_set_i  (release_set),
      .release_way_i  (release_way),
      .release_busy_o (release_busy),
      .req_valid_o    (repair_req_valid),
      .req_src_o      (repair_req_src),
      .req_line_o     (repair_req_line),
      .req_take_i     (repair_take),
      .m_s2_ways_i    (m_s2_ways_i),
      .m_s3_i         (m_s3_i),
      .victim_i       (victim_i),
      .act_o          (repair_act),
      .m_done_i       (m_done_i),
      .wb_line_o      (wb_repair_line_o),
      .wb_hit_i       (wb_repair_hit_i),
      .read_busy_i    (repair_read_i),
      .fill_busy_i    (fill_busy_i),
      .cmo_line_i     (cmo_line_i),
      .lost_valid_o   (lost_d.valid),
      .lost_way_o     (lost_d.way),
      .lost_tag_o     (lost_d.tag),
      .lost_count_o   (lost_count)
  );

  assign lost_d.set = m_s3_i.set;

  // ---------------------------------------------------------------------------
  // Maintenance lane
  // ---------------------------------------------------------------------------

  // The request waits in a register, so it holds still until the lane takes it.
  // Repairs go first, because lanes replay on their sets until they are done.
  m_req_t req_q;
  logic   req_load;

  assign req_load    = !req_q.valid || m_ready_i;
  assign repair_take = req_load && repair_req_valid;
  assign scrub_take  = req_load && !repair_req_valid && scrub_req_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (req_load) begin
      req_q.valid <= repair_req_valid || scrub_req_valid;
      req_q.kind  <= repair_req_valid ? MOP_REPAIR : MOP_SCRUB;
      req_q.src   <= repair_req_valid ? repair_req_src : scrub_req_src;
      req_q.line  <= repair_req_valid ? repair_req_line : scrub_req_line;
    end
  end

  assign m_req_o = req_q;

  always_comb begin
    m_act_o = '0;
    if (m_s3_i.valid && (m_s3_i.kind == MOP_REPAIR)) begin
      m_act_o = repair_act;
    end else if (m_s3_i.valid && (m_s3_i.kind == MOP_SCRUB)) begin
      m_act_o.replay = scrub_replay;
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  id_event_t                wd_release_req;
  id_event_t                wd_release_q;
  id_event_t                wd_release_d;
  logic      [READ_IDS-1:0] quarantine;

  mdl_ras_watchdog u_watchdog (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .limit_i       (cfg_i.wd_limit),
      .sent_i        (sent),
      .answered_i    (answered),
      .retire_o      (wd_retire_o),
      .retire_ready_i(wd_retire_ready_i),
      .release_i     (wd_release_req),
      .release_o     (wd_release_o),
      .quarantine_o  (quarantine)
  );

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  logic        [NUM_CANDIDATES-1:0]                 cand_valid;
  ras_record_t [NUM_CANDIDATES-1:0]                 cand;
  logic        [   NUM_CLASSES-1:0][ CNT_INC_W-1:0] count_inc;
  logic        [   NUM_CLASSES-1:0][ CNT_INC_W-1:0] word_inc;
  logic                                             count_clear;
  logic                                             head_valid;
  ras_record_t                                      head;
  logic                                             pop;
  logic                                             overflow;
  logic        [       LEVEL_W-1:0]                 level;
  logic        [   NUM_CLASSES-1:0][APB_DATA_W-1:0] counter;

  always_comb begin
    cand_valid                = '0;
    cand                      = '0;

    cand_valid[CAND_LOST]     = lost_q.valid;
    cand[CAND_LOST].cls       = ERR_LOST_WAY;
    cand[CAND_LOST].unit      = UNIT_MLANE;
    cand[CAND_LOST].addr      = {lost_q.tag, lost_q.set, LINE_OFF_W'(0)};
    cand[CAND_LOST].set       = lost_q.set;
    cand[CAND_LOST].way       = lost_q.way;
    cand[CAND_LOST].dirty     = 1'b1;

    cand_valid[CAND_WATCHDOG] = retired_q.valid;
    cand[CAND_WATCHDOG]       = link_record(ERR_WATCHDOG, UNIT_WATCHDOG, retired_q);
    cand_valid[CAND_RESPONSE] = rsp_err_q.valid;
    cand[CAND_RESPONSE]       = link_record(ERR_RESPONSE, UNIT_LINK, rsp_err_q);

    cand_valid[CAND_MSHR]     = mshr_par_q.valid;
    cand[CAND_MSHR].cls       = ERR_MSHR_PARITY;
    cand[CAND_MSHR].unit      = UNIT_MSHR;
    cand[CAND_MSHR].addr      = {mshr_par_q.line, LINE_OFF_W'(0)};
    cand[CAND_MSHR].info      = mshr_par_q.index;
    cand_valid[CAND_RQ]       = rq_par_q.valid;
    cand[CAND_RQ].cls         = ERR_RQ_PARITY;
    cand[CAND_RQ].unit        = UNIT_RQ;
    cand[CAND_RQ].addr        = {rq_par_q.line, LINE_OFF_W'(0)};
    cand[CAND_RQ].info        = rq_par_q.index;

    // Parity is recorded once per repair entry, with the lowest bad way
    for (int source = 0; source < NUM_PAR_SOURCES; source++) begin
      cand_valid[CAND_PARITY+source] = par_new[source];
      cand[CAND_PARITY+source].cls = (par_q[source].tag_bad != '0) ? ERR_TAG_PARITY :
          ERR_STATE_PARITY;
      cand[CAND_PARITY+source].unit = err_unit_e'(source);
      cand[CAND_PARITY+source].set = par_q[source].set;
      cand[CAND_PARITY+source].way = first_way(par_q[source].tag_bad | par_q[source].state_bad);
    end

    // A kept uncorrectable word is recorded at every read, the others once
    for (int source = 0; source < NUM_LANE_SOURCES; source++) begin
      cand_valid[CAND_DATA+source] = ue_kept[source] || ue_new[source] || ce_new[source];
      cand[CAND_DATA+source].cls = ue_kept[source] ? ERR_UNCORRECTABLE :
          (ue_new[source] ? ERR_UE_CLEAN : ERR_CORRECTABLE);
      cand[CAND_DATA+source].unit = err_unit_e'(source);
      cand[CAND_DATA+source].addr = {data_q[source].paddr[PA_W-1:WORD_OFF_W], 3'b000};
      cand[CAND_DATA+source].set = data_set[source];
      cand[CAND_DATA+source].way = data_way[source];
      cand[CAND_DATA+source].syndrome = syndrome[source];
      cand[CAND_DATA+source].dirty = data_q[source].dirty;
    end

    cand_valid[CAND_WB_POISON]  = wb_poison_q.valid;
    cand[CAND_WB_POISON]        = link_record(ERR_POISON_OUT, UNIT_WB, wb_poison_q);
    cand_valid[CAND_SNP_POISON] = snp_poison_q.valid;
    cand[CAND_SNP_POISON]       = link_record(ERR_POISON_OUT, UNIT_SNOOP, snp_poison_q);

    // Words corrected or found bad outside the banks
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      cand_valid[CAND_FILL+lane] = fill_word_q[lane].valid;
      cand[CAND_FILL+lane]       = word_record(UNIT_FILL, fill_word_q[lane]);
    end
    cand_valid[CAND_FILL_MERGE] = fill_merge_q.valid;
    cand[CAND_FILL_MERGE]       = word_record(UNIT_FILL, fill_merge_q);
    cand_valid[CAND_WB_WORD]  = wb_word_q.valid;
    cand[CAND_WB_WORD]        = word_record(UNIT_WB, wb_word_q);
    cand_valid[CAND_SNP_WORD] = snp_word_q.valid;
    cand[CAND_SNP_WORD]       = word_record(UNIT_SNOOP, snp_word_q);
  end

  // Words seen outside the banks are counted apart, so their sum stays off the path of the
  // bank decoders
  always_comb begin
    count_inc = '0;
    word_inc  = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int index = 0; index < CAND_FILL; index++) begin
        if (cand_valid[index] && (cand[index].cls == err_class_e'(cls))) begin
          count_inc[cls] = count_inc[cls] + CNT_INC_W'(1);
        end
      end
      for (int index = CAND_FILL; index < NUM_CANDIDATES; index++) begin
        if (cand_valid[index] && (cand[index].cls == err_class_e'(cls))) begin
          word_inc[cls] = word_inc[cls] + CNT_INC_W'(1);
        end
      end
    end
  end

  mdl_ras_records #(
      .NUM_CANDIDATES(NUM_CANDIDATES)
  ) u_records (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cand_valid_i (cand_valid),
      .cand_i       (cand),
      .count_inc_i  (count_inc),
      .word_inc_i   (word_inc),
      .count_clear_i(count_clear),
      .head_valid_o (head_valid),
      .head_o       (head),
      .pop_i        (pop),
      .overflow_o   (overflow),
      .level_o      (level),
      .counter_o    (counter),
      .cause_o      (irq_cause_o)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  typedef logic [APB_DATA_W-1:0] data_t;

  localparam logic [APB_ADDR_W-1:0] CNT_END = REG_ERR_CNT_BASE + APB_ADDR_W'(4 * NUM_CLASSES);
  localparam int unsigned CNT_IDX_W = $clog2(NUM_CLASSES);

  logic                  setup;
  logic                  access_write;
  logic                  sel_counter;
  logic  [CNT_IDX_W-1:0] cnt_index;
  data_t                 counter_read;
  data_t                 info_read;
  logic                  pop_armed_q;

  assign setup = psel_i && !penable_i;
  assign access_write = psel_i && penable_i && pwrite_i;
  assign sel_counter  = (paddr_i >= REG_ERR_CNT_BASE) && (paddr_i < CNT_END) &&
      (paddr_i[1:0] == 2'b00);
  assign cnt_index = CNT_IDX_W'((paddr_i - REG_ERR_CNT_BASE) >> 2);

  always_comb begin
    counter_read = '0;
    for (int index = 0; index < NUM_CLASSES; index++) begin
      if (cnt_index == CNT_IDX_W'(index)) begin
        counter_read = counter[index];
      end
    end
  end

  // A release still on its way to the watchdog already reads as done
  logic [READ_IDS-1:0] quarantine_read;

  always_comb begin
    quarantine_read = quarantine;
    for (int id = 0; id < READ_IDS; id++) begin
      if (wd_release_q.valid && (wd_release_q.id == id_t'(id))) begin
        quarantine_read[id] = 1'b0;
      end
    end
  end

  // ERR_INFO fields
  always_comb begin
    info_read    = '0;
    info_read[0] = head_valid;
    info_read[1] = overflow;
    if (head_valid) begin
      info_read[5:2]   = head.cls;
      info_read[9:6]   = head.unit;
      info_read[13:10] = head.way;
      info_read[19:14] = head.set;
      info_read[27:20] = head.syndrome;
      info_read[28]    = head.dirty;
    end
  end

  always_comb begin
    apb_mapped_o = 1'b1;
    apb_rdata_o  = '0;
    case (paddr_i)
      REG_ERR_INFO:         apb_rdata_o = info_read;
      REG_ERR_ADDR_LO:      apb_rdata_o = head_valid ? head.addr[31:0] : '0;
      REG_ERR_ADDR_HI: begin
        if (head_valid) begin
          apb_rdata_o[15:0]  = head.addr[PA_W-1:32];
          apb_rdata_o[21:16] = head.info;
        end
      end
      REG_ERR_LEVEL:        apb_rdata_o = data_t'(level);
      REG_WD_RELEASE:       apb_rdata_o = '0;
      REG_LOST_RELEASE:     apb_rdata_o = {release_busy, 31'b0};
      REG_WD_QUARANTINE_LO: apb_rdata_o = quarantine_read[31:0];
      REG_WD_QUARANTINE_HI: apb_rdata_o = data_t'(quarantine_read[READ_IDS-1:32]);
      REG_LOST_COUNT:       apb_rdata_o = data_t'(lost_count);
      default: begin
        apb_mapped_o = sel_counter;
        apb_rdata_o  = sel_counter ? counter_read : '0;
      end
    endcase
  end

  // A read of ERR_ADDR_HI pops the record it returned. The record is judged in
  // the setup phase, when the register block samples the read data.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_armed_q <= 1'b0;
    end else begin
      pop_armed_q <= setup && !pwrite_i && (paddr_i == REG_ERR_ADDR_HI) && head_valid;
    end
  end

  assign pop = pop_armed_q && psel_i && penable_i;

  // Releases and the shared counter clear
  assign count_clear = access_write && (paddr_i == REG_CNT_CLEAR) && pstrb_i[0] && pwdata_i[0];

  // A release reaches the watchdog a cycle after the APB write, which keeps the
  // address decode off the per-ID quarantine update
  always_comb begin
    wd_release_d       = '0;
    wd_release_d.valid = access_write && (paddr_i == REG_WD_RELEASE) && pstrb_i[0];
    wd_release_d.id    = pwdata_i[ID_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_release_q <= '0;
    end else begin
      wd_release_q <= wd_release_d;
    end
  end

  assign wd_release_req = wd_release_q;

  assign release_set = pwdata_i[SET_W-1:0] & SET_MASK;
  assign release_way = pstrb_i[1] ? pwdata_i[8+:WAY_W] : '0;
  assign release_valid = access_write && (paddr_i == REG_LOST_RELEASE) && pstrb_i[0] &&
      (release_way < way_t'(NUM_WAYS));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT_HANDSHAKE(m_req_hs, m_req_o.valid, m_ready_i, m_req_o)
  `MDL_ASSERT(one_take, !(repair_take && scrub_take))
  `MDL_ASSERT(scrub_write_granted, m_scrub_gnt_i |-> m_scrub_o.valid)
  `MDL_ASSERT(scrub_write_in_scrub_pass,
              m_scrub_o.valid |-> m_s3_i.valid && m_s3_i.kind == MOP_SCRUB)
  for (genvar source = 0; source < NUM_LANE_SOURCES; source++) begin : g_evt_check
    `MDL_ASSERT(data_event_has_error,
                data_q[source].valid |-> correctable[source] || uncorrectable[source])
    `MDL_ASSERT(data_way_in_range, data_q[source].valid |-> data_q[source].way < way_t'(NUM_WAYS))
  end
  for (genvar source = 0; source < NUM_CORE_LANES; source++) begin : g_par_check
    `MDL_ASSERT(
        parity_event_has_way,
        par_evt_i[source].valid |-> (par_evt_i[source].tag_bad | par_evt_i[source].state_bad) != '0)
  end
`endif

endmodule
