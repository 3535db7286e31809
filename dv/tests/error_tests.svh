// Error handling at the top: injection campaign, error records, watchdog, error
// responses for merged misses

// Error window of the register map
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_INFO = 12'h200;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_ADDR_LO = 12'h204;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_ADDR_HI = 12'h208;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_LEVEL = 12'h20C;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_WD_RELEASE = 12'h210;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_LOST_RELEASE = 12'h214;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_QUARANTINE_LO = 12'h218;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_QUARANTINE_HI = 12'h21C;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_LOST_COUNT = 12'h220;
localparam logic [APB_ADDR_W-1:0] ERR_WINDOW_COUNTERS = 12'h240;

localparam int ERR_CLASSES = 11;
localparam int ERR_QUEUE_DEPTH = 8;

// Record classes
localparam int CLASS_CORRECTABLE = 0;
localparam int CLASS_UE_DIRTY = 1;
localparam int CLASS_UE_CLEAN = 2;
localparam int CLASS_TAG_PARITY = 3;
localparam int CLASS_STATE_PARITY = 4;
localparam int CLASS_MSHR_PARITY = 5;
localparam int CLASS_RQ_PARITY = 6;
localparam int CLASS_LOST_WAY = 7;
localparam int CLASS_ERROR_RESPONSE = 8;
localparam int CLASS_WATCHDOG = 9;
localparam int CLASS_POISON_OUT = 10;

// Record units
localparam int UNIT_STORE_LANE = 3;
localparam int UNIT_MAINTENANCE = 5;
localparam int UNIT_MSHR = 6;
localparam int UNIT_RETRY_QUEUE = 7;
localparam int UNIT_LINK = 8;
localparam int UNIT_WRITE_BACK = 9;
localparam int UNIT_SNOOP = 10;
localparam int UNIT_WATCHDOG = 11;
localparam int UNIT_FILL_BUFFER = 12;

// Interrupt causes
localparam int IRQ_INJ_DONE = 0;
localparam int IRQ_CORRECTABLE = 1;
localparam int IRQ_UNCORRECTABLE = 2;
localparam int IRQ_PARITY = 3;
localparam int IRQ_FATAL = 4;
localparam int IRQ_WATCHDOG = 5;
localparam int IRQ_ERROR_RESPONSE = 6;
localparam logic [31:0] IRQ_ALL = 32'h7f;

typedef struct {
  int     cls;
  int     unit;
  paddr_t addr;
  int     set;
  int     way;
  int     syndrome;
  bit     dirty;
  int     info;
  bit     overflow;
} err_record_t;

// What the model expects of one record. A mask bit per allowed class and unit
// (unit mask 0 takes any unit), -1 where a field is not checked. An optional
// record may be logged or not, where the specification leaves that free.
typedef struct {
  int     class_mask;
  int     unit_mask;
  longint line;
  int     set;
  int     dirty;
  bit     syndrome;
  int     info;
  bit     optional;
  string  what;
} expected_record_t;

expected_record_t expected_records[$];
err_record_t last_records[$];

function automatic int class_cause(int cls);
  case (cls)
    CLASS_CORRECTABLE: return IRQ_CORRECTABLE;
    CLASS_UE_DIRTY, CLASS_UE_CLEAN, CLASS_POISON_OUT: return IRQ_UNCORRECTABLE;
    CLASS_LOST_WAY: return IRQ_FATAL;
    CLASS_ERROR_RESPONSE: return IRQ_ERROR_RESPONSE;
    CLASS_WATCHDOG: return IRQ_WATCHDOG;
    default: return IRQ_PARITY;
  endcase
endfunction

function automatic void expect_record(int class_mask, int unit_mask, longint line, int set,
                                      int dirty, bit syndrome, int info, bit optional, string what);
  expected_record_t rec;
  rec.class_mask = class_mask;
  rec.unit_mask = unit_mask;
  rec.line = line;
  rec.set = set;
  rec.dirty = dirty;
  rec.syndrome = syndrome;
  rec.info = info;
  rec.optional = optional;
  rec.what = what;
  expected_records.push_back(rec);
endfunction

