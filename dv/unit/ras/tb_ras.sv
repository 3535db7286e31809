// Error unit against a maintenance-lane model, a link model and expected records
module tb_ras #(
    parameter int unsigned NUM_RANDOM = 3000
);

  import mdl_pkg::*;
  import mdl_ras_pkg::*;

  localparam time CLK_PERIOD = 10ns;

  // Register window as the specification gives it
  localparam logic [11:0] ADDR_CNT_CLEAR = 12'h024;
  localparam logic [11:0] ADDR_ERR_INFO = 12'h200;
  localparam logic [11:0] ADDR_ERR_ADDR_LO = 12'h204;
  localparam logic [11:0] ADDR_ERR_ADDR_HI = 12'h208;
  localparam logic [11:0] ADDR_ERR_LEVEL = 12'h20C;
  localparam logic [11:0] ADDR_WD_RELEASE = 12'h210;
  localparam logic [11:0] ADDR_LOST_RELEASE = 12'h214;
  localparam logic [11:0] ADDR_WD_QUAR_LO = 12'h218;
  localparam logic [11:0] ADDR_WD_QUAR_HI = 12'h21C;
  localparam logic [11:0] ADDR_LOST_COUNT = 12'h220;
  localparam logic [11:0] ADDR_ERR_CNT = 12'h240;
  localparam int unsigned CLASSES = 11;
  localparam int unsigned RECORDS = 8;
  localparam int unsigned SCAN_IDS = 56;

  // Classes and units by number
  localparam int C_CE = 0, C_UE = 1, C_UE_CLEAN = 2, C_TAG = 3, C_STATE = 4, C_MSHR = 5;
  localparam int C_RQ = 6, C_LOST = 7, C_RESPONSE = 8, C_WATCHDOG = 9, C_POISON = 10;
  localparam int U_MLANE = 5, U_MSHR = 6, U_RQ = 7, U_LINK = 8, U_WB = 9, U_SNOOP = 10;
  localparam int U_WATCHDOG = 11;

  // Interrupt cause bits, IRQ_STATUS bit minus one
  localparam int I_CE = 0, I_UE = 1, I_PARITY = 2, I_FATAL = 3, I_WATCHDOG = 4, I_RESPONSE = 5;

  logic                                clk;
  logic                                rst_n;
  cfg_t                                cfg;
  ras_data_evt_t  [NUM_CORE_LANES-1:0] data_evt;
  ras_par_evt_t   [NUM_CORE_LANES-1:0] par_evt;
  ras_entry_evt_t                      mshr_par;
  ras_entry_evt_t                      rq_par;
  bank_req_t      [     NUM_BANKS-1:0] bank_req;
  m_req_t                              m_req;
  logic                                m_ready;
  tag_entry_t [NUM_WAYS-1:0]           m_s2_ways;
  m_s3_t                               m_s3;
  victim_t                             victim;
  m_act_t                              m_act;
  ras_scrub_wr_t                       m_scrub;
  logic                                m_scrub_gnt;
  m_done_t                             m_done;
  logic                                req_valid;
  logic                                req_ready;
  req_flit_t                           req_flit;
  logic                                rsp_valid;
  logic                                rsp_ready;
  rsp_flit_t                           rsp_flit;
  logic                                snp_valid;
  logic                                snp_ready;
  snp_flit_t                           snp_flit;
  logic                                srsp_valid;
  logic                                srsp_ready;
  srsp_flit_t                          srsp_flit;
  id_event_t                           wd_retire;
  logic                                wd_retire_ready;
  line_t                               wd_retire_line;
  id_event_t                           wd_release;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic           [    APB_ADDR_W-1:0] paddr;
  logic           [    APB_DATA_W-1:0] pwdata;
  logic           [  APB_DATA_W/8-1:0] pstrb;
  logic                                apb_mapped;
  logic           [    APB_DATA_W-1:0] apb_rdata;
  logic           [     RAS_IRQ_W-1:0] irq_cause;

  mdl_ras u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .data_evt_i       (data_evt),
      .par_evt_i        (par_evt),
      .mshr_par_i       (mshr_par),
      .rq_par_i         (rq_par),
      .bank_req_i       (bank_req),
      .m_req_o          (m_req),
      .m_ready_i        (m_ready),
      .m_s2_ways_i      (m_s2_ways),
      .m_s3_i           (m_s3),
      .victim_i         (victim),
      .m_act_o          (m_act),
      .m_scrub_o        (m_scrub),
      .m_scrub_gnt_i    (m_scrub_gnt),
      .m_done_i         (m_done),
      .wb_repair_line_o (),
      .wb_repair_hit_i  (1'b0),
      .repair_read_i    (1'b0),
      .fill_busy_i      ('0),
      .cmo_line_i       ('0),
      .req_valid_i      (req_valid),
      .req_ready_i      (req_ready),
      .req_i            (req_flit),
      .rsp_valid_i      (rsp_valid),
      .rsp_ready_i      (rsp_ready),
      .rsp_i            (rsp_flit),
      .snp_valid_i      (snp_valid),
      .snp_ready_i      (snp_ready),
      .snp_i            (snp_flit),
      .srsp_valid_i     (srsp_valid),
      .srsp_ready_i     (srsp_ready),
      .srsp_i           (srsp_flit),
      .wd_retire_o      (wd_retire),
      .wd_retire_ready_i(wd_retire_ready),
      .wd_retire_line_i (wd_retire_line),
      .wd_release_o     (wd_release),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .apb_mapped_o     (apb_mapped),
      .apb_rdata_o      (apb_rdata),
      .irq_cause_o      (irq_cause)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  int unsigned errors;
  int unsigned checks;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference encoder, for the check bits of good words
  // ---------------------------------------------------------------------------

  word_t enc_in;
  code_t enc_out;

  mdl_secded_enc u_ref_enc (
      .data_i(enc_in),
      .code_o(enc_out)
  );

  task automatic encode(input word_t data, output code_t code);
    enc_in = data;
    #1;
    code = enc_out;
  endtask

  // ---------------------------------------------------------------------------
  // Maintenance-lane model: one pass at a time, S3 three cycles after entry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    mop_kind_e     kind;
    logic [2:0]    src;
    set_t          set;
    m_act_t        act;
    ras_scrub_wr_t scrub;
  } pass_log_t;

  tag_entry_t  array_q       [64] [NUM_WAYS];
  pass_log_t   passes        [ $];
  int unsigned replays;
  int unsigned ready_percent;
  int unsigned grant_percent;
  logic        lane_busy;
  int unsigned lane_stage;
  m_req_t      lane_pass;
  int unsigned done_wait;
  m_done_t     done_pending;
  line_t       released      [ $];
  logic        probe_valid;
  set_t        probe_set;

  // The pass's tags in S2, which the repair reads a cycle ahead of its S3
  always_comb begin
    m_s2_ways = '0;
    if (lane_busy && lane_stage == 2) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        m_s2_ways[way] = array_q[lane_pass.line[SET_W-1:0]][way];
      end
    end
  end

  always_comb begin
    m_s3 = '0;
    if (lane_busy && lane_stage == 3) begin
      m_s3.valid = 1'b1;
      m_s3.kind  = lane_pass.kind;
      m_s3.src   = lane_pass.src;
      m_s3.line  = lane_pass.line;
      m_s3.set   = lane_pass.line[SET_W-1:0];
      for (int way = 0; way < NUM_WAYS; way++) begin
        m_s3.ways[way] = array_q[lane_pass.line[SET_W-1:0]][way];
      end
    end else if (probe_valid) begin
      // A snoop pass of another owner, seen by the error unit only
      m_s3.valid = 1'b1;
      m_s3.kind  = MOP_SNOOP;
      m_s3.set   = probe_set;
      m_s3.line  = line_t'(probe_set);
      for (int way = 0; way < NUM_WAYS; way++) begin
        m_s3.ways[way] = array_q[probe_set][way];
      end
    end
  end

  logic grant_roll;
  always @(negedge clk) begin
    grant_roll <= ($urandom_range(99) < grant_percent);
    m_ready    <= rst_n && !lane_busy && ($urandom_range(99) < ready_percent);
  end

  assign m_scrub_gnt = m_scrub.valid && grant_roll;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy  <= 1'b0;
      lane_stage <= 0;
      m_done     <= '0;
      done_wait  <= 0;
    end else begin
      m_done <= '0;
      if (done_wait != 0) begin
        done_wait <= done_wait - 1;
        if (done_wait == 1) begin
          m_done    <= done_pending;
          lane_busy <= 1'b0;
        end
      end else if (!lane_busy && m_req.valid && m_ready) begin
        lane_busy  <= 1'b1;
        lane_pass  <= m_req;
        lane_stage <= 1;
      end else if (lane_busy && lane_stage < 3) begin
        lane_stage <= lane_stage + 1;
      end else if (lane_busy && lane_stage == 3) begin
        lane_stage <= 4;
        if (m_act.replay) begin
          replays++;
          lane_busy <= 1'b0;
        end else begin
          pass_log_t entry;
          entry.kind  = lane_pass.kind;
          entry.src   = lane_pass.src;
          entry.set   = m_s3.set;
          entry.act   = m_act;
          entry.scrub = m_scrub;
          passes.push_back(entry);
          if (m_act.tag_wr) begin
            array_q[m_s3.set][m_act.tag_way] <= m_act.tag_val;
          end
          if (m_act.release_line) begin
            released.push_back(m_act.rel_line);
          end
          done_pending.valid <= 1'b1;
          done_pending.kind  <= lane_pass.kind;
          done_pending.src   <= lane_pass.src;
          done_wait          <= m_act.rd_line ? 4 : 1;
        end
      end
    end
  end

  // A scrub write only ever lands in a granted S3
  always @(posedge clk) begin
    if (rst_n && m_scrub.valid) begin
      check(m_s3.valid && m_s3.kind == MOP_SCRUB, "scrub write outside a scrub pass");
    end
  end

  // ---------------------------------------------------------------------------
  // Link model for the watchdog
  // ---------------------------------------------------------------------------

  line_t                       id_line        [64];
  int unsigned                 retire_percent;
  id_event_t                   retired        [ $];
  id_event_t                   releases       [ $];
  logic        [RAS_IRQ_W-1:0] cause_seen;

  assign wd_retire_line = id_line[wd_retire.id];

  always @(negedge clk) begin
    wd_retire_ready <= rst_n && ($urandom_range(99) < retire_percent);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (wd_retire.valid && wd_retire_ready) begin
        retired.push_back(wd_retire);
      end
      if (wd_release.valid) begin
        releases.push_back(wd_release);
      end
      cause_seen <= cause_seen | irq_cause;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  task automatic idle_inputs();
    data_evt   = '0;
    par_evt    = '0;
    mshr_par   = '0;
    rq_par     = '0;
    bank_req   = '0;
    req_valid  = 1'b0;
    req_ready  = 1'b0;
    req_flit   = '0;
    rsp_valid  = 1'b0;
    rsp_ready  = 1'b0;
    rsp_flit   = '0;
    snp_valid  = 1'b0;
    snp_ready  = 1'b0;
    snp_flit   = '0;
    srsp_valid = 1'b0;
    srsp_ready = 1'b0;
    srsp_flit  = '0;
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    idle_inputs();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    cycles(3);
    rst_n = 1'b1;
    cycles(2);
    passes.delete();
    released.delete();
    retired.delete();
    releases.delete();
    replays    = 0;
    cause_seen = '0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic mapped);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pstrb   = '0;
    #1;
    data   = apb_rdata;
    mapped = apb_mapped;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  typedef struct packed {
    logic [3:0]  cls;
    logic [3:0]  unit;
    logic [47:0] addr;
    logic [5:0]  set;
    logic [3:0]  way;
    logic [7:0]  syndrome;
    logic        dirty;
    logic [5:0]  info;
  } record_t;

  task automatic pop_record(output logic valid, output logic overflow, output record_t record);
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    logic        mapped;
    apb_read(ADDR_ERR_INFO, info, mapped);
    apb_read(ADDR_ERR_ADDR_LO, low, mapped);
    apb_read(ADDR_ERR_ADDR_HI, high, mapped);
    valid           = info[0];
    overflow        = info[1];
    record.cls      = info[5:2];
    record.unit     = info[9:6];
    record.way      = info[13:10];
    record.set      = info[19:14];
    record.syndrome = info[27:20];
    record.dirty    = info[28];
    record.addr     = {high[15:0], low};
    record.info     = high[21:16];
  endtask

  function automatic string show(record_t record);
    return $sformatf(
        "class %0d unit %0d addr %h set %0d way %0d syndrome %h dirty %0d info %0d",
        record.cls,
        record.unit,
        record.addr,
        record.set,
        record.way,
        record.syndrome,
        record.dirty,
        record.info
    );
  endfunction

  task automatic expect_record(input record_t expected, input string what);
    logic    valid;
    logic    overflow;
    record_t got;
    pop_record(valid, overflow, got);
    check(valid, {what, ": a record is queued"});
    check(got == expected, $sformatf("%s: got %s, expected %s", what, show(got), show(expected)));
  endtask

  task automatic expect_no_record(input string what);
    logic    valid;
    logic    overflow;
    record_t got;
    pop_record(valid, overflow, got);
    check(!valid, $sformatf("%s: no record expected, got %s", what, show(got)));
  endtask

  task automatic read_counter(input int cls, output logic [31:0] value);
    logic mapped;
    apb_read(ADDR_ERR_CNT + 12'(4 * cls), value, mapped);
  endtask

  task automatic expect_counter(input int cls, input logic [31:0] expected, input string what);
    logic [31:0] value;
    read_counter(cls, value);
    check(value == expected, $sformatf(
          "%s: counter %0d is %0d, expected %0d", what, cls, value, expected));
  endtask

  function automatic paddr_t word_addr(tag_t tag, set_t set, int bank);
    return {tag, set, 3'(bank), 3'b000};
  endfunction

  function automatic row_t row_of(int way, set_t set);
    return row_t'(way * 64 + set);
  endfunction

  function automatic line_state_t state_of(logic valid, logic writable, logic dirty);
    line_state_t state;
    state          = '0;
    state.valid    = valid;
    state.writable = writable;
    state.dirty    = dirty;
    return state;
  endfunction

  task automatic put_way(input set_t set, input int way, input tag_t tag, input line_state_t state,
                         input logic bad_tag, input logic bad_state);
    tag_entry_t entry;
    entry = make_tag_entry(tag, state);
    entry.tag_par ^= bad_tag;
    entry.state_par ^= bad_state;
    array_q[set][way] = entry;
  endtask

  // One data event on a lane for one cycle
  task automatic data_event(input int lane, input paddr_t addr, input int way, input logic dirty,
                            input code_t code);
    data_evt[lane].valid = 1'b1;
    data_evt[lane].paddr = addr;
    data_evt[lane].way   = way_t'(way);
    data_evt[lane].dirty = dirty;
    data_evt[lane].code  = code;
  endtask

  task automatic wait_passes(input int unsigned count, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (passes.size() < count && waited < limit) begin
      cycles(1);
      waited++;
    end
  endtask

  function automatic record_t data_record(int cls, int unit, paddr_t addr, int way,
                                          logic [7:0] syndrome, logic dirty);
    record_t record;
    record          = '0;
    record.cls      = 4'(cls);
    record.unit     = 4'(unit);
    record.addr     = {addr[47:3], 3'b000};
    record.set      = addr[11:6];
    record.way      = 4'(way);
    record.syndrome = syndrome;
    record.dirty    = dirty;
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Correctable words: one record and one scrub per word
  // ---------------------------------------------------------------------------

  task automatic test_scrub();
    code_t good;
    code_t bad;
    paddr_t addr;
    record_t expected;
    logic [7:0] syndrome;
    code_t flipped_check;

    reset_dut();
    encode(64'h0123_4567_89AB_CDEF, good);
    bad  = good ^ (code_t'(1) << 9);
    addr = word_addr(36'hA_BCDE_0123, 6'd5, 2);
    encode(bad[WORD_W-1:0], flipped_check);
    syndrome = flipped_check[CODE_W-1:WORD_W] ^ bad[CODE_W-1:WORD_W];

    // Two lanes on the word at once, then again a cycle later
    data_event(0, addr, 3, 1'b0, bad);
    data_event(2, addr, 3, 1'b0, bad);
    cycles(1);
    idle_inputs();
    data_event(1, addr, 3, 1'b0, bad);
    cycles(1);
    idle_inputs();
    wait_passes(1, 50);
    cycles(10);

    check(passes.size() == 1, $sformatf("one scrub pass, saw %0d", passes.size()));
    if (passes.size() >= 1) begin
      check(passes[0].kind == MOP_SCRUB, "scrub pass kind");
      check(passes[0].scrub.valid, "scrub writes its word");
      check(passes[0].scrub.bank == 3'd2, "scrub bank");
      check(passes[0].scrub.row == row_of(3, 6'd5), "scrub row");
      check(passes[0].scrub.code == good, "scrub writes the corrected code word");
      check(passes[0].act.tag_wr == 1'b0 && passes[0].act.rd_line == 1'b0, "scrub moves nothing");
    end

    expected = data_record(C_CE, 0, addr, 3, syndrome, 1'b0);
    expect_record(expected, "correctable word");
    expect_no_record("merged correctable words");
    expect_counter(C_CE, 1, "correctable count");
    check(cause_seen == 6'b000001, $sformatf("CORRECTABLE cause only, saw %b", cause_seen));
  endtask

  // A bank write to the row after the read drops the scrub
  task automatic test_scrub_overwritten();
    code_t  good;
    code_t  bad;
    paddr_t addr;

    reset_dut();
    encode(64'hFEED_F00D_DEAD_BEEF, good);
    bad  = good ^ (code_t'(1) << 40);
    addr = word_addr(36'h1_2345_6789, 6'd9, 6);

    // Written two cycles after the read: no entry at all
    data_event(4, addr, 7, 1'b1, bad);
    bank_req[6] = '{en: 1'b1, we: 1'b1, row: row_of(7, 6'd9), wdata: good};
    cycles(1);
    idle_inputs();
    cycles(30);
    check(passes.size() == 0, "a word rewritten since its read is not scrubbed");

    // Held in the queue and then written: the pass writes nothing
    ready_percent = 0;
    data_event(3, addr, 7, 1'b1, bad);
    cycles(1);
    idle_inputs();
    cycles(4);
    bank_req[6] = '{en: 1'b1, we: 1'b1, row: row_of(7, 6'd9), wdata: good};
    cycles(1);
    idle_inputs();
    ready_percent = 100;
    cycles(30);
    check(passes.size() <= 1, "at most one pass for a dropped scrub");
    for (int index = 0; index < passes.size(); index++) begin
      check(!passes[index].scrub.valid || passes[index].scrub.skip, "no write over newer data");
    end
    expect_counter(C_CE, 2, "both reads counted");
    ready_percent = 70;
  endtask

  // A lost write slot replays the pass
  task automatic test_scrub_replay();
    code_t  good;
    code_t  bad;
    paddr_t addr;

    reset_dut();
    encode(64'h5555_AAAA_3333_CCCC, good);
    bad = good ^ (code_t'(1) << 70);
    addr = word_addr(36'h0_0000_0042, 6'd63, 0);
    grant_percent = 0;
    data_event(0, addr, 11, 1'b0, bad);
    cycles(1);
    idle_inputs();
    cycles(40);
    check(replays >= 2, $sformatf("scrub replays without a slot, saw %0d", replays));
    check(passes.size() == 0, "no completed pass without a slot");
    grant_percent = 100;
    wait_passes(1, 60);
    check(passes.size() == 1 && passes[0].scrub.valid && passes[0].scrub.code == good,
          "scrub lands once it has its slot");
    grant_percent = 60;
  endtask

  // ---------------------------------------------------------------------------
  // Uncorrectable words
  // ---------------------------------------------------------------------------

  task automatic test_uncorrectable();
    code_t   good;
    code_t   bad;
    code_t   flipped_check;
    paddr_t  addr;
    logic [7:0] syndrome;
    tag_t    tag;

    reset_dut();
    tag = 36'h7_7777_1111;
    encode(64'h1111_2222_3333_4444, good);
    bad  = good ^ (code_t'(3) << 20);
    addr = word_addr(tag, 6'd12, 5);
    encode(bad[WORD_W-1:0], flipped_check);
    syndrome = flipped_check[CODE_W-1:WORD_W] ^ bad[CODE_W-1:WORD_W];

    // Dirty line: every read is recorded, nothing is repaired
    data_event(1, addr, 4, 1'b1, bad);
    cycles(1);
    idle_inputs();
    data_event(1, addr, 4, 1'b1, bad);
    cycles(1);
    idle_inputs();
    cycles(20);
    check(passes.size() == 0, "a dirty line keeps its word");
    expect_record(data_record(C_UE, 1, addr, 4, syndrome, 1'b1), "first uncorrectable read");
    expect_record(data_record(C_UE, 1, addr, 4, syndrome, 1'b1), "second uncorrectable read");

    // Clean line: invalidated once, however often the lane replays
    put_way(6'd12, 4, tag, state_of(1, 1, 0), 1'b0, 1'b0);
    for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
      data_event(2, addr, 4, 1'b0, bad);
      cycles(1);
      idle_inputs();
    end
    wait_passes(1, 50);
    cycles(10);
    check(passes.size() == 1, $sformatf("one repair pass, saw %0d", passes.size()));
    if (passes.size() >= 1) begin
      check(passes[0].kind == MOP_REPAIR && passes[0].act.tag_wr && passes[0].act.tag_way == 4,
            "clean line invalidated");
      check(!passes[0].act.tag_val.state.valid, "invalid after repair");
      check(passes[0].act.release_line && passes[0].act.rel_line == {tag, 6'd12},
            "invalidated line released");
    end
    check(!array_q[12][4].state.valid, "array way invalid");
    expect_record(data_record(C_UE_CLEAN, 2, addr, 4, syndrome, 1'b0), "clean line refetched");
    expect_no_record("one record for the replays");
    expect_counter(C_UE, 2, "uncorrectable count");
    expect_counter(C_UE_CLEAN, 1, "refetch count");
    check(cause_seen == 6'b000010, $sformatf("UNCORRECTABLE cause only, saw %b", cause_seen));

    // A line that turned dirty before the pass is left alone
    put_way(6'd20, 1, tag, state_of(1, 1, 1), 1'b0, 1'b0);
    passes.delete();
    data_event(0, word_addr(tag, 6'd20, 0), 1, 1'b0, bad);
    cycles(1);
    idle_inputs();
    wait_passes(1, 50);
    check(passes.size() == 1 && !passes[0].act.tag_wr && !passes[0].act.release_line,
          "repair skips a line that is now dirty");
    check(array_q[20][1].state.valid, "dirty line kept");
  endtask

  // ---------------------------------------------------------------------------
  // Tag and state parity
  // ---------------------------------------------------------------------------

  function automatic record_t parity_record(int cls, int unit, set_t set, int way);
    record_t record;
    record      = '0;
    record.cls  = 4'(cls);
    record.unit = 4'(unit);
    record.set  = set;
    record.way  = 4'(way);
    return record;
  endfunction

  task automatic test_parity();
    tag_t    tag;
    record_t lost;

    reset_dut();
    tag = 36'hC_0FFE_E000;

    // Clean way with a bad tag, reported by a lane on every replay
    put_way(6'd7, 2, tag, state_of(1, 0, 0), 1'b1, 1'b0);
    for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
      par_evt[1] = '{valid: 1'b1, set: 6'd7, tag_bad: 12'b0000_0000_0100, state_bad: '0};
      cycles(1);
      idle_inputs();
    end
    wait_passes(2, 80);
    cycles(10);
    check(passes.size() == 2, $sformatf("fix pass and check pass, saw %0d", passes.size()));
    check(!array_q[7][2].state.valid, "clean way invalidated");
    check(array_q[7][2].tag_par == tag_parity(array_q[7][2].tag), "tag parity rewritten");
    expect_record(parity_record(C_TAG, 1, 6'd7, 2), "tag parity");
    expect_no_record("replays of one parity error");

    // Dirty way with a bad tag becomes lost
    passes.delete();
    put_way(6'd30, 9, tag, state_of(1, 1, 1), 1'b1, 1'b0);
    par_evt[4] = '{valid: 1'b1, set: 6'd30, tag_bad: 12'b0010_0000_0000, state_bad: '0};
    cycles(1);
    idle_inputs();
    wait_passes(2, 80);
    cycles(10);
    check(array_q[30][9].state == LOST_STATE, "dirty way marked lost");
    check(array_q[30][9].state_par == state_parity(LOST_STATE
          ) && array_q[30][9].tag_par == tag_parity(array_q[30][9].tag),
          "lost way has good parity");
    expect_record(parity_record(C_TAG, 4, 6'd30, 9), "tag parity of the dirty way");
    lost       = '0;
    lost.cls   = 4'(C_LOST);
    lost.unit  = 4'(U_MLANE);
    lost.addr  = {tag, 6'd30, 6'd0};
    lost.set   = 6'd30;
    lost.way   = 4'd9;
    lost.dirty = 1'b1;
    expect_record(lost, "fatal record");
    check(cause_seen[I_FATAL] && cause_seen[I_PARITY], "PARITY and FATAL causes");
    begin
      logic [31:0] count;
      logic        mapped;
      apb_read(ADDR_LOST_COUNT, count, mapped);
      check(count == 1, "one lost way held");

      // Software releases the way
      passes.delete();
      apb_write(ADDR_LOST_RELEASE, 32'h0000_091E, 4'b0011);
      wait_passes(1, 50);
      cycles(5);
      check(passes.size() == 1 && passes[0].act.tag_wr && passes[0].act.tag_way == 9,
            "release pass rewrites the way");
      check(array_q[30][9].state == '0, "released way invalid");
      apb_read(ADDR_LOST_COUNT, count, mapped);
      check(count == 0, "no lost way held after release");
    end

    // Bad state on a dirty way: written back, after a wait for a buffer slot
    passes.delete();
    victim.wb_free = 1'b0;
    put_way(6'd44, 0, tag, state_of(1, 1, 1), 1'b0, 1'b1);
    par_evt[0] = '{valid: 1'b1, set: 6'd44, tag_bad: '0, state_bad: 12'b0000_0000_0001};
    cycles(1);
    idle_inputs();
    cycles(30);
    check(passes.size() == 0 && replays > 0, "write-back waits for a buffer slot");
    victim.wb_free = 1'b1;
    wait_passes(2, 80);
    cycles(10);
    check(
        passes.size() >= 1 && passes[0].act.rd_line && passes[0].act.rd_dest == RD_TO_WB &&
          passes[0].act.rd_slot == victim.wb_slot && passes[0].act.rd_way == 0,
        "bad state written back");
    check(
        passes.size() >= 1 && passes[0].act.release_line && passes[0].act.rel_line == {tag, 6'd44},
        "written-back line released");
    check(!array_q[44][0].state.valid, "way invalid after write-back");
    expect_record(parity_record(C_STATE, 0, 6'd44, 0), "state parity");

    // A parity error seen by the maintenance lane itself, on a snoop pass
    passes.delete();
    put_way(6'd50, 6, tag, state_of(1, 0, 0), 1'b0, 1'b1);
    probe_set   = 6'd50;
    probe_valid = 1'b1;
    cycles(1);
    probe_valid = 1'b0;
    wait_passes(2, 80);
    cycles(5);
    check(array_q[50][6].state == '0 && array_q[50][6].state_par == 1'b0,
          "bad clean state invalidated");
    expect_record(parity_record(C_STATE, U_MLANE, 6'd50, 6), "state parity in the lane");
    expect_no_record("parity records done");
  endtask

  // Six dirty ways lose their tags, two more than the specification's lost-way table holds.
  // Every one is marked lost and reported, and LOST_COUNT stays at the table's size. State
  // errors on lost ways then keep them lost and write nothing back: a lost-bit flip on a way
  // in the table, a check-bit flip on one outside it, and a dirty-bit flip on another outside
  // it, which reads like an invalid way whose lost bit flipped.
  localparam int unsigned LOST_TABLE = 4;
  localparam int unsigned LOST_WAYS = LOST_TABLE + 2;

  function automatic record_t lost_record(tag_t tag, set_t set, int way);
    record_t record;
    record       = '0;
    record.cls   = 4'(C_LOST);
    record.unit  = 4'(U_MLANE);
    record.addr  = {tag, set, 6'd0};
    record.set   = set;
    record.way   = 4'(way);
    record.dirty = 1'b1;
    return record;
  endfunction

  task automatic test_lost_table();
    tag_t        tag;
    logic [31:0] count;
    logic        mapped;

    reset_dut();
    tag = 36'hA_5A5A_0000;

    // Tag errors on dirty ways
    for (int index = 0; index < LOST_WAYS; index++) begin
      set_t set;
      set = set_t'(10 + index);
      passes.delete();
      put_way(set, index, tag + tag_t'(index), state_of(1, 1, 1), 1'b1, 1'b0);
      par_evt[0] = '{valid: 1'b1, set: set, tag_bad: way_mask_t'(1 << index), state_bad: '0};
      cycles(1);
      idle_inputs();
      wait_passes(2, 80);
      cycles(10);
      check(array_q[set][index].state == LOST_STATE, $sformatf("way %0d of set %0d lost", index, set));
      expect_record(parity_record(C_TAG, 0, set, index), $sformatf("tag parity of lost way %0d", index));
      expect_record(lost_record(tag + tag_t'(index), set, index), $sformatf("lost way %0d", index));
    end
    check(cause_seen[I_FATAL], "FATAL cause");
    apb_read(ADDR_LOST_COUNT, count, mapped);
    check(count == LOST_TABLE, $sformatf("LOST_COUNT %0d with %0d ways lost", count, LOST_WAYS));

    // State errors on lost ways
    for (int round = 0; round < 3; round++) begin
      int          index;
      set_t        set;
      line_state_t state;
      index = (round == 0) ? 0 : LOST_TABLE + round - 1;
      set   = set_t'(10 + index);
      state = LOST_STATE;
      if (round == 0) state.lost = 1'b0;
      if (round == 2) state.dirty = 1'b0;
      passes.delete();
      put_way(set, index, tag + tag_t'(index), state, 1'b0, 1'b1);
      par_evt[0] = '{valid: 1'b1, set: set, tag_bad: '0, state_bad: way_mask_t'(1 << index)};
      cycles(1);
      idle_inputs();
      wait_passes(2, 80);
      cycles(10);
      foreach (passes[pass]) begin
        check(!passes[pass].act.rd_line && !passes[pass].act.release_line, $sformatf(
              "lost way %0d written back or released after a state error", index));
      end
      check(array_q[set][index].state == LOST_STATE &&
            array_q[set][index].state_par == state_parity(LOST_STATE), $sformatf(
            "lost way %0d still lost after a state error", index));
      expect_record(parity_record(C_STATE, 0, set, index), $sformatf(
                    "state parity of lost way %0d", index));
      if (round != 0) begin
        expect_record(lost_record(tag + tag_t'(index), set, index), $sformatf(
                      "lost way %0d outside the table reported again", index));
      end
    end
    expect_no_record("state errors on lost ways");

    // Software releases every way
    for (int index = 0; index < LOST_WAYS; index++) begin
      set_t set;
      set = set_t'(10 + index);
      passes.delete();
      apb_write(ADDR_LOST_RELEASE, {20'd0, 4'(index), 2'd0, set}, 4'b0011);
      wait_passes(1, 50);
      cycles(5);
      check(array_q[set][index].state == '0, $sformatf("way %0d of set %0d released", index, set));
    end
    apb_read(ADDR_LOST_COUNT, count, mapped);
    check(count == 0, $sformatf("LOST_COUNT %0d after every release", count));
  endtask

  // ---------------------------------------------------------------------------
  // Entry parity, error responses and poison sent out
  // ---------------------------------------------------------------------------

  task automatic test_link_records();
    record_t expected;
    line_t   line;

    reset_dut();
    line = 42'h123_4567_89AB;

    mshr_par = '{valid: 1'b1, index: 6'd13, line: line};
    cycles(1);
    idle_inputs();
    rq_par = '{valid: 1'b1, index: 6'd30, line: line + 1};
    cycles(1);
    idle_inputs();

    // Error response, then one that the channel did not take
    rsp_valid      = 1'b1;
    rsp_ready      = 1'b1;
    rsp_flit.id    = 6'd17;
    rsp_flit.op    = RSP_DATA;
    rsp_flit.line  = line + 2;
    rsp_flit.error = 1'b1;
    cycles(1);
    rsp_ready = 1'b0;
    cycles(1);
    idle_inputs();

    // Write-back with poison on beat 1 word 2, its header sent earlier
    req_valid          = 1'b1;
    req_ready          = 1'b1;
    req_flit.hdr_valid = 1'b1;
    req_flit.hdr_id    = 6'd58;
    req_flit.hdr_op    = REQ_WRITE_BACK;
    req_flit.hdr_line  = line + 3;
    req_flit.wb_valid  = 1'b1;
    req_flit.wb_id     = 6'd58;
    req_flit.wb_beat   = 1'b0;
    cycles(1);
    idle_inputs();
    req_valid          = 1'b1;
    req_ready          = 1'b1;
    req_flit.wb_valid  = 1'b1;
    req_flit.wb_id     = 6'd58;
    req_flit.wb_beat   = 1'b1;
    req_flit.wb_poison = 4'b0100;
    cycles(1);
    idle_inputs();

    // Snoop with poisoned data on beat 0 word 1
    snp_valid     = 1'b1;
    snp_ready     = 1'b1;
    snp_flit.sid  = 3'd5;
    snp_flit.line = line + 4;
    cycles(1);
    idle_inputs();
    srsp_valid         = 1'b1;
    srsp_ready         = 1'b1;
    srsp_flit.sid      = 3'd5;
    srsp_flit.has_data = 1'b1;
    srsp_flit.poison   = 4'b0010;
    cycles(1);
    idle_inputs();
    cycles(3);

    expected      = '0;
    expected.cls  = 4'(C_MSHR);
    expected.unit = 4'(U_MSHR);
    expected.addr = {line, 6'd0};
    expected.info = 6'd13;
    expect_record(expected, "MSHR entry parity");
    expected.cls  = 4'(C_RQ);
    expected.unit = 4'(U_RQ);
    expected.addr = {line + 42'd1, 6'd0};
    expected.info = 6'd30;
    expect_record(expected, "retry-queue entry parity");
    expected.cls  = 4'(C_RESPONSE);
    expected.unit = 4'(U_LINK);
    expected.addr = {line + 42'd2, 6'd0};
    expected.info = 6'd17;
    expect_record(expected, "error response");
    expected.cls  = 4'(C_POISON);
    expected.unit = 4'(U_WB);
    expected.addr = {line + 42'd3, 3'd6, 3'd0};
    expected.info = 6'd58;
    expect_record(expected, "write-back poison");
    expected.cls  = 4'(C_POISON);
    expected.unit = 4'(U_SNOOP);
    expected.addr = {line + 42'd4, 3'd1, 3'd0};
    expected.info = 6'd5;
    expect_record(expected, "snoop poison");
    expect_no_record("link records done");
    expect_counter(C_RESPONSE, 1, "one error response");
    expect_counter(C_POISON, 2, "two poisoned beats");
    check(cause_seen == 6'b100110, $sformatf(
          "PARITY, UNCORRECTABLE and ERROR_RESPONSE, saw %b", cause_seen));

    // The shared counter clear
    apb_write(ADDR_CNT_CLEAR, 32'h1, 4'b0001);
    expect_counter(C_POISON, 0, "cleared");
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  task automatic send_header(input id_t id, input line_t line);
    id_line[id]        = line;
    req_valid          = 1'b1;
    req_ready          = 1'b1;
    req_flit           = '0;
    req_flit.hdr_valid = 1'b1;
    req_flit.hdr_id    = id;
    req_flit.hdr_op    = REQ_READ_SHARED;
    req_flit.hdr_line  = line;
    cycles(1);
    idle_inputs();
  endtask

  task automatic send_response(input id_t id, input logic beat);
    rsp_valid     = 1'b1;
    rsp_ready     = 1'b1;
    rsp_flit      = '0;
    rsp_flit.id   = id;
    rsp_flit.op   = RSP_DATA;
    rsp_flit.line = id_line[id];
    rsp_flit.beat = beat;
    cycles(1);
    idle_inputs();
  endtask

  task automatic test_watchdog();
    int unsigned        limit;
    int unsigned        sent_at;
    int unsigned        waited;
    logic        [31:0] value;
    logic               mapped;
    record_t            expected;

    reset_dut();
    limit        = 40;
    cfg.wd_limit = 16'(limit);

    // ID 9 answered in time, ID 5 never
    send_header(6'd9, 42'h00A_0000_0009);
    sent_at = 0;
    send_header(6'd5, 42'h00B_0000_0005);
    cycles(10);
    send_response(6'd9, 1'b0);
    send_response(6'd9, 1'b1);
    waited = 12;
    while (retired.size() == 0 && waited < limit + SCAN_IDS + 20) begin
      cycles(1);
      waited++;
    end
    check(retired.size() == 1 && retired[0].id == 6'd5, "the unanswered ID is retired");
    check(waited + 1 >= limit && waited <= limit + SCAN_IDS + 4, $sformatf(
          "retired %0d cycles after its header, limit %0d", waited + 1, limit));
    cycles(SCAN_IDS * 3);
    check(retired.size() == 1, "an answered ID is never retired");
    apb_read(ADDR_WD_QUAR_LO, value, mapped);
    check(value == 32'h20, $sformatf("ID 5 quarantined, saw %h", value));
    check(cause_seen == 6'b010000, $sformatf("WATCHDOG cause only, saw %b", cause_seen));

    expected      = '0;
    expected.cls  = 4'(C_WATCHDOG);
    expected.unit = 4'(U_WATCHDOG);
    expected.addr = {42'h00B_0000_0005, 6'd0};
    expected.info = 6'd5;
    expect_record(expected, "watchdog record");

    // The late response ends the quarantine
    send_response(6'd5, 1'b0);
    send_response(6'd5, 1'b1);
    apb_read(ADDR_WD_QUAR_LO, value, mapped);
    check(value == 0, "late response ends the quarantine");

    // A second ID is released by software
    send_header(6'd40, 42'h00C_0000_0040);
    waited = 0;
    while (retired.size() < 2 && waited < limit + SCAN_IDS + 20) begin
      cycles(1);
      waited++;
    end
    check(retired.size() == 2 && retired[1].id == 6'd40, "second ID retired");
    apb_read(ADDR_WD_QUAR_HI, value, mapped);
    check(value == 32'h100, $sformatf("ID 40 quarantined, saw %h", value));
    apb_write(ADDR_WD_RELEASE, 32'd7, 4'b0001);
    check(releases.size() == 0, "releasing an ID that is not quarantined does nothing");
    apb_write(ADDR_WD_RELEASE, 32'd40, 4'b0001);
    cycles(2);
    check(releases.size() == 1 && releases[0].id == 6'd40, "release sent to the link");
    apb_read(ADDR_WD_QUAR_HI, value, mapped);
    check(value == 0, "released ID leaves quarantine");

    // A limit of zero turns the watchdog off
    cfg.wd_limit = '0;
    send_header(6'd1, 42'h00D_0000_0001);
    cycles(3 * SCAN_IDS);
    check(retired.size() == 2, "no retirement with the watchdog off");
    cfg.wd_limit = 16'd1024;
  endtask

  // ---------------------------------------------------------------------------
  // Random record traffic against a record model
  // ---------------------------------------------------------------------------

  // Sources that record every event, in the unit's priority order
  typedef struct {
    logic    valid;
    record_t record;
  } cand_t;

  task automatic test_random_records();
    record_t     model_queue    [      $];
    logic        model_overflow;
    int unsigned model_count    [CLASSES];
    logic        valid;
    logic        overflow;
    record_t     got;
    code_t       good;
    code_t       bad;
    code_t       flipped_check;

    reset_dut();
    model_overflow = 1'b0;
    foreach (model_count[cls]) model_count[cls] = 0;
    encode(64'hC001_D00D_0000_1234, good);
    bad = good ^ (code_t'(1) << 3) ^ (code_t'(1) << 50);
    encode(bad[WORD_W-1:0], flipped_check);

    for (int round = 0; round < NUM_RANDOM / 50; round++) begin
      for (int step = 0; step < 50; step++) begin
        cand_t cands[$];
        cand_t cand;
        idle_inputs();

        if ($urandom_range(9) == 0) begin
          line_t line;
          line = 42'($urandom()) << 10 | 42'($urandom_range(1023));
          mshr_par = '{valid: 1'b1, index: 6'($urandom_range(23)), line: line};
        end
        if ($urandom_range(9) == 0) begin
          line_t line;
          line   = 42'($urandom());
          rq_par = '{valid: 1'b1, index: 6'($urandom_range(31)), line: line};
        end
        if ($urandom_range(7) == 0) begin
          rsp_valid      = 1'b1;
          rsp_ready      = $urandom_range(1);
          rsp_flit.id    = 6'($urandom_range(55));
          rsp_flit.op    = RSP_L2_ACK;
          rsp_flit.line  = 42'($urandom());
          rsp_flit.error = 1'b1;
        end
        for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
          if ($urandom_range(11) == 0) begin
            paddr_t addr;
            addr = {16'($urandom()), 32'($urandom())};
            data_event(lane, addr, $urandom_range(11), 1'b1, bad);
          end
        end

        // Expected candidates of this cycle, in priority order
        if (mshr_par.valid) begin
          cand.valid = 1'b1;
          cand.record = '0;
          cand.record.cls = 4'(C_MSHR);
          cand.record.unit = 4'(U_MSHR);
          cand.record.addr = {mshr_par.line, 6'd0};
          cand.record.info = mshr_par.index;
          cands.push_back(cand);
        end
        if (rq_par.valid) begin
          cand.valid = 1'b1;
          cand.record = '0;
          cand.record.cls = 4'(C_RQ);
          cand.record.unit = 4'(U_RQ);
          cand.record.addr = {rq_par.line, 6'd0};
          cand.record.info = rq_par.index;
          cands.push_back(cand);
        end
        if (rsp_valid && rsp_ready) begin
          cand.valid = 1'b1;
          cand.record = '0;
          cand.record.cls = 4'(C_RESPONSE);
          cand.record.unit = 4'(U_LINK);
          cand.record.addr = {rsp_flit.line, 6'd0};
          cand.record.info = rsp_flit.id;
          cands.insert(0, cand);
        end
        for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
          if (data_evt[lane].valid) begin
            cand.valid = 1'b1;
            cand.record = data_record(
                C_UE,
                lane,
                data_evt[lane].paddr,
                data_evt[lane].way,
                flipped_check[CODE_W-1:WORD_W] ^ bad[CODE_W-1:WORD_W],
                1'b1
            );
            cands.push_back(cand);
          end
        end

        foreach (cands[index]) model_count[cands[index].record.cls]++;
        if (cands.size() > 0) begin
          if (model_queue.size() < RECORDS) begin
            model_queue.push_back(cands[0].record);
          end else begin
            model_overflow = 1'b1;
          end
          if (cands.size() > 1) begin
            model_overflow = 1'b1;
          end
        end
        cycles(1);
      end
      idle_inputs();
      cycles(2);

      // Drain and compare
      for (int index = 0; index <= RECORDS; index++) begin
        pop_record(valid, overflow, got);
        if (model_queue.size() == 0) begin
          check(!valid, "no record beyond the model's");
          break;
        end
        check(valid, "a record for every model record");
        check(overflow == model_overflow, $sformatf(
              "overflow flag %0d, model %0d", overflow, model_overflow));
        model_overflow = 1'b0;
        check(got == model_queue[0], $sformatf(
              "record: got %s, expected %s", show(got), show(model_queue[0])));
        void'(model_queue.pop_front());
      end
    end

    for (int cls = 0; cls < CLASSES; cls++) begin
      expect_counter(cls, model_count[cls], "random traffic count");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register window
  // ---------------------------------------------------------------------------

  task automatic test_window();
    logic [31:0] value;
    logic        mapped;
    reset_dut();
    apb_read(ADDR_ERR_LEVEL, value, mapped);
    check(mapped && value == 0, "empty record queue");
    apb_read(ADDR_ERR_CNT + 12'(4 * CLASSES), value, mapped);
    check(!mapped, "past the last counter is unmapped");
    apb_read(12'h2FC, value, mapped);
    check(!mapped, "window hole is unmapped");
    apb_read(ADDR_LOST_RELEASE, value, mapped);
    check(mapped && value == 0, "no release pending");
    apb_read(ADDR_ERR_INFO, value, mapped);
    check(mapped && value == 0, "no record");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    errors         = 0;
    checks         = 0;
    probe_valid    = 1'b0;
    probe_set      = '0;
    ready_percent  = 70;
    grant_percent  = 60;
    retire_percent = 50;
    cfg            = '0;
    cfg.wd_limit   = 16'd1024;
    victim         = '0;
    victim.wb_free = 1'b1;
    victim.wb_slot = 3'd3;
    for (int set = 0; set < 64; set++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        array_q[set][way] = make_tag_entry('0, '0);
      end
    end
    foreach (id_line[id]) id_line[id] = '0;

    test_window();
    test_scrub();
    test_scrub_overwritten();
    test_scrub_replay();
    test_uncorrectable();
    test_parity();
    test_lost_table();
    test_link_records();
    test_watchdog();
    test_random_records();

    if (errors == 0) begin
      $display("tb_ras: passed %0d checks", checks);
    end else begin
      $error("tb_ras: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
