// Link and fill unit against behavioural MSHR file, maintenance lane, victim selector, home
// node, write-back buffer, watchdog and AMO sequencer
module tb_fill;

  import mdl_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_fill_pkg::*;

  // Test size and the rates of the random stand-ins, in percent
  int unsigned num_txn = 3000;
  bit          trace = 0;
  int unsigned reset_at = 0;
  int unsigned seed = 1;
  int unsigned rate_new = 40;
  int unsigned rate_m_ready = 70;
  int unsigned rate_req_ready = 75;
  int unsigned rate_hit = 20;
  int unsigned rate_snoop = 5;
  int unsigned rate_error = 4;
  int unsigned rate_poison = 6;
  int unsigned rate_adopt = 10;
  int unsigned rate_wb = 3;
  int unsigned rate_clean = 30;
  int unsigned rate_cmo = 2;
  int unsigned rate_reclaim = 10;
  int unsigned rate_parity = 4;
  int unsigned rate_lost = 4;
  // Merged-load returns answered late, as after a replay in their lane
  int unsigned rate_answer_late = 30;
  // Per mille of cycles: a retirement offered, an unclaimed entry failing its parity check
  int unsigned rate_retire = 6;
  int unsigned rate_bad = 4;
  // Percent of retired IDs whose response never comes
  int unsigned rate_drop = 50;
  // Percent of late responses whose ID software releases in the cycle after their first
  // flit is taken, while the flit is still in the link's response register
  int unsigned rate_release_late = 0;
  int unsigned min_late_releases = 0;
  // Installs in a set whose other lines have merged loads open
  int unsigned min_open_installs = 1;

  localparam int unsigned LINE_POOL = 24;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int NEVER = 32'h7fff_ffff;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------

  logic                               req_valid;
  logic                               req_ready;
  req_flit_t                          req_flit;
  logic                               req_credit;
  logic                               rsp_valid;
  logic                               rsp_ready;
  rsp_flit_t                          rsp_flit;
  mshr_req_t                          mshr_req;
  logic                               mshr_req_ready;
  req_sent_t                          req_sent;
  req_sent_t                          beat_arrive;
  id_update_t    [NUM_MISS_PORTS-1:0] id_update;
  logic          [            ID_W:0] untracked_cnt;
  logic          [            ID_W:0] free_ids;
  id_event_t                          id_done;
  logic                               fill_valid;
  logic                               fill_ready;
  fill_beat_t                         fill_beat;
  logic                               ack_valid;
  id_t                                ack_id;
  logic                               ack_ready;
  wb_hdr_req_t                        wb_hdr;
  logic                               wb_hdr_ready;
  wb_idx_t                            wb_beat_slot;
  logic                               wb_beat_sel;
  logic          [        BEAT_W-1:0] wb_beat_data;
  logic          [    BEAT_WORDS-1:0] wb_beat_poison;
  wb_event_t                          wb_ack;
  m_req_t                             m_req;
  logic                               m_ready;
  m_s3_t                              m_s3;
  m_act_t                             m_act;
  m_done_t                            m_done;
  logic                               mshr_m_hit;
  mshr_idx_t                          mshr_m_entry;
  mshr_idx_t                          view_idx;
  mshr_view_t                         view;
  logic                               snp_pending;
  victim_t                            victim;
  fb_idx_t                            fb_rd_slot;
  code_t         [     NUM_BANKS-1:0] fb_rd_data;
  fill_ret_t     [  NUM_LD_PORTS-1:0] fill_ret;
  ret_done_t     [  NUM_LD_PORTS-1:0] ret_done;
  st_done_t                           st_done;
  logic                               st_done_ready;
  pend_st_t                           pend_st;
  mshr_cmd_t                          fill_claim;
  mshr_cmd_t                          fill_reissue;
  mshr_cmd_t                          fill_retire;
  line_event_t   [    FB_ENTRIES-1:0] fill_busy;
  way_mask_t                          open_ways;
  line_event_t   [NUM_CORE_LANES-1:0] lane_line;
  id_search_t    [NUM_CORE_LANES-1:0] lane_search;
  id_event_t                          ack_queued;
  link_cmo_t                          cmo_req;
  logic                               cmo_ready;
  link_cmo_ack_t                      cmo_ack;
  logic                               wb_hdr_clean;
  id_event_t                          wd_retire;
  logic                               wd_retire_ready;
  line_t                              wd_retire_line;
  id_event_t                          wd_release;
  logic                               view_error;

  mdl_link u_link (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready),
      .req_o            (req_flit),
      .req_credit_i     (req_credit),
      .rsp_valid_i      (rsp_valid),
      .rsp_ready_o      (rsp_ready),
      .rsp_i            (rsp_flit),
      .mshr_req_i       (mshr_req),
      .mshr_req_ready_o (mshr_req_ready),
      .req_sent_o       (req_sent),
      .beat_arrive_o    (beat_arrive),
      .id_update_i      (id_update),
      .lane_line_i      (lane_line),
      .lane_search_o    (lane_search),
      .ack_queued_o     (ack_queued),
      .untracked_cnt_o  (untracked_cnt),
      .free_ids_o       (free_ids),
      .id_done_o        (id_done),
      .cmo_req_i        (cmo_req),
      .cmo_ready_o      (cmo_ready),
      .cmo_ack_o        (cmo_ack),
      .wd_retire_i      (wd_retire),
      .wd_retire_ready_o(wd_retire_ready),
      .wd_retire_line_o (wd_retire_line),
      .wd_release_i     (wd_release),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill_beat),
      .ack_valid_i      (ack_valid),
      .ack_id_i         (ack_id),
      .ack_ready_o      (ack_ready),
      .wb_hdr_i         (wb_hdr),
      .wb_hdr_clean_i   (wb_hdr_clean),
      .wb_hdr_ready_o   (wb_hdr_ready),
      .wb_beat_slot_o   (wb_beat_slot),
      .wb_beat_sel_o    (wb_beat_sel),
      .wb_beat_data_i   (wb_beat_data),
      .wb_beat_poison_i (wb_beat_poison),
      .wb_ack_o         (wb_ack)
  );

  mdl_ufill u_ufill (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fill_valid_i   (fill_valid),
      .fill_ready_o   (fill_ready),
      .fill_i         (fill_beat),
      .m_req_o        (m_req),
      .m_ready_i      (m_ready),
      .m_s3_i         (m_s3),
      .m_act_o        (m_act),
      .m_done_i       (m_done),
      .mshr_m_hit_i   (mshr_m_hit),
      .mshr_m_entry_i (mshr_m_entry),
      .view_idx_o     (view_idx),
      .view_i         (view),
      .view_error_i   (view_error),
      .snp_pending_i  (snp_pending),
      .victim_i       (victim),
      .fb_rd_slot_i   (fb_rd_slot),
      .fb_rd_data_o   (fb_rd_data),
      .fill_ret_o     (fill_ret),
      .ret_done_i     (ret_done),
      .st_done_o      (st_done),
      .st_done_ready_i(st_done_ready),
      .pend_st_i      (pend_st),
      .fill_claim_o   (fill_claim),
      .fill_reissue_o (fill_reissue),
      .fill_retire_o  (fill_retire),
      .ack_valid_o    (ack_valid),
      .ack_id_o       (ack_id),
      .ack_ready_i    (ack_ready),
      .fill_busy_o    (fill_busy),
      .open_ways_o    (open_ways)
  );

  // ---------------------------------------------------------------------------
  // Reference data
  // ---------------------------------------------------------------------------

  int unsigned errors;
  int unsigned cycle;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "too many errors");
  endtask

  function automatic word_t home_word(line_t line, int unsigned word);
    return {line[31:0] ^ 32'h5a5a_0000, 16'(word), 16'hc0de} ^ {16'h0, line[41:0], 6'h0};
  endfunction

  function automatic word_t wb_word(int unsigned slot, int unsigned word);
    return {32'hb0b0_0000 | 32'(slot), 32'(word) * 32'h0101_0101};
  endfunction

  function automatic word_t merge_bytes(word_t old, word_t data, logic [7:0] mask);
    word_t merged;
    for (int unsigned byte_idx = 0; byte_idx < 8; byte_idx++) begin
      merged[byte_idx*8+:8] = mask[byte_idx] ? data[byte_idx*8+:8] : old[byte_idx*8+:8];
    end
    return merged;
  endfunction

  // Reference SECDED check of a code word: the decoder under test is a common module
  word_t check_data  [NUM_BANKS];
  logic  check_ue    [NUM_BANKS];
  logic  check_poison[NUM_BANKS];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    /* verilator lint_off PINCONNECTEMPTY */
    mdl_secded_dec u_dec (
        .code_i    (fb_rd_data[bank]),
        .data_o    (check_data[bank]),
        .syndrome_o(),
        .ce_o      (),
        .ue_o      (check_ue[bank]),
        .poison_o  (check_poison[bank])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // ---------------------------------------------------------------------------
  // Line pool. A line is busy from its request until its transaction is complete.
  // ---------------------------------------------------------------------------

  line_t pool     [LINE_POOL];
  bit    line_busy[LINE_POOL];

  function automatic int pool_index(line_t line);
    for (int index = 0; index < LINE_POOL; index++) begin
      if (pool[index] == line) return index;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // MSHR stand-in
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          valid;
    line_t       line;
    bit          demand;
    bit          write;
    bit          sent;
    id_t         id;
    bit          claimed;
    int unsigned num_loads;
    merged_ld_t  loads[MAX_MERGED];
    bit          returned[MAX_MERGED];
    bit          has_store;
    bit          store_answered;
    int unsigned st_word;
    word_t       st_data;
    logic [7:0]  st_mask;
    bit          bad;
    id_t         bad_flip;
    bit          arrived;
  } entry_t;

  entry_t                     entries  [MSHR_ENTRIES_DEF];

  mshr_req_t                  req_queue[               $];

  // Pending store
  bit                         st_valid;
  int unsigned                st_entry;
  word_t                      st_data;
  logic        [         7:0] st_mask;
  int unsigned                st_word;
  logic        [ST_TAG_W-1:0] st_tag;

  always_comb begin
    pend_st       = '0;
    pend_st.valid = st_valid;
    pend_st.entry = mshr_idx_t'(st_entry);
    pend_st.port  = '0;
    pend_st.tag   = st_tag;
    pend_st.paddr = {entries[st_entry].line, 3'(st_word), 3'b000};
    pend_st.data  = st_data;
    pend_st.mask  = st_mask;
  end

  always_comb begin
    view = '0;
    view.valid = entries[view_idx].valid;
    view.line = entries[view_idx].line;
    view.demand = entries[view_idx].demand;
    view.write = entries[view_idx].write;
    view.phase = entries[view_idx].sent ? PHASE_SENT : PHASE_UNSENT;
    // An entry that failed its parity check may show any ID
    view.id = entries[view_idx].id ^ (entries[view_idx].bad ? entries[view_idx].bad_flip : '0);
    view.num_loads = MERGED_CNT_W'(entries[view_idx].num_loads);
    view.has_store = entries[view_idx].has_store;
    for (int load = 0; load < MAX_MERGED; load++) begin
      view.loads[load] = entries[view_idx].loads[load];
    end
    view_error = entries[view_idx].valid && entries[view_idx].bad;
  end

  always_comb begin
    mshr_m_hit   = 1'b0;
    mshr_m_entry = '0;
    for (int entry = 0; entry < MSHR_ENTRIES_DEF; entry++) begin
      if (m_s3.valid && entries[entry].valid && (entries[entry].line == m_s3.line)) begin
        mshr_m_hit   = 1'b1;
        mshr_m_entry = mshr_idx_t'(entry);
      end
    end
  end


  // Untracked IDs the stand-in knows about, for adoption
  bit    untracked_live[NUM_IDS];
  line_t untracked_line[NUM_IDS];
  bit    untracked_unique[NUM_IDS];

  // ---------------------------------------------------------------------------
  // Home node stand-in
  // ---------------------------------------------------------------------------

  typedef struct {
    id_t                       id;
    rsp_op_e                   op;
    line_t                     line;
    bit                        grant_e;
    bit                        error;
    logic [WORDS_PER_LINE-1:0] poison;
    int unsigned               ready_at;
  } home_rsp_t;

  home_rsp_t                        home_queue        [         $];
  bit                               home_id_live      [   NUM_IDS];
  bit                               home_id_data      [   NUM_IDS];
  line_t                            home_id_line      [   NUM_IDS];
  bit                               home_id_unique    [   NUM_IDS];
  bit                               home_id_error     [   NUM_IDS];
  logic        [WORDS_PER_LINE-1:0] home_id_poison    [   NUM_IDS];
  int unsigned                      credits_owed = 16;
  int unsigned                      credits_seen;
  int unsigned                      credits_used;
  bit                               rsp_busy;
  home_rsp_t                        rsp_cur;
  bit                               rsp_second;
  int                               wb_expect_beat    [WB_ENTRIES];

  // What the home node knows of an ID: the kind of request, whether the first and the
  // last flit of its response were taken, and the error it answers with
  typedef enum int {
    KIND_DATA,
    KIND_L2,
    KIND_CMO
  } kind_e;

  kind_e home_id_kind      [NUM_IDS];
  bit    home_id_started   [NUM_IDS];
  bit    home_id_complete  [NUM_IDS];
  bit    home_id_answer_err[NUM_IDS];
  line_t id_line           [NUM_IDS];

  // ---------------------------------------------------------------------------
  // Watchdog stand-in. A retired ID gets a made-up error answer from the link. Its own
  // response then comes late or never, and in the second case software releases the ID.
  // The line of a retired ID stays out of use until then.
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned at;
    id_t         id;
  } release_t;

  bit       retired       [   NUM_IDS];
  bit       fake_live     [   NUM_IDS];
  bit       fake_seen     [   NUM_IDS];
  bit       unresolved    [   NUM_IDS];
  bit       line_held     [ LINE_POOL];
  release_t release_queue [         $];

  // AMO sequencer stand-in: one CMO at a time
  bit       cmo_busy;
  bit       cmo_sent;
  id_t      cmo_id;

  // ---------------------------------------------------------------------------
  // Reference ID table for the searches and the untracked count, kept from the handshakes
  // seen at the ports. Steps are the values of cycle in step().
  // ---------------------------------------------------------------------------

  int       ref_alloc     [   NUM_IDS];
  owner_e   ref_owner     [   NUM_IDS];
  owner_e   ref_owner_next[   NUM_IDS];
  int       ref_owner_from[   NUM_IDS];
  owner_e   ref_shown     [   NUM_IDS];
  int       ref_shown_from[   NUM_IDS];
  line_t    ref_line      [   NUM_IDS];
  bit       ref_unique    [   NUM_IDS];
  int       ref_gone      [   NUM_IDS];
  int       ref_free      [   NUM_IDS];
  bit       ref_uncertain [   NUM_IDS];

  // Write-back buffer stand-in
  bit       wb_used       [WB_ENTRIES];
  bit       wb_sent       [WB_ENTRIES];
  bit       wb_clean      [WB_ENTRIES];

  always_comb begin
    for (int word = 0; word < BEAT_WORDS; word++) begin
      wb_beat_data[word*WORD_W+:WORD_W] = wb_word(wb_beat_slot, 4 * wb_beat_sel + word);
    end
    wb_beat_poison = BEAT_WORDS'(wb_beat_slot) ^ {3'b000, wb_beat_sel};
  end

  // ---------------------------------------------------------------------------
  // Maintenance-lane stand-in
  // ---------------------------------------------------------------------------

  typedef struct {
    bit    valid;
    fb_idx_t slot;
    line_t line;
  } m_stage_t;

  m_stage_t m_s1;
  m_stage_t m_s2;

  // Errors put into the set of the pass now in S3: a way with bad parity, a lost way within
  // one bit of the line's tag
  bit       s3_parity_bad;
  bit       s3_lost_near;

  typedef struct {
    int unsigned at;
    fb_idx_t     slot;
    bit          move;
    line_t       line;
    int          entry;
    bit          dirty;
    int          id;
  } m_move_t;

  m_move_t done_queue[$];

  // Counters
  int unsigned txn_made;
  int unsigned txn_done;
  int unsigned fills_seen;
  int unsigned acks_seen;
  int unsigned loads_returned;
  int unsigned answers_seen;
  int unsigned installs;
  int unsigned upgrades;
  int unsigned drops;
  int unsigned noway;
  int unsigned replays;
  int unsigned releases;
  int unsigned reissues;
  int unsigned adoptions;
  int unsigned stores_done;
  int unsigned wbacks;
  int unsigned error_fills;
  int unsigned l2_done;
  int unsigned resets;
  int unsigned retirements;
  int unsigned late_responses;
  int unsigned id_releases;
  int unsigned late_releases;
  int unsigned cmos_done;
  int unsigned cmos_retired;
  int unsigned min_cmos_retired;
  int unsigned clean_wbs;
  int unsigned bad_entries;
  int unsigned bad_fills;
  int unsigned parity_replays;
  int unsigned open_installs;
  int unsigned open_dodges;
  int unsigned open_checks;
  int unsigned reused_releases;
  int unsigned reused_store_releases;
  int unsigned lost_fills;
  int unsigned reclaims;
  int unsigned search_checks;
  int unsigned count_checks;

  function automatic int free_entry();
    for (int entry = 0; entry < MSHR_ENTRIES_DEF; entry++) begin
      if (!entries[entry].valid) return entry;
    end
    return -1;
  endfunction

  function automatic bit entry_on_line(line_t line);
    for (int entry = 0; entry < MSHR_ENTRIES_DEF; entry++) begin
      if (entries[entry].valid && (entries[entry].line == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_filling(line_t line);
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      if (fill_busy[slot].valid && (fill_busy[slot].line == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The data a load or a line move must see for one word of an entry's fill
  function automatic word_t expect_word(line_t line, int unsigned word, int entry, bit merged);
    word_t value = home_word(line, word);
    if (merged && (word == entries[entry].st_word)) begin
      value = merge_bytes(value, entries[entry].st_data, entries[entry].st_mask);
    end
    return value;
  endfunction

  // A full store clears a poisoned word and a partial one keeps it poisoned
  function automatic bit expect_poison(logic [WORDS_PER_LINE-1:0] poison, int unsigned word,
                                       int entry, bit merged);
    return poison[word] && !(merged && (word == entries[entry].st_word)
                             && (entries[entry].st_mask == 8'hff));
  endfunction

  // The ID whose data the fill unit holds for a line: the home node's data, or the made-up
  // answer of a retired ID
  function automatic int id_of_line(line_t line);
    for (int id = 0; id < NUM_IDS; id++) begin
      if (fake_live[id] && (id_line[id] == line)) return id;
      if (home_id_live[id] && home_id_data[id] && !retired[id] && (home_id_line[id] == line))
        return id;
    end
    return 0;
  endfunction

  // Owner of an ID in the reference table as the link shows it in a step. The count looks
  // one step further back than the searches, so an ID adopted two steps after its reclaim
  // still needs its owner from before the reclaim, and that owner is kept apart.
  function automatic owner_e ref_owner_at(int id, int step);
    if (step >= ref_owner_from[id]) return ref_owner_next[id];
    if (step >= ref_shown_from[id]) return ref_shown[id];
    return ref_owner[id];
  endfunction

  function automatic bit off_entry(owner_e owner);
    return (owner == OWNER_UNTRACKED) || (owner == OWNER_L2);
  endfunction

  // Expected search result for a line in a step
  function automatic id_search_t ref_search(line_t line, int step);
    id_search_t result;
    result = '0;
    for (int id = 0; id < int'(WB_ID_BASE); id++) begin
      if ((ref_alloc[id] >= 0) && (ref_alloc[id] < step) && (step < ref_gone[id]) && off_entry(
              ref_owner_at(id, step)
          ) && (ref_line[id] == line)) begin
        if (result.hit) $display("ERROR cycle %0d: two reference IDs for line %h", cycle, line);
        result.hit          = 1'b1;
        result.id           = id_t'(id);
        result.owner        = ref_owner_at(id, step);
        result.grant_unique = ref_unique[id];
      end
    end
    return result;
  endfunction

  task automatic check_search(string what, line_t line, id_search_t got, int step);
    id_search_t wanted = ref_search(line, step);
    search_checks++;
    if ((got.hit != wanted.hit)
        || (wanted.hit && ((got.id != wanted.id) || (got.owner != wanted.owner)
                           || (got.grant_unique != wanted.grant_unique))))
      fail($sformatf(
           "%s search of %h: hit %0d ID %0d owner %0d, expected hit %0d ID %0d owner %0d",
           what,
           line,
           got.hit,
           got.id,
           got.owner,
           wanted.hit,
           wanted.id,
           wanted.owner
           ));
  endtask

  // Untracked count in a step. IDs that went through a retirement may already be free or
  // still in quarantine, so they only widen the range.
  task automatic check_count(int step);
    int unsigned sure = 0;
    int unsigned maybe = 0;
    for (int id = 0; id < int'(WB_ID_BASE); id++) begin
      // The count takes an owner change one step after the searches do
      if ((ref_alloc[id] >= 0) && (ref_alloc[id] < step) && off_entry(ref_owner_at(id, step - 1)))
      begin
        if (ref_uncertain[id]) maybe++;
        else if (step < ref_free[id]) sure++;
      end
    end
    count_checks++;
    if ((untracked_cnt < (ID_W + 1)'(sure)) || (untracked_cnt > (ID_W + 1)'(sure + maybe)))
      fail($sformatf("untracked count %0d, expected %0d to %0d", untracked_cnt, sure, sure + maybe
           ));
  endtask

  task automatic ref_gone_from(int id, int step);
    if (step < ref_gone[id]) ref_gone[id] = step;
  endtask

  // A retired ID is resolved when its late response has been acknowledged or taken, or when
  // software released it before that response began
  task automatic resolve(id_t id);
    int index = pool_index(id_line[id]);
    unresolved[id] = 1'b0;
    if (index >= 0) line_held[index] = 1'b0;
  endtask

  // The link took a retirement. The home node keeps the response for later or drops it, and
  // then software releases the ID.
  task automatic retire_taken(id_t id);
    int index = pool_index(id_line[id]);
    int queued = -1;
    retired[id] = 1'b1;
    unresolved[id] = 1'b1;
    ref_uncertain[id] = 1'b1;
    retirements++;
    if (index >= 0) line_held[index] = 1'b1;
    if (home_id_kind[id] == KIND_DATA) fake_live[id] = 1'b1;
    // A retired L2-only read is answered at once, and the ID leaves the searches
    if (home_id_kind[id] == KIND_L2) ref_gone_from(id, cycle + 1);
    for (int index = 0; index < home_queue.size(); index++) begin
      if (home_queue[index].id == id) queued = index;
    end
    if ((queued >= 0) && ($urandom_range(0, 99) < rate_drop)) begin
      release_t item;
      home_queue.delete(queued);
      home_id_live[id] = 1'b0;
      item.at = cycle + $urandom_range(1, 80);
      item.id = id;
      release_queue.push_back(item);
    end else if (queued >= 0) begin
      home_queue[queued].ready_at += $urandom_range(0, 60);
    end
  endtask

  function automatic int entry_of_id(int id);
    for (int entry = 0; entry < MSHR_ENTRIES_DEF; entry++) begin
      if (entries[entry].valid && entries[entry].sent && (entries[entry].id == id_t'(id)))
        return entry;
    end
    return -1;
  endfunction

  task automatic fill_loads(int entry, int unsigned count);
    entries[entry].num_loads = count;
    for (int load = 0; load < MAX_MERGED; load++) begin
      entries[entry].loads[load]        = '0;
      entries[entry].loads[load].port   = PORT_W'($urandom_range(0, NUM_LD_PORTS - 1));
      entries[entry].loads[load].tag    = LD_TAG_W'(entry * MAX_MERGED + load);
      entries[entry].loads[load].word   = WORD_OFF_W'($urandom_range(0, WORDS_PER_LINE - 1));
      entries[entry].loads[load].offset = 3'($urandom);
      entries[entry].loads[load].size   = size_e'($urandom_range(0, 3));
      entries[entry].returned[load]     = 1'b0;
    end
  endtask

  task automatic make_store(int entry);
    st_valid = 1'b1;
    st_entry = entry;
    st_word = $urandom_range(0, WORDS_PER_LINE - 1);
    st_data = {$urandom, $urandom};
    st_mask = ($urandom_range(0, 3) == 0) ? 8'hff : 8'($urandom_range(1, 255));
    st_tag = ST_TAG_W'(entry);
    entries[entry].st_word = st_word;
    entries[entry].st_data = st_data;
    entries[entry].st_mask = st_mask;
    entries[entry].has_store = 1'b1;
    entries[entry].store_answered = 1'b0;
    entries[entry].write = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks, all on the rising edge
  // ---------------------------------------------------------------------------

  bit                        merged_of_entry[MSHR_ENTRIES_DEF];
  bit                        grant_of_entry [MSHR_ENTRIES_DEF];
  bit                        error_of_entry [MSHR_ENTRIES_DEF];
  logic [WORDS_PER_LINE-1:0] poison_of_entry[MSHR_ENTRIES_DEF];
  bit                        release_owed   [      FB_ENTRIES];
  // A CMO or MSHR header taken while a write-back header waits must share its flit with the
  // beat 1 that held the write-back back
  bit                        prio_check;
  bit                        acked_id       [         NUM_IDS];

  // The stand-ins draw their numbers in this process, so the seed is given to it here
  bit                        seeded = 1'b0;

  // Load lanes: a return is answered at its port in S5, or later when it replays
  typedef struct {
    int      load;
    fb_idx_t slot;
    longint  due;
  } answer_t;

  answer_t answers_due[NUM_LD_PORTS][$];
  answer_t answer_shown[NUM_LD_PORTS];

  // Claimed fills by slot. An entry retires once its pass is done and its loads have left the
  // slot, and can serve another line soon after, so the fill is followed here until both its
  // CompAck is queued and its entry is retired or sent back. Its line stays busy until then.
  typedef struct {
    bit          valid;
    int          entry;
    id_t         id;
    line_t       line;
    set_t        set;
    bit          held;
    way_t        way;
    int unsigned num_loads;
    bit          answered[MAX_MERGED];
    bit          passed;
    bit          retired;
    bit          acked;
  } slot_fill_t;

  slot_fill_t slot_fill[FB_ENTRIES];

  // Slots with loads open before this cycle's answers. The ways that hold their lines are kept
  // from the victim choice of every pass in their set.
  bit         slot_open[FB_ENTRIES];
  way_mask_t  s3_open_ways;

  // Entry of a store answered in the last cycle, which must retire in this one
  int         store_retire = -1;

  // Slot of a live entry's claimed fill, or -1
  function automatic int slot_of_entry(int entry);
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      if (slot_fill[slot].valid && !slot_fill[slot].retired && (slot_fill[slot].entry == entry))
        return slot;
    end
    return -1;
  endfunction

  function automatic bit loads_left(int slot);
    for (int load = 0; load < slot_fill[slot].num_loads; load++) begin
      if (slot_fill[slot].valid && !slot_fill[slot].answered[load]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ways of a set that hold the line of a slot with loads open in this cycle
  function automatic way_mask_t open_ways_of(set_t set);
    way_mask_t ways = '0;
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      if (slot_open[slot] && slot_fill[slot].held && (slot_fill[slot].set == set))
        ways[slot_fill[slot].way] = 1'b1;
    end
    return ways;
  endfunction

  function automatic bit line_claimed(line_t line);
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      if (slot_fill[slot].valid && (slot_fill[slot].line == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The fill's CompAck is queued and its entry is retired, so a new miss may take the line
  task automatic fill_finished(int slot);
    line_busy[pool_index(slot_fill[slot].line)] = 1'b0;
    slot_fill[slot].valid = 1'b0;
    txn_done++;
  endtask

  always @(posedge clk) begin
    if (!seeded) begin
      void'($urandom(seed));
      seeded = 1'b1;
    end
    cycle <= cycle + 1;
    if (rst_n) begin
      step();
    end else if (cycle > 1) begin
      if (rsp_ready) fail("response taken in reset");
      if (req_valid) fail("request offered in reset");
    end
  end

  // Reset in mid-traffic abandons every transaction on both sides
  task automatic tb_reset();
    for (int entry = 0; entry < MSHR_ENTRIES_DEF; entry++) entries[entry].valid = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      untracked_live[id] = 1'b0;
      home_id_live[id]   = 1'b0;
      home_id_data[id]   = 1'b0;
      acked_id[id]       = 1'b0;
      retired[id]        = 1'b0;
      fake_live[id]      = 1'b0;
      fake_seen[id]      = 1'b0;
      unresolved[id]     = 1'b0;
      ref_alloc[id]      = -1;
      ref_uncertain[id]  = 1'b0;
    end
    for (int index = 0; index < LINE_POOL; index++) begin
      line_busy[index] = 1'b0;
      line_held[index] = 1'b0;
    end
    for (int slot = 0; slot < WB_ENTRIES; slot++) begin
      wb_used[slot]        = 1'b0;
      wb_sent[slot]        = 1'b0;
      wb_expect_beat[slot] = 0;
    end
    release_queue.delete();
    cmo_busy     = 1'b0;
    cmo_sent     = 1'b0;
    cmo_req      = '0;
    wd_retire    = '0;
    wd_release   = '0;
    lane_line    = '0;
    wb_hdr_clean = 1'b0;
    prio_check   = 1'b0;
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      release_owed[slot]    = 1'b0;
      slot_fill[slot].valid = 1'b0;
    end
    store_retire = -1;
    req_queue.delete();
    home_queue.delete();
    done_queue.delete();
    st_valid     = 1'b0;
    rsp_busy     = 1'b0;
    rsp_second   = 1'b0;
    credits_owed = 16;
    credits_seen = 0;
    credits_used = 0;
    txn_done     = txn_made;
    rsp_valid    = 1'b0;
    req_credit   = 1'b0;
    mshr_req     = '0;
    wb_hdr       = '0;
    id_update    = '0;
    m_s1         = '{default: '0};
    m_s2         = '{default: '0};
    m_s3         = '0;
    m_done       = '0;
    ret_done     = '0;
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) answers_due[lane].delete();
  endtask

  // A sent prefetch entry that can give its ID up: no loads, no store, and a response that
  // is not about to arrive
  function automatic int reclaim_pick();
    int first = $urandom_range(0, MSHR_ENTRIES_DEF - 1);
    for (int step = 0; step < int'(MSHR_ENTRIES_DEF); step++) begin
      int  entry = (first + step) % int'(MSHR_ENTRIES_DEF);
      id_t id = entries[entry].id;
      bit  soon = rsp_busy && (rsp_cur.id == id);
      for (int index = 0; index < home_queue.size(); index++) begin
        if ((home_queue[index].id == id) && (home_queue[index].ready_at <= cycle + 4)) soon = 1'b1;
      end
      if (entries[entry].valid && entries[entry].sent && !entries[entry].claimed
          && !entries[entry].demand && (entries[entry].num_loads == 0)
          && !entries[entry].has_store && !entries[entry].bad && !entries[entry].arrived
          && !soon && home_id_live[id] && !home_id_started[id] && !retired[id]
          && !(wd_retire.valid && (wd_retire.id == id)))
        return entry;
    end
    return -1;
  endfunction

  task automatic step();
    // -------------------------------------------------------------- header order
    if (prio_check && !(req_valid && req_flit.hdr_valid && req_flit.wb_valid && req_flit.wb_beat))
      fail("header taken ahead of a waiting write-back");
    prio_check = wb_hdr.valid
              && ((cmo_req.valid && cmo_ready) || (mshr_req.valid && mshr_req_ready));
    if (mshr_req.valid && mshr_req_ready && cmo_req.valid) fail("MSHR header ahead of a CMO");

    // -------------------------------------------------------------- home: flits
    if (req_valid && req_ready) begin
      if (req_flit.hdr_valid) begin
        id_t id = req_flit.hdr_id;
        if (trace)
          $display("%0d hdr id %0d op %0d line %h", cycle, id, req_flit.hdr_op, req_flit.hdr_line);
        if (credits_used >= credits_seen) fail("header without a credit");
        credits_used++;
        credits_owed++;
        if (home_id_live[id]) fail($sformatf("header reuses live ID %0d", id));
        if ((req_flit.hdr_op == REQ_WRITE_BACK) || (req_flit.hdr_op == REQ_WRITE_CLEAN)) begin
          int slot = int'(id) - int'(WB_ID_BASE);
          if (id < id_t'(WB_ID_BASE)) fail("write-back on a read ID");
          else if (req_flit.hdr_op != (wb_clean[slot] ? REQ_WRITE_CLEAN : REQ_WRITE_BACK))
            fail("write-back opcode");
          if (req_flit.hdr_op == REQ_WRITE_CLEAN) clean_wbs++;
          if (!req_flit.wb_valid || req_flit.wb_beat || (req_flit.wb_id != id))
            fail("WriteBack header without its beat 0");
          wb_expect_beat[slot] = 1;
          if (wb_used[slot] == 1'b0) fail("WriteBack of an idle slot");
          home_id_live[id] = 1'b1;
          home_id_line[id] = req_flit.hdr_line;
        end else begin
          home_rsp_t rsp;
          for (int other = 0; other < NUM_IDS; other++) begin
            if (home_id_live[other] && (home_id_line[other] == req_flit.hdr_line))
              fail($sformatf(
                   "second request for line %h (IDs %0d and %0d)", req_flit.hdr_line, other, id));
          end
          if (id >= id_t'(WB_ID_BASE)) fail("read on a write-back ID");
          if (unresolved[id]) fail($sformatf("retired ID %0d reused before it was resolved", id));
          home_id_live[id] = 1'b1;
          home_id_data[id] = 1'b0;
          home_id_started[id] = 1'b0;
          home_id_complete[id] = 1'b0;
          home_id_line[id] = req_flit.hdr_line;
          id_line[id] = req_flit.hdr_line;
          acked_id[id] = 1'b0;
          retired[id] = 1'b0;
          fake_live[id] = 1'b0;
          fake_seen[id] = 1'b0;
          rsp.id = id;
          rsp.line = req_flit.hdr_line;
          rsp.ready_at = cycle + $urandom_range(4, 40);
          rsp.error = ($urandom_range(0, 99) < rate_error);
          rsp.poison = ($urandom_range(0, 99) < rate_poison) ? 8'(1 << $urandom_range(0, 7)) : '0;
          if (req_flit.hdr_op == REQ_READ_L2) begin
            home_id_kind[id] = KIND_L2;
            rsp.op           = RSP_L2_ACK;
            rsp.grant_e      = 1'b0;
            rsp.error        = 1'b0;
          end else if (req_flit.hdr_op inside {REQ_CLEAN_SHARED, REQ_CLEAN_INV, REQ_MAKE_INV}) begin
            home_id_kind[id] = KIND_CMO;
            rsp.op           = RSP_CMO_ACK;
            rsp.grant_e      = 1'b0;
            rsp.poison       = '0;
            if (!cmo_busy || cmo_sent) fail("CMO header without a request");
            cmo_sent = 1'b1;
            cmo_id   = id;
          end else begin
            home_id_kind[id] = KIND_DATA;
            rsp.op           = RSP_DATA;
            rsp.grant_e      = (req_flit.hdr_op == REQ_READ_UNIQUE) || ($urandom_range(0, 1) == 1);
          end
          home_id_answer_err[id] = rsp.error;
          home_queue.push_back(rsp);
        end
      end
      // The header of a flit is taken before its CompAck
      if (req_flit.ack_valid) begin
        id_t id = req_flit.ack_id;
        if (!home_id_live[id] || !home_id_complete[id])
          fail($sformatf("CompAck for ID %0d before the last flit of its data", id));
        home_id_live[id]     = 1'b0;
        home_id_data[id]     = 1'b0;
        home_id_complete[id] = 1'b0;
        acks_seen++;
        if (retired[id]) resolve(id);
      end
      if (req_flit.wb_valid) begin
        int slot = int'(req_flit.wb_id) - int'(WB_ID_BASE);
        if (slot < 0) fail("write-back beat on a read ID");
        else begin
          if (wb_expect_beat[slot] != (req_flit.wb_beat ? 2 : 1))
            fail("write-back beat out of order");
          if (req_flit.wb_poison != (BEAT_WORDS'(slot) ^ {3'b000, req_flit.wb_beat}))
            fail("write-back poison");
          for (int word = 0; word < BEAT_WORDS; word++) begin
            if (req_flit.wb_data[word*WORD_W+:WORD_W] != wb_word(slot, 4 * req_flit.wb_beat + word))
              fail("write-back data");
          end
          if (req_flit.wb_beat) begin
            home_rsp_t rsp;
            wb_expect_beat[slot] = 0;
            rsp.line             = '0;
            rsp.grant_e          = 1'b0;
            rsp.error            = 1'b0;
            rsp.poison           = '0;
            rsp.id               = req_flit.wb_id;
            rsp.op               = RSP_WB_ACK;
            rsp.ready_at         = cycle + $urandom_range(2, 20);
            home_queue.push_back(rsp);
          end else begin
            wb_expect_beat[slot] = 2;
          end
        end
      end
    end

    // -------------------------------------------------------------- home: credits
    // Credits are returned late and held back now and then, so the link starves
    if (req_credit) credits_seen++;
    req_credit <= 1'b0;
    if ((credits_owed != 0) && ((cycle % 600) < 450) && ($urandom_range(0, 2) == 0)) begin
      req_credit <= 1'b1;
      credits_owed--;
    end
    req_ready <= ($urandom_range(0, 99) < rate_req_ready);

    // -------------------------------------------------------------- home: responses
    if (rsp_valid && rsp_ready) begin
      id_t id = rsp_flit.id;
      if (trace)
        $display(
            "%0d rsp id %0d op %0d beat %0d error %0d",
            cycle,
            id,
            rsp_flit.op,
            rsp_flit.beat,
            rsp_flit.error
        );
      if (wd_retire.valid && (wd_retire.id == id) && !rsp_flit.beat)
        fail($sformatf("ID %0d answered while it is offered for retirement", id));
      if (retired[id] && !(rsp_flit.op == RSP_DATA && rsp_flit.beat)) begin
        late_responses++;
        if ($urandom_range(0, 99) < rate_release_late) begin
          release_t item;
          item.at = cycle;
          item.id = id;
          release_queue.push_front(item);
          late_releases++;
        end
      end
      if (rsp_flit.op == RSP_DATA) begin
        home_id_data[id] = 1'b1;
        if (!rsp_flit.beat) home_id_started[id] = 1'b1;
        if (rsp_flit.beat || rsp_flit.error) begin
          rsp_busy = 1'b0;
          home_id_complete[id] = 1'b1;
        end else begin
          rsp_second = 1'b1;
        end
      end else begin
        home_id_live[id] = 1'b0;
        home_id_started[id] = 1'b1;
        rsp_busy = 1'b0;
        if (rsp_flit.op == RSP_L2_ACK) l2_done++;
        if (retired[id]) resolve(id);
        else if (rsp_flit.op == RSP_L2_ACK)
          ref_gone_from(int'(id), cycle + 1);
      end
    end
    if (!rsp_busy) begin
      for (int index = 0; index < home_queue.size(); index++) begin
        if (home_queue[index].ready_at <= cycle) begin
          rsp_cur = home_queue[index];
          home_queue.delete(index);
          rsp_busy   = 1'b1;
          rsp_second = 1'b0;
          break;
        end
      end
    end
    rsp_valid <= rsp_busy;
    if (rsp_busy) begin
      rsp_flit_t flit;
      flit              = '0;
      flit.id           = rsp_cur.id;
      flit.op           = rsp_cur.op;
      flit.line         = rsp_cur.line;
      flit.grant_unique = rsp_cur.grant_e;
      flit.error        = rsp_cur.error;
      flit.beat         = rsp_second;
      for (int word = 0; word < BEAT_WORDS; word++) begin
        flit.data[word*WORD_W+:WORD_W] = home_word(rsp_cur.line, 4 * rsp_second + word);
        flit.poison[word] = rsp_cur.poison[4*rsp_second+word];
      end
      home_id_unique[rsp_cur.id] = rsp_cur.grant_e;
      home_id_error[rsp_cur.id]  = rsp_cur.error;
      home_id_poison[rsp_cur.id] = rsp_cur.poison;
      rsp_flit <= flit;
    end

    // -------------------------------------------------------------- write-back buffer
    if (wb_hdr.valid && wb_hdr_ready) begin
      wb_sent[wb_hdr.slot] = 1'b1;
    end
    if (wb_ack.valid) begin
      if (!wb_used[wb_ack.slot] || !wb_sent[wb_ack.slot]) fail("WbAck for an idle slot");
      wb_used[wb_ack.slot] = 1'b0;
      wb_sent[wb_ack.slot] = 1'b0;
      wbacks++;
    end
    if (!(wb_hdr.valid && !wb_hdr_ready)) begin
      wb_hdr_req_t next;
      next = '0;
      if ((txn_made < num_txn) && ($urandom_range(0, 99) < rate_wb)) begin
        for (int slot = 0; slot < WB_ENTRIES; slot++) begin
          if (!wb_used[slot]) begin
            wb_used[slot]  = 1'b1;
            wb_clean[slot] = ($urandom_range(0, 99) < rate_clean);
            next.valid     = 1'b1;
            next.slot      = wb_idx_t'(slot);
            next.line      = {10'h3ff, 32'($urandom)};
            break;
          end
        end
      end
      wb_hdr <= next;
      wb_hdr_clean <= next.valid && wb_clean[next.slot];
    end

    // -------------------------------------------------------------- MSHR: link side
    // An untracked or L2-only request is over when the link frees its ID
    if (id_done.valid && untracked_live[id_done.id]) begin
      untracked_live[id_done.id] = 1'b0;
      line_busy[pool_index(untracked_line[id_done.id])] = 1'b0;
      txn_done++;
    end
    if (id_done.valid && (id_done.id < id_t'(WB_ID_BASE))) begin
      ref_free[id_done.id] = cycle;
      ref_gone_from(int'(id_done.id), cycle);
    end

    if (trace && id_done.valid) $display("%0d id_done %0d", cycle, id_done.id);
    if (trace && mshr_req.valid && mshr_req_ready)
      $display(
          "%0d mshr req id %0d line %h owner %0d entry %0d",
          cycle,
          req_sent.id,
          mshr_req.line,
          mshr_req.owner,
          mshr_req.entry
      );
    if (trace && fill_retire.valid) $display("%0d retire %0d", cycle, fill_retire.idx);
    if (mshr_req.valid && mshr_req_ready) begin
      if (!req_sent.valid || (req_sent.entry != mshr_req.entry)) fail("req_sent missing");
      ref_alloc[req_sent.id]      = cycle;
      ref_owner[req_sent.id]      = mshr_req.owner;
      ref_owner_from[req_sent.id] = NEVER;
      ref_shown_from[req_sent.id] = NEVER;
      ref_line[req_sent.id]       = mshr_req.line;
      ref_unique[req_sent.id]     = mshr_req.op == REQ_READ_UNIQUE;
      ref_gone[req_sent.id]       = NEVER;
      ref_free[req_sent.id]       = NEVER;
      ref_uncertain[req_sent.id]  = 1'b0;
      if (mshr_req.owner == OWNER_MSHR) begin
        entries[mshr_req.entry].sent = 1'b1;
        entries[mshr_req.entry].id   = req_sent.id;
      end else begin
        untracked_live[req_sent.id]   = 1'b1;
        untracked_line[req_sent.id]   = mshr_req.line;
        untracked_unique[req_sent.id] = mshr_req.op == REQ_READ_UNIQUE;
      end
      void'(req_queue.pop_front());
    end else if (req_sent.valid) begin
      fail("req_sent without a handshake");
    end

    if (beat_arrive.valid) begin
      if (!entries[beat_arrive.entry].valid || (entries[beat_arrive.entry].id != beat_arrive.id))
        fail("beat_arrive for the wrong entry");
      entries[beat_arrive.entry].arrived = 1'b1;
    end

    // A retired ID reaches the fill unit once, with the made-up error answer, and its own
    // response never does
    if (trace && fill_valid && fill_ready)
      $display(
          "%0d fill id %0d beat %0d error %0d",
          cycle,
          fill_beat.flit.id,
          fill_beat.flit.beat,
          fill_beat.flit.error
      );
    if (fill_valid && fill_ready && !fill_beat.flit.beat) begin
      id_t id = fill_beat.flit.id;
      if (retired[id]) begin
        if (fake_seen[id]) fail($sformatf("late response of ID %0d reached the fill unit", id));
        else if (!fill_beat.flit.error || (fill_beat.flit.line != id_line[id]))
          fail($sformatf("made-up answer of ID %0d", id));
        fake_seen[id] = 1'b1;
      end else if (!home_id_started[id]) begin
        fail($sformatf("Data for ID %0d that the home node did not send", id));
      end
    end

    // Taken ahead of this pass's claim and this cycle's answers, so a slot still counts as
    // open in the cycle of its last answer
    for (int slot = 0; slot < FB_ENTRIES; slot++) slot_open[slot] = loads_left(slot);
    s3_open_ways = open_ways_of(m_s3.set);
    if (open_ways != s3_open_ways)
      fail($sformatf("open ways %03h of set %0d, expected %03h", open_ways, m_s3.set,
                     s3_open_ways));
    if (s3_open_ways != '0) open_checks++;

    if (fill_claim.valid) begin
      if (!entries[fill_claim.idx].valid) fail("claim of a free entry");
      entries[fill_claim.idx].claimed = 1'b1;
    end

    // An entry retires once its pass is done and its loads have left the slot. One with a
    // store retires in the cycle after the store's answer, and the line stays busy until the
    // fill's CompAck is queued.
    if (store_retire >= 0) begin
      if (!(fill_retire.valid && (int'(fill_retire.idx) == store_retire)))
        fail($sformatf("entry %0d not retired with its store's answer", store_retire));
    end
    if (fill_retire.valid) begin
      int entry = fill_retire.idx;
      int slot = slot_of_entry(entry);
      if (!entries[entry].valid || !entries[entry].claimed || (slot < 0))
        fail("retire of an unclaimed entry");
      else begin
        for (int load = 0; load < entries[entry].num_loads; load++) begin
          if (!entries[entry].returned[load])
            fail($sformatf("entry %0d retired before load %0d", entry, load));
        end
        if (entries[entry].has_store && !entries[entry].store_answered)
          fail("entry retired before its store");
        else if (entries[entry].has_store && (store_retire != entry))
          fail("entry retired after the cycle of its store's answer");
        if (!slot_fill[slot].passed) fail("entry retired before its pass was done");
        entries[entry].valid    = 1'b0;
        slot_fill[slot].retired = 1'b1;
        if (slot_fill[slot].acked) fill_finished(slot);
      end
    end
    store_retire = -1;

    // Only an entry that requests E again waits for the CompAck
    if (fill_reissue.valid) begin
      int entry = fill_reissue.idx;
      int slot = slot_of_entry(entry);
      mshr_req_t req;
      if (!entries[entry].valid || !entries[entry].has_store || entries[entry].store_answered)
        fail("reissue without a waiting store");
      if (grant_of_entry[entry] && !error_of_entry[entry]) fail("reissue after an E grant");
      for (int load = 0; load < entries[entry].num_loads; load++) begin
        if (!entries[entry].returned[load]) fail("reissue before the loads");
      end
      if ((slot < 0) || !slot_fill[slot].acked) fail("entry sent back before its CompAck");
      else slot_fill[slot].valid = 1'b0;
      entries[entry].num_loads = 0;
      entries[entry].claimed   = 1'b0;
      entries[entry].sent      = 1'b0;
      req                      = '0;
      req.valid                = 1'b1;
      req.op                   = REQ_READ_UNIQUE;
      req.line                 = entries[entry].line;
      req.demand               = 1'b1;
      req.owner                = OWNER_MSHR;
      req.entry                = mshr_idx_t'(entry);
      req_queue.push_back(req);
      reissues++;
    end

    // -------------------------------------------------------------- merged-load returns
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      if (fill_ret[lane].valid) begin
        int entry = int'(fill_ret[lane].ld.tag) / MAX_MERGED;
        int load = int'(fill_ret[lane].ld.tag) % MAX_MERGED;
        int unsigned word = fill_ret[lane].ld.word;
        int slot = slot_of_entry(entry);
        bit expect_error;
        if (!entries[entry].valid || !entries[entry].claimed || (slot < 0))
          fail("load return for an idle entry");
        else if (load >= int'(entries[entry].num_loads) || entries[entry].returned[load])
          fail("load returned twice");
        else begin
          answer_t answer;
          entries[entry].returned[load] = 1'b1;
          loads_returned++;
          if (fill_ret[lane].slot != fb_idx_t'(slot))
            fail($sformatf("load returned from slot %0d, claimed in slot %0d", fill_ret[lane].slot,
                           slot));
          answer.load = load;
          answer.slot = fb_idx_t'(slot);
          answer.due  = cycle + 5;
          if ($urandom_range(0, 99) < rate_answer_late) answer.due += $urandom_range(1, 12);
          answers_due[lane].push_back(answer);
          if (fill_ret[lane].ld != entries[entry].loads[load]) fail("load fields changed");
          if (int'(fill_ret[lane].ld.port) != lane) fail("load on the wrong lane");
          expect_error = error_of_entry[entry] ||
              expect_poison(poison_of_entry[entry], word, entry, merged_of_entry[entry]);
          if (fill_ret[lane].error != expect_error)
            fail($sformatf("load error %0d, expected %0d", fill_ret[lane].error, expect_error));
          else if (!expect_error && (fill_ret[lane].data != expect_word(
                  entries[entry].line, word, entry, merged_of_entry[entry]
              )))
            fail($sformatf(
                 "load data %h, expected %h",
                 fill_ret[lane].data,
                 expect_word(
                     entries[entry].line, word, entry, merged_of_entry[entry]
                 )
                 ));
        end
      end
    end

    // -------------------------------------------------------------- store answer
    // The answer may come with the last load's return, which has left the slot by then
    if (st_done.valid && st_done_ready) begin
      int entry = int'(st_entry);
      int slot = slot_of_entry(entry);
      if (!st_valid) fail("store answered without a pending store");
      if (st_done.tag != st_tag) fail("store answer tag");
      if (error_of_entry[entry] != (st_done.status == STATUS_ERROR)) fail("store answer status");
      if ((slot < 0) || !slot_fill[slot].passed) fail("store answered before its pass was done");
      for (int load = 0; load < entries[entry].num_loads; load++) begin
        if (!entries[entry].returned[load]) fail("store answered before the loads were returned");
      end
      entries[entry].store_answered = 1'b1;
      store_retire = entry;
      st_valid = 1'b0;
      stores_done++;
    end
    st_done_ready <= ($urandom_range(0, 3) != 0);

    // -------------------------------------------------------------- CompAck from the fill unit
    // A claimed slot keeps its line busy up to the cycle its CompAck is queued, which keeps
    // new misses off the line after its entry has retired
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      if (slot_fill[slot].valid && !slot_fill[slot].acked
          && !(fill_busy[slot].valid && (fill_busy[slot].line == slot_fill[slot].line)))
        fail($sformatf("slot %0d not busy before its CompAck", slot));
    end
    if (ack_queued.valid != (ack_valid && ack_ready)) fail("ack_queued");
    else if (ack_queued.valid && (ack_queued.id != ack_id)) fail("ack_queued ID");
    if (ack_valid && ack_ready) begin
      if (acked_id[ack_id]) fail($sformatf("second CompAck for ID %0d", ack_id));
      acked_id[ack_id]  = 1'b1;
      fake_live[ack_id] = 1'b0;
      ref_gone_from(int'(ack_id), cycle + 1);
      for (int slot = 0; slot < FB_ENTRIES; slot++) begin
        if (slot_fill[slot].valid && !slot_fill[slot].acked && (slot_fill[slot].id == ack_id))
        begin
          for (int load = 0; load < slot_fill[slot].num_loads; load++) begin
            if (!slot_fill[slot].answered[load]) fail("CompAck before a merged load's answer");
          end
          if (!slot_fill[slot].passed) fail("CompAck before the pass was done");
          slot_fill[slot].acked = 1'b1;
          if (slot_fill[slot].retired) fill_finished(slot);
        end
      end
    end

    // A pass done in this cycle counts from the next, after the retirement, store answer and
    // CompAck checks above
    if (m_done.valid && slot_fill[m_done.src].valid) slot_fill[m_done.src].passed = 1'b1;

    // Answers shown in this cycle are taken after the CompAck check, so a CompAck in the
    // same cycle as ret_done fails. The lane answers at its port in the next cycle, the
    // earliest one for the CompAck.
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      int pick;
      if (ret_done[lane].valid) begin
        fb_idx_t slot = answer_shown[lane].slot;
        if (!slot_fill[slot].valid) fail($sformatf("answer for slot %0d without a fill", slot));
        slot_fill[slot].answered[answer_shown[lane].load] = 1'b1;
        answers_seen++;
      end
      pick = -1;
      for (int index = 0; index < answers_due[lane].size(); index++) begin
        if ((pick < 0) && (answers_due[lane][index].due <= cycle)) pick = index;
      end
      ret_done[lane] <= '0;
      if (pick >= 0) begin
        answer_shown[lane]   = answers_due[lane][pick];
        ret_done[lane].valid <= 1'b1;
        ret_done[lane].slot  <= answers_due[lane][pick].slot;
        answers_due[lane].delete(pick);
      end
    end

    // -------------------------------------------------------------- maintenance lane
    m_step();

    // -------------------------------------------------------------- new transactions
    if ((txn_made < num_txn) && (req_queue.size() < 4) && ($urandom_range(0, 99) < rate_new)) begin
      int index = $urandom_range(0, LINE_POOL - 1);
      int entry = free_entry();
      int kind = $urandom_range(0, 9);
      if (!line_busy[index] && !line_held[index]) begin
        mshr_req_t req;
        req       = '0;
        req.valid = 1'b1;
        req.line  = pool[index];
        if ((kind < 6) && (entry >= 0)) begin
          entries[entry]        = '{default: '0};
          entries[entry].valid  = 1'b1;
          entries[entry].line   = pool[index];
          entries[entry].demand = ($urandom_range(0, 3) != 0);
          // Half the prefetch entries have no loads, so they can be reclaimed
          fill_loads(entry, (!entries[entry].demand && ($urandom_range(0, 1
                     ) == 1)) ? 0 : $urandom_range(0, MAX_MERGED));
          if ((kind >= 4) && !st_valid) begin
            make_store(entry);
            entries[entry].demand = 1'b1;
          end
          req.op     = entries[entry].write ? REQ_READ_UNIQUE : REQ_READ_SHARED;
          req.demand = entries[entry].demand;
          req.owner  = OWNER_MSHR;
          req.entry  = mshr_idx_t'(entry);
          req_queue.push_back(req);
          line_busy[index] = 1'b1;
          txn_made++;
        end else if (kind >= 6) begin
          req.op     = (kind == 9) ? REQ_READ_L2 : (kind == 8) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
          req.owner  = (kind == 9) ? OWNER_L2 : OWNER_UNTRACKED;
          req.demand = 1'b0;
          req_queue.push_back(req);
          line_busy[index] = 1'b1;
          txn_made++;
        end
      end
    end

    mshr_req <= (req_queue.size() != 0) ? req_queue[0] : '0;

    // -------------------------------------------------------------- owner changes
    // An adoption on update port 0 and up to two reclaims on ports 1 and 2
    begin
      id_update_t [NUM_MISS_PORTS-1:0] updates;
      id_search_t                      found;
      line_t                           found_line;
      updates    = '0;
      found      = lane_search[0];
      found_line = lane_line[0].line;
      if (found.hit && (found.owner == OWNER_UNTRACKED) && !line_filling(
              found_line
          ) && !entry_on_line(
              found_line
          ) && ($urandom_range(
              0, 99
          ) < rate_adopt)) begin
        int entry = free_entry();
        if (entry >= 0) begin
          entries[entry]        = '{default: '0};
          entries[entry].valid  = 1'b1;
          entries[entry].line   = found_line;
          entries[entry].demand = 1'b1;
          entries[entry].sent   = 1'b1;
          entries[entry].id     = found.id;
          fill_loads(entry, $urandom_range(1, MAX_MERGED));
          if (!st_valid && ($urandom_range(0, 2) == 0)) make_store(entry);
          untracked_live[found.id] = 1'b0;
          updates[0].valid         = 1'b1;
          updates[0].id            = found.id;
          updates[0].owner         = OWNER_MSHR;
          updates[0].entry         = mshr_idx_t'(entry);
          adoptions++;
        end
      end

      // A sent prefetch gives its ID up, which goes on as an untracked read
      for (int port = 1; port < NUM_MISS_PORTS; port++) begin
        int entry = reclaim_pick();
        if ((entry >= 0) && ($urandom_range(0, 99) < rate_reclaim)) begin
          id_t id = entries[entry].id;
          entries[entry].valid = 1'b0;
          untracked_live[id]   = 1'b1;
          untracked_line[id]   = entries[entry].line;
          untracked_unique[id] = entries[entry].write;
          updates[port].valid  = 1'b1;
          updates[port].id     = id;
          updates[port].owner  = OWNER_UNTRACKED;
          updates[port].entry  = mshr_idx_t'(entry);
          reclaims++;
        end
      end

      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (updates[port].valid) begin
          int id = int'(updates[port].id);
          // The table holds three owners, which is enough only while the searches already
          // show an ID's previous change when the next one comes
          if ((ref_owner_from[id] != NEVER) && (ref_owner_from[id] > cycle))
            fail($sformatf("owner of ID %0d changed again before the searches showed it", id));
          ref_owner[id]      = ref_owner_at(id, cycle - 1);
          ref_shown[id]      = ref_owner_at(id, cycle);
          ref_shown_from[id] = cycle;
          ref_owner_next[id] = updates[port].owner;
          ref_owner_from[id] = cycle + 2;
        end
      end
      id_update <= updates;
    end

    // -------------------------------------------------------------- MSHR parity errors
    // The entry in view of this cycle's pass is left alone. The flip is a blocking write that
    // the fill unit's registers could take at this edge, after the pass was checked.
    if ($urandom_range(0, 999) < rate_bad) begin
      int entry = $urandom_range(0, MSHR_ENTRIES_DEF - 1);
      if (entries[entry].valid && !entries[entry].claimed && !entries[entry].bad
          && !(m_s3.valid && (int'(view_idx) == entry))) begin
        entries[entry].bad      = 1'b1;
        entries[entry].bad_flip = id_t'($urandom_range(0, NUM_IDS - 1));
        bad_entries++;
      end
    end

    // -------------------------------------------------------------- watchdog
    if (wd_retire.valid && wd_retire_ready) begin
      if (trace) $display("%0d watchdog retires id %0d", cycle, wd_retire.id);
      if (wd_retire_line != id_line[wd_retire.id]) fail("line of the retired ID");
      retire_taken(wd_retire.id);
      wd_retire <= '0;
    end else if (!wd_retire.valid && (txn_made < num_txn) && ($urandom_range(
            0, 999
        ) < rate_retire)) begin
      // Any read ID whose header went out and whose response has not started
      int first = $urandom_range(0, WB_ID_BASE - 1);
      int id = -1;
      for (int step = 0; step < int'(WB_ID_BASE); step++) begin
        int other = (first + step) % int'(WB_ID_BASE);
        if ((id < 0) && home_id_live[other] && !home_id_started[other] && !retired[other])
          id = other;
      end
      if (id >= 0) begin
        id_event_t offer;
        offer.valid = 1'b1;
        offer.id    = id_t'(id);
        wd_retire <= offer;
      end
    end

    wd_release <= '0;
    if ((release_queue.size() != 0) && (release_queue[0].at <= cycle)) begin
      release_t  item = release_queue.pop_front();
      id_event_t pulse;
      pulse.valid = 1'b1;
      pulse.id    = item.id;
      wd_release <= pulse;
      // A release that comes after the late response's first flit has no effect of its own.
      // The ID and its line then wait for the late response's own end, its CompAck for Data.
      if (!home_id_started[item.id]) resolve(item.id);
      id_releases++;
    end

    // -------------------------------------------------------------- CMOs
    if (cmo_req.valid && cmo_ready) begin
      cmo_req <= '0;
    end
    if (cmo_ack.valid) begin
      if (!cmo_busy || !cmo_sent) fail("CmoAck without a CMO");
      else if (cmo_ack.error != (retired[cmo_id] || home_id_answer_err[cmo_id]))
        fail("CmoAck error");
      else if (retired[cmo_id]) cmos_retired++;
      cmo_busy = 1'b0;
      cmo_sent = 1'b0;
      cmos_done++;
    end else if (!cmo_busy && (txn_made < num_txn) && ($urandom_range(0, 99) < rate_cmo)) begin
      link_cmo_t next;
      next.valid = 1'b1;
      next.op    = req_op_e'($urandom_range(REQ_CLEAN_SHARED, REQ_MAKE_INV));
      next.line  = {10'h2aa, 32'($urandom)};
      cmo_req <= next;
      cmo_busy = 1'b1;
    end

    // -------------------------------------------------------------- searches and count
    // Every search port and the count against the reference table, then new search lines.
    // Lane 0 looks for lines to adopt, the other ports for any line of the pool.
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      if (lane_line[lane].valid)
        check_search("lane", lane_line[lane].line, lane_search[lane], cycle);
      else if (lane_search[lane].hit) fail("search hit without a line");
    end
    check_count(cycle);

    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      line_event_t next;
      next.valid = (lane == 0) || ($urandom_range(0, 1) == 1);
      next.line  = pool[$urandom_range(0, LINE_POOL-1)];
      lane_line[lane] <= next;
    end
  endtask

  // Maintenance lane: S0 on the handshake, S3 three cycles later, m_done after the line move
  task automatic m_step();
    m_s3_t     next;
    bit        parity_bad;
    bit        lost_near_line;
    int        lost_way;
    way_mask_t placed;

    // S3 checks against a model of the decision
    if (m_s3.valid) begin
      m_check();
    end

    // Done events
    m_done <= '0;
    if ((done_queue.size() != 0) && (done_queue[0].at <= cycle)) begin
      m_move_t move = done_queue.pop_front();
      m_done_t done;
      if (move.move) check_line(move);
      done       = '0;
      done.valid = 1'b1;
      done.kind  = MOP_FILL;
      done.src   = move.slot;
      m_done <= done;
    end
    fb_rd_slot <= (done_queue.size() != 0) ? done_queue[0].slot : '0;

    // Pipeline
    m_s1.valid <= m_req.valid && m_ready;
    m_s1.slot  <= m_req.src;
    m_s1.line  <= m_req.line;
    m_s2       <= m_s1;
    next           = '0;
    parity_bad     = 1'b0;
    lost_near_line = 1'b0;
    lost_way       = -1;
    if (m_s2.valid) begin
      bit any_entry = entry_on_line(m_s2.line) || line_claimed(m_s2.line);
      next.valid   = 1'b1;
      next.kind    = MOP_FILL;
      next.src     = m_s2.slot;
      next.line    = m_s2.line;
      next.set     = m_s2.line[SET_W-1:0];
      next.hit     = ($urandom_range(0, 99) < rate_hit);
      next.hit_way = way_t'($urandom_range(0, NUM_WAYS - 1));
      next.plru    = plru_t'($urandom);
      for (int way = 0; way < NUM_WAYS; way++) begin
        line_state_t state;
        state.valid    = ($urandom_range(0, 3) != 0);
        state.dirty    = state.valid && ($urandom_range(0, 1) == 1);
        state.writable = state.dirty || (state.valid && ($urandom_range(0, 1) == 1));
        state.prefetch = 1'b0;
        state.lost     = 1'b0;
        next.ways[way] = make_tag_entry(tag_t'({$urandom, $urandom} | 64'h1), state);
      end
      // Lines with loads open in the next cycle stay in the ways their passes put them in
      placed = '0;
      for (int slot = 0; slot < FB_ENTRIES; slot++) begin
        if (loads_left(slot) && slot_fill[slot].held && (slot_fill[slot].set == next.set)) begin
          line_state_t state;
          state          = '0;
          state.valid    = 1'b1;
          state.writable = ($urandom_range(0, 1) == 1);
          state.dirty    = state.writable && ($urandom_range(0, 1) == 1);
          next.ways[slot_fill[slot].way] = make_tag_entry(
              slot_fill[slot].line[LINE_W-1-:TAG_W], state);
          placed[slot_fill[slot].way] = 1'b1;
        end
      end
      while (placed[next.hit_way]) next.hit_way = way_t'((next.hit_way + 1) % NUM_WAYS);
      if (next.hit) begin
        line_state_t state;
        state                   = '0;
        state.valid             = 1'b1;
        // Tracked fills never find their line writable
        state.writable          = !any_entry && ($urandom_range(0, 2) == 0);
        state.dirty             = state.writable && ($urandom_range(0, 1) == 1);
        state.prefetch          = ($urandom_range(0, 1) == 1);
        next.ways[next.hit_way] = make_tag_entry(m_s2.line[LINE_W-1-:TAG_W], state);
      end
      // A lost way whose tag is within one bit of the line's, or two bits away
      if ($urandom_range(0, 99) < rate_lost) begin
        tag_t flip = '0;
        int   bits = $urandom_range(0, 2);
        for (int bit_count = 0; bit_count < bits; bit_count++) begin
          flip[$urandom_range(0, TAG_W-1)] = 1'b1;
        end
        lost_way = $urandom_range(0, NUM_WAYS - 1);
        while ((next.hit && (lost_way == next.hit_way)) || placed[lost_way])
          lost_way = (lost_way + 1) % NUM_WAYS;
        next.ways[lost_way] = make_tag_entry(m_s2.line[LINE_W-1-:TAG_W] ^ flip, LOST_STATE);
        lost_near_line = ((flip & (flip - 1'b1)) == '0);
      end
      victim_next();
      // A bad tag parity on a valid way, or a bad state parity on any way
      if ($urandom_range(0, 99) < rate_parity) begin
        int way = $urandom_range(0, NUM_WAYS - 1);
        if (next.ways[way].state.valid && ($urandom_range(0, 1) == 1))
          next.ways[way].tag_par = !next.ways[way].tag_par;
        else next.ways[way].state_par = !next.ways[way].state_par;
        parity_bad = 1'b1;
      end
    end
    m_s3 <= next;
    s3_parity_bad <= parity_bad;
    s3_lost_near <= lost_near_line;
    m_ready <= ($urandom_range(0, 99) < rate_m_ready);
    snp_pending <= ($urandom_range(0, 99) < rate_snoop);
  endtask

  // Victim selector stand-in. As in the top, the ways whose lines have merged loads open are
  // skipped. The hit way and lost ways are never taken either, and the order is random.
  typedef struct packed {
    logic    found;
    way_t    start;
    logic    wb_free;
    wb_idx_t wb_slot;
    logic    clean_found;
    way_t    clean_start;
  } victim_draw_t;

  victim_draw_t victim_draw;

  function automatic way_t first_from(way_mask_t ways, way_t start);
    for (int step = 0; step < NUM_WAYS; step++) begin
      way_t way = way_t'((int'(start) + step) % NUM_WAYS);
      if (ways[way]) return way;
    end
    return start;
  endfunction

  always_comb begin
    way_mask_t eligible;
    way_mask_t clean;
    for (int way = 0; way < NUM_WAYS; way++) begin
      eligible[way] = !m_s3.ways[way].state.lost && !open_ways[way]
                   && !(m_s3.hit && (m_s3.hit_way == way_t'(way)));
      clean[way] = eligible[way] && !(m_s3.ways[way].state.valid && m_s3.ways[way].state.dirty);
    end
    victim             = '0;
    victim.found       = victim_draw.found && (eligible != '0);
    victim.way         = first_from(eligible, victim_draw.start);
    victim.dirty       = m_s3.ways[victim.way].state.valid && m_s3.ways[victim.way].state.dirty;
    victim.line        = {m_s3.ways[victim.way].tag, m_s3.set};
    victim.wb_free     = victim_draw.wb_free;
    victim.wb_slot     = victim_draw.wb_slot;
    victim.clean_found = victim_draw.clean_found && (clean != '0);
    victim.clean_way   = first_from(clean, victim_draw.clean_start);
  end

  task automatic victim_next();
    victim_draw_t draw;
    draw.found       = ($urandom_range(0, 9) != 0);
    draw.start       = way_t'($urandom_range(0, NUM_WAYS - 1));
    draw.wb_free     = ($urandom_range(0, 2) != 0);
    draw.wb_slot     = wb_idx_t'($urandom_range(0, WB_ENTRIES - 1));
    draw.clean_found = ($urandom_range(0, 2) != 0);
    draw.clean_start = way_t'($urandom_range(0, NUM_WAYS - 1));
    victim_draw <= draw;
  endtask

  // Reference decision for one S3 pass, written from the fill rules
  task automatic m_check();
    fb_idx_t     slot = m_s3.src;
    id_t         id = id_t'(id_of_line(m_s3.line));
    bit          release_pass = release_owed[slot];
    bit          answer_error = fake_live[id] || home_id_error[id];
    bit          error;
    bit          grant_e = !fake_live[id] && home_id_unique[id];
    int          entry = -1;
    bit          store;
    bit          hit = m_s3.hit;
    line_state_t hit_state = m_s3.ways[m_s3.hit_way].state;
    bit          victim_ok = victim.found && (!victim.dirty || victim.wb_free);
    way_t        way = victim_ok ? victim.way : victim.clean_way;
    bit          can = victim_ok || victim.clean_found;
    bit          exp_replay;
    bit          drop_shared;

    entry = entry_of_id(id);
    store = (entry >= 0) && st_valid && (int'(st_entry) == entry);

    if (release_pass) begin
      int old_entry = slot_fill[slot].entry;
      if (!m_act.release_line || (m_act.rel_line != m_s3.line) || m_act.tag_wr || m_act.wr_line
          || m_act.rd_line || m_act.replay)
        fail("release_pass pass");
      if (!slot_fill[slot].valid) fail("release pass of a slot without a claimed fill");
      for (int load = 0; load < slot_fill[slot].num_loads; load++) begin
        if (!slot_fill[slot].answered[load]) fail("release pass before a merged load's answer");
      end
      // The slot's entry can have retired and taken another line by now, whose store must not
      // be merged here. No port shows such a merge, so the decision is read inside the unit.
      if (u_ufill.merge_store) fail("release pass merged a store");
      if (slot_fill[slot].retired && entries[old_entry].valid) begin
        reused_releases++;
        if (st_valid && (int'(st_entry) == old_entry)) reused_store_releases++;
      end
      releases++;
      release_owed[slot] = 1'b0;
      schedule(slot, 1'b0, m_s3.line, entry, 1'b0);
      return;
    end

    // An error answer, a lost way near the line or an entry with bad parity make an error
    // fill. Bad parity in the set replays any other fill.
    error = answer_error || s3_lost_near || ((entry >= 0) && entries[entry].bad);
    exp_replay = !answer_error
              && (s3_parity_bad
               || (!error && (snp_pending || (store && grant_e && !hit && !can))));
    if (m_act.replay != exp_replay) begin
      fail($sformatf("replay %0d, expected %0d", m_act.replay, exp_replay));
      return;
    end
    if (exp_replay) begin
      replays++;
      if (s3_parity_bad) parity_replays++;
      return;
    end

    // No decided pass writes or releases a line whose merged loads are still open
    if ((m_act.wr_line && s3_open_ways[m_act.wr_way])
        || (m_act.tag_wr && s3_open_ways[m_act.tag_way]))
      fail($sformatf("write into way %0d of set %0d, whose line has loads open",
                     m_act.wr_line ? m_act.wr_way : m_act.tag_way, m_s3.set));
    for (int other = 0; other < FB_ENTRIES; other++) begin
      if (m_act.release_line && (other != int'(slot)) && slot_open[other]
          && (m_act.rel_line == slot_fill[other].line))
        fail($sformatf("release of line %h while slot %0d has loads open", m_act.rel_line, other));
    end

    if ((entry >= 0) != fill_claim.valid) fail("claim");
    if (entry >= 0) begin
      slot_fill[slot]           = '{default: '0};
      slot_fill[slot].valid     = 1'b1;
      slot_fill[slot].entry     = entry;
      slot_fill[slot].id        = id;
      slot_fill[slot].line      = m_s3.line;
      slot_fill[slot].set       = m_s3.set;
      slot_fill[slot].num_loads = entries[entry].num_loads;
      grant_of_entry[entry]  = grant_e;
      error_of_entry[entry]  = error;
      poison_of_entry[entry] = fake_live[id] ? '0 : home_id_poison[id];
      merged_of_entry[entry] = 1'b0;
    end

    if (error) begin
      error_fills++;
      if (s3_lost_near && !answer_error) lost_fills++;
      if ((entry >= 0) && entries[entry].bad) bad_fills++;
      // An error answer lets the home node drop the cache as a holder, so an S copy of the
      // line is invalidated and released
      drop_shared = answer_error && hit && !hit_state.writable;
      if ((entry >= 0) && hit && !drop_shared) hold_line(slot, m_s3.hit_way);
      if (drop_shared) begin
        if (!m_act.tag_wr || (m_act.tag_way != m_s3.hit_way) || m_act.tag_val.state.valid ||
            !m_act.release_line || (m_act.rel_line != m_s3.line) || m_act.wr_line || m_act.rd_line)
          fail("error fill on a line in S");
      end else if (m_act.tag_wr || m_act.wr_line || m_act.rd_line || m_act.release_line) begin
        fail("error fill acted");
      end
      schedule(slot, 1'b0, m_s3.line, entry, 1'b0);
      return;
    end

    if ((entry >= 0) && hit) hold_line(slot, m_s3.hit_way);
    if (hit && (hit_state.writable || !grant_e)) begin
      drops++;
      if (m_act.tag_wr || m_act.wr_line || m_act.rd_line || m_act.release_line) fail("drop acted");
      schedule(slot, 1'b0, m_s3.line, entry, 1'b0);
    end else if (hit) begin
      upgrades++;
      if (!m_act.tag_wr || (m_act.tag_way != m_s3.hit_way)) fail("upgrade tag write");
      if (store) begin
        merged_of_entry[entry] = 1'b1;
        if (!m_act.wr_line || (m_act.wr_way != m_s3.hit_way) || !m_act.wr_tag.state.dirty
            || m_act.tag_val.state.valid)
          fail("upgrade with the store");
      end else if (m_act.wr_line || !m_act.tag_val.state.writable || !m_act.tag_val.state.valid
                   || m_act.tag_val.state.dirty) begin
        fail("upgrade in place");
      end
      schedule(slot, m_act.wr_line, m_s3.line, entry, store);
    end else if (can) begin
      bit way_valid = m_s3.ways[way].state.valid;
      bit dirty = victim_ok && victim.dirty;
      installs++;
      if (entry >= 0) hold_line(slot, way);
      if (s3_open_ways != '0) begin
        open_installs++;
        if (s3_open_ways[victim_ok ? victim_draw.start : victim_draw.clean_start]) open_dodges++;
      end
      if (store && grant_e) merged_of_entry[entry] = 1'b1;
      if (!m_act.wr_line || (m_act.wr_way != way) || (m_act.wr_slot != slot)) fail("install way");
      if (m_act.tag_wr != way_valid) fail("install invalidation");
      if (m_act.rd_line != dirty) fail("install victim read");
      if (dirty && (m_act.rd_slot != victim.wb_slot)) fail("victim write-back slot");
      if (m_act.release_line != way_valid) fail("victim release_pass");
      if (way_valid && (m_act.rel_line != {m_s3.ways[way].tag, m_s3.set})) fail("victim line");
      if (m_act.wr_tag.tag != m_s3.line[LINE_W-1-:TAG_W]) fail("install tag");
      if (!m_act.wr_tag.state.valid || (m_act.wr_tag.state.writable != grant_e)
          || (m_act.wr_tag.state.dirty != (store && grant_e)))
        fail("install state");
      if (m_act.wr_tag.state.prefetch != ((entry >= 0) ? !entries[entry].demand : 1'b1))
        fail("install prefetch bit");
      if (!m_act.plru_touch) fail("install PLRU touch");
      schedule(slot, 1'b1, m_s3.line, entry, store && grant_e);
    end else begin
      noway++;
      if (m_act.tag_wr || m_act.wr_line || m_act.rd_line || m_act.release_line)
        fail("no-way acted");
      schedule(slot, 1'b0, m_s3.line, entry, 1'b0);
      if ((entry >= 0) && (entries[entry].num_loads != 0)) release_owed[slot] = 1'b1;
    end
  endtask

  task automatic hold_line(fb_idx_t slot, way_t way);
    slot_fill[slot].held = 1'b1;
    slot_fill[slot].way  = way;
  endtask

  // Line data at the done of a move, read through the line mover's port. The earliest done is
  // S4 + 2, the first cycle the line mover may read the slot.
  task automatic check_line(m_move_t move);
    if (fb_rd_slot != move.slot) fail("line mover port not on the slot");
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      bit poisoned = (move.entry >= 0) ? expect_poison(
          home_id_poison[move.id], word, move.entry, move.dirty
      ) : home_id_poison[move.id][word];
      if (poisoned != check_poison[word])
        fail($sformatf(
             "line %h word %0d poison %0d, expected %0d",
             move.line,
             word,
             check_poison[word],
             poisoned
             ));
      else if (!poisoned && (check_data[word] != expect_word(
              move.line, word, move.entry, move.dirty
          )))
        fail($sformatf(
             "line %h word %0d data %h, expected %h",
             move.line,
             word,
             check_data[word],
             expect_word(
                 move.line, word, move.entry, move.dirty
             )
             ));
    end
  endtask

  task automatic schedule(fb_idx_t slot, bit move, line_t line, int entry, bit dirty);
    m_move_t item;
    int unsigned last = (done_queue.size() != 0) ? done_queue[$].at : 0;
    item.slot  = slot;
    item.move  = move;
    item.line  = line;
    item.entry = entry;
    item.dirty = dirty;
    item.id    = id_of_line(line);
    item.at    = move ? cycle + $urandom_range(3, 12) : cycle + 1;
    if (item.at <= last) item.at = last + 1;
    done_queue.push_back(item);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("txn=%d", num_txn));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("rate_answer_late=%d", rate_answer_late));
    void'($value$plusargs("rate_cmo=%d", rate_cmo));
    void'($value$plusargs("rate_retire=%d", rate_retire));
    void'($value$plusargs("min_cmos_retired=%d", min_cmos_retired));
    void'($value$plusargs("rate_req_ready=%d", rate_req_ready));
    void'($value$plusargs("rate_release_late=%d", rate_release_late));
    void'($value$plusargs("min_late_releases=%d", min_late_releases));
    void'($value$plusargs("min_open_installs=%d", min_open_installs));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    for (int index = 0; index < LINE_POOL; index++) begin
      // Lines share a few sets so installs and same-set passes meet
      pool[index] = {36'(index * 7919 + 1), 6'(index % 5)};
      line_busy[index] = 1'b0;
      line_held[index] = 1'b0;
    end
    for (int id = 0; id < NUM_IDS; id++) ref_alloc[id] = -1;
    req_ready     = 1'b0;
    req_credit    = 1'b0;
    rsp_valid     = 1'b0;
    rsp_flit      = '0;
    wb_hdr        = '0;
    mshr_req      = '0;
    id_update     = '0;
    lane_line     = '0;
    cmo_req       = '0;
    wb_hdr_clean  = 1'b0;
    wd_retire     = '0;
    wd_release    = '0;
    prio_check    = 1'b0;
    m_ready       = 1'b0;
    m_s3          = '0;
    m_done        = '0;
    snp_pending   = 1'b0;
    victim_draw   = '0;
    fb_rd_slot    = '0;
    st_done_ready = 1'b0;
    ret_done      = '0;
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) answers_due[lane].delete();
    rst_n         = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    while (((txn_done < txn_made) || (txn_made < num_txn) || (home_queue.size() != 0)
            || rsp_busy || cmo_busy || wd_retire.valid || (release_queue.size() != 0))
           && (cycle < MAX_CYCLES)) begin
      @(posedge clk);
      if ((reset_at != 0) && (cycle == reset_at)) begin
        rst_n <= 1'b0;
        @(negedge clk);
        tb_reset();
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        resets++;
      end
    end
    // CompAcks still in the link at a slow request channel are waited for
    while ((home_id_live.or() != 1'b0) && (cycle < MAX_CYCLES)) @(posedge clk);
    repeat (50) @(posedge clk);

    if (cycle >= MAX_CYCLES)
      fail($sformatf("hang: %0d of %0d transactions done", txn_done, txn_made));
    if (free_ids != (ID_W + 1)'(WB_ID_BASE))
      fail($sformatf("%0d read IDs free at the end", free_ids));
    if (untracked_cnt != '0) fail("untracked IDs left at the end");
    if (late_releases < min_late_releases)
      fail($sformatf("%0d releases right after a late response, %0d wanted", late_releases,
                     min_late_releases));
    if (open_installs < min_open_installs)
      fail($sformatf("%0d installs in a set with loads open, %0d wanted", open_installs,
                     min_open_installs));
    if (cmos_retired < min_cmos_retired)
      fail($sformatf("%0d CMOs answered by a retirement, %0d wanted", cmos_retired,
                     min_cmos_retired));
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      if (fill_busy[slot].valid) fail($sformatf("slot %0d busy at the end", slot));
      if (slot_fill[slot].valid) fail($sformatf("fill of slot %0d never finished", slot));
    end
    if ((resets == 0) && (answers_seen != loads_returned))
      fail($sformatf("%0d of %0d merged loads answered", answers_seen, loads_returned));
    for (int id = 0; id < NUM_IDS; id++) begin
      if (home_id_live[id]) fail($sformatf("ID %0d still open at the home node", id));
      if (unresolved[id]) fail($sformatf("retired ID %0d never resolved", id));
    end

    $display("transactions %0d, loads %0d, installs %0d, upgrades %0d, drops %0d, no-way %0d",
             txn_done, loads_returned, installs, upgrades, drops, noway);
    $display("replays %0d, releases %0d, reissues %0d, adoptions %0d, stores %0d, error fills %0d",
             replays, releases, reissues, adoptions, stores_done, error_fills);
    $display("write-backs %0d, L2-only %0d, CompAcks %0d, resets %0d", wbacks, l2_done, acks_seen,
             resets);
    $display("retirements %0d, late responses %0d, releases %0d, CMOs %0d, WRITE_CLEANs %0d",
             retirements, late_responses, id_releases, cmos_done, clean_wbs);
    $display("CMOs answered by a retirement %0d, releases right after a late response %0d",
             cmos_retired, late_releases);
    $display(
        "bad entries %0d, their fills %0d, parity replays %0d, lost-way fills %0d, reclaims %0d",
        bad_entries, bad_fills, parity_replays, lost_fills, reclaims);
    $display("search checks %0d, count checks %0d", search_checks, count_checks);
    $display("cycles with open ways %0d, installs beside them %0d, victims moved off them %0d",
             open_checks, open_installs, open_dodges);
    $display("release passes after the entry took another line %0d, with its store pending %0d",
             reused_releases, reused_store_releases);
    if (errors != 0) $fatal(1, "0 passed, 1 failed");
    $display("1 passed, 0 failed");
    $finish;
  end

endmodule