function automatic bit record_matches(err_record_t got, expected_record_t want);
  if (!want.class_mask[got.cls]) return 1'b0;
  if (want.unit_mask != 0 && !want.unit_mask[got.unit]) return 1'b0;
  if (want.line >= 0 && longint'(got.addr[PA_W-1:LINE_OFF_W]) != want.line) return 1'b0;
  if (want.set >= 0 && got.set != want.set) return 1'b0;
  if (want.dirty >= 0 && int'(got.dirty) != want.dirty) return 1'b0;
  if (want.syndrome && got.syndrome == 0) return 1'b0;
  if (want.info >= 0 && got.info != want.info) return 1'b0;
  return 1'b1;
endfunction

function automatic string show_record(err_record_t rec);
  return $sformatf(
      "class %0d unit %0d addr %h set %0d way %0d syndrome %h dirty %0d info %0d overflow %0d",
      rec.cls,
      rec.unit,
      rec.addr,
      rec.set,
      rec.way,
      rec.syndrome,
      rec.dirty,
      rec.info,
      rec.overflow
  );
endfunction

task automatic pop_error_record(int c, output bit valid, output err_record_t rec);
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] low;
  logic [APB_DATA_W-1:0] high;
  apb_read(c, ERR_WINDOW_INFO, info);
  apb_read(c, ERR_WINDOW_ADDR_LO, low);
  apb_read(c, ERR_WINDOW_ADDR_HI, high);
  valid = info[0];
  rec.overflow = info[1];
  rec.cls = int'(info[5:2]);
  rec.unit = int'(info[9:6]);
  rec.way = int'(info[13:10]);
  rec.set = int'(info[19:14]);
  rec.syndrome = int'(info[27:20]);
  rec.dirty = info[28];
  rec.addr = {high[15:0], low};
  rec.info = int'(high[21:16]);
endtask

task automatic read_error_counter(int c, int cls, output int value);
  logic [APB_DATA_W-1:0] data;
  apb_read(c, ERR_WINDOW_COUNTERS + 12'(4 * cls), data);
  value = int'(data);
endtask

// Reads every queued record and matches it against the expected ones, then the
// per-class counters, the interrupt causes and irq_o. Every record is an event,
// so each class counter equals the records of that class when none overflowed.
task automatic check_error_records(int c, string what, output err_record_t got[$]);
  logic [APB_DATA_W-1:0] value;
  int level;
  bit used[$];
  int per_class[ERR_CLASSES];
  logic [31:0] causes;
  got.delete();
  apb_read(c, ERR_WINDOW_LEVEL, value);
  level = int'(value);
  tb_check(level <= ERR_QUEUE_DEPTH, $sformatf("%s: ERR_LEVEL reads %0d", what, level));
  for (int i = 0; i < level && i < ERR_QUEUE_DEPTH; i++) begin
    bit valid;
    err_record_t rec;
    pop_error_record(c, valid, rec);
    tb_check(valid, $sformatf("%s: record %0d of %0d not valid", what, i, level));
    if (valid) got.push_back(rec);
    tb_info($sformatf("%s: record %s", what, show_record(rec)));
  end
  begin
    bit valid;
    err_record_t rec;
    pop_error_record(c, valid, rec);
    tb_check(!valid, $sformatf("%s: a record beyond ERR_LEVEL: %s", what, show_record(rec)));
  end

  // Match, each expected record at most once, in the order logged
  foreach (expected_records[e]) used.push_back(1'b0);
  foreach (got[g]) begin
    bit found;
    found = 1'b0;
    foreach (expected_records[e]) begin
      if (!used[e] && record_matches(got[g], expected_records[e])) begin
        used[e] = 1'b1;
        found   = 1'b1;
        break;
      end
    end
    checks++;
    if (!found) tb_error($sformatf("%s: unexpected record %s", what, show_record(got[g])));
    tb_check(got[g].set < 0 || got[g].way < NUM_WAYS, $sformatf(
             "%s: record names way %0d", what, got[g].way));
  end
  foreach (expected_records[e]) begin
    checks++;
    if (!used[e] && !expected_records[e].optional)
      tb_error($sformatf("%s: no record for %s", what, expected_records[e].what));
  end

  for (int k = 0; k < ERR_CLASSES; k++) per_class[k] = 0;
  causes = '0;
  foreach (got[g]) begin
    if (got[g].cls < ERR_CLASSES) per_class[got[g].cls]++;
    causes[class_cause(got[g].cls)] = 1'b1;
  end
  for (int k = 0; k < ERR_CLASSES; k++) begin
    int count;
    read_error_counter(c, k, count);
    tb_check(
        count == per_class[k], $sformatf(
        "%s: error counter %0d reads %0d, %0d records of the class", what, k, count, per_class[k]));
  end
  apb_read(c, REG_IRQ_STATUS, value);
  tb_check((value & IRQ_ALL) == causes, $sformatf(
           "%s: IRQ_STATUS %h, the records raise %h", what, value, causes));
  tb_check(irq[c] === (causes != 0), $sformatf(
           "%s: irq_o %b with causes %h enabled", what, irq[c], causes));
  apb_write(c, REG_IRQ_STATUS, IRQ_ALL);
  apb_read(c, REG_IRQ_STATUS, value);
  tb_check((value & IRQ_ALL) == 0, $sformatf("%s: IRQ_STATUS %h after clearing", what, value));
  tick(2);
  tb_check(irq[c] === 1'b0, $sformatf("%s: irq_o still high after clearing", what));
  apb_write(c, REG_CNT_CLEAR, 32'h1);
  expected_records.delete();
  last_records = got;
endtask

// A fresh cache for each case, so that no case depends on another
task automatic fresh_error_case();
  restart();
  prefetcher_off();
  apb_write(0, REG_IRQ_ENABLE, IRQ_ALL);
  expected_records.delete();
endtask

task automatic arm_injection(int target, int bank, bit double_bit);
  apb_write(0, REG_INJ_CTRL, 32'(1 | (target << 1) | (bank << 3) | (int'(double_bit) << 6)));
endtask

// TARGET 3 and its QUEUE field
localparam int INJ_TARGET_QUEUE = 3;
localparam int QUEUE_MSHR = 0;
localparam int QUEUE_RETRY = 1;
localparam int QUEUE_FILL_BUFFER = 2;
localparam int QUEUE_WB_BUFFER = 3;

task automatic arm_queue_injection(int queue, int word, bit double_bit);
  apb_write(0, REG_INJ_CTRL, 32'(1 | (INJ_TARGET_QUEUE << 1) | (word << 3) | (int'(double_bit) << 6) |
                                 (queue << 8)));
endtask

// Loads new lines of the line's set until the line is released
task automatic evict_line(paddr_t victim, longint since);
  int set;
  set = int'(victim[PAGE_OFF_W-1:LINE_OFF_W]);
  for (int i = 0; i < 2 * NUM_WAYS && last_release(0, line_key(victim), since) < 0; i++)
    wait_load(ld(0, i % NUM_LD_PORTS, make_addr(fresh_tag(), set, 0)));
  wait_quiet();
  tb_check(last_release(0, line_key(victim), since) >= 0, $sformatf(
           "line %h never evicted", line_key(victim)));
endtask

// ---------------------------------------------------------------------------
// Injection campaign
// ---------------------------------------------------------------------------

typedef enum int {
  FOLLOW_SNOOP,
  FOLLOW_EVICT,
  FOLLOW_STORES
} follow_e;

// A flip in one data bank, on a clean line (the fill writes it) or a dirty one (a
// full store writes it), then a load of the word and a follow-up
task automatic injection_data_case(int bank, bit double_bit, bit dirty, follow_e follow);
  paddr_t target;
  paddr_t word_addr;
  longint line;
  int set;
  int port;
  int id;
  longint since;
  string what;
  err_record_t got[$];
  what = $sformatf(
      "data bank %0d %s flip, %s line",
      bank,
      double_bit ? "double" : "single",
      dirty ? "dirty" : "clean"
  );
  fresh_error_case();
  set = urand(64);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  word_addr = target | paddr_t'(8 * bank);
  port = urand(NUM_LD_PORTS);

  if (dirty) begin
    warm(0, target | paddr_t'(8 * ((bank + 1) % WORDS_PER_LINE)), 1'b1);
    wait_quiet();
    arm_injection(INJ_DATA, bank, double_bit);
    wait_store(st(0, word_addr, rand64()));
    wait_injected(0);
    if (double_bit) refm.mark_poison(word_index(word_addr));
  end else begin
    arm_injection(INJ_DATA, bank, double_bit);
    wait_load(ld(0, port, target | paddr_t'(8 * ((bank + 3) % WORDS_PER_LINE))));
    wait_injected(0);
  end
  wait_quiet();

  // The first read of the word
  since = cycle;
  id = ld(0, port, word_addr);
  wait_load(id);
  wait_quiet();
  if (!double_bit) begin
    tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].resp - ld_log[id].accept == 6,
             $sformatf(
             "%s: load answered %s after %0d cycles, expected DONE after 6",
             what,
             ld_log[id].status.name(),
             ld_log[id].resp - ld_log[id].accept
             ));
    expect_record(1 << CLASS_CORRECTABLE, 1 << port, line, set, dirty, 1'b1, -1, 1'b0,
                  "the corrected load");
    // The scrub has written the word back, so it reads clean
    tick(60);
    id = ld(0, (port + 1) % NUM_LD_PORTS, word_addr);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].resp - ld_log[id].accept == 5,
             $sformatf(
             "%s: load after the scrub answered %s after %0d cycles",
             what,
             ld_log[id].status.name(),
             ld_log[id].resp - ld_log[id].accept
             ));
  end else if (!dirty) begin
    tb_check(ld_log[id].status == STATUS_DONE, $sformatf(
             "%s: load answered %s, expected DONE from the refetched line",
             what,
             ld_log[id].status.name()
             ));
    tb_check(last_release(0, line, since) >= 0 && last_release(0, line, since) < ld_log[id].resp,
             $sformatf("%s: no release of the line before the load's answer", what));
    tb_check(
        reads_since(0, line, since) == 1, $sformatf(
        "%s: %0d reads after the error, expected one refetch", what, reads_since(0, line, since)));
    expect_record(1 << CLASS_UE_CLEAN, 1 << port, line, set, 0, 1'b1, -1, 1'b0,
                  "the refetched clean line");
  end else begin
    tb_check(ld_log[id].status == STATUS_ERROR, $sformatf(
             "%s: load answered %s, expected ERROR", what, ld_log[id].status.name()));
    tb_check(reads_since(0, line, since) == 0, $sformatf(
             "%s: a dirty line with a poisoned word was fetched again", what));
    expect_record(1 << CLASS_UE_DIRTY, 1 << port, line, set, 1, 1'b1, -1, 1'b0,
                  "the poisoned load");
    // Later reads of the poisoned word may log it again
    for (int i = 0; i < 4; i++)
    expect_record(1 << CLASS_UE_DIRTY, 0, line, set, -1, 1'b0, -1, 1'b1,
                  "a later read of the poisoned word");
  end

  // Follow-up
  since = cycle;
  case (follow)
    FOLLOW_SNOOP: begin
      snoop(0, target, SNP_UNIQUE);
      wait_quiet();
      if (dirty && double_bit)
        expect_record(1 << CLASS_POISON_OUT, 1 << UNIT_SNOOP, line, -1, -1, 1'b0, -1, 1'b0,
                      "poisoned snoop data");
    end
    FOLLOW_EVICT: begin
      evict_line(target, since);
      if (dirty)
        tb_check(saw_request(0, line, REQ_WRITE_BACK, since), $sformatf(
                 "%s: the dirty line left without a write-back", what));
      if (dirty && double_bit)
        expect_record(1 << CLASS_POISON_OUT, 1 << UNIT_WRITE_BACK, line, -1, -1, 1'b0, -1, 1'b0,
                      "poisoned write-back data");
    end
    default: begin
      id = st(0, word_addr, rand64(), 8'h3c);
      wait_store(id);
      tb_check(st_log[id].status == STATUS_DONE, $sformatf(
               "%s: partial store answered %s", what, st_log[id].status.name()));
      id = ld(0, port, word_addr);
      wait_load(id);
      if (dirty && double_bit) begin
        tb_check(ld_log[id].status == STATUS_ERROR, $sformatf(
                 "%s: a partial store cleared the poison", what));
        for (int i = 0; i < 2; i++)
        expect_record(1 << CLASS_UE_DIRTY, 0, line, set, -1, 1'b0, -1, 1'b1,
                      "the partial store over the poisoned word");
      end
      wait_store(st(0, word_addr, rand64()));
      id = ld(0, port, word_addr);
      wait_load(id);
      tb_check(ld_log[id].status == STATUS_DONE, $sformatf(
               "%s: a full store did not clear the word", what));
    end
  endcase

  // Every word read back against the model
  for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % NUM_LD_PORTS, target | paddr_t'(8 * w)));
  wait_quiet();
  if (dirty && double_bit)
    for (int i = 0; i < 2; i++)
      expect_record(1 << CLASS_UE_DIRTY, 0, line, -1, -1, 1'b0, -1, 1'b1,
                    "a read of the poisoned word after the follow-up");
  check_error_records(0, what, got);
endtask

// A partial store is the first access to a word with a single-bit error: it is
// answered RETRY, the word is scrubbed and the resent store is performed
task automatic injection_partial_store_case(int bank);
  paddr_t target;
  paddr_t word_addr;
  int id;
  string what;
  err_record_t got[$];
  what = $sformatf("data bank %0d single flip under a partial store", bank);
  fresh_error_case();
  target = make_addr(fresh_tag(), urand(64), 0);
  word_addr = target | paddr_t'(8 * bank);
  warm(0, target | paddr_t'(8 * ((bank + 1) % WORDS_PER_LINE)), 1'b1);
  wait_quiet();
  arm_injection(INJ_DATA, bank, 1'b0);
  wait_store(st(0, word_addr, rand64()));
  wait_injected(0);
  wait_quiet();
  id = st(0, word_addr, rand64(), 8'h81);
  wait_store(id);
  tb_check(st_log[id].status == STATUS_DONE && st_log[id].attempts >= 2, $sformatf(
           "%s: answered %s after %0d attempts, expected RETRY first",
           what,
           st_log[id].status.name(),
           st_log[id].attempts
           ));
  wait_load(ld(0, 0, word_addr));
  wait_quiet();
  expect_record(1 << CLASS_CORRECTABLE, 3 << UNIT_STORE_LANE, line_key(target),
                int'(target[PAGE_OFF_W-1:LINE_OFF_W]), 1, 1'b1, -1, 1'b0, "the partial store");
  check_error_records(0, what, got);
endtask

// A single flip in a tag or a state. A clean line is invalidated and fetched
// again, a dirty line with a bad state is written back first, and a dirty line
// with a bad tag becomes a lost way until software releases it.
task automatic injection_parity_case(bit state_target, bit dirty, follow_e follow);
  paddr_t target;
  longint line;
  int set;
  int port;
  int id;
  int cls;
  longint since;
  string what;
  logic [APB_DATA_W-1:0] value;
  err_record_t got[$];
  what = $sformatf("%s single flip, %s line", state_target ? "state" : "tag",
                   dirty ? "dirty" : "clean");
  cls = state_target ? CLASS_STATE_PARITY : CLASS_TAG_PARITY;
  fresh_error_case();
  set = urand(64);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  port = urand(NUM_LD_PORTS);

  // The install of the line is the next tag and state write
  arm_injection(state_target ? INJ_STATE : INJ_TAG, 0, 1'b0);
  if (dirty) wait_store(st(0, target | 8, rand64()));
  else wait_load(ld(0, port, target | 8));
  wait_injected(0);
  wait_quiet();
  if (dirty && !state_target)
    for (int w = 0; w < WORDS_PER_LINE; w++) refm.mark_poison(line * WORDS_PER_LINE + w);

  since = cycle;
  id = ld(0, port, target | 16);
  wait_load(id);
  wait_quiet();
  if (dirty && !state_target) begin
    tb_check(
        ld_log[id].status == STATUS_ERROR, $sformatf(
        "%s: load answered %s, expected ERROR from the lost way", what, ld_log[id].status.name()));
    expect_record(1 << cls, 1 << port, -1, set, -1, 1'b0, -1, 1'b0, "the parity error");
    expect_record(1 << CLASS_LOST_WAY, 0, -1, set, -1, 1'b0, -1, 1'b0, "the lost way");
    apb_read(0, ERR_WINDOW_LOST_COUNT, value);
    tb_check(value == 1, $sformatf("%s: LOST_COUNT reads %0d", what, value));

    // The home node takes the poisoned data before software frees the way
    snoop(0, target, SNP_UNIQUE);
    wait_quiet();
    tb_check(snp_log[snp_log.size()-1].has_data, $sformatf(
             "%s: snoop of the lost line returned no data", what));
    // Poison sent out is logged a beat at a time, and both beats carry it
    for (int beat = 0; beat < 2; beat++) begin
      expect_record(1 << CLASS_POISON_OUT, 0, line, -1, -1, 1'b0, -1, 1'b1,
                    "poisoned snoop data of the lost way");
    end
    id = ld(0, port, target | 16);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_ERROR, $sformatf(
             "%s: load of the lost line after the snoop answered %s", what, ld_log[id].status.name()
             ));
    for (int i = 0; i < 2; i++)
    expect_record((1 << CLASS_LOST_WAY) | (1 << CLASS_UE_DIRTY), 0, -1, set, -1, 1'b0, -1, 1'b1,
                  "a later access near the lost way");
    check_error_records(0, what, got);

    // Release the way named in the record
    begin
      int way;
      way = -1;
      foreach (got[g]) if (got[g].cls == CLASS_LOST_WAY) way = got[g].way;
      if (way >= 0) begin
        apb_write(0, ERR_WINDOW_LOST_RELEASE, 32'(set | (way << 8)));
        for (int t = 0; t < 100; t++) begin
          apb_read(0, ERR_WINDOW_LOST_RELEASE, value);
          if (!value[31]) break;
        end
        tb_check(!value[31], $sformatf("%s: LOST_RELEASE still busy", what));
        apb_read(0, ERR_WINDOW_LOST_COUNT, value);
        tb_check(value == 0, $sformatf("%s: LOST_COUNT reads %0d after the release", what, value));
      end
    end

    // The line is poisoned at the home node now, and full stores clean it
    for (int w = 0; w < WORDS_PER_LINE; w++) wait_store(st(0, target | paddr_t'(8 * w), rand64()));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
    wait_quiet();
    expect_record((1 << CLASS_UE_DIRTY) | (1 << CLASS_LOST_WAY), 0, -1, set, -1, 1'b0, -1, 1'b1,
                  "a store meeting the poisoned line");
    check_error_records(0, {what, ", after the release"}, got);
    return;
  end

  tb_check(ld_log[id].status == STATUS_DONE, $sformatf(
           "%s: load answered %s, expected DONE", what, ld_log[id].status.name()));
  // A bad tag no longer names the line, so only a bad state must release it
  if (state_target)
    tb_check(last_release(0, line, since) >= 0 && last_release(0, line, since) < ld_log[id].resp,
             $sformatf("%s: the line was not released before the load's answer", what));
  tb_check(reads_since(0, line, since) == 1, $sformatf(
           "%s: %0d reads after the error, expected one refetch", what, reads_since(0, line, since)
           ));
  if (dirty)
    tb_check(saw_request(0, line, REQ_WRITE_BACK, since), $sformatf(
             "%s: the dirty line with a bad state was not written back", what));
  expect_record(1 << cls, 1 << port, -1, set, -1, 1'b0, -1, 1'b0, "the parity error");

  since = cycle;
  case (follow)
    FOLLOW_SNOOP: snoop(0, target, SNP_SHARED);
    FOLLOW_EVICT: evict_line(target, since);
    default: begin
      wait_store(st(0, target | 24, rand64(), 8'h0f));
      wait_store(st(0, target | 32, rand64()));
    end
  endcase
  wait_quiet();
  for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
  wait_quiet();
  check_error_records(0, what, got);
endtask

// A two-bit flip in a tag or state field can pass its parity, and which bits
// flip is not specified, so the model allows the line to be lost, fetched again
// or answered ERROR. What must hold is that no load returns a wrong value and
// nothing hangs. Only clean lines take this, because a dirty line whose tag
// changed silently loses its data whatever the cache does.
task automatic injection_parity_double_case(bit state_target);
  paddr_t target;
  longint line;
  int set;
  string what;
  err_record_t got[$];
  what = $sformatf("%s double flip, clean line", state_target ? "state" : "tag");
  fresh_error_case();
  set = urand(64);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  arm_injection(state_target ? INJ_STATE : INJ_TAG, 0, 1'b1);
  wait_load(ld(0, 0, target | 8));
  wait_injected(0);
  wait_quiet();
  refm.error_response(line, 0, cycle);
  for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
  wait_quiet();
  wait_store(st(0, target | 40, rand64()));
  for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
  wait_quiet();
  for (int i = 0; i < 6; i++)
    expect_record(
        (1 << CLASS_TAG_PARITY) | (1 << CLASS_STATE_PARITY) | (1 << CLASS_LOST_WAY) |
                  (1 << CLASS_UE_DIRTY),
        0, -1, set, -1, 1'b0, -1, 1'b1, "an access to the flipped entry");
  check_error_records(0, what, got);
  refm.error_acked(line, 0, cycle);
endtask

// More events than the record queue holds: eight records are kept, the next
// read shows the overflow, and the counter counts every event
task automatic injection_overflow_case();
  paddr_t lines[$];
  int count;
  bit valid;
  err_record_t rec;
  logic [APB_DATA_W-1:0] value;
  fresh_error_case();
  for (int k = 0; k < ERR_QUEUE_DEPTH + 2; k++) begin
    paddr_t word_addr;
    lines.push_back(make_addr(fresh_tag(), k, 0));
    warm(0, lines[k], 1'b1);
    word_addr = lines[k] | paddr_t'(8 * (k % NUM_BANKS));
    arm_injection(INJ_DATA, k % NUM_BANKS, 1'b0);
    wait_store(st(0, word_addr, rand64()));
    wait_injected(0);
    wait_load(ld(0, k % 3, word_addr));
    wait_quiet();
  end
  apb_read(0, ERR_WINDOW_LEVEL, value);
  tb_check(value == ERR_QUEUE_DEPTH, $sformatf("ERR_LEVEL reads %0d after ten events", value));
  read_error_counter(0, CLASS_CORRECTABLE, count);
  tb_check(count == ERR_QUEUE_DEPTH + 2, $sformatf(
           "correctable counter reads %0d after ten events", count));
  for (int k = 0; k < ERR_QUEUE_DEPTH; k++) begin
    pop_error_record(0, valid, rec);
    tb_check(
        valid && rec.cls == CLASS_CORRECTABLE && longint'(rec.addr[PA_W-1:LINE_OFF_W]) == line_key(
        lines[k]), $sformatf(
        "record %0d of the overflow run: %s, expected line %h",
        k,
        show_record(
            rec
        ),
        line_key(
            lines[k]
        )
        ));
    tb_check(rec.overflow == (k == 0), $sformatf(
             "record %0d of the overflow run shows overflow %0d", k, rec.overflow));
  end
  pop_error_record(0, valid, rec);
  tb_check(!valid, "a dropped record was kept");
  apb_write(0, REG_CNT_CLEAR, 32'h1);
  read_error_counter(0, CLASS_CORRECTABLE, count);
  tb_check(count == 0, $sformatf("correctable counter reads %0d after CNT_CLEAR", count));
endtask

task automatic test_injection_campaign();
  int follow;
  home_lat_mode = 0;
  follow = 0;
  for (int bank = 0; bank < NUM_BANKS; bank++) begin
    for (int kind = 0; kind < 4; kind++) begin
      injection_data_case(bank, kind[1], kind[0], follow_e'(follow % 3));
      follow++;
    end
    injection_partial_store_case(bank);
  end
  for (int state_target = 0; state_target < 2; state_target++) begin
    for (int dirty = 0; dirty < 2; dirty++) begin
      for (int f = 0; f < 3; f++) begin
        injection_parity_case(state_target, dirty, follow_e'(f));
        if (dirty && !state_target) break;
      end
    end
    injection_parity_double_case(state_target);
  end
  injection_overflow_case();
endtask

// ---------------------------------------------------------------------------
// Injection campaign over the queues
// ---------------------------------------------------------------------------

// A flip in the entry of a load miss, with merged loads and in every other round
// the pending store. At the Data response each of them is answered ERROR, nothing
// is installed and one MSHR parity record names the line. The line is then read
// again under a new request.
task automatic injection_mshr_case(bit with_store, bit double_bit);
  paddr_t target;
  longint line;
  longint since;
  int ids[$];
  int store_id;
  string what;
  err_record_t got[$];
  what = $sformatf("MSHR entry flip%s", with_store ? " under a pending store" : "");
  fresh_error_case();
  target = make_addr(fresh_tag(), urand(64), 0);
  line = line_key(target);
  home_hold_line[line] = 1'b1;
  refm.error_response(line, 0, cycle);
  arm_queue_injection(QUEUE_MSHR, 0, double_bit);
  since = cycle;
  for (int i = 0; i < 4; i++) ids.push_back(ld(0, i % 3, target | paddr_t'(8 * i), SIZE_D, 1'b0,
                                                cycle + i / 3));
  store_id = with_store ? st(0, target | 56, rand64(), 8'hff, cycle + 2) : -1;
  wait_injected(0);
  tick(20);
  home_hold_line.delete();
  wait_quiet();
  refm.error_acked(line, 0, cycle);
  foreach (ids[i])
    tb_check(ld_log.exists(ids[i]) && ld_log[ids[i]].status == STATUS_ERROR, $sformatf(
             "%s: load %0d answered %s", what, i, ld_log.exists(ids[i]) ? ld_log[ids[i]].status.name() :
             "nothing"));
  if (with_store)
    tb_check(st_log.exists(store_id) && st_log[store_id].status == STATUS_ERROR, $sformatf(
             "%s: pending store answered %s", what, st_log.exists(store_id) ?
             st_log[store_id].status.name() : "nothing"));
  expect_record(1 << CLASS_MSHR_PARITY, 1 << UNIT_MSHR, line, 0, 0, 1'b0, -1, 1'b0, "the MSHR entry");
  check_error_records(0, what, got);
  foreach (got[g])
    if (got[g].cls == CLASS_MSHR_PARITY)
      tb_check(got[g].info < MSHR_ENTRIES && got[g].way == 0 && got[g].syndrome == 0 &&
               got[g].addr[LINE_OFF_W-1:0] == 0, $sformatf("%s: record %s", what, show_record(got[g])));

  // Nothing was installed
  since = cycle;
  ids.delete();
  for (int w = 0; w < WORDS_PER_LINE; w++) ids.push_back(ld(0, w % 3, target | paddr_t'(8 * w)));
  wait_quiet();
  foreach (ids[i])
    tb_check(ld_log[ids[i]].status == STATUS_DONE, $sformatf("%s: reload of word %0d answered %s", what,
                                                             i, ld_log[ids[i]].status.name()));
  tb_check(reads_since(0, line, since) == 1, $sformatf("%s: %0d reads after the failed entry", what,
                                                       reads_since(0, line, since)));
  check_error_records(0, {what, ", reload"}, got);
endtask

// A flip in the retry-queue entry of a load that waits for an entry, with every
// entry held by a demand in standard mode. When an entry frees, the load leaves
// the queue and is answered ERROR without a read, and a record of its line
// gives its position 0, since it is the only one waiting.
task automatic injection_rq_load_case(bit double_bit);
  paddr_t fillers[$];
  paddr_t target;
  longint line;
  longint since;
  int id;
  string what;
  err_record_t got[$];
  what = "retry-queue entry flip, load";
  fresh_error_case();
  apb_write(0, REG_MODE, 32'(MODE_STANDARD));
  hold_demands(MSHR_ENTRIES, fillers);
  tick(40);
  target = make_addr(fresh_tag(), urand(64), 0);
  line = line_key(target);
  refm.error_response(line, 0, cycle);
  arm_queue_injection(QUEUE_RETRY, 0, double_bit);
  since = cycle;
  id = ld(0, 1, target | 8);
  wait_injected(0);
  tick(20);
  tb_check(!ld_log.exists(id), $sformatf("%s: the load was answered before an entry was free", what));
  home_hold_line.delete(line_key(fillers[0]));
  wait_load(id);
  refm.error_acked(line, 0, cycle);
  home_hold_line.delete();
  wait_quiet();
  tb_check(ld_log[id].status == STATUS_ERROR, $sformatf("%s: answered %s", what,
                                                        ld_log[id].status.name()));
  tb_check(reads_since(0, line, since) == 0, $sformatf("%s: the failed load sent a read", what));
  expect_record(1 << CLASS_RQ_PARITY, 1 << UNIT_RETRY_QUEUE, line, 0, 0, 1'b0, 0, 1'b0,
                "the retry-queue entry");
  check_error_records(0, what, got);
  id = ld(0, 2, target | 8);
  wait_load(id);
  tb_check(ld_log[id].status == STATUS_DONE, $sformatf("%s: load after the error answered %s", what,
                                                       ld_log[id].status.name()));
  apb_write(0, REG_MODE, 32'(MODE_RECLAIM));
endtask

// Fields of a word record from the fill buffer, or of a corrected word sent out
// by the write-back buffer or the snoop unit: the word's address, the set of its
// line, the syndrome of the injected flip, way and DIRTY at 0, and the ID of
// the transaction that carries the word (INFO -1 leaves it unchecked)
task automatic check_word_records(err_record_t got[$], int cls, int unit, paddr_t word_addr, int set,
                                  int flips, int info, string what);
  int found;
  found = 0;
  foreach (got[g]) begin
    if (got[g].cls != cls || got[g].unit != unit) continue;
    found++;
    tb_check(word_index(got[g].addr) == word_index(word_addr) && got[g].addr[WORD_OFF_W-1:0] == 0 &&
             got[g].set == set && got[g].way == 0 && got[g].dirty == 0 &&
             got[g].syndrome == data_flip_syndrome(flips) && (info < 0 || got[g].info == info),
             $sformatf("%s: record %s, expected address %h, set %0d, syndrome %h, info %0d", what,
                       show_record(got[g]), word_addr & ~paddr_t'(7), set, data_flip_syndrome(flips),
                       info));
  end
  tb_check(found > 0, $sformatf("%s: no record of class %0d from unit %0d to check", what, cls, unit));
endtask

function automatic int read_id_of(int c, longint line, req_op_e op, longint since);
  foreach (req_log[i])
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].op == op &&
        req_log[i].at >= since)
      return int'(req_log[i].id);
  return -1;
endfunction

// A flip in word BANK of the next Data beat. The load of that word waiting on
// the fill gets the corrected word (single) or ERROR (double), and the fill
// buffer logs it. The line installs with the flip, so a later load of the word
// is corrected in t+6 and logged, or finds an uncorrectable word in a clean
// line, which is refetched.
task automatic injection_fill_buffer_case(int word, bit double_bit);
  paddr_t target;
  longint line;
  longint since;
  int set;
  int port;
  int ids[WORDS_PER_LINE];
  int id;
  string what;
  err_record_t got[$];
  what = $sformatf("fill-buffer word %0d %s flip", word, double_bit ? "double" : "single");
  fresh_error_case();
  set = urand(64);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  if (double_bit) refm.error_response(line, 0, cycle);
  arm_queue_injection(QUEUE_FILL_BUFFER, word, double_bit);
  since = cycle;
  for (int w = 0; w < WORDS_PER_LINE; w++)
    ids[w] = ld(0, w % 3, target | paddr_t'(8 * w), SIZE_D, 1'b0, cycle + w / 3);
  wait_injected(0);
  wait_quiet();
  if (double_bit) refm.error_acked(line, 0, cycle);
  for (int w = 0; w < WORDS_PER_LINE; w++) begin
    status_e want;
    want = (double_bit && w == word) ? STATUS_ERROR : STATUS_DONE;
    tb_check(ld_log[ids[w]].status == want, $sformatf("%s: merged load of word %0d answered %s", what,
                                                     w, ld_log[ids[w]].status.name()));
  end
  expect_record(1 << (double_bit ? CLASS_UE_DIRTY : CLASS_CORRECTABLE), 1 << UNIT_FILL_BUFFER, line,
                set, 0, 1'b1, -1, 1'b0, "the merged load of the flipped word");
  check_error_records(0, {what, ", at the fill"}, got);
  id = read_id_of(0, line, REQ_READ_SHARED, since);
  tb_check(id >= 0, $sformatf("%s: no READ_SHARED of the line", what));
  check_word_records(got, double_bit ? CLASS_UE_DIRTY : CLASS_CORRECTABLE, UNIT_FILL_BUFFER,
                     target | paddr_t'(8 * word), set, double_bit ? 2 : 1, id, what);

  // The installed word
  port = word % 3;
  since = cycle;
  id = ld(0, port, target | paddr_t'(8 * word));
  wait_load(id);
  wait_quiet();
  tb_check(ld_log[id].status == STATUS_DONE, $sformatf("%s: load of the installed word answered %s",
                                                      what, ld_log[id].status.name()));
  if (double_bit) begin
    tb_check(reads_since(0, line, since) == 1, $sformatf("%s: %0d reads after the uncorrectable word",
                                                         what, reads_since(0, line, since)));
    expect_record(1 << CLASS_UE_CLEAN, 1 << port, line, set, 0, 1'b1, -1, 1'b0,
                  "the installed uncorrectable word");
  end else begin
    tb_check(ld_log[id].resp - ld_log[id].accept == 6, $sformatf(
             "%s: load of the installed word after %0d cycles, expected 6", what,
             ld_log[id].resp - ld_log[id].accept));
    expect_record(1 << CLASS_CORRECTABLE, 1 << port, line, set, 0, 1'b1, -1, 1'b0,
                  "the installed correctable word");
  end
  for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
  wait_quiet();
  check_error_records(0, what, got);
endtask

// A flip in word BANK of the next Data beat, under the pending STORE of that
// word. A partial store reads the old word as it merges into the fill buffer,
// so the corrected word gives one class 0 record of the fill buffer with the
// READ_UNIQUE's ID, and the line installs with the merged word re-encoded. A
// full store replaces the word unread and logs nothing. Either way the
// installed word then reads clean.
task automatic injection_fill_store_case(int word, bit full);
  paddr_t target;
  paddr_t word_addr;
  paddr_t other;
  longint line;
  longint since;
  int set;
  int id;
  int store_id;
  int ids[WORDS_PER_LINE];
  string what;
  err_record_t got[$];
  what = $sformatf("fill-buffer word %0d single flip under a %s STORE", word, full ? "full" : "partial");
  fresh_error_case();
  set = urand(64);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  word_addr = target | paddr_t'(8 * word);

  // A few held reads first, so that the READ_UNIQUE's ID is not the first one
  for (int k = 0; k <= word % 3; k++) begin
    other = make_addr(fresh_tag(), (set + 1 + k) % 64, 0);
    home_hold_line[line_key(other)] = 1'b1;
    void'(ld(0, k, other));
  end
  tick(20);
  arm_queue_injection(QUEUE_FILL_BUFFER, word, 1'b0);
  since = cycle;
  store_id = st(0, word_addr, rand64(), full ? 8'hff : 8'h3c);
  wait_store(store_id);
  wait_injected(0);
  home_hold_line.delete();
  wait_quiet();
  check_store_done(store_id, what);
  id = read_id_of(0, line, REQ_READ_UNIQUE, since);
  tb_check(id >= 0, $sformatf("%s: no READ_UNIQUE of the line", what));
  if (!full)
    expect_record(1 << CLASS_CORRECTABLE, 1 << UNIT_FILL_BUFFER, line, set, 0, 1'b1, id, 1'b0,
                  "the old word read by the partial store");
  check_error_records(0, {what, ", at the fill"}, got);
  if (!full) check_word_records(got, CLASS_CORRECTABLE, UNIT_FILL_BUFFER, word_addr, set, 1, id, what);

  // The installed line, the stored word hit in t+5 with no correction
  for (int w = 0; w < WORDS_PER_LINE; w++) ids[w] = ld(0, w % 3, target | paddr_t'(8 * w));
  wait_quiet();
  for (int w = 0; w < WORDS_PER_LINE; w++)
    tb_check(ld_log[ids[w]].status == STATUS_DONE, $sformatf("%s: load of word %0d answered %s", what, w,
                                                            ld_log[ids[w]].status.name()));
  tb_check(ld_log[ids[word]].resp - ld_log[ids[word]].accept == 5, $sformatf(
           "%s: load of the stored word after %0d cycles, expected 5", what,
           ld_log[ids[word]].resp - ld_log[ids[word]].accept));
  check_error_records(0, {what, ", read back"}, got);
endtask

// A flip in word BANK of the next dirty line read into the write-back buffer.
// A single flip is corrected on the way out and logged by the unit that sends
// it, and the home model checks the data. A double flip leaves with its poison bit, logged as poison sent out by
// the write-back buffer, or by the snoop unit when a snoop takes the data of
// an unsent slot. The line read back has that word alone answered ERROR.
task automatic injection_wb_buffer_case(int word, bit double_bit, bit by_snoop);
  paddr_t target;
  paddr_t lines[$];
  longint line;
  longint since;
  int set;
  int ids[WORDS_PER_LINE];
  int wb_id;
  string what;
  err_record_t got[$];
  what = $sformatf("write-back-buffer word %0d %s flip, %s", word, double_bit ? "double" : "single",
                   by_snoop ? "taken by a snoop" : "written back");
  if (by_snoop) begin
    home_credits = NUM_WAYS + 1;
    home_credit_hold = 1'b1;
  end
  fresh_error_case();
  set = urand(64);
  since = cycle;
  line = -1;
  wb_id = -1;
  if (by_snoop) begin
    // Twelve dirty lines take the credits, the thirteenth read evicts one of
    // them into the buffer, and its WRITE_BACK waits for a credit
    for (int i = 0; i < NUM_WAYS; i++) begin
      lines.push_back(make_addr(fresh_tag(), set, 0));
      wait_store(st(0, lines[i] | paddr_t'(8 * ((word + 1) % WORDS_PER_LINE)), rand64()));
    end
    wait_quiet();
    arm_queue_injection(QUEUE_WB_BUFFER, word, double_bit);
    since = cycle;
    wait_load(ld(0, 0, make_addr(fresh_tag(), set, 0)));
    for (int t = 0; t < 200 && line < 0; t++) begin
      foreach (lines[i]) if (last_release(0, line_key(lines[i]), since) >= 0) line = line_key(lines[i]);
      tick();
    end
    tb_check(line >= 0, $sformatf("%s: no dirty line was evicted", what));
    if (line < 0) begin
      home_credit_hold = 1'b0;
      home_credits = 16;
      return;
    end
    target = {line[LINE_W-1:0], 6'b0};
    wait_injected(0);
    if (double_bit) refm.mark_poison(line * WORDS_PER_LINE + word);
    snoop(0, target, SNP_UNIQUE);
    for (int t = 0; t < 400 && refm.dir_get(line, 0) != DIR_I; t++) tick();
    home_credit_hold = 1'b0;
    wait_quiet();
    home_credits = 16;
  end else begin
    target = make_addr(fresh_tag(), set, 0);
    line = line_key(target);
    warm(0, target | paddr_t'(8 * ((word + 1) % WORDS_PER_LINE)), 1'b1);
    wait_quiet();
    arm_queue_injection(QUEUE_WB_BUFFER, word, double_bit);
    if (double_bit) refm.mark_poison(line * WORDS_PER_LINE + word);
    since = cycle;
    evict_line(target, since);
    wait_injected(0);
    tb_check(saw_request(0, line, REQ_WRITE_BACK, since), $sformatf(
             "%s: the line left without a write-back", what));
    wb_id = request_id(0, line, REQ_WRITE_BACK, since);
  end
  if (double_bit) begin
    expect_record(1 << CLASS_POISON_OUT, 1 << (by_snoop ? UNIT_SNOOP : UNIT_WRITE_BACK), line, -1, -1,
                  1'b0, -1, 1'b0, "the poisoned word sent out");
    expect_record(1 << CLASS_POISON_OUT, 1 << (by_snoop ? UNIT_SNOOP : UNIT_WRITE_BACK), line, -1, -1,
                  1'b0, -1, 1'b1, "the poisoned word sent out, second beat");
  end else begin
    // A write-back's record holds its ID as info
    expect_record(1 << CLASS_CORRECTABLE, 1 << (by_snoop ? UNIT_SNOOP : UNIT_WRITE_BACK), line, -1, 0,
                  1'b1, wb_id, 1'b0, "the corrected word sent out");
  end
  check_error_records(0, what, got);
  // The snoop's ID is not logged by the home model, so a snoop's record is
  // checked without it
  if (!double_bit) begin
    int wb_id;
    wb_id = by_snoop ? -1 : read_id_of(0, line, REQ_WRITE_BACK, since);
    tb_check(by_snoop || wb_id >= 0, $sformatf("%s: no WRITE_BACK of the line", what));
    check_word_records(got, CLASS_CORRECTABLE, by_snoop ? UNIT_SNOOP : UNIT_WRITE_BACK,
                       target | paddr_t'(8 * word), set, 1, wb_id, what);
  end

  // The line read back from the home node
  for (int w = 0; w < WORDS_PER_LINE; w++) ids[w] = ld(0, w % 3, target | paddr_t'(8 * w));
  wait_quiet();
  for (int w = 0; w < WORDS_PER_LINE; w++) begin
    status_e want;
    want = (double_bit && w == word) ? STATUS_ERROR : STATUS_DONE;
    tb_check(ld_log[ids[w]].status == want, $sformatf("%s: load of word %0d answered %s", what, w,
                                                     ld_log[ids[w]].status.name()));
  end
  if (double_bit) begin
    for (int i = 0; i < 2; i++)
      expect_record(1 << CLASS_UE_DIRTY, 0, line, -1, -1, 1'b0, -1, 1'b1,
                    "a load of the word poisoned at the home node");
    wait_store(st(0, target | paddr_t'(8 * word), rand64()));
    ids[0] = ld(0, 1, target | paddr_t'(8 * word));
    wait_load(ids[0]);
    tb_check(ld_log[ids[0]].status == STATUS_DONE, $sformatf("%s: a full store left the word poisoned",
                                                            what));
  end
  wait_quiet();
  check_error_records(0, {what, ", read back"}, got);
endtask

task automatic test_injection_campaign_queues();
  home_lat_mode = 0;
  for (int i = 0; i < 4; i++) injection_mshr_case(i % 2, i / 2);
  for (int i = 0; i < 2; i++) injection_rq_load_case(i);
  for (int word = 0; word < WORDS_PER_LINE; word++) begin
    injection_fill_buffer_case(word, 1'b0);
    injection_fill_buffer_case(word, 1'b1);
    injection_fill_store_case(word, word % 2);
  end
  for (int word = 0; word < WORDS_PER_LINE; word++) begin
    injection_wb_buffer_case(word, word % 2, 1'b0);
    injection_wb_buffer_case(word, (word + 1) % 2, 1'b1);
  end
endtask

// ---------------------------------------------------------------------------
// Watchdog
// ---------------------------------------------------------------------------

// A Data response that never arrives is retired after WD_LIMIT cycles: a
// WATCHDOG record with the ID, the ID quarantined until software releases it.
// The waiting load is answered ERROR, the only answer that carries no data.
task automatic test_watchdog_missing_response();
  localparam int Limit = 200;
  paddr_t target;
  longint line;
  longint since;
  int id;
  int req_id;
  int waited;
  logic [APB_DATA_W-1:0] value;
  logic [63:0] quarantine;
  err_record_t got[$];
  home_lat_mode = 0;
  fresh_error_case();
  apb_write(0, REG_WD_LIMIT, Limit);
  target = make_addr(fresh_tag(), urand(64), 0);
  line = line_key(target);
  home_hold_line[line] = 1'b1;
  refm.error_response(line, 0, cycle);
  since = cycle;
  id = ld(0, 0, target);
  for (int t = 0; t < 100 && reads_since(0, line, since) == 0; t++) tick();
  req_id = -1;
  foreach (req_log[i])
    if (req_log[i].cache == 0 && longint'(req_log[i].line) == line) req_id = int'(req_log[i].id);
  tb_check(req_id >= 0, "the load sent no read");

  // Wait for the retirement, which answers the load
  waited = 0;
  while (!load_finished(
      id
  ) && waited < 2 * Limit + 2 * NUM_IDS) begin
    tick();
    waited++;
  end
  tb_check(load_finished(id), $sformatf(
           "load waiting on ID %0d not answered %0d cycles after its read, WD_LIMIT %0d",
           req_id,
           waited,
           Limit
           ));
  if (load_finished(id))
    tb_check(ld_log[id].status == STATUS_ERROR && ld_log[id].resp - ld_log[id].accept >= Limit,
             $sformatf(
             "retired load answered %s after %0d cycles",
             ld_log[id].status.name(),
             ld_log[id].resp - ld_log[id].accept
             ));
  apb_read(0, ERR_WINDOW_QUARANTINE_LO, value);
  quarantine[31:0] = value;
  apb_read(0, ERR_WINDOW_QUARANTINE_HI, value);
  quarantine[63:32] = value;
  tb_check(req_id >= 0 && quarantine == (64'h1 << req_id), $sformatf(
           "quarantine reads %h, expected ID %0d", quarantine, req_id));
  expect_record(1 << CLASS_WATCHDOG, 1 << UNIT_WATCHDOG, line, -1, -1, 1'b0, req_id, 1'b0,
                "the retired ID");

  // The home node gives the transaction up, and software releases the ID
  if (load_finished(id) && u_home.id_txn[0][req_id] != null)
    u_home.finish(u_home.id_txn[0][req_id]);
  home_hold_line.delete();
  apb_write(0, ERR_WINDOW_WD_RELEASE, 32'(req_id));
  apb_read(0, ERR_WINDOW_QUARANTINE_LO, value);
  quarantine[31:0] = value;
  apb_read(0, ERR_WINDOW_QUARANTINE_HI, value);
  quarantine[63:32] = value;
  tb_check(quarantine == 0, $sformatf("quarantine reads %h after WD_RELEASE", quarantine));
  wait_quiet();
  refm.error_acked(line, 0, cycle);
  check_error_records(0, "watchdog", got);

  // The line is read again under a fresh request
  since = cycle;
  id = ld(0, 1, target | 8);
  wait_load(id);
  tb_check(ld_log[id].status == STATUS_DONE && reads_since(0, line, since) == 1, $sformatf(
           "load after the release answered %s with %0d reads",
           ld_log[id].status.name(),
           reads_since(
               0, line, since
           )
           ));
endtask

// ---------------------------------------------------------------------------
// Error response with merged misses
// ---------------------------------------------------------------------------

// A primary miss with seven merged loads, a ninth load and the pending store all
// wait on one Data response that returns an error: each merged load and the
// store are answered ERROR, nothing is installed and one ERROR_RESPONSE record
// names the ID. The home model checks the single CompAck. Every other round the
// read is an untracked RFO that the loads adopt.
task automatic test_error_response_merged();
  home_lat_mode = 1;
  for (int n = 0; n < 8; n++) begin
    paddr_t target;
    longint line;
    longint since;
    int ids[$];
    int store_id;
    int req_id;
    longint failed_at;
    longint refetch;
    bit adopt;
    string what;
    err_record_t got[$];
    logic [APB_DATA_W-1:0] level;
    adopt = n % 2;
    what  = $sformatf("error response round %0d%s", n, adopt ? " (adopted RFO)" : "");
    fresh_error_case();
    if (adopt) apb_write(0, REG_WATERMARK, 32'h0);
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);
    home_err_line[line] = 1;
    since = cycle;
    if (adopt) void'(rfo(0, target));
    for (int i = 0; i < MAX_MERGED; i++)
    ids.push_back(ld(0, i % 3, target | paddr_t'(8 * i), SIZE_D, 1'b0, since + 4 + i / 3));
    store_id = st(0, target | 56, rand64(), 8'hff, since + 6);
    void'(ld(0, 0, target | 24, SIZE_W, 1'b1, since + 12));

    // The record is queued for a read whose setup phase is two cycles after the
    // error flit was taken
    do @(posedge clk);
    while (!(rsp_valid[0] === 1'b1 && rsp_ready[0] === 1'b1 && rsp[0].error));
    @(posedge clk);
    apb_read(0, ERR_WINDOW_LEVEL, level);
    tb_check(level == 1, $sformatf(
             "%s: ERR_LEVEL reads %0d two cycles after the error flit", what, level));
    wait_quiet();

    foreach (ids[i])
    tb_check(ld_log[ids[i]].status == STATUS_ERROR, $sformatf(
             "%s: merged load %0d answered %s", what, i, ld_log[ids[i]].status.name()));
    tb_check(st_log[store_id].status == STATUS_ERROR, $sformatf(
             "%s: pending store answered %s", what, st_log[store_id].status.name()));
    req_id = -1;
    failed_at = -1;
    foreach (req_log[i]) begin
      if (req_log[i].cache == 0 && longint'(req_log[i].line) == line && req_log[i].at >= since &&
          req_id < 0) begin
        req_id = int'(req_log[i].id);
        failed_at = req_log[i].at;
      end
    end
    expect_record(1 << CLASS_ERROR_RESPONSE, 1 << UNIT_LINK, line, -1, -1, 1'b0, req_id, 1'b0,
                  "the error response");

    // Nothing was installed, so every load answered DONE was served by a later read
    wait_load(ld(0, 1, target));
    refetch = (failed_at < 0) ? -1 : read_after(0, line, failed_at + 1);
    tb_check(refetch >= 0, $sformatf(
             "%s: no read after the failed one, the line was installed", what));
    foreach (ld_log[i]) begin
      if (ld_log[i].accept >= since && line_key(
              ld_log[i].paddr
          ) == line && ld_log[i].status == STATUS_DONE)
        tb_check(refetch >= 0 && ld_log[i].resp > refetch, $sformatf(
                 "%s: load id %0d answered DONE in %0d before any read after the failed one",
                 what,
                 ld_log[i].id,
                 ld_log[i].resp
                 ));
    end
    check_error_records(0, what, got);
  end
endtask

// ---------------------------------------------------------------------------
// A poisoned word that takes one more flip
// ---------------------------------------------------------------------------

// The home node sends a word poisoned, and a single flip lands on it as its bank
// is written: by the fill of a clean line, by the fill of a store miss to
// another word, or by a partial store over the poisoned word in a dirty line.
// The word must read as uncorrectable, so its loads are answered ERROR, never
// DONE with data. A clean line is refetched once and installs the home node's
// poisoned word again. A dirty line sends the poison out with its write-back.
task automatic poison_flip_case(int bank, int how);
  paddr_t target;
  paddr_t word_addr;
  longint line;
  int set;
  int port;
  int id;
  longint since;
  string what;
  err_record_t got[$];
  what = $sformatf("poisoned word in bank %0d, flip at %s", bank,
                   (how == 0) ? "the fill of a clean line" :
                   (how == 1) ? "the fill of a store miss" : "a partial store");
  fresh_error_case();
  set = urand(64);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  word_addr = target | paddr_t'(8 * bank);
  port = urand(NUM_LD_PORTS);
  refm.poison_home_word(word_index(word_addr));

  case (how)
    0: begin
      arm_injection(INJ_DATA, bank, 1'b0);
      wait_load(ld(0, port, target | paddr_t'(8 * ((bank + 3) % WORDS_PER_LINE))));
    end
    1: begin
      arm_injection(INJ_DATA, bank, 1'b0);
      wait_store(st(0, target | paddr_t'(8 * ((bank + 1) % WORDS_PER_LINE)), rand64()));
    end
    default: begin
      warm(0, target | paddr_t'(8 * ((bank + 1) % WORDS_PER_LINE)), 1'b1);
      wait_quiet();
      arm_injection(INJ_DATA, bank, 1'b0);
      id = st(0, word_addr, rand64(), 8'h3c);
      wait_store(id);
      tb_check(st_log[id].status == STATUS_DONE, $sformatf(
               "%s: partial store over the poisoned word answered %s", what,
               st_log[id].status.name()));
      expect_record(1 << CLASS_UE_DIRTY, 0, line, set, -1, 1'b0, -1, 1'b1,
                    "the partial store over the poisoned word");
    end
  endcase
  wait_injected(0);
  wait_quiet();

  // The first read of the word, and a second one
  since = cycle;
  id = ld(0, port, word_addr);
  wait_load(id);
  wait_quiet();
  tb_check(ld_log[id].status == STATUS_ERROR, $sformatf(
           "%s: load answered %s with data %h, expected ERROR", what, ld_log[id].status.name(),
           ld_log[id].data));
  if (how == 0) begin
    tb_check(reads_since(0, line, since) == 1, $sformatf(
             "%s: %0d reads after the error, expected one refetch", what, reads_since(0, line, since)));
    expect_record(1 << CLASS_UE_CLEAN, 1 << port, line, set, 0, 1'b1, -1, 1'b0,
                  "the flipped word in a clean line");
    expect_record(1 << CLASS_UE_DIRTY, 0, line, set, -1, 1'b1, -1, 1'b0,
                  "the refetched poisoned word");
  end else begin
    tb_check(reads_since(0, line, since) == 0, $sformatf(
             "%s: a dirty line was fetched again", what));
    expect_record(1 << CLASS_UE_DIRTY, 1 << port, line, set, 1, 1'b1, -1, 1'b0,
                  "the flipped poisoned word");
  end
  id = ld(0, (port + 1) % NUM_LD_PORTS, word_addr);
  wait_load(id);
  tb_check(ld_log[id].status == STATUS_ERROR, $sformatf(
           "%s: second load answered %s, expected ERROR", what, ld_log[id].status.name()));
  for (int i = 0; i < 2; i++)
    expect_record(1 << CLASS_UE_DIRTY, 0, line, set, -1, 1'b0, -1, 1'b1,
                  "a later read of the poisoned word");

  // A dirty line sends the poison out
  if (how != 0) begin
    since = cycle;
    evict_line(target, since);
    tb_check(saw_request(0, line, REQ_WRITE_BACK, since), $sformatf(
             "%s: the dirty line left without a write-back", what));
    expect_record(1 << CLASS_POISON_OUT, 1 << UNIT_WRITE_BACK, line, -1, -1, 1'b0, -1, 1'b0,
                  "poisoned write-back data");
  end
  wait_quiet();
  check_error_records(0, what, got);
endtask

task automatic test_poison_flip();
  home_lat_mode = 0;
  for (int how = 0; how < 3; how++)
    for (int bank = 0; bank < 2; bank++) poison_flip_case(bank, how);
endtask

// A state flip on a line that is clean: installed by a load fill (E), left in S
// by a SNP_SHARED of a dirty line, or left in E by a CBO.CLEAN of a dirty line.
// The flip lands on that state write. Parity cannot tell such a way from a
// dirty one, so the line is written back once and invalidated with a release,
// then fetched again, and a snoop of it after the repair finds it absent.
function automatic int link_requests(int c, longint line, req_op_e op, longint since);
  int count;
  count = 0;
  foreach (req_log[i])
  if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].op == op &&
      req_log[i].at >= since)
    count++;
  return count;
endfunction

task automatic test_state_parity_clean();
  if (amo_ref == null) amo_ref = new();
  home_lat_mode = 0;
  for (int round = 0; round < 9; round++) begin
    paddr_t target;
    longint line;
    longint since;
    int port;
    int id;
    string what;
    what = $sformatf("round %0d, %s", round, round % 3 == 0 ? "load fill" :
                     round % 3 == 1 ? "SNP_SHARED of a dirty line" : "CBO.CLEAN of a dirty line");
    fresh_error_case();
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);
    port = urand(NUM_LD_PORTS);

    // The clean state is the next state write
    if (round % 3 != 0) begin
      warm(0, target | 8, 1'b1);
      wait_quiet();
    end
    arm_injection(INJ_STATE, 0, 1'b0);
    case (round % 3)
      0: wait_load(ld(0, port, target | 8));
      1: snoop(0, target, SNP_SHARED);
      default: wait_store(st(0, target, '0, 8'hff, 0, ST_OP_CBO_CLEAN));
    endcase
    wait_quiet();
    wait_injected(0);
    since = cycle;

    // A load finds the bad state, the way is repaired and the line fetched again
    id = ld(0, port, target | 16);
    wait_load(id);
    wait_quiet();
    tb_check(ld_log[id].status == STATUS_DONE, $sformatf(
             "%s: load answered %s, expected DONE", what, ld_log[id].status.name()));
    tb_check(link_requests(0, line, REQ_WRITE_BACK, since) == 1 &&
             !saw_request(0, line, REQ_WRITE_CLEAN, since), $sformatf(
             "%s: %0d write-backs of the line with a bad state, expected one", what,
             link_requests(0, line, REQ_WRITE_BACK, since)));
    tb_check(last_release(0, line, since) >= 0 && last_release(0, line, since) < ld_log[id].resp,
             $sformatf("%s: the line was not released before the load's answer", what));
    tb_check(reads_since(0, line, since) == 1, $sformatf(
             "%s: %0d reads after the error, expected one refetch", what, reads_since(0, line, since)
             ));

    // The home model checks that the snoop of the clean copy returns no data
    snoop(0, target, SNP_UNIQUE);
    wait_quiet();
  end
endtask

// A CBO.CLEAN's own state write takes the flip while its WRITE_CLEAN waits for
// the WbAck, and a load then finds the bad state. The CBO has left the line
// clean, so the way is invalidated and released with no WRITE_BACK, and the
// load fetches the line again after the CmoAck. The load comes at a different
// distance from the WRITE_CLEAN in each round.
task automatic test_state_parity_write_clean();
  if (amo_ref == null) amo_ref = new();
  home_lat_mode = 0;
  for (int round = 0; round < 6; round++) begin
    paddr_t target;
    longint line;
    longint since;
    longint released;
    int port;
    int id;
    int id_load;
    string what;
    what = $sformatf("round %0d", round);
    fresh_error_case();
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);
    port = urand(NUM_LD_PORTS);
    warm(0, target | 8, 1'b1);
    wait_quiet();
    since = cycle;

    // The CBO's clean state is the next state write
    u_home.hold_wback_ack[0] = 1'b1;
    arm_injection(INJ_STATE, 0, 1'b0);
    id = st(0, target, '0, 8'hff, 0, ST_OP_CBO_CLEAN);
    for (int t = 0; t < 400 && !saw_request(0, line, REQ_WRITE_CLEAN, since); t++) tick();
    tb_check(saw_request(0, line, REQ_WRITE_CLEAN, since), $sformatf(
             "%s: no WRITE_CLEAN for the CBO.CLEAN of a dirty line", what));
    wait_injected(0);
    tick(4 * round);

    // The load replays on the bad state while the copy waits
    id_load = ld(0, port, target | 16);
    tick(120);
    tb_check(link_requests(0, line, REQ_WRITE_BACK, since) == 0, $sformatf(
             "%s: the line was written back while its WRITE_CLEAN waited for the WbAck", what));
    released = cycle;
    u_home.hold_wback_ack[0] = 1'b0;
    wait_store(id);
    wait_load(id_load);
    wait_quiet();
    tb_check(store_status_is(id, STATUS_DONE), $sformatf(
             "%s: CBO.CLEAN answered %s", what, st_log[id].status.name()));
    tb_check(ld_log[id_load].status == STATUS_DONE, $sformatf(
             "%s: load answered %s, expected DONE", what, ld_log[id_load].status.name()));
    tb_check(link_requests(0, line, REQ_WRITE_CLEAN, since) == 1 &&
             link_requests(0, line, REQ_WRITE_BACK, since) == 0, $sformatf(
             "%s: %0d WRITE_CLEAN and %0d WRITE_BACK of the line, expected one WRITE_CLEAN",
             what, link_requests(0, line, REQ_WRITE_CLEAN, since),
             link_requests(0, line, REQ_WRITE_BACK, since)));
    tb_check(last_release(0, line, since) >= 0 &&
             last_release(0, line, since) < ld_log[id_load].resp, $sformatf(
             "%s: the line was not released before the load's answer", what));
    tb_check(reads_since(0, line, released) == 1, $sformatf(
             "%s: %0d reads after the CmoAck, expected one refetch", what,
             reads_since(0, line, released)));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
    wait_quiet();
  end
endtask

// A store's READ_UNIQUE waits at the home node while its line is in S, and a
// state flip lands on that way. The flip rides on the load hit that clears the
// prefetch bit, which the line kept from its RFO fill through the downgrade. A
// second load finds the bad state. The way is clean, because a read of the line
// is outstanding, so the repair invalidates and releases it with no WRITE_BACK,
// and the store is installed by its own fill. The reference model checks the
// store's value through a load of the other cache.
task automatic test_state_parity_upgrade();
  home_lat_mode = 0;
  prefetcher_off();
  for (int round = 0; round < 4; round++) begin
    paddr_t target;
    paddr_t word;
    longint line;
    longint since;
    int port;
    int id;
    int id_load;
    string what;
    what = $sformatf("round %0d", round);
    fresh_error_case();
    target = make_addr(fresh_tag(), urand(64), 0);
    word = target | paddr_t'(8 * urand(WORDS_PER_LINE));
    line = line_key(target);
    port = urand(NUM_LD_PORTS);

    // E with the prefetch bit, then S after the other cache's load
    void'(rfo(0, target));
    wait_quiet();
    wait_load(ld(1, 0, target | 8));
    wait_quiet();
    since = cycle;

    // The store's upgrade waits at the home node
    home_hold_line[line] = 1'b1;
    id = st(0, word, rand64());
    for (int t = 0; t < 400 && !saw_request(0, line, REQ_READ_UNIQUE, since); t++) tick();
    tb_check(saw_request(0, line, REQ_READ_UNIQUE, since), $sformatf(
             "%s: no READ_UNIQUE for the store to the S line", what));

    // The flip, then the load that finds it
    arm_injection(INJ_STATE, 0, 1'b0);
    wait_load(ld(0, port, target | 16));
    wait_injected(0);
    tick(2 * round);
    id_load = ld(0, port, target | 24);
    tick(150);
    tb_check(link_requests(0, line, REQ_WRITE_BACK, since) == 0, $sformatf(
             "%s: the S copy was written back while its READ_UNIQUE was outstanding", what));
    tb_check(last_release(0, line, since) >= 0, $sformatf(
             "%s: the S copy with the bad state was not released", what));

    home_hold_line.delete();
    wait_store(id);
    wait_load(id_load);
    wait_quiet();
    tb_check(store_status_is(id, STATUS_DONE), $sformatf(
             "%s: store answered %s", what, st_log[id].status.name()));
    tb_check(ld_log[id_load].status == STATUS_DONE, $sformatf(
             "%s: load answered %s, expected DONE", what, ld_log[id_load].status.name()));
    tb_check(link_requests(0, line, REQ_WRITE_BACK, since) == 0, $sformatf(
             "%s: %0d WRITE_BACK of the line before it was written", what,
             link_requests(0, line, REQ_WRITE_BACK, since)));
    wait_load(ld(1, 0, word));
    wait_quiet();
  end
endtask

// A store finds its line in S in both caches, and the READ_UNIQUE of its
// upgrade is answered with an error. The home node then no longer counts this
// cache as a holder, so the other cache takes the line in E and writes it
// without a snoop here. Every later load in this cache must see that write.
task automatic test_upgrade_error_response();
  home_lat_mode = 0;
  home_error_drops_holder = 1'b1;
  prefetcher_off();
  for (int round = 0; round < 8; round++) begin
    paddr_t target;
    longint line;
    int id;
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);

    // Both caches hold the line in S
    warm(round % 2, target);
    warm(1 - round % 2, target | 8);
    wait_quiet();

    home_err_line[line] = 1;
    id = st(round % 2, target | paddr_t'(8 * urand(8)), rand64());
    wait_store(id);
    wait_quiet();
    tb_check(st_log[id].status == STATUS_ERROR, $sformatf(
             "round %0d: store after the error response answered %s", round,
             st_log[id].status.name()));

    // The other cache writes every word, then this one reads them
    for (int w = 0; w < WORDS_PER_LINE; w++)
      void'(st(1 - round % 2, target | paddr_t'(8 * w), rand64()));
    wait_quiet();
    for (int w = 0; w < WORDS_PER_LINE; w++)
      void'(ld(round % 2, w % NUM_LD_PORTS, target | paddr_t'(8 * w)));
    wait_quiet();
  end
endtask

// ---------------------------------------------------------------------------
// Directed error cases of the test plan
// ---------------------------------------------------------------------------

// Syndrome of flips in the lowest data bits of a good word. Data column j of
// the check matrix is the j-th weight-3 byte in ascending order.
function automatic int data_flip_syndrome(int flips);
  int syndrome;
  int column;
  syndrome = 0;
  column = 0;
  for (int value = 0; value < 256 && column < flips; value++) begin
    if ($countones(value) == 3) begin
      syndrome ^= value;
      column++;
    end
  end
  return syndrome;
endfunction

function automatic err_record_t only_record(err_record_t got[$], int cls);
  err_record_t none;
  none.cls = -1;
  foreach (got[g]) if (got[g].cls == cls) return got[g];
  return none;
endfunction

// A double flip lands in one word of a clean line (E or S) as its fill writes
// the bank. The first load of the word, with loads of two other words of the
// line beside it, must see the line invalidated and released, one refetch, the
// home node's value and one class 2 record of its lane.
task automatic test_ecc_clean_refetch();
  home_lat_mode = 0;
  for (int round = 0; round < 2 * NUM_BANKS; round++) begin
    paddr_t target;
    paddr_t word_addr;
    longint line;
    longint since;
    int bank;
    int port;
    int set;
    int id;
    int beside[$];
    int offset;
    size_e size;
    bit sign;
    bit shared;
    word_t expected;
    err_record_t got[$];
    err_record_t rec;
    string what;
    bank = round % NUM_BANKS;
    shared = round >= NUM_BANKS;
    port = round % NUM_LD_PORTS;
    size = size_e'(urand(4));
    offset = urand(8) & ~((1 << int'(size)) - 1);
    sign = urand(2);
    what = $sformatf("double flip in bank %0d of a line in %s", bank, shared ? "S" : "E");
    fresh_error_case();
    set = urand(64);
    target = make_addr(fresh_tag(), set, 0);
    line = line_key(target);
    word_addr = target | paddr_t'(8 * bank);

    arm_injection(INJ_DATA, bank, 1'b1);
    home_grant_shared = shared;
    wait_load(ld(0, (port + 1) % NUM_LD_PORTS, target | paddr_t'(8 * ((bank + 3) % NUM_BANKS))));
    home_grant_shared = 1'b0;
    wait_injected(0);
    wait_quiet();

    // The bad word and two clean ones in one cycle
    since = cycle;
    id = ld(0, port, word_addr | paddr_t'(offset), size, sign, cycle + 3);
    for (int k = 1; k < NUM_LD_PORTS; k++)
      beside.push_back(ld(0, (port + k) % NUM_LD_PORTS,
                          target | paddr_t'(8 * ((bank + 2 * k) % NUM_BANKS)), SIZE_D, 1'b0,
                          cycle + 3));
    wait_load(id);
    wait_quiet();

    expected = extract(refm.current(word_index(word_addr)).value, offset, size, sign);
    tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].data == expected, $sformatf(
             "%s: load answered %s %h, expected DONE %h from the refetched line", what,
             ld_log[id].status.name(), ld_log[id].data, expected));
    foreach (beside[k])
      tb_check(ld_log[beside[k]].status == STATUS_DONE, $sformatf(
               "%s: load of a clean word beside it answered %s", what,
               ld_log[beside[k]].status.name()));
    tb_check(last_release(0, line, since) >= 0 && last_release(0, line, since) < ld_log[id].resp,
             $sformatf("%s: no release of the line before the load's answer", what));
    tb_check(reads_since(0, line, since) == 1 && saw_request(0, line, REQ_READ_SHARED, since),
             $sformatf("%s: %0d reads after the error, expected one READ_SHARED", what,
                       reads_since(0, line, since)));
    expect_record(1 << CLASS_UE_CLEAN, 1 << port, line, set, 0, 1'b1, -1, 1'b0,
                  "the uncorrectable word of the clean line");
    check_error_records(0, what, got);
    rec = only_record(got, CLASS_UE_CLEAN);
    if (rec.cls == CLASS_UE_CLEAN) begin
      tb_check(rec.syndrome == data_flip_syndrome(2), $sformatf(
               "%s: record syndrome %h, expected %h", what, rec.syndrome, data_flip_syndrome(2)));
      tb_check(word_index(rec.addr) == word_index(word_addr), $sformatf(
               "%s: record address %h, expected the word at %h", what, rec.addr, word_addr));
    end

    // The refetched line is clean and stays installed
    since = cycle;
    id = ld(0, port, word_addr);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].resp - ld_log[id].accept == 5,
             $sformatf("%s: load of the refetched word answered %s after %0d cycles", what,
                       ld_log[id].status.name(), ld_log[id].resp - ld_log[id].accept));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % NUM_LD_PORTS, target | paddr_t'(8 * w)));
    wait_quiet();
    tb_check(reads_since(0, line, since) == 0, $sformatf("%s: the refetched line was read again",
                                                         what));
    check_error_records(0, {what, ", after the refetch"}, got);
  end
endtask

// A single flip in the tag or the state written by the install of a clean line
// (E or S), with three other clean lines in its set. The next load of the line
// replays while the way is repaired, and the way is invalidated and released
// without being lost. The line is read once more, and the other lines of the
// set still hit.
task automatic test_tag_parity_clean();
  home_lat_mode = 0;
  for (int round = 0; round < 12; round++) begin
    paddr_t target;
    paddr_t others[$];
    longint line;
    longint since;
    longint released;
    longint releases[longint];
    int set;
    int port;
    int id;
    int cls;
    bit state_target;
    bit shared;
    logic [APB_DATA_W-1:0] value;
    err_record_t got[$];
    err_record_t rec;
    string what;
    state_target = round % 2;
    shared = (round / 2) % 2;
    port = round % NUM_LD_PORTS;
    cls = state_target ? CLASS_STATE_PARITY : CLASS_TAG_PARITY;
    what = $sformatf("%s flip, line in %s, round %0d", state_target ? "state" : "tag",
                     shared ? "S" : "E", round);
    fresh_error_case();
    set = urand(64);
    target = make_addr(fresh_tag(), set, 0);
    line = line_key(target);
    for (int i = 0; i < 3; i++) begin
      others.push_back(make_addr(fresh_tag(), set, 0));
      warm(0, others[i] | paddr_t'(8 * i));
    end

    arm_injection(state_target ? INJ_STATE : INJ_TAG, 0, 1'b0);
    home_grant_shared = shared;
    wait_load(ld(0, (port + 1) % NUM_LD_PORTS, target | 8));
    home_grant_shared = 1'b0;
    wait_injected(0);
    wait_quiet();

    // The repair
    since = cycle;
    id = ld(0, port, target | 16);
    wait_load(id);
    wait_quiet();
    tb_check(ld_log[id].status == STATUS_DONE &&
             ld_log[id].data == refm.current(word_index(target | 16)).value, $sformatf(
             "%s: load answered %s %h, expected DONE %h", what, ld_log[id].status.name(),
             ld_log[id].data, refm.current(word_index(target | 16)).value));
    tb_check(reads_since(0, line, since) == 1, $sformatf(
             "%s: %0d reads after the repair, expected one", what, reads_since(0, line, since)));

    // The release names the line, or with a bad tag a line one tag bit away
    released = -1;
    releases = rel_log[0];
    foreach (releases[key]) begin
      paddr_t other;
      other = paddr_t'(key) << LINE_OFF_W;
      if (releases[key] >= since && releases[key] <= ld_log[id].resp &&
          int'(other[PAGE_OFF_W-1:LINE_OFF_W]) == set &&
          $countones(other[PA_W-1:PAGE_OFF_W] ^ target[PA_W-1:PAGE_OFF_W]) <= (state_target ? 0 : 1))
        released = key;
    end
    tb_check(released >= 0, $sformatf("%s: no release of the way before the load's answer", what));

    // No lost way for a clean line
    apb_read(0, ERR_WINDOW_LOST_COUNT, value);
    tb_check(value == 0, $sformatf("%s: LOST_COUNT reads %0d", what, value));
    expect_record(1 << cls, 1 << port, -1, set, 0, 1'b0, -1, 1'b0, "the parity error");
    check_error_records(0, what, got);
    rec = only_record(got, cls);
    if (rec.cls == cls)
      tb_check(rec.way < NUM_WAYS, $sformatf("%s: record names way %0d", what, rec.way));

    // Loads after the repair: the other lines hit, the line stays installed
    since = cycle;
    foreach (others[i]) begin
      id = ld(0, i % NUM_LD_PORTS, others[i] | paddr_t'(8 * i));
      wait_load(id);
      tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].resp - ld_log[id].accept == 5,
               $sformatf("%s: load of another line in the set answered %s after %0d cycles", what,
                         ld_log[id].status.name(), ld_log[id].resp - ld_log[id].accept));
    end
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % NUM_LD_PORTS, target | paddr_t'(8 * w)));
    wait_quiet();
    id = ld(0, port, target | 16);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].resp - ld_log[id].accept == 5,
             $sformatf("%s: load of the refetched line answered %s after %0d cycles", what,
                       ld_log[id].status.name(), ld_log[id].resp - ld_log[id].accept));
    tb_check(reads_since(0, line, since) == 0, $sformatf("%s: the line was read again", what));
    foreach (others[i])
      tb_check(reads_since(0, line_key(others[i]), since) == 0, $sformatf(
               "%s: line %h of the set was read again", what, line_key(others[i])));
    wait_quiet();
    check_error_records(0, {what, ", after the repair"}, got);
  end
endtask

// A single flip in one word of a clean or dirty line. Its first load is
// corrected in t+6 with one class 0 record, and a second load right behind it
// logs nothing. Once scrubbed, the word reads clean everywhere: a load in t+5, a
// partial store on its first attempt, and the snoop data or write-back of the
// line, with no second record.
task automatic test_scrub_after_correct();
  home_lat_mode = 0;
  for (int round = 0; round < 2 * NUM_BANKS; round++) begin
    paddr_t target;
    paddr_t word_addr;
    longint line;
    longint since;
    int bank;
    int port;
    int set;
    int first;
    int second;
    int id;
    bit dirty;
    bit by_snoop;
    err_record_t got[$];
    err_record_t rec;
    string what;
    bank = round % NUM_BANKS;
    dirty = round % 2;
    by_snoop = (round / 2) % 2;
    port = round % NUM_LD_PORTS;
    what = $sformatf("single flip in bank %0d of a %s line", bank, dirty ? "dirty" : "clean");
    fresh_error_case();
    set = urand(64);
    target = make_addr(fresh_tag(), set, 0);
    line = line_key(target);
    word_addr = target | paddr_t'(8 * bank);

    if (dirty) begin
      warm(0, target | paddr_t'(8 * ((bank + 1) % NUM_BANKS)), 1'b1);
      wait_quiet();
      arm_injection(INJ_DATA, bank, 1'b0);
      wait_store(st(0, word_addr, rand64()));
    end else begin
      arm_injection(INJ_DATA, bank, 1'b0);
      wait_load(ld(0, (port + 1) % NUM_LD_PORTS, target | paddr_t'(8 * ((bank + 5) % NUM_BANKS))));
    end
    wait_injected(0);
    wait_quiet();

    // The correction, and a second read while the scrub is pending
    first = ld(0, port, word_addr, SIZE_D, 1'b0, cycle + 3);
    second = ld(0, (port + 1) % NUM_LD_PORTS, word_addr, SIZE_D, 1'b0, cycle + 4);
    wait_load(first);
    wait_load(second);
    wait_quiet();
    tb_check(ld_log[first].status == STATUS_DONE &&
             ld_log[first].resp - ld_log[first].accept == 6, $sformatf(
             "%s: first load answered %s after %0d cycles, expected DONE after 6", what,
             ld_log[first].status.name(), ld_log[first].resp - ld_log[first].accept));
    tb_check(ld_log[second].status == STATUS_DONE, $sformatf(
             "%s: second load answered %s", what, ld_log[second].status.name()));
    expect_record(1 << CLASS_CORRECTABLE, 1 << port, line, set, dirty, 1'b1, -1, 1'b0,
                  "the corrected load");
    check_error_records(0, what, got);
    rec = only_record(got, CLASS_CORRECTABLE);
    if (rec.cls == CLASS_CORRECTABLE)
      tb_check(rec.syndrome == data_flip_syndrome(1) &&
               word_index(rec.addr) == word_index(word_addr), $sformatf(
               "%s: record syndrome %h address %h, expected %h and the word at %h", what,
               rec.syndrome, rec.addr, data_flip_syndrome(1), word_addr));

    // After the scrub
    tick(60);
    since = cycle;
    id = ld(0, (port + 2) % NUM_LD_PORTS, word_addr);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].resp - ld_log[id].accept == 5,
             $sformatf("%s: load after the scrub answered %s after %0d cycles, expected 5", what,
                       ld_log[id].status.name(), ld_log[id].resp - ld_log[id].accept));
    id = st(0, word_addr, rand64(), 8'h0f);
    wait_store(id);
    tb_check(st_log[id].status == STATUS_DONE && st_log[id].attempts == 1, $sformatf(
             "%s: partial store after the scrub answered %s after %0d attempts", what,
             st_log[id].status.name(), st_log[id].attempts));
    if (by_snoop) begin
      snoop(0, target, SNP_SHARED);
      wait_quiet();
      tb_check(snp_log[snp_log.size()-1].line == line && snp_log[snp_log.size()-1].has_data,
               $sformatf("%s: snoop of the stored line returned no data", what));
    end else begin
      evict_line(target, since);
      tb_check(saw_request(0, line, REQ_WRITE_BACK, since), $sformatf(
               "%s: the stored line left without a write-back", what));
    end
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % NUM_LD_PORTS, target | paddr_t'(8 * w)));
    wait_quiet();
    check_error_records(0, {what, ", after the scrub"}, got);
  end
endtask

// ---------------------------------------------------------------------------
// Late responses and software release
// ---------------------------------------------------------------------------

// The first flit taken for each ID and the access phase of the last WD_RELEASE
// write, kept by a monitor while a round of the test below runs
longint late_first_flit[NUM_IDS];
longint release_access;
bit late_watch;

task automatic watch_late_link();
  while (late_watch) begin
    @(posedge clk);
    if (rsp_valid[0] === 1'b1 && rsp_ready[0] === 1'b1 && late_first_flit[int'(rsp[0].id)] < 0)
      late_first_flit[int'(rsp[0].id)] = cycle;
    if (psel[0] === 1'b1 && penable[0] === 1'b1 && pwrite[0] === 1'b1 && pready[0] === 1'b1 &&
        paddr[0] == ERR_WINDOW_WD_RELEASE)
      release_access = cycle;
  end
endtask

function automatic longint id_acked_at(int id, longint since);
  foreach (ack_log[i]) if (ack_log[i].cache == 0 && int'(ack_log[i].id) == id && ack_log[i].at >= since)
    return ack_log[i].at;
  return -1;
endfunction

// Two loads of lines whose Data the home node holds are retired by the watchdog.
// Both Data then arrive late, and software writes the second ID to WD_RELEASE
// with its access phase in cycle A, LEAD cycles after the hold ends (or before,
// when LEAD is negative), so that the second Data's first flit is taken from
// A+2 back to a few cycles before A. That flit arrived before the release. With
// HELD the request channel is closed before the Data arrive, so the first
// CompAck waits in the cache, the release comes after the second Data's first
// flit was taken, and loads of new lines want IDs until the channel opens.
// Each late Data gets its CompAck and installs nothing, no load is answered
// from it, and the home model fails the test if either ID is used again before
// its CompAck. Returns the second flit's cycle less A.
task automatic late_release_round(bit held, bit late_error, int lead, output longint delta,
                                  output longint lat_rsp, output longint lat_apb);
  localparam int Limit = 100;
  paddr_t targets[2];
  longint lines[2];
  int ids[2];
  int loads[2];
  int fresh[$];
  longint since;
  longint start;
  longint acks[2];
  logic [APB_DATA_W-1:0] value;
  logic [63:0] quarantine;
  err_record_t got[$];
  string what;
  what = $sformatf("late %sData, release %0d cycles after the hold%s", late_error ? "error " : "",
                   lead, held ? ", request channel held" : "");
  fresh_error_case();
  apb_write(0, REG_WD_LIMIT, Limit);
  delta = 0;
  lat_rsp = -1;
  lat_apb = -1;

  // Two reads held at the home node until the watchdog retires them
  since = cycle;
  for (int i = 0; i < 2; i++) begin
    targets[i] = make_addr(fresh_tag(), urand(64), 0);
    lines[i] = line_key(targets[i]);
    home_hold_line[lines[i]] = 1'b1;
    refm.error_response(lines[i], 0, cycle);
    loads[i] = ld(0, i, targets[i] | paddr_t'(8 * urand(8)));
    ids[i] = -1;
  end
  for (int t = 0; t < 100 && (ids[0] < 0 || ids[1] < 0); t++) begin
    tick();
    foreach (req_log[r])
      for (int i = 0; i < 2; i++)
        if (req_log[r].cache == 0 && longint'(req_log[r].line) == lines[i] && req_log[r].at >= since)
          ids[i] = int'(req_log[r].id);
  end
  tb_check(ids[0] >= 0 && ids[1] >= 0, $sformatf("%s: the loads sent no reads", what));
  if (ids[0] < 0 || ids[1] < 0) begin
    home_hold_line.delete();
    wait_quiet();
    return;
  end
  for (int t = 0; t < 2 * Limit + 4 * NUM_IDS && !(load_finished(loads[0]) && load_finished(loads[1]));
       t++)
    tick();
  for (int i = 0; i < 2; i++) begin
    tb_check(load_finished(loads[i]) && ld_log[loads[i]].status == STATUS_ERROR, $sformatf(
             "%s: load on ID %0d answered %s", what, ids[i], load_finished(loads[i]) ?
             ld_log[loads[i]].status.name() : "nothing"));
    expect_record(1 << CLASS_WATCHDOG, 1 << UNIT_WATCHDOG, lines[i], -1, -1, 1'b0, ids[i], 1'b0,
                  "the retired ID");
    if (late_error) begin
      home_err_line[lines[i]] = 1;
      expect_record(1 << CLASS_ERROR_RESPONSE, 1 << UNIT_LINK, lines[i], -1, -1, 1'b0, ids[i], 1'b0,
                    "the late error response");
    end
  end
  apb_read(0, ERR_WINDOW_QUARANTINE_LO, value);
  quarantine[31:0] = value;
  apb_read(0, ERR_WINDOW_QUARANTINE_HI, value);
  quarantine[63:32] = value;
  tb_check(quarantine == ((64'h1 << ids[0]) | (64'h1 << ids[1])), $sformatf(
           "%s: quarantine reads %h, expected IDs %0d and %0d", what, quarantine, ids[0], ids[1]));

  // The late Data and the release
  foreach (late_first_flit[i]) late_first_flit[i] = -1;
  release_access = -1;
  late_watch = 1'b1;
  fork
    watch_late_link();
  join_none
  @(negedge clk);
  start = cycle;
  if (held) begin
    home_req_bp_pct = 100;
    @(negedge clk);
    home_hold_line.delete();
    for (int t = 0; t < 60 && late_first_flit[ids[1]] < 0; t++) tick();
    tb_check(late_first_flit[ids[1]] >= 0 && id_acked_at(ids[0], start) < 0, $sformatf(
             "%s: the second Data was not taken while the first CompAck waited", what));
    tick(lead);
    apb_write(0, ERR_WINDOW_WD_RELEASE, 32'(ids[1]));
    for (int i = 0; i < 8; i++) fresh.push_back(ld(0, i % 3, make_addr(fresh_tag(), urand(64), 0)));
    tick(20);
    home_req_bp_pct = 0;
  end else begin
    fork
      begin
        repeat (lead > 0 ? lead : 0) @(negedge clk);
        apb_write(0, ERR_WINDOW_WD_RELEASE, 32'(ids[1]));
      end
      begin
        repeat (lead < 0 ? -lead : 0) @(negedge clk);
        home_hold_line.delete();
        lat_rsp = cycle;
      end
    join
  end
  for (int t = 0; t < 400 && (id_acked_at(ids[0], start) < 0 || id_acked_at(ids[1], start) < 0); t++)
    tick();
  late_watch = 1'b0;
  for (int i = 0; i < 2; i++) begin
    acks[i] = id_acked_at(ids[i], start);
    tb_check(late_first_flit[ids[i]] >= 0 && acks[i] > late_first_flit[ids[i]], $sformatf(
             "%s: late Data on ID %0d taken in %0d, CompAck in %0d", what, ids[i],
             late_first_flit[ids[i]], acks[i]));
  end
  tb_check(release_access >= 0, $sformatf("%s: no WD_RELEASE access seen", what));
  delta = late_first_flit[ids[1]] - release_access;
  tb_info($sformatf("%s: IDs %0d and %0d, second Data taken %0d cycles after the release's access",
                    what, ids[0], ids[1], delta));
  if (!held && lat_rsp >= 0) begin
    lat_apb = release_access - (start + (lead > 0 ? lead : 0));
    lat_rsp = late_first_flit[ids[1]] - lat_rsp;
  end
  // A flit taken from A+3 on came after the release, outside the home node's
  // obligations, so such a round would not test the rule
  tb_check(delta <= 2, $sformatf("%s: the second Data came %0d cycles after the release", what,
                                 delta));

  apb_read(0, ERR_WINDOW_QUARANTINE_LO, value);
  quarantine[31:0] = value;
  apb_read(0, ERR_WINDOW_QUARANTINE_HI, value);
  quarantine[63:32] = value;
  tb_check(quarantine == 0, $sformatf("%s: quarantine reads %h after the late Data", what,
                                      quarantine));
  wait_quiet();
  for (int i = 0; i < 2; i++) begin
    refm.error_acked(lines[i], 0, cycle);
    // The home node granted the late Data, which the cache dropped
    refm.dir_set(lines[i], 0, DIR_I);
    refm.set_clean(lines[i], 0);
  end
  home_err_line.delete();
  foreach (fresh[i])
    tb_check(ld_log[fresh[i]].status == STATUS_DONE, $sformatf(
             "%s: load of a new line answered %s", what, ld_log[fresh[i]].status.name()));
  check_error_records(0, what, got);

  // Nothing was installed, so each line is read again
  since = cycle;
  for (int i = 0; i < 2; i++)
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, (w + i) % 3, targets[i] | paddr_t'(8 * w)));
  wait_quiet();
  for (int i = 0; i < 2; i++)
    tb_check(reads_since(0, lines[i], since) == 1, $sformatf(
             "%s: %0d reads of the line of ID %0d after its late Data", what,
             reads_since(0, lines[i], since), ids[i]));
  check_error_records(0, {what, ", reload"}, got);
endtask

// A load right behind a corrected load on its port loses its response slot to
// the corrected word and replays. A TLB fault or miss must still be its answer,
// with no read sent for the page the TLB named, on every port and at spacings of
// zero to two cycles behind the corrected load, with hits following.
task automatic test_tlb_after_corrected_load();
  int stolen;
  stolen = 0;
  warm_set_of_lines(8, 1'b1);
  for (int kind = 0; kind < 2; kind++) begin
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      for (int gap = 0; gap < 3; gap++) begin
        int bank;
        paddr_t addr;
        paddr_t target;
        paddr_t vaddr;
        tlb_entry_t entry;
        longint at;
        longint since;
        int first;
        int second;
        int hits[$];
        bank = (3 * kind + p + gap) % NUM_BANKS;
        addr = warm_lines[bank] | paddr_t'(8 * bank);

        // The TLB names a page that is present, so a lost status would read it
        target = warm_lines[(bank + 1) % NUM_BANKS];
        vaddr = make_addr(fresh_tag(), 0, 0) | target[PAGE_OFF_W-1:0];
        entry.hit = (kind == 0);
        entry.fault = (kind == 0);
        entry.ppn = target[PA_W-1:PAGE_OFF_W];
        tlb_map[0][longint'(vaddr[PA_W-1:PAGE_OFF_W])] = entry;

        inject_data(0, bank, 1'b0);
        wait_store(st(0, addr, rand64()));
        wait_injected(0);
        wait_quiet();

        since = cycle;
        at = cycle + 4;
        first = ld(0, p, addr, SIZE_D, 1'b0, at);
        second = ld(0, p, vaddr, SIZE_D, 1'b0, at + gap);
        for (int i = 0; i < 4; i++)
          hits.push_back(ld(0, p, warm_lines[(bank + 2 + i) % NUM_BANKS], SIZE_D, 1'b0, at + gap + 1));
        wait_quiet();

        tb_check(ld_log[first].status == STATUS_DONE &&
                     ld_log[first].resp - ld_log[first].accept == 6,
                 $sformatf("corrected load on port %0d: %s after %0d cycles, expected DONE after 6",
                           p, ld_log[first].status.name(),
                           ld_log[first].resp - ld_log[first].accept));
        tb_check(ld_log[second].status == ((kind == 0) ? STATUS_TLB_FAULT : STATUS_TLB_MISS),
                 $sformatf("load %0d cycles behind a corrected load on port %0d: %s, TLB said %s",
                           ld_log[second].accept - ld_log[first].accept, p,
                           ld_log[second].status.name(), (kind == 0) ? "fault" : "miss"));
        tb_check(requests_for(0, target, since) == 0,
                 "a load with a TLB fault or miss sent a read");
        foreach (hits[i])
          tb_check(ld_log[hits[i]].status == STATUS_DONE,
                   $sformatf("hit behind the TLB %s answered %s", (kind == 0) ? "fault" : "miss",
                             ld_log[hits[i]].status.name()));
        if (ld_log[second].accept == ld_log[first].accept + 1) stolen++;
        tlb_map[0].delete(longint'(vaddr[PA_W-1:PAGE_OFF_W]));
      end
    end
  end
  tb_check(stolen >= 2 * NUM_LD_PORTS,
           $sformatf("only %0d loads were taken right behind the corrected load", stolen));
endtask

// The release lands from two cycles after the second Data's first flit back to
// three cycles before it, with and without an error in the late Data. The
// first round measures the latencies of the hold and the write.
task automatic test_watchdog_release_late();
  longint delta;
  longint lat_rsp;
  longint lat_apb;
  longint lat_rsp_first;
  longint lat_apb_first;
  int reached[int];
  home_lat_mode = 0;
  late_release_round(1'b0, 1'b0, 12, delta, lat_rsp_first, lat_apb_first);
  tb_info($sformatf("late release: Data %0d and write %0d cycles after their start", lat_rsp_first,
                    lat_apb_first));
  for (int want = -3; want <= 2; want++) begin
    for (int late_error = 0; late_error < 2; late_error++) begin
      int lead;
      lead = int'(lat_rsp_first - lat_apb_first) - want;
      late_release_round(1'b0, late_error[0], lead, delta, lat_rsp, lat_apb);
      reached[int'(delta)] = 1;
    end
  end
  for (int want = -3; want <= 2; want++)
    tb_check(reached.exists(want), $sformatf(
             "late release: no round with the first flit %0d cycles after the release's access", want));
  for (int round = 0; round < 8; round++) late_release_round(1'b1, round % 2, round / 2, delta, lat_rsp,
                                                             lat_apb);
endtask

// Dispatch
`MDL_TEST("injection_campaign", test_injection_campaign())
`MDL_TEST("injection_campaign_queues", test_injection_campaign_queues())
`MDL_TEST("watchdog_missing_response", test_watchdog_missing_response())
`MDL_TEST("error_response_merged", test_error_response_merged())
`MDL_TEST("poison_flip", test_poison_flip())
`MDL_TEST("state_parity_clean", test_state_parity_clean())
`MDL_TEST("state_parity_write_clean", test_state_parity_write_clean())
`MDL_TEST("state_parity_upgrade", test_state_parity_upgrade())
`MDL_TEST("upgrade_error_response", test_upgrade_error_response())
`MDL_TEST("ecc_clean_refetch", test_ecc_clean_refetch())
`MDL_TEST("tag_parity_clean", test_tag_parity_clean())
`MDL_TEST("scrub_after_correct", test_scrub_after_correct())
`MDL_TEST("tlb_after_corrected_load", test_tlb_after_corrected_load())
`MDL_TEST("watchdog_release_late", test_watchdog_release_late())
