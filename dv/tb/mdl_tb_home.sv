// Home node with memory for one or two caches, and the link checkers
module mdl_tb_home
  import mdl_pkg::*;
  import mdl_tb_pkg::*;
  import mdl_tb_amo_pkg::*;
#(
    parameter int NUM_CACHES = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic       [NUM_CACHES-1:0] req_valid,
    output logic       [NUM_CACHES-1:0] req_ready,
    input  req_flit_t  [NUM_CACHES-1:0] req,
    output logic       [NUM_CACHES-1:0] req_credit,
    output logic       [NUM_CACHES-1:0] rsp_valid,
    input  logic       [NUM_CACHES-1:0] rsp_ready,
    output rsp_flit_t  [NUM_CACHES-1:0] rsp,
    output logic       [NUM_CACHES-1:0] snp_valid,
    input  logic       [NUM_CACHES-1:0] snp_ready,
    output snp_flit_t  [NUM_CACHES-1:0] snp,
    input  logic       [NUM_CACHES-1:0] snp_credit,
    input  logic       [NUM_CACHES-1:0] srsp_valid,
    output logic       [NUM_CACHES-1:0] srsp_ready,
    input  srsp_flit_t [NUM_CACHES-1:0] srsp,
    input  logic       [NUM_CACHES-1:0] rel_valid,
    input  line_t      [NUM_CACHES-1:0] rel_line
);

  typedef enum int {
    T_WAIT,
    T_SNOOP,
    T_LATENCY,
    T_QUEUED,
    T_ACK_WAIT,
    T_DONE
  } txn_state_e;

  class home_txn;
    int         cache;
    id_t        id;
    req_op_e    op;
    longint     line;
    longint     arrive;
    bit         external;
    snp_op_e    ext_op;
    txn_state_e state;
    int         snoops_left;
    longint     ready_at;
    bit         error;
    bit         grant_unique;
    word_t      data         [WORDS_PER_LINE];
    bit         poison       [WORDS_PER_LINE];
    rsp_op_e    rsp_op;
    longint     beat0;
    bit         line_freed;
  endclass

  class snoop_out;
    home_txn txn;
    int      cache;
    snp_op_e op;
    longint  line;
    int      held;
    longint  sent;
    bit      got_first;
    bit      shared;
    bit      has_data;
    word_t   data      [WORDS_PER_LINE];
    bit      poison    [WORDS_PER_LINE];
  endclass

  typedef struct {
    int     cache;
    longint line;
    longint since;
    longint due;
    string  what;
  } rel_check_t;

  home_txn txns[$];
  home_txn id_txn[NUM_CACHES][NUM_IDS];
  int out_line[NUM_CACHES][longint];
  bit line_busy[longint];
  bit in_l2[longint];
  int credits_held[NUM_CACHES];  // credits the cache may still spend
  int credits_due[NUM_CACHES];  // credits to return
  int credits_init[NUM_CACHES];
  home_txn rspq[NUM_CACHES][$];
  bit rsp_presenting[NUM_CACHES];
  int rsp_beat[NUM_CACHES];
  snoop_out snpq[NUM_CACHES][$];
  snoop_out snp_sid[NUM_CACHES][8];
  bit snp_presenting[NUM_CACHES];
  snoop_out snp_shown[NUM_CACHES];
  int snp_sid_shown[NUM_CACHES];
  int snp_credits[NUM_CACHES];
  int snp_outstanding[NUM_CACHES];
  word_t wb_data[NUM_CACHES][WB_ENTRIES][WORDS_PER_LINE];
  bit wb_poison[NUM_CACHES][WB_ENTRIES][WORDS_PER_LINE];
  int wb_beats[NUM_CACHES][WB_ENTRIES];
  rel_check_t rel_checks[$];
  bit wback_open[NUM_CACHES][longint];  // WriteBack taken, WbAck not yet delivered

  // Set by a test: the home takes a cache's write-backs and moves on to other
  // transactions of the line, but its WbAcks wait in the response queue
  bit hold_wback_ack[NUM_CACHES];

  // Random holds of the request channel
  bit req_held;
  longint held_from[$];
  longint held_to[$];

  initial begin
    req_held = 1'b0;
    wait (home_req_hold_period > 0);
    while (!injectors_off) begin
      repeat (home_req_hold_period / 2 + urand(home_req_hold_period)) @(posedge clk);
      if (injectors_off) break;
      held_from.push_back(cycle);
      req_held = 1'b1;
      repeat (home_req_hold_len / 3 + urand(home_req_hold_len - home_req_hold_len / 3 + 1))
        @(posedge clk);
      req_held = 1'b0;
      held_to.push_back(cycle);
    end
  end

  // Answers given while the channel was held, those of them given after the
  // line's Data and before its CompAck reached us, and the most CompAcks of the
  // cache that were still waiting when such a Data came
  function automatic void report_holds();
    longint held_cycles;
    int ordered;
    int ordered_early;
    int stores_early;
    int most_ahead;
    longint worst;
    if (held_to.size() < held_from.size()) held_to.push_back(cycle);
    held_cycles = 0;
    foreach (held_from[h]) held_cycles += held_to[h] - held_from[h];
    ordered = 0;
    ordered_early = 0;
    stores_early = 0;
    most_ahead = 0;
    worst = 0;
    foreach (st_log[id]) begin
      bit held;
      bit early;
      longint beat;
      if (!(st_log[id].op inside {ST_OP_STORE, ST_OP_AMO, ST_OP_LR, ST_OP_CBO_ZERO})) continue;
      held = 1'b0;
      foreach (held_from[h])
        if (st_log[id].resp > held_from[h] && st_log[id].resp <= held_to[h]) held = 1'b1;
      if (!held) continue;
      early = 1'b0;
      foreach (ack_log[a]) begin
        if (ack_log[a].cache == st_log[id].cache && ack_log[a].line == line_key(st_log[id].paddr) &&
            ack_log[a].beat0 >= st_log[id].accept && ack_log[a].beat0 < st_log[id].resp &&
            ack_log[a].at > st_log[id].resp) begin
          early = 1'b1;
          beat  = ack_log[a].beat0;
        end
      end
      if (st_log[id].op == ST_OP_STORE) begin
        if (early) stores_early++;
        continue;
      end
      ordered++;
      if (early) begin
        int ahead;
        ahead = 0;
        foreach (ack_log[a])
          if (ack_log[a].cache == st_log[id].cache && ack_log[a].beat0 < beat &&
              ack_log[a].at > beat)
            ahead++;
        ordered_early++;
        if (ahead > most_ahead) most_ahead = ahead;
        if (st_log[id].resp - beat > worst) worst = st_log[id].resp - beat;
      end
    end
    figure("req_holds", real'(held_from.size()), "holds");
    figure("req_held_cycles", real'(held_cycles), "cycles");
    figure("req_held_ordered_answers", real'(ordered), "answers");
    figure("req_held_ordered_before_ack", real'(ordered_early), "answers");
    figure("req_held_ordered_acks_ahead_max", real'(most_ahead), "CompAcks");
    figure("req_held_stores_before_ack", real'(stores_early), "answers");
    figure("req_held_worst_answer_after_data", real'(worst), "cycles");
  endfunction

  final if (home_req_hold_period > 0) report_holds();

  initial begin
    req_ready = '0;
    req_credit = '0;
    rsp_valid = '0;
    rsp = '0;
    snp_valid = '0;
    snp = '0;
    srsp_ready = '0;
  end

  // Snoop data from a copy that the home node holds clean. A way whose state
  // failed its parity is written back whatever it held, and until its WbAck a
  // snoop gets the data from the write-back buffer. So each of these must have
  // a WRITE_BACK of the line from that cache near it, which may also come after
  // the snoop while its header waits for a credit.
  localparam int CLEAN_DATA_WINDOW = 200;

  typedef struct {
    int     cache;
    longint line;
    longint at;
    string  held;
  } clean_data_t;
  clean_data_t clean_data[$];

  function automatic void check_clean_data();
    foreach (clean_data[i]) begin
      bit found;
      found = 1'b0;
      foreach (req_log[r]) begin
        if (req_log[r].cache == clean_data[i].cache && longint'(req_log[r].line) == clean_data[i].line &&
            req_log[r].op == REQ_WRITE_BACK && req_log[r].at >= clean_data[i].at - CLEAN_DATA_WINDOW &&
            req_log[r].at <= clean_data[i].at + CLEAN_DATA_WINDOW)
          found = 1'b1;
      end
      checks++;
      if (!found)
        tb_error($sformatf(
                 "cache %0d returned snoop data at %0d for line %h %s, with no write-back of it near",
                 clean_data[i].cache,
                 clean_data[i].at,
                 clean_data[i].line,
                 clean_data[i].held
                 ));
    end
    clean_data.delete();
  endfunction

  function automatic void reset_all();
    txns.delete();
    line_busy.delete();
    for (int c = 0; c < NUM_CACHES; c++) begin
      for (int i = 0; i < NUM_IDS; i++) id_txn[c][i] = null;
      out_line[c].delete();
      wback_open[c].delete();
      credits_held[c] = 0;
      credits_due[c]  = 0;
      credits_init[c] = home_credits;
      rspq[c].delete();
      rsp_presenting[c] = 1'b0;
      rsp_beat[c] = 0;
      snpq[c].delete();
      for (int s = 0; s < 8; s++) snp_sid[c][s] = null;
      snp_presenting[c] = 1'b0;
      snp_credits[c] = 0;
      snp_outstanding[c] = 0;
      for (int w = 0; w < WB_ENTRIES; w++) wb_beats[c][w] = 0;
    end
    rel_checks.delete();
    if (refm != null) refm.reset_sync();
    if (amo_ref != null) amo_ref.reset_sync();
  endfunction

  function automatic int read_latency(longint line);
    if (home_line_lat.exists(line)) return home_line_lat[line];
    case (home_lat_mode)
      0: return home_l2_lat;
      1: return home_llc_lat;
      3: return home_l2_lat + int'(urand(home_llc_lat - home_l2_lat + 1));
      default: begin
        if (in_l2.exists(line)) return home_l2_lat;
        in_l2[line] = 1'b1;
        return home_llc_lat;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Request channel
  // ---------------------------------------------------------------------------

  function automatic void take_header(int c, req_flit_t flit);
    home_txn  txn;
    req_rec_t rec;
    longint   line;
    line = longint'(flit.hdr_line);
    requests_seen++;
    rec.cache = c;
    rec.at = cycle;
    rec.id = flit.hdr_id;
    rec.op = flit.hdr_op;
    rec.line = flit.hdr_line;
    req_log.push_back(rec);
    tb_info($sformatf(
            "cache %0d request %s id %0d line %h", c, flit.hdr_op.name(), flit.hdr_id, flit.hdr_line
            ));

    checks++;
    if (credits_held[c] <= 0)
      tb_error(
          $sformatf(
          "cache %0d sent header %s id %0d without a credit", c, flit.hdr_op.name(), flit.hdr_id));
    else credits_held[c]--;
    if (flit.hdr_op inside {REQ_WRITE_BACK, REQ_WRITE_CLEAN}) begin
      tb_check(flit.hdr_id >= WB_ID_BASE, $sformatf(
               "cache %0d write-back with read ID %0d", c, flit.hdr_id));
    end else begin
      tb_check(flit.hdr_id < WB_ID_BASE, $sformatf(
               "cache %0d %s with write-back ID %0d", c, flit.hdr_op.name(), flit.hdr_id));
    end
    if (id_txn[c][flit.hdr_id] != null) begin
      tb_error($sformatf("cache %0d reused ID %0d while it is outstanding", c, flit.hdr_id));
      return;
    end
    checks++;
    if (out_line[c].exists(line))
      tb_error($sformatf(
               "cache %0d sent %s for line %h while ID %0d is outstanding for it",
               c,
               flit.hdr_op.name(),
               line,
               out_line[c][line]
               ));
    else out_line[c][line] = int'(flit.hdr_id);

    txn = new();
    txn.cache = c;
    txn.id = flit.hdr_id;
    txn.op = flit.hdr_op;
    txn.line = line;
    txn.arrive = cycle;
    txn.state = T_WAIT;
    id_txn[c][flit.hdr_id] = txn;
    if (txn.op inside {REQ_WRITE_BACK, REQ_WRITE_CLEAN}) wb_beats[c][txn.id-WB_ID_BASE] = 0;
    txns.push_back(txn);
    count_read_ids(c);
  endfunction

  function automatic void count_read_ids(int c);
    int n;
    n = 0;
    for (int i = 0; i < WB_ID_BASE; i++) if (id_txn[c][i] != null) n++;
    if (n > peak_read_ids[c]) peak_read_ids[c] = n;
  endfunction

  function automatic void take_ack(int c, id_t id);
    home_txn txn;
    txn = id_txn[c][id];
    checks++;
    if (txn == null || txn.rsp_op != RSP_DATA || txn.state != T_ACK_WAIT) begin
      tb_error($sformatf(
               "cache %0d CompAck for ID %0d without a Data response waiting for it", c, id));
      return;
    end
    ack_log.push_back('{c, id, txn.line, txn.beat0, cycle});
    if (txn.error) refm.error_acked(txn.line, c, cycle);
    if (!txn.error) begin
      fill_residency_sum += cycle - txn.beat0;
      fill_residency_count++;
    end
    finish(txn);
  endfunction

  function automatic void take_wb_beat(int c, req_flit_t flit);
    home_txn txn;
    int slot;
    txn = id_txn[c][flit.wb_id];
    checks++;
    if (txn == null || !(txn.op inside {REQ_WRITE_BACK, REQ_WRITE_CLEAN})) begin
      tb_error($sformatf(
               "cache %0d write-back beat for ID %0d with no write-back header", c, flit.wb_id));
      return;
    end
    slot = int'(flit.wb_id) - WB_ID_BASE;
    if (int'(flit.wb_beat) != wb_beats[c][slot]) begin
      tb_error($sformatf(
               "cache %0d write-back ID %0d beat %0d out of order", c, flit.wb_id, flit.wb_beat));
      return;
    end
    for (int i = 0; i < BEAT_WORDS; i++) begin
      wb_data[c][slot][4*flit.wb_beat+i]   = flit.wb_data[64*i+:64];
      wb_poison[c][slot][4*flit.wb_beat+i] = flit.wb_poison[i];
    end
    wb_beats[c][slot]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------

  function automatic void finish(home_txn txn);
    txn.state = T_DONE;
    if (!txn.line_freed && line_busy.exists(txn.line)) line_busy.delete(txn.line);
    if (!txn.external) begin
      id_txn[txn.cache][txn.id] = null;
      if (out_line[txn.cache].exists(txn.line) && out_line[txn.cache][txn.line] == int'(txn.id))
        out_line[txn.cache].delete(txn.line);
    end
  endfunction

  function automatic void send_snoop(home_txn txn, int target, snp_op_e op);
    snoop_out s;
    s = new();
    s.txn = txn;
    s.cache = target;
    s.op = op;
    s.line = txn.line;
    s.held = int'(refm.dir_get(txn.line, target));
    snpq[target].push_back(s);
    txn.snoops_left++;
  endfunction

  // A snoop for another agent's transaction that the home node orders ahead of
  // the cache's own read of the line, whose response waits for it. No Data for
  // the line may be on its way to the cache (obligation 3).
  function automatic void snoop_ahead(int c, longint line, snp_op_e op);
    home_txn txn;
    // Cleared by hand because Verilator, where a test task with delays inlines
    // this function, keeps the handle of the previous call instead of null.
    txn = null;
    foreach (txns[i]) begin
      if (txns[i].cache == c && txns[i].line == line && !txns[i].external) begin
        if (txns[i].state inside {T_QUEUED, T_ACK_WAIT})
          tb_error($sformatf("snoop ahead of line %h with its Data already sent to cache %0d", line,
                             c));
        else if (txns[i].state == T_LATENCY && txn == null) txn = txns[i];
      end
    end
    if (txn == null) begin
      txn = new();
      txn.cache = c;
      txn.line = line;
      txn.external = 1'b1;
      txn.ext_op = op;
      txn.arrive = cycle;
      txn.line_freed = 1'b1;
      txns.push_back(txn);
    end
    txn.state = T_SNOOP;
    send_snoop(txn, c, op);
  endfunction

  // A snoop for another agent, placed where the home node stands on the line.
  // While the cache's read is snooping elsewhere or waiting out its latency,
  // the snoop joins it, so the Data is built after this response and the
  // directory sees the two in that order. Otherwise it waits for the line.
  function automatic void snoop_in_order(int c, longint line, snp_op_e op);
    ext_snoop_t req;
    foreach (txns[i]) begin
      if (txns[i].cache == c && txns[i].line == line && !txns[i].external &&
          txns[i].state inside {T_SNOOP, T_LATENCY}) begin
        send_snoop(txns[i], c, op);
        txns[i].state = T_SNOOP;
        return;
      end
    end
    req.cache = c;
    req.line = line;
    req.op = op;
    req.not_before = cycle;
    ext_snoop_q.push_back(req);
  endfunction

  function automatic void start(home_txn txn);
    line_busy[txn.line] = 1'b1;
    txn.snoops_left = 0;
    if (!txn.external) credits_due[txn.cache]++;
    if (txn.external) begin
      send_snoop(txn, txn.cache, txn.ext_op);
    end else if (txn.op == REQ_READ_SHARED) begin
      for (int d = 0; d < NUM_CACHES; d++) begin
        if (d != txn.cache && refm.dir_get(txn.line, d) == DIR_E) send_snoop(txn, d, SNP_SHARED);
      end
    end else if (txn.op == REQ_READ_UNIQUE) begin
      for (int d = 0; d < NUM_CACHES; d++) begin
        if (d != txn.cache && refm.dir_get(txn.line, d) != DIR_I) send_snoop(txn, d, SNP_UNIQUE);
      end
    end else if (txn.op inside {REQ_CLEAN_SHARED, REQ_CLEAN_INV, REQ_MAKE_INV}) begin
      cmo_snoops(txn);
    end
    txn.state = (txn.snoops_left > 0) ? T_SNOOP : T_LATENCY;
    if (txn.state == T_LATENCY) schedule(txn);
  endfunction

  function automatic void schedule(home_txn txn);
    int lat;
    if (txn.external) begin
      finish(txn);
      return;
    end
    case (txn.op)
      REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2: lat = read_latency(txn.line);
      REQ_WRITE_BACK, REQ_WRITE_CLEAN: lat = home_wb_lat;
      default: lat = 4;
    endcase
    txn.ready_at = txn.arrive + lat;
    if (txn.ready_at <= cycle) txn.ready_at = cycle + 1;
    txn.state = T_LATENCY;
  endfunction

  // The response is built when it is queued, after any snoop data were written
  function automatic void build_response(home_txn txn);
    int c;
    c = txn.cache;
    txn.error = 1'b0;
    case (txn.op)
      REQ_READ_SHARED, REQ_READ_UNIQUE: begin
        txn.rsp_op = RSP_DATA;
        if (home_err_line.exists(txn.line) && home_err_line[txn.line] > 0) begin
          home_err_line[txn.line]--;
          txn.error = 1'b1;
          refm.error_response(txn.line, c, cycle);
          if (home_error_drops_holder) refm.dir_set(txn.line, c, DIR_I);
          return;
        end
        txn.grant_unique = 1'b1;
        if (txn.op == REQ_READ_SHARED) begin
          if (home_grant_shared || (home_shared_pct > 0 && chance(home_shared_pct)))
            txn.grant_unique = 1'b0;
          for (int d = 0; d < NUM_CACHES; d++) begin
            if (d != c && refm.dir_get(txn.line, d) != DIR_I) txn.grant_unique = 1'b0;
          end
        end
        for (int d = 0; d < NUM_CACHES; d++) begin
          if (d != c && refm.dir_get(txn.line, d) == DIR_E)
            tb_error($sformatf(
                     "home: line %h granted to cache %0d while cache %0d owns it", txn.line, c, d));
          if (d != c && txn.grant_unique && refm.dir_get(txn.line, d) != DIR_I)
            tb_error($sformatf(
                     "home: line %h granted E to cache %0d while cache %0d holds it", txn.line, c, d
                     ));
        end
        for (int w = 0; w < WORDS_PER_LINE; w++) begin
          longint   word;
          version_t ver;
          word = txn.line * WORDS_PER_LINE + w;
          txn.data[w] = refm.home_value(word);
          txn.poison[w] = refm.home_poisoned(word);
          ver = refm.current(word);
          checks++;
          if (ver.poison != txn.poison[w] || (!ver.poison && ver.value != txn.data[w]))
            tb_error($sformatf(
                     "home: line %h word %0d is %h at the home node but %h in the model (a store was lost)",
                     txn.line,
                     w,
                     txn.data[w],
                     ver.value
                     ));
        end
        refm.dir_set(txn.line, c, txn.grant_unique ? DIR_E : DIR_S);
        refm.set_clean(txn.line, c);
        refm.grant_set(txn.line, c, cycle);
      end
      REQ_READ_L2: txn.rsp_op = RSP_L2_ACK;
      REQ_WRITE_BACK, REQ_WRITE_CLEAN: begin
        int slot;
        txn.rsp_op = RSP_WB_ACK;
        slot = int'(txn.id) - WB_ID_BASE;
        if (refm.dir_get(txn.line, c) == DIR_E) begin
          for (int w = 0; w < WORDS_PER_LINE; w++) begin
            refm.check_line_data(c, txn.line, w, wb_data[c][slot][w], wb_poison[c][slot][w],
                                 "write-back");
            refm.home_write(txn.line * WORDS_PER_LINE + w, wb_data[c][slot][w],
                            wb_poison[c][slot][w]);
          end
          refm.set_clean(txn.line, c);
          if (txn.op == REQ_WRITE_BACK) begin
            wback_open[c][txn.line] = 1'b1;
            refm.dir_set(txn.line, c, DIR_I);
            rel_checks.push_back('{c, txn.line, refm.grant_time(txn.line, c), cycle + 2,
                                 "write-back"});
          end
        end
      end
      default: cmo_response(txn);
    endcase
  endfunction

  function automatic void advance();
    home_txn keep[$];
    foreach (txns[i]) begin
      home_txn txn;
      txn = txns[i];
      keep.push_back(txn);
      if (txn.state == T_WAIT && !line_busy.exists(txn.line)) start(txn);
      if (txn.state == T_LATENCY && txn.ready_at <= cycle && !home_hold_all &&
          !(home_hold_wback && txn.op inside {REQ_WRITE_BACK, REQ_WRITE_CLEAN}) &&
          !(home_hold_line.exists(
              txn.line
          ) && home_hold_line[txn.line])) begin
        if (txn.op inside {REQ_WRITE_BACK, REQ_WRITE_CLEAN} && !txn.external &&
            wb_beats[txn.cache][txn.id-WB_ID_BASE] < 2) begin
          // Beats still on their way
        end else begin
          build_response(txn);
          txn.state = T_QUEUED;
          rspq[txn.cache].push_back(txn);
          if (txn.rsp_op == RSP_WB_ACK && hold_wback_ack[txn.cache]) begin
            line_busy.delete(txn.line);
            txn.line_freed = 1'b1;
          end
        end
      end
    end
    txns.delete();
    foreach (keep[i]) if (keep[i].state != T_DONE) txns.push_back(keep[i]);

    // Test snoops
    while (ext_snoop_q.size() > 0 && ext_snoop_q[0].not_before <= cycle) begin
      home_txn txn;
      ext_snoop_t req;
      req = ext_snoop_q.pop_front();
      txn = new();
      txn.cache = req.cache;
      txn.line = req.line;
      txn.external = 1'b1;
      txn.ext_op = req.op;
      txn.arrive = cycle;
      txn.state = T_WAIT;
      txns.push_back(txn);
    end

    // Release checks that have come due
    begin
      rel_check_t later[$];
      foreach (rel_checks[i]) begin
        if (rel_checks[i].due > cycle) later.push_back(rel_checks[i]);
        else
          tb_check(rel_log[rel_checks[i].cache].exists(rel_checks[i].line
                   ) && rel_log[rel_checks[i].cache][rel_checks[i].line] >= rel_checks[i].since,
                   $sformatf(
                   "cache %0d line %h: %s without a line release since its grant in %0d",
                   rel_checks[i].cache,
                   rel_checks[i].line,
                   rel_checks[i].what,
                   rel_checks[i].since
                   ));
      end
      rel_checks = later;
    end
    home_busy = txns.size();
    for (int c = 0; c < NUM_CACHES; c++) home_credits_avail[c] = credits_held[c];
  endfunction

  `include "mdl_tb_home_cmo.svh"

  // ---------------------------------------------------------------------------
  // Snoop responses
  // ---------------------------------------------------------------------------

  function automatic void take_srsp(int c, srsp_flit_t flit);
    snoop_out s;
    s = snp_sid[c][flit.sid];
    if (s == null) begin
      tb_error($sformatf("cache %0d snoop response for sid %0d with no snoop", c, flit.sid));
      return;
    end
    if (flit.has_data) begin
      if (int'(flit.beat) != (s.got_first ? 1 : 0)) begin
        tb_error($sformatf(
                 "cache %0d snoop response sid %0d beat %0d out of order", c, flit.sid, flit.beat));
        return;
      end
      for (int i = 0; i < BEAT_WORDS; i++) begin
        s.data[4*flit.beat+i]   = flit.data[64*i+:64];
        s.poison[4*flit.beat+i] = flit.poison[i];
      end
      if (!s.got_first) begin
        s.got_first = 1'b1;
        s.shared = flit.shared;
        s.has_data = 1'b1;
        return;
      end
    end else begin
      if (s.got_first)
        tb_error($sformatf("cache %0d snoop sid %0d second beat without data", c, flit.sid));
      s.shared   = flit.shared;
      s.has_data = 1'b0;
    end
    snp_sid[c][flit.sid] = null;
    snp_outstanding[c]--;
    snoop_done(s);
  endfunction

  function automatic void snoop_done(snoop_out s);
    snp_rec_t rec;
    dir_e held;
    int c;
    c = s.cache;
    held = dir_e'(s.held);
    snoops_done++;
    rec.cache = c;
    rec.line = s.line;
    rec.op = s.op;
    rec.held = s.held;
    rec.shared = s.shared;
    rec.has_data = s.has_data;
    rec.sent = s.sent;
    rec.done = cycle;
    snp_log.push_back(rec);
    note_snoop(s);
    tb_info($sformatf(
            "cache %0d snoop %s line %h: shared %0d data %0d",
            c,
            s.op.name(),
            s.line,
            s.shared,
            s.has_data
            ));

    checks++;
    if (s.op == SNP_UNIQUE && s.shared)
      tb_error($sformatf("cache %0d kept line %h shared after SNP_UNIQUE", c, s.line));
    // A non-owner may return the data of a WriteBack the home node already took
    if (held == DIR_I && (s.shared || (s.has_data && !wback_open[c].exists(s.line))))
      tb_error($sformatf(
               "cache %0d answered a snoop of line %h it does not hold (shared %0d data %0d)",
               c,
               s.line,
               s.shared,
               s.has_data
               ));
    if (held == DIR_S && s.has_data && !data_allowed(c, s.line))
      clean_data.push_back('{c, s.line, cycle, "held in S"});
    if (held == DIR_E) begin
      if (!s.has_data && (refm.is_dirty(s.line, c) || refm.line_dirty(s.line)))
        tb_error($sformatf("cache %0d snoop of dirty line %h returned no data", c, s.line));
      if (s.has_data && !refm.is_dirty(
              s.line, c
          ) && !refm.store_inflight_line(
              c, s.line
          ) && !data_allowed(
              c, s.line
          ))
        clean_data.push_back('{c, s.line, cycle, "held clean in E"});
    end
    if (s.has_data && held == DIR_E) begin
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        refm.check_line_data(c, s.line, w, s.data[w], s.poison[w], "snoop data");
        refm.home_write(s.line * WORDS_PER_LINE + w, s.data[w], s.poison[w]);
      end
    end

    refm.set_clean(s.line, c);

    // The home's view of the line after the snoop
    if (s.op == SNP_UNIQUE || !s.shared) refm.dir_set(s.line, c, DIR_I);
    else refm.dir_set(s.line, c, DIR_S);

    // Every holder that lost or downgraded its copy must have released it
    if ((held != DIR_I && (s.op == SNP_UNIQUE || !s.shared)) ||
        (held == DIR_E && s.op == SNP_SHARED))
      rel_checks.push_back('{c, s.line, refm.grant_time(s.line, c), cycle + 3, s.op.name()});

    s.txn.snoops_left--;
    if (s.txn.snoops_left == 0) schedule(s.txn);
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling at the clock edge
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_all();
    end else begin
      for (int c = 0; c < NUM_CACHES; c++) begin
        if (rel_valid[c] === 1'b1) begin
          rel_log[c][longint'(rel_line[c])] = cycle;
          rel_count[c][longint'(rel_line[c])]++;
        end

        if (req_credit[c]) credits_held[c]++;
        if (snp_credit[c] === 1'b1) begin
          snp_credits[c]++;
          tb_check(snp_credits[c] + snp_outstanding[c] <= SNPQ_ENTRIES, $sformatf(
                   "cache %0d granted more than %0d snoop credits", c, SNPQ_ENTRIES));
        end

        if (req_valid[c] === 1'b1 && req_ready[c]) begin
          last_progress = cycle;
          tb_check(req[c].hdr_valid || req[c].ack_valid || req[c].wb_valid, $sformatf(
                   "cache %0d request flit with no valid part", c));
          if (req[c].hdr_valid) take_header(c, req[c]);
          if (req[c].ack_valid) take_ack(c, req[c].ack_id);
          if (req[c].wb_valid) take_wb_beat(c, req[c]);
        end else if (req_valid[c] !== 1'b0 && req_valid[c] !== 1'b1) begin
          tb_error($sformatf("cache %0d req_valid unknown", c));
        end

        if (srsp_valid[c] === 1'b1 && srsp_ready[c]) begin
          last_progress = cycle;
          take_srsp(c, srsp[c]);
        end

        if (rsp_valid[c] && rsp_ready[c] === 1'b1) begin
          home_txn txn;
          last_progress = cycle;
          txn = rspq[c][0];
          rsp_presenting[c] = 1'b0;
          tb_info($sformatf(
                  "cache %0d response %s id %0d line %h beat %0d error %0d data %h",
                  c,
                  txn.rsp_op.name(),
                  txn.id,
                  txn.line,
                  rsp_beat[c],
                  txn.error,
                  rsp[c].data
                  ));
          if (txn.rsp_op == RSP_DATA && !txn.error) rsp_data_beats++;
          if (rsp_beat[c] == 0) txn.beat0 = cycle;
          note_response(c, txn, rsp_beat[c]);
          if (txn.rsp_op == RSP_DATA && !txn.error && rsp_beat[c] == 0) begin
            rsp_beat[c] = 1;
          end else begin
            rsp_beat[c] = 0;
            void'(rspq[c].pop_front());
            if (txn.rsp_op == RSP_DATA) txn.state = T_ACK_WAIT;
            else finish(txn);
            if (txn.rsp_op == RSP_WB_ACK && wback_open[c].exists(txn.line))
              wback_open[c].delete(txn.line);
          end
        end

        if (snp_valid[c] && snp_ready[c] === 1'b1) begin
          snoop_out s;
          s = snp_shown[c];
          snp_presenting[c] = 1'b0;
          snp_sid[c][snp_sid_shown[c]] = s;
          snp_outstanding[c]++;
          snp_credits[c]--;
          s.sent = cycle;
          void'(snpq[c].pop_front());
        end
      end
      advance();
    end
  end

  // ---------------------------------------------------------------------------
  // Driving between clock edges
  // ---------------------------------------------------------------------------

  function automatic int free_sid(int c);
    for (int s = 0; s < 8; s++) if (snp_sid[c][s] == null) return s;
    return -1;
  endfunction

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CACHES; c++) begin
      if (!rst_n) begin
        req_ready[c]  <= 1'b0;
        req_credit[c] <= 1'b0;
        rsp_valid[c]  <= 1'b0;
        snp_valid[c]  <= 1'b0;
        srsp_ready[c] <= 1'b0;
        continue;
      end
      req_ready[c]  <= !chance(home_req_bp_pct) && !home_req_hold && !req_held;
      srsp_ready[c] <= !chance(home_srsp_bp_pct);

      // Header credits, the initial ones first
      if (credits_init[c] > 0) begin
        req_credit[c] <= 1'b1;
        credits_init[c]--;
      end else if (credits_due[c] > 0 && !home_credit_hold) begin
        req_credit[c] <= 1'b1;
        credits_due[c]--;
      end else begin
        req_credit[c] <= 1'b0;
      end

      // Responses, a Data response's beats back to back unless a gap is asked for
      if (!rsp_presenting[c] && rspq[c].size() > 0 &&
          !(hold_wback_ack[c] && rspq[c][0].rsp_op == RSP_WB_ACK)) begin
        if (rsp_beat[c] == 1 ? !chance(home_beat_gap_pct) : !chance(home_rsp_gap_pct))
          rsp_presenting[c] = 1'b1;
      end
      if (rsp_presenting[c]) begin
        home_txn   txn;
        rsp_flit_t flit;
        txn = rspq[c][0];
        flit = '0;
        flit.id = txn.id;
        flit.op = txn.rsp_op;
        flit.line = line_t'(txn.line);
        flit.error = txn.error;
        if (txn.rsp_op == RSP_DATA && !txn.error) begin
          flit.grant_unique = txn.grant_unique;
          flit.beat = rsp_beat[c][0];
          for (int i = 0; i < BEAT_WORDS; i++) begin
            flit.data[64*i+:64] = txn.data[4*rsp_beat[c]+i];
            flit.poison[i] = txn.poison[4*rsp_beat[c]+i];
          end
        end
        rsp[c] <= flit;
      end
      rsp_valid[c] <= rsp_presenting[c];

      // Snoops, each with a credit and a free snoop ID
      if (!snp_presenting[c] && snpq[c].size() > 0 && snp_credits[c] > 0 && free_sid(
              c
          ) >= 0 && !chance(
              home_snp_gap_pct
          )) begin
        snp_presenting[c] = 1'b1;
        snp_shown[c] = snpq[c][0];
        snp_sid_shown[c] = free_sid(c);
        snp_shown[c].held = int'(refm.dir_get(snp_shown[c].line, c));
      end
      if (snp_presenting[c]) begin
        snp[c].sid  <= snp_sid_shown[c][SNP_ID_W-1:0];
        snp[c].op   <= snp_shown[c].op;
        snp[c].line <= line_t'(snp_shown[c].line);
      end
      snp_valid[c] <= snp_presenting[c];
    end
  end

endmodule
