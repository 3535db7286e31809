// Snoop queue and write-back buffer against a maintenance-lane model and the answer rules
module tb_snp;

  import mdl_pkg::*;
  import mdl_secded_pkg::*;
  import mdl_ras_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned TEST_SET = 13;
  localparam int unsigned ANSWER_LIMIT = 400;

  logic                             clk;
  logic                             rst_n;
  int                               cycle;
  int unsigned                      errors;
  int unsigned                      checks;

  // Snoop channels
  logic                             snp_valid;
  logic                             snp_ready;
  snp_flit_t                        snp_flit;
  logic                             snp_credit;
  logic                             srsp_valid;
  logic                             srsp_ready;
  srsp_flit_t                       srsp;

  // Maintenance lane
  m_req_t                           m_req;
  logic                             m_ready;
  m_s3_t                            m_s3;
  m_act_t                           m_act;
  m_done_t                          m_done;
  line_rd_t    [     NUM_BANKS-1:0] line_rd;
  line_rd_t    [     NUM_BANKS-1:0] lane_rd;
  line_rd_t    [     NUM_BANKS-1:0] fill_rd;
  logic                             pending;

  // Write-back buffer
  victim_t                          victim;
  wb_alloc_t                        alloc;
  wb_event_t                        clean;
  logic        [NUM_CORE_LANES-1:0] lane_hit;
  logic                             wb_snp_hit;
  wb_idx_t                          wb_snp_slot;
  logic                             wb_snp_sent;
  wb_idx_t                          wb_snp_rd_slot;
  code_t       [WORDS_PER_LINE-1:0] wb_snp_rd_data;
  wb_event_t                        wb_snp_mark;
  wb_hdr_req_t                      hdr;
  logic                             hdr_clean;
  logic                             hdr_ready;
  wb_idx_t                          beat_slot;
  logic                             beat_sel;
  logic        [        BEAT_W-1:0] beat_data;
  logic        [    BEAT_WORDS-1:0] beat_poison;
  wb_event_t                        wb_ack;
  line_event_t                      wb_release;
  line_t                            amo_line;
  logic                             amo_hit;

  mdl_snp u_snp (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .snp_valid_i (snp_valid),
      .snp_ready_o (snp_ready),
      .snp_i       (snp_flit),
      .snp_credit_o(snp_credit),
      .srsp_valid_o(srsp_valid),
      .srsp_ready_i(srsp_ready),
      .srsp_o      (srsp),
      .m_req_o     (m_req),
      .m_ready_i   (m_ready),
      .m_s3_i      (m_s3),
      .m_act_o     (m_act),
      .m_done_i    (m_done),
      .line_rd_i   (line_rd),
      .pending_o   (pending),
      .wb_hit_i    (wb_snp_hit),
      .wb_slot_i   (wb_snp_slot),
      .wb_sent_i   (wb_snp_sent),
      .wb_rd_slot_o(wb_snp_rd_slot),
      .wb_rd_data_i(wb_snp_rd_data),
      .wb_mark_o   (wb_snp_mark)
  );

  mdl_wb u_wb (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .m_s3_i       (m_s3),
      .busy_ways_i  ('0),
      .victim_o     (victim),
      .alloc_i      (alloc),
      .clean_i      (clean),
      .line_rd_i    (line_rd),
      .lane_line_i  ('0),
      .lane_hit_o   (lane_hit),
      .snp_hit_o    (wb_snp_hit),
      .snp_slot_o   (wb_snp_slot),
      .snp_sent_o   (wb_snp_sent),
      .snp_rd_slot_i(wb_snp_rd_slot),
      .snp_rd_data_o(wb_snp_rd_data),
      .snp_mark_i   (wb_snp_mark),
      .hdr_o        (hdr),
      .hdr_clean_o  (hdr_clean),
      .hdr_ready_i  (hdr_ready),
      .beat_slot_i  (beat_slot),
      .beat_sel_i   (beat_sel),
      .beat_data_o  (beat_data),
      .beat_poison_o(beat_poison),
      .ack_i        (wb_ack),
      .release_o    (wb_release),
      .amo_line_i   (amo_line),
      .amo_hit_o    (amo_hit)
  );

  // Victim words come from the bench, snoop reads from the lane model
  assign line_rd = fill_rd[0].valid ? fill_rd : lane_rd;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  function automatic code_t encode(word_t data);
    code_t code;
    code[WORD_W-1:0] = data;
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      code[WORD_W+row] = ^(data & HSIAO_ROWS[row]);
    end
    return code;
  endfunction

  function automatic line_t line_at(tag_t tag);
    return {tag, set_t'(TEST_SET)};
  endfunction

  // ---------------------------------------------------------------------------
  // Array model of the test set, and the maintenance lane. One pass is in the lane at a
  // time, which is what the lane does for passes of one set. Snoops go ahead of repairs.
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                valid;
    mop_kind_e           kind;
    logic [FB_IDX_W-1:0] src;
    line_t               line;
  } pass_t;

  tag_entry_t [NUM_WAYS-1:0]                     ways;
  word_t      [NUM_WAYS-1:0][WORDS_PER_LINE-1:0] way_data;
  logic       [NUM_WAYS-1:0][WORDS_PER_LINE-1:0] way_poison;

  pass_t                                         s1;
  pass_t                                         s2;
  pass_t                                         s3;
  pass_t                                         s4;
  m_act_t                                        s4_act;
  logic                                          move_pending;
  logic                                          move_done;
  m_done_t                                       move_pass;
  logic                                          repair_want;
  int                                            repair_passes;
  int                                            snoop_passes;
  line_t                                         releases      [$];

  assign m_ready = !(s1.valid || s2.valid || s3.valid || s4.valid || move_pending || move_done);

  always_comb begin
    m_s3       = '0;
    m_s3.valid = s3.valid;
    m_s3.kind  = s3.kind;
    m_s3.src   = s3.src;
    m_s3.line  = s3.line;
    m_s3.set   = set_t'(TEST_SET);
    m_s3.ways  = ways;
    m_s3.plru  = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (ways[way].state.valid && (ways[way].tag == s3.line[LINE_W-1-:TAG_W])) begin
        m_s3.hit     = 1'b1;
        m_s3.hit_way = way_t'(way);
      end
    end
  end

  // A repair pass rewrites every way with a bad tag or state as invalid with good parity
  function automatic m_act_t repair_act();
    m_act_t act;
    way_mask_t bad;
    act = '0;
    bad = tag_parity_bad(ways) | state_parity_bad(ways);
    if (bad != '0) begin
      act.tag_wr  = 1'b1;
      act.tag_way = first_way(bad);
      act.tag_val = make_tag_entry('0, '0);
    end
    return act;
  endfunction

  always_comb begin
    m_done = '0;
    if (s4.valid && !s4_act.replay && !s4_act.rd_line) begin
      m_done.valid = 1'b1;
      m_done.kind  = s4.kind;
      m_done.src   = s4.src;
    end else if (move_done) begin
      m_done = move_pass;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1           <= '0;
      s2           <= '0;
      s3           <= '0;
      s4           <= '0;
      s4_act       <= '0;
      move_pending <= 1'b0;
      move_done    <= 1'b0;
      move_pass    <= '0;
      lane_rd      <= '0;
    end else begin
      s1 <= '0;
      if (m_req.valid && m_ready) begin
        s1.valid <= 1'b1;
        s1.kind <= m_req.kind;
        s1.src <= m_req.src;
        s1.line <= m_req.line;
        snoop_passes <= snoop_passes + 1;
      end else if (repair_want && m_ready) begin
        s1.valid <= 1'b1;
        s1.kind <= MOP_REPAIR;
        s1.line <= line_at('0);
        repair_passes <= repair_passes + 1;
      end
      s2 <= s1;
      s3 <= s2;
      s4 <= s3;
      s4_act <= (s3.kind == MOP_SNOOP) ? m_act : repair_act();
      lane_rd <= '0;
      move_done <= 1'b0;
      if (move_pending) begin
        move_pending <= 1'b0;
        move_done    <= 1'b1;
      end

      // Apply in S4
      if (s4.valid && !s4_act.replay) begin
        if (s4_act.tag_wr) begin
          ways[s4_act.tag_way] <= s4_act.tag_val;
        end
        if (s4_act.release_line) begin
          releases.push_back(s4_act.rel_line);
        end
        if (s4_act.rd_line) begin
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            lane_rd[bank].valid <= 1'b1;
            lane_rd[bank].dest <= s4_act.rd_dest;
            lane_rd[bank].slot <= s4_act.rd_slot;
            lane_rd[bank].data <= way_poison[s4_act.rd_way][bank] ? (encode(
                way_data[s4_act.rd_way][bank]
            ) ^ {POISON_FLIP, word_t'(0)}) : encode(
                way_data[s4_act.rd_way][bank]
            );
          end
          move_pending    <= 1'b1;
          move_pass.valid <= 1'b1;
          move_pass.kind  <= s4.kind;
          move_pass.src   <= s4.src;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    srsp_ready <= ($urandom() % 100) < 70;
  end

  // ---------------------------------------------------------------------------
  // Snoop channel driver, response collector and write-back link
  // ---------------------------------------------------------------------------

  typedef struct {
    bit                         done;
    bit                         shared;
    bit                         has_data;
    int                         beats;
    word_t [WORDS_PER_LINE-1:0] data;
    logic [WORDS_PER_LINE-1:0]  poison;
  } answer_t;

  answer_t answers  [1<<SNP_ID_W];
  int      credits;
  int      next_sid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= 0;
    end else begin
      credits <= credits + int'(snp_credit) - int'(snp_valid && snp_ready);
    end
  end

  always @(posedge clk) begin
    if (rst_n && srsp_valid && srsp_ready) begin
      answer_t answer;
      answer = answers[srsp.sid];
      answer.shared = srsp.shared;
      answer.has_data = srsp.has_data;
      for (int word = 0; word < BEAT_WORDS; word++) begin
        answer.data[{srsp.beat, 2'(word)}]   = srsp.data[word*WORD_W+:WORD_W];
        answer.poison[{srsp.beat, 2'(word)}] = srsp.poison[word];
      end
      answer.beats++;
      answer.done = !srsp.has_data || srsp.beat;
      answers[srsp.sid] = answer;
    end
  end

  task automatic tick(int count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic send_snoop(line_t line, snp_op_e op, output int sid);
    while (credits == 0) tick();
    sid = next_sid;
    next_sid = (next_sid + 1) % (1 << SNP_ID_W);
    answers[sid] = '{default: '0};
    snp_valid = 1'b1;
    snp_flit.sid = SNP_ID_W'(sid);
    snp_flit.op = op;
    snp_flit.line = line;
    tick();
    snp_valid = 1'b0;
  endtask

  task automatic wait_answer(int sid, string what);
    int waited;
    waited = 0;
    while (!answers[sid].done && waited < ANSWER_LIMIT) begin
      tick();
      waited++;
    end
    check(answers[sid].done, $sformatf("%s: no answer within %0d cycles", what, ANSWER_LIMIT));
  endtask

  // Write-back slot filled as a victim read would fill it
  task automatic fill_slot(wb_idx_t slot, line_t line, bit write_clean,
                           word_t data[WORDS_PER_LINE]);
    alloc.valid = 1'b1;
    alloc.slot  = slot;
    alloc.line  = line;
    clean.valid = write_clean;
    clean.slot  = slot;
    tick();
    alloc = '0;
    clean = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      fill_rd[bank].valid = 1'b1;
      fill_rd[bank].dest  = RD_TO_WB;
      fill_rd[bank].slot  = slot;
      fill_rd[bank].data  = encode(data[bank]);
    end
    tick();
    fill_rd = '0;
    tick();
  endtask

  task automatic wait_header(wb_idx_t slot, output bit clean_bit);
    int waited;
    waited = 0;
    while (!(hdr.valid && hdr.slot == slot) && waited < 50) begin
      tick();
      waited++;
    end
    check(hdr.valid && hdr.slot == slot, $sformatf("no WriteBack header for slot %0d", slot));
    clean_bit = hdr_clean;
  endtask

  task automatic take_header();
    hdr_ready = 1'b1;
    tick();
    hdr_ready = 1'b0;
  endtask

  task automatic ack_slot(wb_idx_t slot);
    wb_ack.valid = 1'b1;
    wb_ack.slot  = slot;
    tick();
    wb_ack = '0;
  endtask

  function automatic bit released(line_t line);
    foreach (releases[index]) begin
      if (releases[index] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected answers, from the snoop rules of the interface specification
  // ---------------------------------------------------------------------------

  typedef struct {
    bit                         has_data;
    bit                         shared;
    word_t [WORDS_PER_LINE-1:0] data;
    logic [WORDS_PER_LINE-1:0]  poison;
    bit                         release_line;
    bit                         keep_present;
    line_state_t                present_after;
  } expect_t;

  function automatic bit near_tag(tag_t left, tag_t right);
    return $countones(left ^ right) <= 1;
  endfunction

  function automatic expect_t expected(line_t line, snp_op_e op, bit in_buffer,
                                       word_t buffer_data[WORDS_PER_LINE]);
    expect_t want;
    int present;
    bit near_lost;
    line_state_t state;
    want = '{default: '0};
    present = -1;
    near_lost = 1'b0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (ways[way].state.lost && near_tag(ways[way].tag, line[LINE_W-1-:TAG_W])) near_lost = 1;
      if (ways[way].state.valid && ways[way].tag == line[LINE_W-1-:TAG_W]) present = way;
    end
    if (present >= 0) state = ways[present].state;
    if (near_lost) begin
      want.has_data = 1'b1;
      want.poison = '1;
      want.release_line = 1'b1;
      return want;
    end
    if (present >= 0) begin
      want.keep_present = op == SNP_SHARED;
      want.shared = op == SNP_SHARED;
      want.present_after = '0;
      if (op == SNP_SHARED) begin
        want.present_after.valid = 1'b1;
        want.present_after.prefetch = state.prefetch;
      end
      want.release_line = (op == SNP_UNIQUE) || state.writable;
      if (state.dirty) begin
        want.has_data = 1'b1;
        for (int word = 0; word < WORDS_PER_LINE; word++) begin
          want.data[word]   = way_data[present][word];
          want.poison[word] = way_poison[present][word];
        end
        return want;
      end
    end
    if (in_buffer) begin
      want.has_data = 1'b1;
      for (int word = 0; word < WORDS_PER_LINE; word++) want.data[word] = buffer_data[word];
    end
    return want;
  endfunction

  function automatic void check_answer(int sid, line_t line, expect_t want, string what);
    answer_t got;
    int present;
    got = answers[sid];
    check(got.has_data == want.has_data, $sformatf(
          "%s: has_data %0d, expected %0d", what, got.has_data, want.has_data));
    check(got.shared == want.shared, $sformatf(
          "%s: shared %0d, expected %0d", what, got.shared, want.shared));
    check(got.beats == (want.has_data ? 2 : 1), $sformatf("%s: %0d beats", what, got.beats));
    if (want.has_data) begin
      check(got.poison == want.poison, $sformatf(
            "%s: poison %b, expected %b", what, got.poison, want.poison));
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        if (!want.poison[word]) begin
          check(got.data[word] == want.data[word], $sformatf(
                "%s: word %0d %h, expected %h", what, word, got.data[word], want.data[word]));
        end
      end
    end
    check(released(line) == want.release_line, $sformatf(
          "%s: line release %0d, expected %0d", what, released(line), want.release_line));
    present = -1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (ways[way].state.valid && ways[way].tag == line[LINE_W-1-:TAG_W]) present = way;
    end
    check(
        (present >= 0) == want.keep_present, $sformatf(
        "%s: line present %0d after the snoop, expected %0d", what, present >= 0, want.keep_present
        ));
    if (present >= 0 && want.keep_present) begin
      check(
          ways[present].state == want.present_after, $sformatf(
          "%s: state %p after the snoop, expected %p", what, ways[present].state, want.present_after
          ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Set contents
  // ---------------------------------------------------------------------------

  function automatic line_state_t state_of(string name);
    line_state_t state;
    state = '0;
    case (name)
      "S": state.valid = 1'b1;
      "E": begin
        state.valid    = 1'b1;
        state.writable = 1'b1;
      end
      "M": begin
        state.valid    = 1'b1;
        state.writable = 1'b1;
        state.dirty    = 1'b1;
      end
      default: ;
    endcase
    return state;
  endfunction

  task automatic clear_set();
    for (int way = 0; way < NUM_WAYS; way++) begin
      ways[way] = make_tag_entry('0, '0);
      for (int word = 0; word < WORDS_PER_LINE; word++) begin
        way_data[way][word]   = {$urandom(), $urandom()};
        way_poison[way][word] = 1'b0;
      end
    end
    releases.delete();
  endtask

  function automatic tag_t random_tag();
    return tag_t'({$urandom(), $urandom()});
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
    tick(SNPQ_ENTRIES + 2);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // A lost way answers every snoop within one bit of its tag with a poisoned line, whatever
  // else holds the line, and leaves the line absent
  task automatic test_lost();
    word_t buffer_data[WORDS_PER_LINE];
    for (int round = 0; round < 48; round++) begin
      tag_t lost_tag;
      tag_t tag;
      int flips;
      int where;
      snp_op_e op;
      line_t line;
      int sid;
      expect_t want;
      string what;
      if (errors != 0) break;
      clear_set();
      lost_tag = random_tag();
      ways[3] = make_tag_entry(lost_tag, LOST_STATE);
      flips = round % 3;
      tag = lost_tag;
      for (int flip = 0; flip < flips; flip++) tag[(7*flip+round)%TAG_W] ^= 1'b1;
      line = line_at(tag);
      op = (round % 2) ? SNP_UNIQUE : SNP_SHARED;
      where = (round / 6) % 4;
      foreach (buffer_data[word]) buffer_data[word] = {$urandom(), $urandom()};
      if (where == 1) ways[5] = make_tag_entry(tag, state_of("M"));
      if (where == 2) ways[7] = make_tag_entry(tag, state_of((round / 3) % 2 ? "E" : "S"));
      if (where == 3) fill_slot(wb_idx_t'(round % WB_ENTRIES), line, 1'b0, buffer_data);
      want = expected(line, op, where == 3, buffer_data);
      what = $sformatf("lost way round %0d (%0d tag bits off, %s, held %0d)", round, flips,
                       op.name(), where);
      send_snoop(line, op, sid);
      wait_answer(sid, what);
      tick(2);
      check_answer(sid, line, want, what);
      if (where == 3) begin
        bit hit;
        amo_search(line, hit);
        check(!hit, $sformatf("%s: the unsent slot kept the line", what));
      end
      check(ways[3] == make_tag_entry(lost_tag, LOST_STATE), $sformatf(
            "%s: the lost way was rewritten", what));
    end
  endtask

  task automatic amo_search(line_t line, output bit hit);
    amo_line = line;
    #1;
    hit = amo_hit;
  endtask

  // A CBO.CLEAN copy goes out as WRITE_CLEAN and is found by the AMO search until it
  // leaves. A snoop of the line takes the buffered data while the array copy is clean, and
  // the array data once a store has dirtied it again. An unsent copy is dropped by the snoop,
  // and a sent one stays until its WbAck.
  task automatic test_write_clean();
    word_t clean_data[WORDS_PER_LINE];
    word_t other_data[WORDS_PER_LINE];
    for (int round = 0; round < 16; round++) begin
      tag_t tag;
      line_t line;
      line_t other;
      int sid;
      bit clean_bit;
      bit hit;
      bit sent;
      bit redirty;
      snp_op_e op;
      expect_t want;
      string what;
      wb_idx_t slot;
      wb_idx_t other_slot;
      if (errors != 0) break;
      clear_set();
      tag = random_tag();
      line = line_at(tag);
      other = line_at(random_tag());
      slot = wb_idx_t'(round % WB_ENTRIES);
      other_slot = wb_idx_t'((round + 3) % WB_ENTRIES);
      sent = round[0];
      redirty = round[1];
      op = round[2] ? SNP_UNIQUE : SNP_SHARED;
      what = $sformatf(
          "write-clean round %0d (%s, %s, %s)",
          round,
          sent ? "sent" : "unsent",
          redirty ? "dirtied again" : "clean",
          op.name()
      );
      foreach (clean_data[word]) begin
        clean_data[word] = {$urandom(), $urandom()};
        other_data[word] = {$urandom(), $urandom()};
      end

      // The line stays in the array while its copy waits in the buffer
      ways[round%NUM_WAYS] = make_tag_entry(tag, state_of(redirty ? "M" : "E"));
      amo_search(line, hit);
      check(!hit, $sformatf("%s: AMO search hit before the copy", what));
      fill_slot(slot, line, 1'b1, clean_data);
      amo_search(line, hit);
      check(hit, $sformatf("%s: AMO search missed the copy", what));
      amo_search(other, hit);
      check(!hit, $sformatf("%s: AMO search hit another line", what));
      wait_header(slot, clean_bit);
      check(clean_bit, $sformatf("%s: copy not offered as WRITE_CLEAN", what));
      if (sent) take_header();

      want = expected(line, op, 1'b1, clean_data);
      send_snoop(line, op, sid);
      wait_answer(sid, what);
      tick(2);
      check_answer(sid, line, want, what);
      amo_search(line, hit);
      check(hit == sent, $sformatf("%s: AMO search %0d after the snoop", what, hit));
      if (sent) begin
        ack_slot(slot);
        tick(2);
        amo_search(line, hit);
        check(!hit, $sformatf("%s: copy still found after its WbAck", what));
      end

      // An ordinary victim goes out as WriteBack
      fill_slot(other_slot, other, 1'b0, other_data);
      wait_header(other_slot, clean_bit);
      check(!clean_bit, $sformatf("%s: victim offered as WRITE_CLEAN", what));
      take_header();
      ack_slot(other_slot);
      tick(2);
      amo_search(other, hit);
      check(!hit, $sformatf("%s: victim still found after its WbAck", what));
    end
  endtask

  // A snoop to a set with a bad tag or state replays until the set is repaired. The lane
  // takes snoops ahead of repairs, so the snoop must leave room for the repair pass.
  task automatic test_parity();
    for (int round = 0; round < 16; round++) begin
      tag_t tag;
      line_t line;
      int sid;
      int bad_way;
      int start;
      int passes;
      bit repair_late;
      expect_t want;
      word_t no_data[WORDS_PER_LINE];
      string what;
      if (errors != 0) break;
      clear_set();
      tag = random_tag();
      line = line_at(tag);
      bad_way = round % NUM_WAYS;
      repair_late = round[0];
      what = $sformatf(
          "parity round %0d (way %0d, %s)",
          round,
          bad_way,
          repair_late ? "repair held back" : "repair at once"
      );
      foreach (no_data[word]) no_data[word] = '0;
      if (round[1]) begin
        ways[bad_way] = make_tag_entry(random_tag(), state_of("E"));
        ways[bad_way].tag_par ^= 1'b1;
      end else begin
        ways[bad_way] = make_tag_entry(random_tag(), state_of("M"));
        ways[bad_way].state_par ^= 1'b1;
      end
      ways[(bad_way+1)%NUM_WAYS] = make_tag_entry(tag, state_of(round[2] ? "M" : "S"));

      // The repair starts once the snoop has met the bad set. A held-back repair stands for
      // a full repair queue, so the snoop must pass again.
      want = expected(line, round[3] ? SNP_UNIQUE : SNP_SHARED, 1'b0, no_data);
      start = snoop_passes;
      send_snoop(line, round[3] ? SNP_UNIQUE : SNP_SHARED, sid);
      for (int waited = 0; waited < ANSWER_LIMIT && snoop_passes == start; waited++) tick();
      repair_want = !repair_late;
      if (repair_late) begin
        tick(150);
        passes = snoop_passes - start;
        check(passes >= 2, $sformatf("%s: %0d snoop passes while the set stayed bad", what, passes
              ));
        check(!answers[sid].done, $sformatf("%s: answered before the repair", what));
        repair_want = 1'b1;
      end
      for (int waited = 0; waited < ANSWER_LIMIT; waited++) begin
        if (tag_parity_bad(ways) == '0 && state_parity_bad(ways) == '0) break;
        tick();
      end
      check(tag_parity_bad(ways) == '0 && state_parity_bad(ways) == '0, $sformatf(
            "%s: the repair pass never got the lane", what));
      repair_want = 1'b0;
      wait_answer(sid, what);
      tick(2);
      check_answer(sid, line, want, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;
    int seed;
    errors        = 0;
    checks        = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    snp_valid     = 1'b0;
    snp_flit      = '0;
    srsp_ready    = 1'b1;
    alloc         = '0;
    clean         = '0;
    fill_rd       = '0;
    hdr_ready     = 1'b0;
    beat_slot     = '0;
    beat_sel      = 1'b0;
    wb_ack        = '0;
    amo_line      = '0;
    repair_want   = 1'b0;
    repair_passes = 0;
    snoop_passes  = 0;
    next_sid      = 0;
    clear_set();

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "lost";
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = 0;
    end

    reset_dut();
    case (test_name)
      "lost":        test_lost();
      "write_clean": test_write_clean();
      "parity":      test_parity();
      default:       fail({"unknown test ", test_name});
    endcase

    if (checks == 0) fail("no checks made");
    if (errors == 0) begin
      $display("tb_snp %s: passed (%0d checks, seed %0d)", test_name, checks, seed);
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_snp %s: %0d failures", test_name, errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
