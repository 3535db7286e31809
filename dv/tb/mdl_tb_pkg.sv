// Testbench state, knobs and the transaction-level reference model
package mdl_tb_pkg;
  import mdl_pkg::*;

  localparam int MAX_CACHES = 2;
  localparam int NUM_TAGS = 256;

  // Run state
  longint cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned error_print_limit = 40;
  bit verbose;
  longint last_progress;
  bit quiet_reset;
  bit report_now;

  // Counts for the summary line
  int unsigned loads_done;
  int unsigned loads_retried;
  int unsigned loads_error;
  int unsigned stores_done;
  int unsigned stores_retried;
  int unsigned snoops_done;
  int unsigned requests_seen;

  // ---------------------------------------------------------------------------
  // Knobs, set by tests
  // ---------------------------------------------------------------------------

  int ld_gap_pct;
  int st_gap_pct;
  int st_resend_delay_max = 4;
  bit ld_reissue_retry = 1'b1;
  bit st_drop_restart;  // the next first resend goes without restart, once
  // A core that raises valid without waiting for ready and holds the request
  // until it is taken, and the store ports the store buffer may use
  bit st_hold_valid;
  bit [1:0] st_port_mask = 2'b11;

  int home_l2_lat = 15;
  int home_llc_lat = 60;
  int home_lat_mode;  // 0: every read at the L2 latency, 1: every read at the LLC latency, 2: L2 holds lines it served,
                     // 3: each read drawn between the two
  int home_wb_lat = 4;
  int home_credits = 16;
  bit home_credit_hold;
  int home_req_bp_pct;
  bit home_req_hold;  // req_ready low while set
  // Holds of req_ready now and then until the injectors stop: one every
  // period/2 to 3*period/2 cycles, each len/3 to len cycles long (period 0: none)
  int home_req_hold_period;
  int home_req_hold_len = 300;
  int home_rsp_gap_pct;
  int home_beat_gap_pct;
  int home_snp_gap_pct;
  int home_srsp_bp_pct;
  bit home_grant_shared;  // answer READ_SHARED with S even when no other cache holds the line
  int home_shared_pct;    // or, in this share of READ_SHARED responses, in percent
  bit home_hold_all;

  // Lines whose responses are held back, lines whose next Data is an error
  bit home_hold_line[longint];
  int home_err_line[longint];

  // Read latency of single lines, in place of the latency mode's
  int home_line_lat[longint];

  // An error response also ends the requester's record as a holder, where the
  // home node held it in S before (home node obligation 12 read literally)
  bit home_error_drops_holder;

  // Background injectors stop once traffic is over, and pause while a test
  // needs the caches left alone
  bit injectors_off;
  bit injectors_paused;

  // APB accesses in progress per cache, and a hold that keeps new ones from
  // starting, for example around a reset
  bit apb_busy[MAX_CACHES];
  bit apb_hold;

  // ---------------------------------------------------------------------------
  // Stimulus and completion records
  // ---------------------------------------------------------------------------

  typedef struct {
    int              id;
    vaddr_t          vaddr;
    size_e           size;
    bit              sign;
    logic [PC_W-1:0] pc;
    longint          not_before;
  } ld_item_t;

  typedef struct {
    int      id;
    int      cache;
    int      port;
    paddr_t  paddr;
    size_e   size;
    longint  accept;
    longint  resp;
    status_e status;
    word_t   data;
  } ld_log_t;

  typedef struct {
    int         id;
    st_op_e     op;
    amo_op_e    amo;
    paddr_t     paddr;
    word_t      data;
    logic [7:0] mask;
    longint     not_before;
  } st_item_t;

  typedef struct {
    int      id;
    int      cache;
    int      port;
    st_op_e  op;
    paddr_t  paddr;
    longint  accept;
    longint  resp;
    status_e status;
    int      attempts;
    word_t   data;
  } st_log_t;

  typedef struct {
    bit               hit;
    bit               fault;
    logic [PPN_W-1:0] ppn;
  } tlb_entry_t;

  ld_item_t ld_q[MAX_CACHES][NUM_LD_PORTS][$];
  st_item_t st_q[MAX_CACHES][$];
  st_item_t rfo_q[MAX_CACHES][$];
  ld_log_t ld_log[int];
  st_log_t st_log[int];
  // Attempts of STOREs and other ordered requests answered RETRY later than
  // t+5, by request id
  int store_late_retries[int];
  // Cycles of every RETRY later than t+5 to a STORE or ordered request, by request id
  longint late_retry_at[int][$];
  tlb_entry_t tlb_map[MAX_CACHES][longint];
  int next_id = 1;

  // Outstanding work, kept up to date by the models
  int ld_outstanding[MAX_CACHES];
  int st_outstanding[MAX_CACHES];
  int home_busy;
  int peak_read_ids[MAX_CACHES];  // most read IDs outstanding at once

  // Link events seen by the home model, for directed tests
  typedef struct {
    int      cache;
    longint  at;
    id_t     id;
    req_op_e op;
    line_t   line;
  } req_rec_t;

  req_rec_t req_log[$];

  // Snoops that a test asks the home node to send, as if another agent wanted the line
  typedef struct {
    int      cache;
    longint  line;
    snp_op_e op;
    longint  not_before;
  } ext_snoop_t;

  typedef struct {
    int      cache;
    longint  line;
    snp_op_e op;
    int      held;      // home's state of the line in that cache
    bit      shared;
    bit      has_data;
    longint  sent;
    longint  done;
  } snp_rec_t;

  typedef struct {
    int     cache;
    id_t    id;
    longint line;
    longint beat0;
    longint at;
  } ack_rec_t;

  ext_snoop_t ext_snoop_q[$];
  ack_rec_t ack_log[$];
  int home_credits_avail[MAX_CACHES];
  bit home_hold_wback;
  longint fill_residency_sum;
  int fill_residency_count;
  longint rsp_data_beats;
  snp_rec_t snp_log[$];
  longint rel_log[MAX_CACHES][longint];  // last release cycle per line
  int rel_count[MAX_CACHES][longint];

  // ---------------------------------------------------------------------------
  // Reporting and random numbers
  // ---------------------------------------------------------------------------

  function automatic void tb_error(string msg);
    errors++;
    if (errors <= error_print_limit) $display("ERROR @%0d: %s", cycle, msg);
    if (errors == error_print_limit) $display("ERROR @%0d: further errors not printed", cycle);
  endfunction

  function automatic void tb_check(bit ok, string msg);
    checks++;
    if (!ok) tb_error(msg);
  endfunction

  function automatic void tb_info(string msg);
    if (verbose) $display("INFO @%0d: %s", cycle, msg);
  endfunction

  function automatic void figure(string name, real value, string unit);
    $display("FIGURE %s %0.2f %s", name, value, unit);
  endfunction

  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic void rng_seed(longint unsigned seed);
    rng_state = seed * 64'h9e37_79b9_7f4a_7c15 + 64'h2545_f491_4f6c_dd1d;
    if (rng_state == 0) rng_state = 1;
  endfunction

  // xorshift64*, the same stream in every simulator
  function automatic longint unsigned rand64();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned urand(int unsigned range);
    if (range == 0) return 0;
    return int'(rand64() % longint'(range));
  endfunction

  function automatic bit chance(int pct);
    return urand(100) < pct;
  endfunction

  function automatic longint unsigned mix64(longint unsigned x);
    x ^= x >> 30;
    x *= 64'hbf58_476d_1ce4_e5b9;
    x ^= x >> 27;
    x *= 64'h94d0_49bb_1331_11eb;
    x ^= x >> 31;
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // Address helpers
  // ---------------------------------------------------------------------------

  function automatic paddr_t make_addr(longint unsigned tag, int set, int word, int offset = 0);
    paddr_t addr;
    addr = '0;
    addr[PA_W-1:PAGE_OFF_W] = tag[TAG_W-1:0];
    addr[PAGE_OFF_W-1:LINE_OFF_W] = set[SET_W-1:0];
    addr[LINE_OFF_W-1:WORD_OFF_W] = word[WORD_OFF_W-1:0];
    addr[WORD_OFF_W-1:0] = offset[WORD_OFF_W-1:0];
    return addr;
  endfunction

  function automatic longint word_index(paddr_t addr);
    return longint'(addr[PA_W-1:WORD_OFF_W]);
  endfunction

  function automatic longint line_key(paddr_t addr);
    return longint'(addr[PA_W-1:LINE_OFF_W]);
  endfunction

  function automatic int size_bytes(size_e size);
    return 1 << int'(size);
  endfunction

  // Bytes of a load from an aligned word, zero- or sign-extended
  function automatic word_t extract(word_t word, int offset, size_e size, bit sign);
    word_t value;
    int bits;
    bits  = 8 * size_bytes(size);
    value = word >> (8 * offset);
    if (bits < 64) begin
      if (sign && value[bits-1]) value = value | ({64{1'b1}} << bits);
      else value = value & ~({64{1'b1}} << bits);
    end
    return value;
  endfunction

  function automatic word_t merge_bytes(word_t old, word_t data, logic [7:0] mask);
    word_t result;
    for (int b = 0; b < 8; b++) result[8*b+:8] = mask[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  function automatic tlb_entry_t tlb_lookup(int cache, logic [VPN_W-1:0] vpn);
    tlb_entry_t entry;
    if (tlb_map[cache].exists(longint'(vpn))) return tlb_map[cache][longint'(vpn)];
    entry.hit   = 1'b1;
    entry.fault = 1'b0;
    entry.ppn   = vpn;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned value;
    bit              poison;
    longint          created;    // cycle of the DONE answer, or of the home's write
    longint          st_accept;  // acceptance cycle of the store that made it
    int              cache;      // -1: home node
    longint          seq;        // store's place in its cache's program order
  } version_t;

  class word_hist;
    version_t v[$];
  endclass

  typedef struct {
    int         cache;
    longint     seq;
    paddr_t     paddr;
    word_t      data;
    logic [7:0] mask;
    longint     accept;
  } inflight_t;

  typedef struct {
    int      cache;
    int      port;
    paddr_t  paddr;
    size_e   size;
    bit      sign;
    longint  accept;
    longint  resp;
    status_e status;
    word_t   data;
    int      id;
  } ld_check_t;

  // Directory states as the home node granted them
  typedef enum int {
    DIR_I = 0,
    DIR_S = 1,
    DIR_E = 2
  } dir_e;

  class mdl_tb_ref;
    longint unsigned data_seed;
    word_hist mem[longint];
    longint unsigned home_mem[longint];
    bit home_poison[longint];
    inflight_t inflight[int];
    int next_inflight;
    ld_check_t deferred[$];
    int dir[longint];  // two bits per cache
    longint granted[longint];  // key: line * MAX_CACHES + cache
    longint store_seq[MAX_CACHES];
    longint error_line[$];
    int error_cache[$];
    longint error_at[$];
    longint error_ack[$];
    longint seen_at[MAX_CACHES][MAX_CACHES][$];
    bit dirty[longint];  // key: line * MAX_CACHES + cache, a store performed since the grant
    longint seen_seq[MAX_CACHES][MAX_CACHES][$];

    function new(longint unsigned seed);
      data_seed = seed;
    endfunction

    function automatic longint unsigned initial_value(longint word);
      return mix64(longint'(word) ^ data_seed);
    endfunction

    // Golden history
    function automatic word_hist hist(longint word);
      version_t first;
      if (!mem.exists(word)) begin
        mem[word] = new();
        first.value = home_value(word);
        first.poison = home_poisoned(word);
        first.created = 0;
        first.st_accept = 0;
        first.cache = -1;
        first.seq = -1;
        mem[word].v.push_back(first);
      end
      return mem[word];
    endfunction

    function automatic version_t current(longint word);
      word_hist h;
      h = hist(word);
      return h.v[h.v.size()-1];
    endfunction

    function automatic void add_version(longint word, version_t ver);
      word_hist h;
      h = hist(word);
      h.v.push_back(ver);
      // Keep the history short, the window of a load is a few hundred cycles
      while (h.v.size() > 64) void'(h.v.pop_front());
    endfunction

    // Home memory
    function automatic longint unsigned home_value(longint word);
      if (home_mem.exists(word)) return home_mem[word];
      return initial_value(word);
    endfunction

    function automatic bit home_poisoned(longint word);
      return home_poison.exists(word) && home_poison[word];
    endfunction

    function automatic void home_write(longint word, longint unsigned value, bit poison);
      home_mem[word] = value;
      home_poison[word] = poison;
    endfunction

    // Poison a word at the home node while no cache holds the line
    function automatic void poison_home_word(longint word);
      version_t ver;
      ver = current(word);
      home_write(word, ver.value, 1'b1);
      ver.poison = 1'b1;
      ver.created = cycle;
      ver.st_accept = cycle;
      ver.cache = -1;
      ver.seq = -1;
      add_version(word, ver);
    endfunction

    // An injected double-bit flip leaves the word uncorrectable, as poison does
    function automatic void mark_poison(longint word);
      version_t ver;
      ver = current(word);
      ver.poison = 1'b1;
      ver.created = cycle;
      ver.st_accept = cycle;
      ver.cache = -1;
      ver.seq = -1;
      add_version(word, ver);
    endfunction

    function automatic bit is_dirty(longint line, int cache);
      return dirty.exists(line * MAX_CACHES + cache);
    endfunction

    function automatic void set_clean(longint line, int cache);
      if (dirty.exists(line * MAX_CACHES + cache)) dirty.delete(line * MAX_CACHES + cache);
    endfunction

    // Directory
    function automatic dir_e dir_get(longint line, int cache);
      if (!dir.exists(line)) return DIR_I;
      return dir_e'((dir[line] >> (2 * cache)) & 3);
    endfunction

    function automatic void dir_set(longint line, int cache, dir_e state);
      int value;
      value = dir.exists(line) ? dir[line] : 0;
      value = (value & ~(3 << (2 * cache))) | (int'(state) << (2 * cache));
      if (value == 0) dir.delete(line);
      else dir[line] = value;
    endfunction

    function automatic void error_response(longint line, int cache, longint at);
      error_line.push_back(line);
      error_cache.push_back(cache);
      error_at.push_back(at);
      error_ack.push_back(64'h7fff_ffff_ffff_ffff);
    endfunction

    function automatic bit error_between(longint line, int cache, longint accept, longint resp);
      foreach (error_line[e]) begin
        if (error_line[e] == line && error_cache[e] == cache && error_at[e] <= resp &&
            accept <= error_ack[e])
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Loads merged into the failed entry until its CompAck are answered ERROR too
    function automatic void error_acked(longint line, int cache, longint at);
      foreach (error_line[e]) begin
        if (error_line[e] == line && error_cache[e] == cache && error_ack[e] > at)
          error_ack[e] = at;
      end
    endfunction

    function automatic longint grant_time(longint line, int cache);
      longint key;
      key = line * MAX_CACHES + cache;
      return granted.exists(key) ? granted[key] : 0;
    endfunction

    function automatic void grant_set(longint line, int cache, longint at);
      granted[line*MAX_CACHES+cache] = at;
    endfunction

    // Stores
    function automatic int store_accepted(int cache, longint seq, paddr_t paddr, word_t data,
                                          logic [7:0] mask, longint accept);
      inflight_t rec;
      rec.cache = cache;
      rec.seq = seq;
      rec.paddr = paddr;
      rec.data = data;
      rec.mask = mask;
      rec.accept = accept;
      next_inflight++;
      inflight[next_inflight] = rec;
      return next_inflight;
    endfunction

    function automatic void store_done(int handle, longint now);
      inflight_t rec;
      version_t old_ver;
      version_t ver;
      longint line;
      if (!inflight.exists(handle)) return;
      rec = inflight[handle];
      inflight.delete(handle);
      line = line_key(rec.paddr);
      if (dir_get(line, rec.cache) != DIR_E)
        tb_error($sformatf(
                 "cache %0d performed a store to line %h without ownership (home: %0d)",
                 rec.cache,
                 line,
                 dir_get(
                     line, rec.cache
                 )
                 ));
      dirty[line*MAX_CACHES+rec.cache] = 1'b1;
      old_ver = current(word_index(rec.paddr));
      ver.value = merge_bytes(old_ver.value, rec.data, rec.mask);
      ver.poison = (rec.mask == 8'hff) ? 1'b0 : old_ver.poison;
      ver.created = now;
      ver.st_accept = rec.accept;
      ver.cache = rec.cache;
      ver.seq = rec.seq;
      add_version(word_index(rec.paddr), ver);
      recheck();
    endfunction

    function automatic void store_dropped(int handle);
      if (inflight.exists(handle)) inflight.delete(handle);
      recheck();
    endfunction

    function automatic bit store_inflight_line(int cache, longint line);
      foreach (inflight[h]) begin
        if (inflight[h].cache == cache && line_key(inflight[h].paddr) == line) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic bit store_inflight_to(longint word, longint limit);
      foreach (inflight[h]) begin
        if (word_index(inflight[h].paddr) == word && inflight[h].accept < limit) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A load may return version i if its store was accepted before the load was
    // answered and the next version was not answered DONE before the load was
    // accepted, or before the line's last release if that came later.
    // Stores of another cache seen by this one: every later load must see
    // everything that cache stored before them
    function automatic longint seen_before(int observer, int writer, longint at);
      for (int i = seen_at[observer][writer].size() - 1; i >= 0; i--)
      if (seen_at[observer][writer][i] < at) return seen_seq[observer][writer][i];
      return -1;
    endfunction

    function automatic void observe(int observer, version_t ver, longint at);
      longint prior;
      if (ver.cache < 0 || ver.cache == observer) return;
      prior = seen_before(observer, ver.cache, at + 1);
      if (ver.seq <= prior) return;
      seen_at[observer][ver.cache].push_back(at);
      seen_seq[observer][ver.cache].push_back(ver.seq);
    endfunction

    function automatic int order_floor(ld_check_t chk, word_hist h);
      int floor;
      floor = 0;
      for (int w = 0; w < MAX_CACHES; w++) begin
        longint limit;
        if (w == chk.cache) continue;
        limit = seen_before(chk.cache, w, chk.accept);
        if (limit < 0) continue;
        for (int i = h.v.size() - 1; i >= 0; i--) begin
          if (h.v[i].cache == w && h.v[i].seq <= limit) begin
            if (i > floor) floor = i;
            break;
          end
        end
      end
      return floor;
    endfunction

    function automatic bit load_legal(ld_check_t chk, output string seen);
      word_hist h;
      longint start;
      longint line;
      int offset;
      int floor;
      h = hist(word_index(chk.paddr));
      floor = order_floor(chk, h);
      start = chk.accept;
      line = line_key(chk.paddr);
      if (rel_log[chk.cache].exists(
              line
          ) && rel_log[chk.cache][line] < chk.resp && rel_log[chk.cache][line] > start)
        start = rel_log[chk.cache][line];
      offset = int'(chk.paddr[2:0]);
      seen   = "";
      for (int i = 0; i < h.v.size(); i++) begin
        bit in_window;
        in_window = (h.v[i].cache < 0 || h.v[i].st_accept < chk.resp) &&
            (i == h.v.size() - 1 || h.v[i+1].created >= start);
        if (!in_window) continue;
        if (i < floor) begin
          seen = {seen, " (older than a store order already seen)"};
          continue;
        end
        seen = {
          seen,
          $sformatf(
              " %h%s",
              extract(
                  h.v[i].value, offset, chk.size, chk.sign
              ),
              h.v[i].poison ? "(poison)" : ""
          )
        };
        if (chk.status == STATUS_DONE && !h.v[i].poison && extract(
                h.v[i].value, offset, chk.size, chk.sign
            ) == chk.data) begin
          if (chk.size == SIZE_D) observe(chk.cache, h.v[i], chk.resp);
          return 1'b1;
        end
        if (chk.status == STATUS_ERROR && h.v[i].poison) return 1'b1;
      end
      // An error response for the line while the load waited
      if (chk.status == STATUS_ERROR) begin
        foreach (error_line[e]) begin
          if (error_line[e] == line && error_cache[e] == chk.cache && error_at[e] <= chk.resp &&
              chk.accept <= error_ack[e])
            return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic void load_check(ld_check_t chk);
      string seen;
      checks++;
      if (load_legal(chk, seen)) return;
      if (store_inflight_to(word_index(chk.paddr), chk.resp)) begin
        deferred.push_back(chk);
        return;
      end
      report_load(chk, seen);
    endfunction

    function automatic void report_load(ld_check_t chk, string seen);
      tb_error($sformatf(
               "load id %0d cache %0d port %0d addr %h size %0d accepted %0d answered %0d: got %s %h, legal:%s",
               chk.id,
               chk.cache,
               chk.port,
               chk.paddr,
               size_bytes(
                   chk.size
               ),
               chk.accept,
               chk.resp,
               chk.status.name(),
               chk.data,
               seen
               ));
    endfunction

    function automatic void recheck();
      ld_check_t keep[$];
      string seen;
      foreach (deferred[i]) begin
        if (load_legal(deferred[i], seen)) continue;
        if (store_inflight_to(word_index(deferred[i].paddr), deferred[i].resp))
          keep.push_back(deferred[i]);
        else report_load(deferred[i], seen);
      end
      deferred = keep;
    endfunction

    // Data leaving a cache must equal the golden line, unless a store to the
    // word is still in flight
    function automatic void check_line_data(int cache, longint line, int word_in_line, word_t value,
                                            bit poison, string what);
      longint   word;
      version_t ver;
      word = line * WORDS_PER_LINE + word_in_line;
      ver  = current(word);
      checks++;
      if (ver.poison != poison && !store_inflight_to(word, cycle + 1))
        tb_error($sformatf(
                 "%s cache %0d line %h word %0d: poison %0d, model %0d",
                 what,
                 cache,
                 line,
                 word_in_line,
                 poison,
                 ver.poison
                 ));
      else if (!poison && ver.value != value && !store_inflight_to(word, cycle + 1))
        tb_error($sformatf(
                 "%s cache %0d line %h word %0d: data %h, model %h",
                 what,
                 cache,
                 line,
                 word_in_line,
                 value,
                 ver.value
                 ));
    endfunction

    // True when the home node's copy of the line lags the golden memory
    function automatic bit line_dirty(longint line);
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        longint   word;
        version_t ver;
        word = line * WORDS_PER_LINE + w;
        ver  = current(word);
        if (ver.poison != home_poisoned(word) || (!ver.poison && ver.value != home_value(word)))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // At reset the caches lose their dirty data and the home copy becomes the truth
    function automatic void reset_sync();
      version_t ver;
      foreach (mem[word]) begin
        ver = current(word);
        if (ver.value != home_value(word) || ver.poison != home_poisoned(word)) begin
          ver.value = home_value(word);
          ver.poison = home_poisoned(word);
          ver.created = cycle;
          ver.st_accept = cycle;
          ver.cache = -1;
          ver.seq = -1;
          add_version(word, ver);
        end
      end
      inflight.delete();
      deferred.delete();
      dir.delete();
      granted.delete();
      dirty.delete();
      for (int o = 0; o < MAX_CACHES; o++) begin
        for (int w = 0; w < MAX_CACHES; w++) begin
          seen_at[o][w].delete();
          seen_seq[o][w].delete();
        end
      end
    endfunction

    function automatic void final_checks();
      string seen;
      foreach (deferred[i]) begin
        if (!load_legal(deferred[i], seen)) report_load(deferred[i], seen);
      end
      deferred.delete();
    endfunction
  endclass

  mdl_tb_ref refm;

endpackage
