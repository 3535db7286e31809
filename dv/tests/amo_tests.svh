// Atomics, LR/SC and cache-block operations at the store ports

function automatic logic [7:0] width_mask(paddr_t addr, bit word32);
  if (!word32) return 8'hff;
  return addr[2] ? 8'hf0 : 8'h0f;
endfunction

// Any request in store order; the operand sits in its byte lanes
function automatic int seq_op(int c, st_op_e op, paddr_t addr, word_t data = '0,
                              logic [7:0] mask = 8'hff, amo_op_e amo_op = AMO_SWAP,
                              longint at = 0);
  st_item_t item;
  item.id = next_id++;
  item.op = op;
  item.amo = amo_op;
  item.paddr = addr;
  item.data = data;
  item.mask = mask;
  item.not_before = at;
  st_q[c].push_back(item);
  return item.id;
endfunction

function automatic int amo(int c, amo_op_e op, paddr_t addr, word_t operand, bit word32 = 1'b0,
                           longint at = 0);
  logic [7:0] mask;
  mask = width_mask(addr, word32);
  if (word32) operand = {operand[31:0], operand[31:0]};
  return seq_op(c, ST_OP_AMO, addr, operand, mask, op, at);
endfunction

function automatic int lr(int c, paddr_t addr, bit word32 = 1'b0, longint at = 0);
  return seq_op(c, ST_OP_LR, addr, '0, width_mask(addr, word32), AMO_SWAP, at);
endfunction

function automatic int sc(int c, paddr_t addr, word_t value, bit word32 = 1'b0, longint at = 0);
  if (word32) value = {value[31:0], value[31:0]};
  return seq_op(c, ST_OP_SC, addr, value, width_mask(addr, word32), AMO_SWAP, at);
endfunction

function automatic int cbo(int c, st_op_e op, paddr_t addr, longint at = 0);
  return seq_op(c, op, addr, '0, 8'hff, AMO_SWAP, at);
endfunction

// Every test here checks the sequencer's answers against its model
function automatic void amo_model_on();
  if (amo_ref == null) amo_ref = new();
endfunction

function automatic bit store_status_is(int id, status_e status);
  return st_log.exists(id) && st_log[id].status == status;
endfunction

// Operands that sit on the sign and carry edges of both widths
function automatic word_t edge_operand();
  case (urand(8))
    0: return 64'h0;
    1: return 64'hffff_ffff_ffff_ffff;
    2: return 64'h8000_0000_0000_0000;
    3: return 64'h7fff_ffff_ffff_ffff;
    4: return 64'h0000_0000_8000_0000;
    5: return 64'h0000_0000_7fff_ffff;
    6: return 64'hffff_ffff_0000_0001;
    default: return rand64();
  endcase
endfunction

// Gives a word of a line that no cache holds a chosen value at the home node
function automatic void set_home_word(paddr_t addr, word_t value);
  version_t ver;
  refm.home_write(word_index(addr), value, 1'b0);
  ver = refm.current(word_index(addr));
  ver.value = value;
  ver.poison = 1'b0;
  ver.created = cycle;
  ver.st_accept = cycle;
  ver.cache = -1;
  ver.seq = -1;
  refm.add_version(word_index(addr), ver);
endfunction

function automatic int link_count(int c, longint line, req_op_e op, longint since, longint last);
  int n;
  n = 0;
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].op == op &&
        req_log[i].at >= since && req_log[i].at <= last)
      n++;
  end
  return n;
endfunction

function automatic longint first_of(int c, longint line, req_op_e op, longint since);
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].op == op &&
        req_log[i].at >= since)
      return req_log[i].at;
  end
  return -1;
endfunction

function automatic int line_reads(int c, longint line, longint since, longint last);
  return link_count(c, line, REQ_READ_SHARED, since, last) +
      link_count(c, line, REQ_READ_UNIQUE, since, last) +
      link_count(c, line, REQ_READ_L2, since, last);
endfunction

function automatic string state_name(int state);
  case (state)
    0: return "M";
    1: return "E";
    2: return "S";
    3: return "absent";
    default: return "absent, M in the other cache";
  endcase
endfunction

// Puts a line in M, E, S, absent, or absent with the other cache holding it
// in M, touching only words other than the one under test
task automatic line_state(paddr_t line_addr, int word, int state);
  paddr_t other;
  other = line_addr | paddr_t'(8 * ((word + 1 + urand(7)) % 8));
  case (state)
    0: wait_store(st(0, other, rand64()));
    1: wait_load(ld(0, urand(3), other));
    2: begin
      if (NUM_CACHES > 1) wait_load(ld(1, urand(3), other));
      else home_grant_shared = 1'b1;
      wait_load(ld(0, urand(3), other));
      home_grant_shared = 1'b0;
    end
    4: if (NUM_CACHES > 1) wait_store(st(1, other, rand64()));
    default: ;
  endcase
  wait_quiet();
endtask

// The example of the specification, then every operation and width on a line
// in every state, then illegal masks and codes
task automatic test_amo_ops();
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  begin
    paddr_t addr;
    int id;
    int id_load;
    addr = make_addr(fresh_tag(), 3, 2);
    set_home_word(addr, 64'hffff_ffff_1234_5678);
    id = seq_op(0, ST_OP_AMO, addr, 64'h0000_0001_0000_0000, 8'hf0, AMO_ADD);
    wait_store(id);
    id_load = ld(0, 0, addr);
    wait_load(id_load);
    tb_check(store_status_is(id, STATUS_DONE) && st_log[id].data == 64'hffff_ffff_ffff_ffff &&
             ld_log[id_load].data == 64'h0000_0000_1234_5678, $sformatf(
             "AMO ADD example: answered %s %h, word now %h",
             st_log[id].status.name(),
             st_log[id].data,
             ld_log[id_load].data
             ));
  end

  for (int state = 0; state < 5; state++) begin
    for (int op = 0; op <= int'(AMO_MAXU); op++) begin
      for (int width = 0; width < 3; width++) begin
        paddr_t line_addr;
        paddr_t addr;
        longint line;
        longint since;
        int word;
        int id;
        logic [7:0] mask;
        line_addr = make_addr(fresh_tag(), urand(64), 0);
        line = line_key(line_addr);
        word = urand(8);
        addr = line_addr | paddr_t'(8 * word);
        mask = (width == 0) ? 8'hff : (width == 1) ? 8'h0f : 8'hf0;
        set_home_word(addr, edge_operand());
        line_state(line_addr, word, state);
        since = cycle;
        id = seq_op(0, ST_OP_AMO, addr, edge_operand(), mask, amo_op_e'(op));
        wait_store(id);
        tb_check(store_status_is(id, STATUS_DONE), $sformatf(
                 "AMO %s mask %h on a line in %s answered %s",
                 amo_op_e'(op),
                 mask,
                 state_name(
                     state
                 ),
                 st_log[id].status.name()
                 ));
        if (state <= 1)
          tb_check(line_reads(0, line, since, cycle) == 0, $sformatf(
                   "AMO on a line in %s sent a read", state_name(state)));
        else
          tb_check(link_count(0, line, REQ_READ_UNIQUE, since, cycle) == 1 &&
                   line_reads(0, line, since, cycle) == 1, $sformatf(
                   "AMO on a line in %s sent %0d reads, %0d of them READ_UNIQUE",
                   state_name(state),
                   line_reads(0, line, since, cycle),
                   link_count(0, line, REQ_READ_UNIQUE, since, cycle)
                   ));
        for (int c = 0; c < NUM_CACHES; c++) begin
          for (int size = 0; size < 4; size++) begin
            int offset;
            offset = urand(8) & ~((1 << size) - 1);
            void'(ld(c, size % 3, addr | paddr_t'(offset), size_e'(size), urand(2)));
          end
        end
        wait_quiet();
      end
    end
  end

  for (int n = 0; n < 24; n++) begin
    paddr_t addr;
    longint since;
    int id;
    int state;
    logic [7:0] mask;
    amo_op_e code;
    st_op_e op;
    addr = make_addr(fresh_tag(), urand(64), urand(8));
    state = n % 4;
    line_state(addr & ~paddr_t'(63), int'(addr[5:3]), state);
    since = cycle;
    op = (n % 3 == 0) ? ST_OP_AMO : (n % 3 == 1) ? ST_OP_LR : ST_OP_SC;
    mask = 8'hff;
    code = AMO_ADD;
    if (n < 8 && op == ST_OP_AMO) code = amo_op_e'(9 + urand(7));
    else mask = (n % 2) ? 8'h3c : 8'h01 << urand(8);
    id = seq_op(0, op, addr, rand64(), mask, code);
    wait_store(id);
    tb_check(store_status_is(id, STATUS_ERROR), $sformatf(
             "illegal %s mask %h code %0d answered %s", op.name(), mask, code, st_log[id].status.name()
             ));

    // An illegal AMO or LR still fetches a line not held in E or M, an SC never
    tb_check(line_reads(0, line_key(addr), since, cycle) ==
             ((op != ST_OP_SC && state >= 2) ? 1 : 0), $sformatf(
             "illegal %s on a line in %s sent %0d reads",
             op.name(),
             state_name(state),
             line_reads(0, line_key(addr), since, cycle)
             ));
    for (int w = 0; w < WORDS_PER_LINE; w++)
    void'(ld(0, w % 3, (addr & ~paddr_t'(63)) | paddr_t'(8 * w)));
    wait_quiet();
  end
endtask

localparam int SNOOP_OWN_LATENCY = 40;
localparam int LOCK_BOUND = 128;

function automatic int last_snoop(int c, longint line, int from);
  for (int i = snp_log.size() - 1; i >= from; i--)
  if (snp_log[i].cache == c && snp_log[i].line == line) return i;
  return -1;
endfunction

// An AMO or a CBO.ZERO on a line in M or E meets a snoop of its line, swept
// one cycle at a time from before its acceptance to past its lock. Either the
// snoop goes first and the operation fetches the line again, or the snoop
// returns the new value.
task automatic test_amo_lock_snoop();
  int first;
  int after;
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  first = 0;
  after = 0;
  for (int d = -16; d < 44; d++) begin
    for (int variant = 0; variant < 6; variant++) begin
      paddr_t line_addr;
      paddr_t addr;
      longint line;
      longint at;
      int word;
      int id;
      int snoops_before;
      int rec;
      longint refetch;
      line_addr = make_addr(fresh_tag(), urand(64), 0);
      line = line_key(line_addr);
      word = urand(8);
      addr = line_addr | paddr_t'(8 * word);
      line_state(line_addr, word, (variant / 2) % 2);
      snoops_before = snp_log.size();
      at = cycle + 24;
      if (variant < 4) id = amo(0, amo_op_e'(urand(9)), addr, edge_operand(), urand(2), at);
      else id = cbo(0, ST_OP_CBO_ZERO, addr, at);
      snoop(0, addr, snp_op_e'(variant % 2), at + d);
      wait_quiet();
      rec = last_snoop(0, line, snoops_before);
      if (rec < 0) begin
        tb_error($sformatf("snoop of line %h never finished", line));
        continue;
      end
      tb_check(store_status_is(id, STATUS_DONE), $sformatf(
               "%s racing a snoop at %0d answered %s", st_log[id].op.name(), d,
               st_log[id].status.name()));
      tb_check(snp_log[rec].done - snp_log[rec].sent <= LOCK_BOUND + SNOOP_OWN_LATENCY, $sformatf(
               "snoop of line %h took %0d cycles, past the lock bound",
               line,
               snp_log[rec].done - snp_log[rec].sent
               ));
      refetch = read_after(0, line, snp_log[rec].sent);
      tb_info($sformatf(
              "offset %0d: snoop sent %0d done %0d, AMO accepted %0d answered %0d, read %0d",
              d,
              snp_log[rec].sent,
              snp_log[rec].done,
              st_log[id].accept,
              st_log[id].resp,
              refetch
              ));
      if (refetch >= 0 && refetch <= st_log[id].resp) begin
        first++;
        continue;
      end
      after++;
      tb_check(snp_log[rec].has_data &&
               snoop_data[0][word_index(addr)] === refm.current(word_index(addr)).value, $sformatf(
               "snoop of line %h after the operation at offset %0d: data %0d, word %h, it wrote %h",
               line,
               d,
               snp_log[rec].has_data,
               snoop_data[0][word_index(addr)],
               refm.current(
                   word_index(addr)
               ).value
               ));
    end
  end
  figure("amo_snoop_rounds_snoop_first", real'(first), "rounds");
  figure("amo_snoop_rounds_amo_first", real'(after), "rounds");
  tb_check(first > 0 && after > 0, "the sweep never put the snoop on both sides of the AMO");
endtask

// Brings a line in a random state and answers one LR on it
task automatic lr_on(paddr_t addr, int state, output int id);
  line_state(addr & ~paddr_t'(63), int'(addr[5:3]), state);
  id = lr(0, addr, urand(2));
  wait_store(id);
  tb_check(store_status_is(id, STATUS_DONE), $sformatf(
           "LR on a line in %s answered %s", state_name(state), st_log[id].status.name()));
endtask

// Each LR/SC case of the specification, with the outcome it must have
task automatic test_lr_sc();
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  for (int round = 0; round < 3; round++) begin
    for (int kind = 0; kind < 16; kind++) begin
      paddr_t addr;
      paddr_t other;
      paddr_t target;
      longint line;
      int id_lr;
      int id_sc;
      bit want_pass;
      string what;
      addr = make_addr(fresh_tag(), urand(64), urand(8));
      line = line_key(addr);
      other = make_addr(fresh_tag(), urand(64), urand(8));
      target = addr;
      apb_write(0, REG_LR_HOLDOFF, (kind inside {5, 6, 7}) ? 0 : 64);
      want_pass = 1'b1;
      if (kind != 2) lr_on(addr, (kind == 15) ? 3 : urand(3), id_lr);
      case (kind)
        0: what = "LR then SC";
        1: begin
          what = "SC to another word of the line";
          target = addr ^ paddr_t'(8 * (1 + urand(7)));
        end
        2: begin
          what = "SC without LR";
          wait_store(sc(0, other, rand64()));
          want_pass = 1'b0;
        end
        3: begin
          what = "SC to another line";
          line_state(other & ~paddr_t'(63), int'(other[5:3]), urand(2));
          target = other;
          want_pass = 1'b0;
        end
        4: begin
          what = "LR to another line between";
          wait_store(lr(0, other));
          want_pass = 1'b0;
        end
        5, 6: begin
          int snoops_before;
          what = (kind == 5) ? "SNP_UNIQUE between" : "SNP_SHARED between";
          snoops_before = snp_log.size();
          snoop(0, addr, (kind == 5) ? SNP_UNIQUE : SNP_SHARED);
          while (last_snoop(0, line, snoops_before) < 0) tick();
          want_pass = 1'b0;
        end
        7: begin
          what = "eviction between";
          for (int i = 0; i < 3 * NUM_WAYS && last_release(0, line, st_log[id_lr].resp) < 0; i++)
          wait_load(ld(0, i % 3, make_addr(fresh_tag(), int'(addr[11:6]), 0)));
          tb_check(last_release(0, line, st_log[id_lr].resp) >= 0, $sformatf(
                   "reserved line %h was never evicted", line));
          want_pass = 1'b0;
        end
        8: begin
          what = "store to the line between";
          wait_store(st(0, addr ^ paddr_t'(8 * urand(8)), rand64(), random_mask()));
        end
        9: begin
          what = "AMO to the line between";
          wait_store(amo(0, amo_op_e'(urand(9)), addr ^ paddr_t'(8 * urand(8)), rand64()));
        end
        10: begin
          what = "CBO.CLEAN between";
          wait_store(cbo(0, ST_OP_CBO_CLEAN, addr));
        end
        11: begin
          what = "CBO.FLUSH between";
          wait_store(cbo(0, ST_OP_CBO_FLUSH, addr));
          want_pass = 1'b0;
        end
        12: begin
          what = "CBO.ZERO between";
          wait_store(cbo(0, ST_OP_CBO_ZERO, addr));
        end
        13: begin
          what = "snoop of another line between";
          snoop(0, other, SNP_UNIQUE);
          tick(40);
        end
        14: begin
          what = "second SC";
          wait_store(sc(0, addr, rand64()));
          want_pass = 1'b0;
        end
        default: what = "LR on an absent line then SC";
      endcase
      id_sc = sc(0, target, rand64(), urand(2));
      wait_store(id_sc);
      tb_check(store_status_is(id_sc, STATUS_DONE) && st_log[id_sc].data == (want_pass ? 0 : 1),
               $sformatf(
               "%s: SC answered %s data %h, expected DONE %0d",
               what,
               st_log[id_sc].status.name(),
               st_log[id_sc].data,
               !want_pass
               ));
      tb_check(line_reads(0, line_key(target), st_log[id_sc].accept, st_log[id_sc].resp) == 0,
               $sformatf("%s: the SC sent a read", what));
      for (int w = 0; w < WORDS_PER_LINE; w++)
      void'(ld(w % NUM_CACHES, w % 3, (target & ~paddr_t'(63)) | paddr_t'(8 * w)));
      wait_quiet();
    end
  end
endtask

// A snoop of the reserved line waits for LR_HOLDOFF cycles after the LR's
// answer, an SC within the hold-off succeeds ahead of it, and the next
// ordered request ends the hold-off early
task automatic test_lr_holdoff();
  int holdoffs[4] = '{0, 8, 64, 300};
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  foreach (holdoffs[h]) begin
    int holdoff;
    holdoff = holdoffs[h];
    apb_write(0, REG_LR_HOLDOFF, holdoff);
    for (int round = 0; round < 3; round++) begin
      paddr_t addr;
      paddr_t other;
      longint line;
      longint answer;
      longint held_until;
      int id_lr;
      int id_sc;
      int id_amo;
      int snoops_before;
      int rec;
      addr = make_addr(fresh_tag(), urand(64), urand(8));
      line = line_key(addr);

      // The snoop waits out the hold-off, then the SC fails
      lr_on(addr, urand(2), id_lr);
      answer = st_log[id_lr].resp;
      snoops_before = snp_log.size();
      snoop(0, addr, snp_op_e'(round % 2));
      while (last_snoop(0, line, snoops_before) < 0) tick();
      rec = last_snoop(0, line, snoops_before);
      // The store port is idle, so the hold-off runs from the cycle before the
      // answer to answer + LR_HOLDOFF - 2, and the snoop's pass starts after it
      held_until = (holdoff > 0) ? answer + holdoff - 2 : answer;
      if (snp_log[rec].sent > held_until) held_until = snp_log[rec].sent;
      tb_check(snp_log[rec].done > answer + holdoff - 1 &&
               snp_log[rec].done <= held_until + SNOOP_OWN_LATENCY, $sformatf(
               "LR_HOLDOFF %0d: snoop answered %0d cycles after the LR",
               holdoff,
               snp_log[rec].done - answer
               ));
      id_sc = sc(0, addr, rand64());
      wait_store(id_sc);
      tb_check(store_status_is(id_sc, STATUS_DONE) && st_log[id_sc].data == 1, $sformatf(
               "LR_HOLDOFF %0d: SC after the snoop answered %s %h",
               holdoff,
               st_log[id_sc].status.name(),
               st_log[id_sc].data
               ));
      wait_quiet();

      // An SC in the hold-off succeeds, and the snoop then sees its value
      if (holdoff >= 64) begin
        addr = make_addr(fresh_tag(), urand(64), urand(8));
        line = line_key(addr);
        lr_on(addr, urand(2), id_lr);
        snoops_before = snp_log.size();
        snoop(0, addr, SNP_UNIQUE);
        id_sc = sc(0, addr, rand64(), 1'b0, cycle + 4);
        while (last_snoop(0, line, snoops_before) < 0) tick();
        wait_store(id_sc);
        rec = last_snoop(0, line, snoops_before);
        tb_check(store_status_is(id_sc, STATUS_DONE) && st_log[id_sc].data == 0, $sformatf(
                 "LR_HOLDOFF %0d: SC within the hold-off answered %s %h",
                 holdoff,
                 st_log[id_sc].status.name(),
                 st_log[id_sc].data
                 ));
        tb_check(snp_log[rec].has_data &&
                 snoop_data[0][word_index(addr)] === refm.current(word_index(addr)).value,
                 $sformatf("LR_HOLDOFF %0d: snoop after the SC missed its value", holdoff));
        wait_quiet();
      end

      // The next ordered request ends the hold-off
      if (holdoff >= 300) begin
        addr = make_addr(fresh_tag(), urand(64), urand(8));
        other = make_addr(fresh_tag(), urand(64), urand(8));
        line = line_key(addr);
        line_state(other & ~paddr_t'(63), int'(other[5:3]), 0);
        lr_on(addr, urand(2), id_lr);
        answer = st_log[id_lr].resp;
        snoops_before = snp_log.size();
        snoop(0, addr, SNP_UNIQUE);
        id_amo = amo(0, AMO_ADD, other, 1, 1'b0, cycle + 10);
        while (last_snoop(0, line, snoops_before) < 0) tick();
        wait_store(id_amo);
        rec = last_snoop(0, line, snoops_before);
        tb_check(snp_log[rec].done < answer + holdoff &&
                 snp_log[rec].done <= st_log[id_amo].accept + LOCK_BOUND + SNOOP_OWN_LATENCY,
                 $sformatf(
                 "LR_HOLDOFF %0d: snoop answered %0d cycles after the LR although an AMO followed in %0d",
                 holdoff,
                 snp_log[rec].done - answer,
                 st_log[id_amo].accept - answer
                 ));
        wait_quiet();
      end
    end
  end
  apb_write(0, REG_LR_HOLDOFF, 64);
endtask

function automatic req_op_e cmo_of(st_op_e op);
  case (op)
    ST_OP_CBO_CLEAN: return REQ_CLEAN_SHARED;
    ST_OP_CBO_FLUSH: return REQ_CLEAN_INV;
    default: return REQ_MAKE_INV;
  endcase
endfunction

// Each CBO on a line in every state, alone or after older stores to the line
// that are still in flight, and with a younger store behind it. The home model
// checks at each CmoAck that every older store reached it.
task automatic test_cbo_states();
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  for (int round = 0; round < 3; round++) begin
    for (int kind = 0; kind < 4; kind++) begin
      for (int state = 0; state < 5; state++) begin
        paddr_t line_addr;
        longint line;
        longint since;
        longint done_at;
        st_op_e op;
        int older;
        int id;
        int id_load;
        bit held;
        bit dirty;
        string what;
        op = st_op_e'(int'(ST_OP_CBO_CLEAN) + kind);
        line_addr = make_addr(fresh_tag(), urand(64), 0);
        line = line_key(line_addr);
        line_state(line_addr, urand(8), state);
        older = (round == 0) ? 0 : 1 + urand(3);
        what = $sformatf("%s on a line in %s after %0d stores", op.name(), state_name(state), older
                         );
        since = cycle;
        for (int i = 0; i < older; i++)
        void'(st(0, line_addr | paddr_t'(8 * urand(8)), rand64(), random_mask()));
        id = cbo(0, op, line_addr);
        if (round == 2) void'(st(0, line_addr | paddr_t'(8 * urand(8)), rand64()));
        wait_store(id);
        done_at = st_log[id].resp;
        wait_quiet();
        held  = state <= 2 || older > 0;
        dirty = state == 0 || older > 0;
        tb_check(store_status_is(id, STATUS_DONE), $sformatf(
                 "%s: answered %s", what, st_log[id].status.name()));

        // What went to the home node for the CBO
        if (op == ST_OP_CBO_ZERO) begin
          tb_check(link_count(0, line, REQ_READ_UNIQUE, since, done_at) ==
                   ((state <= 1) ? 0 : 1) && line_reads(0, line, since, done_at) ==
                   ((state <= 1) ? 0 : 1), $sformatf(
                   "%s: %0d reads before the answer", what, line_reads(0, line, since, done_at)));
          tb_check(link_count(0, line, REQ_CLEAN_SHARED, since, cycle) +
                   link_count(0, line, REQ_CLEAN_INV, since, cycle) +
                   link_count(0, line, REQ_MAKE_INV, since, cycle) == 0, $sformatf(
                   "%s: sent a CMO", what));
        end else begin
          tb_check(link_count(0, line, cmo_of(op), since, done_at) == 1, $sformatf(
                   "%s: %0d %s requests", what, link_count(0, line, cmo_of(op), since, done_at),
                   cmo_of(op)));
          tb_check(line_reads(0, line, since, done_at) == ((older > 0 && state >= 2) ? 1 : 0),
                   $sformatf(
                   "%s: %0d reads before the answer", what, line_reads(0, line, since, done_at)));
          tb_check(link_count(0, line, REQ_WRITE_CLEAN, since, done_at) ==
                   ((op == ST_OP_CBO_CLEAN && dirty) ? 1 : 0) &&
                   link_count(0, line, REQ_WRITE_BACK, since, done_at) ==
                   ((op != ST_OP_CBO_CLEAN && dirty) ? 1 : 0), $sformatf(
                   "%s: %0d WRITE_CLEAN and %0d WRITE_BACK",
                   what,
                   link_count(0, line, REQ_WRITE_CLEAN, since, done_at),
                   link_count(0, line, REQ_WRITE_BACK, since, done_at)
                   ));
          if (op != ST_OP_CBO_CLEAN && held)
            tb_check(last_release(0, line, since) >= 0 && last_release(0, line, since) <= done_at,
                     $sformatf("%s: no release of the line", what));
        end

        // The line is kept by CBO.CLEAN and CBO.ZERO, and gone after the others
        if (round != 2) begin
          since = cycle;
          id_load = ld(0, urand(3), line_addr | paddr_t'(8 * urand(8)));
          wait_load(id_load);
          tb_check(line_reads(0, line, since, cycle) ==
                   ((op inside {ST_OP_CBO_FLUSH, ST_OP_CBO_INVAL} || !held &&
                     op == ST_OP_CBO_CLEAN) ? 1 : 0), $sformatf(
                   "%s: a load after it sent %0d reads", what, line_reads(0, line, since, cycle)));
        end
        for (int c = 0; c < NUM_CACHES; c++)
        for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(c, w % 3, line_addr | paddr_t'(8 * w)));
        wait_quiet();
      end
    end
  end
endtask

// More CBO.CLEAN, CBO.FLUSH and CBO.INVAL one after another than there are read
// IDs, on lines in M, E, S and absent. Each is answered DONE after exactly one
// CMO, and its CmoAck must free the ID: the IDs are used again, and a watchdog
// set far below the test's length logs no record.
localparam int CMO_REUSE_COUNT = 72;
localparam int CMO_WATCHDOG_LIMIT = 300;

task automatic test_cmo_ids_reused();
  int ids_seen[int];
  int reused;
  err_record_t got[$];
  fresh_error_case();
  amo_model_on();
  home_lat_mode = 0;
  apb_write(0, REG_WD_LIMIT, CMO_WATCHDOG_LIMIT);
  reused = 0;
  for (int i = 0; i < CMO_REUSE_COUNT; i++) begin
    paddr_t line_addr;
    longint line;
    longint since;
    st_op_e op;
    int state;
    int id;
    int cmo_id;
    string what;
    op = st_op_e'(int'(ST_OP_CBO_CLEAN) + i % 3);
    state = (i / 3) % 4;
    line_addr = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(line_addr);
    line_state(line_addr, urand(8), state);
    what = $sformatf("%s %0d on a line in %s", op.name(), i, state_name(state));
    since = cycle;
    id = cbo(0, op, line_addr);
    wait_store(id);
    tb_check(store_status_is(id, STATUS_DONE), $sformatf("%s: answered %s", what,
                                                         st_log[id].status.name()));
    tb_check(link_count(0, line, cmo_of(op), since, st_log[id].resp) == 1, $sformatf(
             "%s: %0d %s requests before the answer", what,
             link_count(0, line, cmo_of(op), since, st_log[id].resp), cmo_of(op)));
    cmo_id = -1;
    foreach (req_log[r])
      if (req_log[r].cache == 0 && longint'(req_log[r].line) == line && req_log[r].op == cmo_of(op) &&
          req_log[r].at >= since)
        cmo_id = int'(req_log[r].id);
    if (cmo_id >= 0) begin
      if (ids_seen.exists(cmo_id)) reused++;
      ids_seen[cmo_id] = 1;
    end
    wait_quiet();
  end

  // An ID left open after its CmoAck would be retired by the watchdog
  tick(3 * CMO_WATCHDOG_LIMIT);
  wait_quiet();
  figure("cmo_ids_reused", real'(reused), "CMOs on an ID used before");
  tb_check(reused > 0, "no CMO used an ID again");
  check_error_records(0, "CMOs retired", got);
endtask

// CBO.CLEAN, CBO.FLUSH and CBO.INVAL on lines in M, E and absent, whose CmoAck
// the home node never sends. The watchdog retires the CMO's ID as an error
// response, so the CBO is answered ERROR within the retirement's bounds after
// its local effect, a watchdog record names the line and the ID, and the ID is
// quarantined until software releases it. The line is then read afresh.
localparam int CMO_RETIRE_LIMIT = 200;

task automatic test_cmo_watchdog_retire();
  home_lat_mode = 0;
  for (int round = 0; round < 9; round++) begin
    paddr_t line_addr;
    longint line;
    longint since;
    longint header_at;
    st_op_e op;
    int state;
    int id;
    int cmo_id;
    int load_id;
    logic [APB_DATA_W-1:0] value;
    logic [63:0] quarantine;
    err_record_t got[$];
    string what;
    op = st_op_e'(int'(ST_OP_CBO_CLEAN) + round % 3);
    state = (round / 3 == 2) ? 3 : round / 3;
    fresh_error_case();
    amo_model_on();
    apb_write(0, REG_WD_LIMIT, CMO_RETIRE_LIMIT);
    line_addr = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(line_addr);
    line_state(line_addr, urand(8), state);
    what = $sformatf("%s on a line in %s, CmoAck never sent", op.name(), state_name(state));

    // Hold the CmoAck from the cycle its header arrives
    since = cycle;
    id = cbo(0, op, line_addr);
    header_at = -1;
    for (int t = 0; t < 200 && header_at < 0; t++) begin
      tick();
      foreach (req_log[r])
        if (req_log[r].cache == 0 && longint'(req_log[r].line) == line && req_log[r].op == cmo_of(op) &&
            req_log[r].at >= since) begin
          header_at = req_log[r].at;
          cmo_id = int'(req_log[r].id);
        end
    end
    tb_check(header_at >= 0, $sformatf("%s: no %s sent", what, cmo_of(op)));
    if (header_at < 0) begin
      wait_quiet();
      continue;
    end
    home_hold_line[line] = 1'b1;
    refm.error_response(line, 0, header_at);
    cmo_retire_at[0][line] = header_at + CMO_RETIRE_LIMIT;

    // The retirement answers the CBO
    for (int t = 0; t < 2 * CMO_RETIRE_LIMIT + 2 * NUM_IDS && !st_log.exists(id); t++) tick();
    tb_check(st_log.exists(id) && store_status_is(id, STATUS_ERROR), $sformatf(
             "%s: answered %s", what, st_log.exists(id) ? st_log[id].status.name() : "nothing"));
    apb_read(0, ERR_WINDOW_QUARANTINE_LO, value);
    quarantine[31:0] = value;
    apb_read(0, ERR_WINDOW_QUARANTINE_HI, value);
    quarantine[63:32] = value;
    tb_check(quarantine == (64'h1 << cmo_id), $sformatf(
             "%s: quarantine reads %h, expected ID %0d", what, quarantine, cmo_id));
    expect_record(1 << CLASS_WATCHDOG, 1 << UNIT_WATCHDOG, line, -1, -1, 1'b0, cmo_id, 1'b0,
                  "the retired CMO");

    // The home node gives the CMO up, and software releases the ID
    if (u_home.id_txn[0][cmo_id] != null) u_home.finish(u_home.id_txn[0][cmo_id]);
    home_hold_line.delete();
    apb_write(0, ERR_WINDOW_WD_RELEASE, 32'(cmo_id));
    apb_read(0, ERR_WINDOW_QUARANTINE_LO, value);
    quarantine[31:0] = value;
    apb_read(0, ERR_WINDOW_QUARANTINE_HI, value);
    quarantine[63:32] = value;
    tb_check(quarantine == 0, $sformatf("%s: quarantine reads %h after WD_RELEASE", what, quarantine));
    wait_quiet();
    refm.error_acked(line, 0, cycle);
    cmo_retire_at[0].delete(line);
    check_error_records(0, what, got);

    // A CBO.FLUSH or CBO.INVAL left no copy, so a load reads the line again
    since = cycle;
    load_id = ld(0, urand(3), line_addr | paddr_t'(8 * urand(8)));
    wait_load(load_id);
    tb_check(ld_log[load_id].status == STATUS_DONE, $sformatf(
             "%s: load after the release answered %s", what, ld_log[load_id].status.name()));
    if (op != ST_OP_CBO_CLEAN || state == 3)
      tb_check(reads_since(0, line, since) == 1, $sformatf(
               "%s: load after the release sent %0d reads", what, reads_since(0, line, since)));
    wait_quiet();
  end
endtask

// CBO.ZERO in one cache, then every word from both caches, with the line held
// by either cache and sometimes poisoned at the home node
task automatic test_cbo_zero_loads();
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  for (int round = 0; round < 40; round++) begin
    paddr_t line_addr;
    int c;
    int id;
    int ids[$];
    c = round % NUM_CACHES;
    line_addr = make_addr(fresh_tag(), urand(64), 0);
    if (round % 4 == 3) refm.poison_home_word(line_key(line_addr) * WORDS_PER_LINE + urand(8));
    else begin
      for (int h = 0; h < NUM_CACHES; h++) begin
        if (chance(50)) wait_load(ld(h, urand(3), line_addr | paddr_t'(8 * urand(8))));
      end
      if (chance(30)) wait_store(st(urand(NUM_CACHES), line_addr | paddr_t'(8 * urand(8)), rand64()));
    end
    wait_quiet();
    id = cbo(c, ST_OP_CBO_ZERO, line_addr);
    wait_store(id);
    tb_check(store_status_is(id, STATUS_DONE), $sformatf(
             "CBO.ZERO answered %s", st_log[id].status.name()));
    for (int h = 0; h < NUM_CACHES; h++) begin
      for (int w = 0; w < WORDS_PER_LINE; w++)
      ids.push_back(ld((c + h) % NUM_CACHES, w % 3, line_addr | paddr_t'(8 * w)));
    end
    wait_quiet();
    foreach (ids[i])
    tb_check(ld_log[ids[i]].status == STATUS_DONE && ld_log[ids[i]].data == 0, $sformatf(
             "load of line %h after CBO.ZERO: %s %h",
             line_key(line_addr),
             ld_log[ids[i]].status.name(),
             ld_log[ids[i]].data
             ));
  end
endtask

// Reset falls while an AMO or a CBO is in flight, swept across its life. A
// load and an ordered request of the same kind wait to be presented in the
// first cycle after reset, and are answered as the model says.
task automatic test_seq_reset(bit cbo_kind);
  int in_flight;
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  in_flight = 0;
  for (int n = 0; n < 32; n++) begin
    paddr_t line_addr;
    paddr_t addr;
    longint reset_start;
    longint reset_end;
    int id;
    int id_ld;
    int id_next;
    line_addr = make_addr(fresh_tag(), urand(64), 0);
    addr = line_addr | paddr_t'(8 * urand(8));
    line_state(line_addr, int'(addr[5:3]), urand(4));
    if (cbo_kind) id = cbo(0, st_op_e'(int'(ST_OP_CBO_CLEAN) + urand(4)), addr);
    else id = amo(0, amo_op_e'(urand(9)), addr, rand64(), urand(2));
    tick(1 + n);
    @(posedge clk);
    #3 rst_n = 1'b0;
    reset_start = cycle;
    id_ld = ld(0, urand(3), addr);
    if (cbo_kind) id_next = cbo(0, st_op_e'(int'(ST_OP_CBO_CLEAN) + urand(4)), addr);
    else id_next = amo(0, amo_op_e'(urand(9)), addr, rand64(), urand(2));
    tick(3 + urand(4));
    #1 rst_n = 1'b1;
    reset_end = cycle;
    wait_load(id_ld);
    wait_store(id_next);
    if (st_log.exists(id))
      tb_check(st_log[id].resp <= reset_start, $sformatf(
               "request in flight at reset answered in %0d", st_log[id].resp));
    else in_flight++;
    tb_check(ld_log[id_ld].accept >= reset_end && st_log[id_next].accept >= reset_end,
             "a request was accepted in reset");
    tb_check(ld_log[id_ld].accept <= reset_end + 16 && st_log[id_next].accept <= reset_end + 16,
             $sformatf(
             "requests waiting for the first cycle after reset accepted in %0d and %0d, reset ended %0d",
             ld_log[id_ld].accept,
             st_log[id_next].accept,
             reset_end
             ));
    tb_check(ld_log[id_ld].status == STATUS_DONE && store_status_is(id_next, STATUS_DONE),
             $sformatf(
             "after reset: load %s, %s %s",
             ld_log[id_ld].status.name(),
             st_log[id_next].op.name(),
             st_log[id_next].status.name()
             ));
    wait_quiet();
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, line_addr | paddr_t'(8 * w)));
    wait_quiet();
  end
  figure(cbo_kind ? "cbo_reset_rounds_in_flight" : "amo_reset_rounds_in_flight", real'(in_flight),
         "rounds");
  tb_check(in_flight > 0, "reset never fell while the request was in flight");
endtask

// Single-bit flips in the data banks, the state array and the fill buffer of
// either cache while traffic runs. Every one of them is corrected, so no answer
// may change. Flips in the write-back buffer are left out, because a word that
// took a bank flip and was never read would leave the cache uncorrectable.
int flips_armed;
int flips_applied;
int poisoned_words;

// +FLIP_TARGETS=N picks the targets: bit 0 data banks, bit 1 state, bit 2
// fill buffer. The draws are the same whatever the mask.
task automatic flip_injector(int period);
  int targets;
  if (!$value$plusargs("FLIP_TARGETS=%d", targets)) targets = 7;
  while (!test_over && !injectors_off) begin
    int c;
    int target;
    logic [APB_DATA_W-1:0] value;
    tick(period / 2 + urand(period));
    if (injectors_paused || injectors_off) continue;
    c = urand(NUM_CACHES);
    case (urand(4))
      0, 1: begin
        target = 0;
        value  = 32'(1 | (int'(INJ_DATA) << 1) | (urand(8) << 3));
      end
      2: begin
        target = 1;
        value  = 32'(1 | (int'(INJ_STATE) << 1));
      end
      default: begin
        target = 2;
        value  = 32'(1 | (INJ_TARGET_QUEUE << 1) | (urand(8) << 3) | (QUEUE_FILL_BUFFER << 8));
      end
    endcase
    if (!targets[target]) continue;
    apb_write(c, REG_INJ_CTRL, value);
    flips_armed++;
    for (int i = 0; i < 40 && !injectors_paused && !test_over; i++) begin
      tick(16);
      apb_read(c, REG_INJ_CTRL, value);
      if (!value[0]) begin
        flips_applied++;
        break;
      end
    end
  end
endtask

// The next CMO of a random pool line is answered with error
task automatic cmo_error_injector(int period);
  while (!test_over && !injectors_off) begin
    tick(period / 2 + urand(period));
    if (!injectors_paused && !injectors_off)
      cmo_err_line[line_key(pool[urand(pool.size())])] = 1'b1;
  end
endtask

// Leaves a double-bit error in a word of a line that cache c holds dirty, so
// that its poison travels on through snoops, write-backs, AMOs and the other
// cache. Traffic, snoops and the prefetcher stop meanwhile, so that the flip can
// only land on the store to that word.
task automatic poison_dirty_word(int c, paddr_t word_addr);
  int id;
  injectors_paused = 1'b1;
  wait_quiet();
  apb_write(c, REG_PF_CTRL, 32'h0);
  wait_quiet(16);

  // Line in M, then the flipped word written by a hit
  id = st(c, word_addr ^ paddr_t'(8), rand64());
  wait_store(id);
  wait_quiet();
  if (store_status_is(id, STATUS_DONE)) begin
    apb_write(c, REG_INJ_CTRL, 32'(1 | (int'(INJ_DATA) << 1) | (int'(word_addr[5:3]) << 3) |
                                   (1 << 6)));
    id = st(c, word_addr, rand64());
    wait_store(id);
    wait_injected(c);
    if (store_status_is(id, STATUS_DONE)) begin
      refm.mark_poison(word_index(word_addr));
      poisoned_words++;
    end else begin
      tb_error($sformatf("cache %0d store to %h for the poison step answered %s", c, word_addr,
                         st_log[id].status.name()));
    end
  end

  apb_write(c, REG_PF_CTRL, 32'h2001);
  injectors_paused = 1'b0;
endtask

// Reset falls with traffic in flight in both caches, and a load and an LR wait
// for the first cycle after it. The counters' start values are taken as the
// reset ends, before any queued AMO can reach them.
task automatic atomics_reset(int c, paddr_t addr, ref paddr_t counters[$],
                             ref word_t start_value[$], output longint reset_end);
  int id_ld;
  int id_lr;
  apb_hold = 1'b1;
  for (int k = 0; k < NUM_CACHES; k++) while (apb_busy[k]) tick();
  tick(urand(40));
  @(posedge clk);
  #3 rst_n = 1'b0;
  tb_info("reset asserted");
  id_ld = ld(c, urand(3), addr);
  id_lr = lr(c, addr, urand(2));
  tick(3 + urand(4));
  #1 rst_n = 1'b1;
  reset_end = cycle;
  foreach (counters[k]) start_value[k] = refm.current(word_index(counters[k])).value;
  apb_hold = 1'b0;
  tb_info("reset released");
  wait_load(id_ld);
  wait_store(id_lr);
  tb_check(ld_log[id_ld].accept >= reset_end && st_log[id_lr].accept >= reset_end,
           "a request was accepted in reset");
endtask

// Line of load pos of a prefetcher stream, in the low eight lines of its page.
// Even streams step one line down, odd ones go -3 +1 (7, 4, 5, 2, 3, 0, 1), a
// pattern that the delta engine locks on and the stride engine does not.
function automatic int atomics_stream_line(int stream, int pos);
  if (stream % 2 == 0) return 7 - pos;
  return (pos % 2 == 0) ? 7 - pos : 5 - pos;
endfunction

// ---------------------------------------------------------------------------
// Miss pressure for the miss-mode rows of random_atomics
// ---------------------------------------------------------------------------

// Conditions of the mode table met by the pressure rows, pulsed by the sampler
typedef struct packed {
  logic full_pf_drop;
  logic full_read_l2;
  logic full_demand_read_l2;
  logic full_reclaim;
  logic full_demand_untracked;
} mode_seen_t;

mode_seen_t mode_seen;

cp_full_file_pf_drop : cover property (@(posedge clk) mode_seen.full_pf_drop);
cp_full_file_read_l2 : cover property (@(posedge clk) mode_seen.full_read_l2);
cp_full_file_demand_read_l2 : cover property (@(posedge clk) mode_seen.full_demand_read_l2);
cp_full_file_reclaim : cover property (@(posedge clk) mode_seen.full_reclaim);
cp_full_file_demand_untracked : cover property (@(posedge clk) mode_seen.full_demand_untracked);

localparam int PressureStreams = 4;
localparam int SampleWindow = 32;

bit pressure_on;
int full_windows[MAX_CACHES][counter_e];

function automatic string mode_label(int mode);
  case (mode)
    0: return "standard";
    1: return "homeless";
    2: return "d2p";
    default: return "reclaim";
  endcase
endfunction

// The counters that count the mode's own decisions once the MSHR file is full
function automatic void mode_events(int mode, output counter_e events[$]);
  case (mode)
    0: events = '{CNT_PF_DROP};
    1: events = '{CNT_L2_ONLY};
    2: events = '{CNT_L2_ONLY, CNT_D2P};
    default: events = '{CNT_UNTRACKED, CNT_RECLAIM, CNT_D2P};
  endcase
endfunction

// The counts that the sampler watches for the cover points. Few reads keep its
// windows short.
function automatic void mode_cover_events(int mode, output counter_e events[$]);
  case (mode)
    0: events = '{CNT_PF_DROP};
    1: events = '{CNT_L2_ONLY};
    2: events = '{CNT_D2P};
    default: events = '{CNT_RECLAIM, CNT_D2P};
  endcase
endfunction

// Counters that the mode table never moves in the mode
function automatic void mode_silent(int mode, output counter_e silent[$]);
  case (mode)
    0: silent = '{CNT_UNTRACKED, CNT_L2_ONLY, CNT_RECLAIM, CNT_D2P};
    1: silent = '{CNT_UNTRACKED, CNT_RECLAIM, CNT_D2P};
    2: silent = '{CNT_UNTRACKED, CNT_RECLAIM};
    default: silent = '{CNT_L2_ONLY};
  endcase
endfunction

function automatic paddr_t fresh_line();
  return make_addr(fresh_tag(), urand(NUM_SETS), urand(WORDS_PER_LINE));
endfunction

// Loads of lines that no cache has seen, so each one misses and waits for the
// LLC. With gap 0 the cache keeps limit of them in flight. Otherwise they come
// in bursts of limit loads, each burst gap/2 to 3*gap/2 cycles after the last
// one was answered, so that the file drains and prefetches take entries again
// before the next burst.
task automatic fresh_loads(int c, int limit, int gap);
  int ids[$];
  while (pressure_on && !test_over) begin
    int open[$];
    foreach (ids[i]) if (!load_finished(ids[i])) open.push_back(ids[i]);
    ids = open;
    if (gap == 0 && ids.size() < limit) begin
      ids.push_back(ld(c, urand(NUM_LD_PORTS), fresh_line()));
    end else if (gap > 0 && ids.size() == 0) begin
      tick(gap / 2 + urand(gap));
      for (int i = 0; i < limit; i++) ids.push_back(ld(c, urand(NUM_LD_PORTS), fresh_line()));
    end
    tick();
  end
endtask

// Loads that step a line at a time through fresh pages from four PCs, up to
// limit in flight. The stride engine learns them and keeps prefetches running
// ahead, which take entries up to the watermark and go on as the mode decides.
task automatic stream_loads(int c, int limit);
  int ids[$];
  paddr_t stream[PressureStreams];
  for (int s = 0; s < PressureStreams; s++) stream[s] = make_addr(fresh_tag(), 0, s);
  while (pressure_on && !test_over) begin
    int open[$];
    foreach (ids[i]) if (!load_finished(ids[i])) open.push_back(ids[i]);
    ids = open;
    if (ids.size() < limit) begin
      int s;
      s = urand(PressureStreams);
      ids.push_back(ld_with_pc(c, s % NUM_LD_PORTS, stream[s], 16'h6000 + 16'(64 * s), 0));
      stream[s] = stream[s] + paddr_t'(1 << LINE_OFF_W);
      if (stream[s][PAGE_OFF_W-1:LINE_OFF_W] == '0) stream[s] = make_addr(fresh_tag(), 0, s);
    end
    tick();
  end
endtask

// Reads CNT_MSHR_FULL and the mode's counters of each cache in turn. A window
// in which both grew shows the mode's decision taken with the file full, or
// within a few cycles of it.
task automatic mode_sampler(int mode);
  counter_e events[$];
  int last_full[MAX_CACHES];
  int last_count[MAX_CACHES][$];
  longint last_at[MAX_CACHES];
  mode_cover_events(mode, events);
  for (int c = 0; c < NUM_CACHES; c++) last_at[c] = -1;
  while (pressure_on && !test_over) begin
    for (int c = 0; c < NUM_CACHES; c++) begin
      int full;
      int count[$];
      longint from;
      from = cycle;
      read_counter(c, CNT_MSHR_FULL, full);
      foreach (events[k]) begin
        int value;
        read_counter(c, events[k], value);
        count.push_back(value);
      end
      if (last_at[c] >= 0 && cycle - last_at[c] <= SampleWindow && full > last_full[c]) begin
        mode_seen_t seen;
        seen = '0;
        foreach (events[k]) begin
          if (count[k] <= last_count[c][k]) continue;
          full_windows[c][events[k]]++;
          case (events[k])
            CNT_PF_DROP: seen.full_pf_drop = 1'b1;
            CNT_L2_ONLY: seen.full_read_l2 = 1'b1;
            CNT_RECLAIM: seen.full_reclaim = 1'b1;
            CNT_D2P: begin
              seen.full_demand_read_l2 = mode == 2;
              seen.full_demand_untracked = mode == 3;
            end
            default: ;
          endcase
        end
        mode_seen = seen;
        tick();
        mode_seen = '0;
      end
      last_full[c] = full;
      last_count[c] = count;
      last_at[c] = from;
    end
  end
endtask

// Counts of the run against the mode table: the mode's own decisions and full
// cycles at least min_count times in each cache, no count that the mode never
// makes, and CNT_L2_ONLY equal to the READ_L2 headers that the home node took
task automatic check_mode_counts(int mode, int min_count, longint since);
  counter_e events[$];
  counter_e silent[$];
  counter_e cover_events[$];
  string label;
  label = mode_label(mode);
  mode_events(mode, events);
  mode_cover_events(mode, cover_events);
  mode_silent(mode, silent);
  for (int c = 0; c < NUM_CACHES; c++) begin
    int value[counter_e];
    int read_l2;
    read_counter(c, CNT_MSHR_FULL, value[CNT_MSHR_FULL]);
    foreach (events[k]) read_counter(c, events[k], value[events[k]]);
    foreach (silent[k]) read_counter(c, silent[k], value[silent[k]]);
    read_counter(c, CNT_RQ_RETRY, value[CNT_RQ_RETRY]);
    read_l2 = count_requests(c, REQ_READ_L2, since);

    figure($sformatf("random_atomics_%s_full_cycles_%0d", label, c),
           real'(value[CNT_MSHR_FULL]), "cycles");
    foreach (events[k])
    figure($sformatf("random_atomics_%s_%s_%0d", label, events[k].name().tolower(), c),
           real'(value[events[k]]), "events");
    figure($sformatf("random_atomics_%s_rq_retries_%0d", label, c), real'(value[CNT_RQ_RETRY]),
           "loads");
    figure($sformatf("random_atomics_%s_read_ids_%0d", label, c), real'(peak_read_ids[c]), "IDs");
    foreach (cover_events[k])
    figure($sformatf("random_atomics_%s_full_windows_%s_%0d", label,
                     cover_events[k].name().tolower(), c),
           real'(full_windows[c].exists(cover_events[k]) ? full_windows[c][cover_events[k]] : 0),
           "windows");

    tb_check(value[CNT_MSHR_FULL] >= min_count, $sformatf(
             "%s cache %0d: CNT_MSHR_FULL counts %0d cycles with the file full, at least %0d wanted",
             label, c, value[CNT_MSHR_FULL], min_count));
    foreach (events[k])
    tb_check(value[events[k]] >= min_count, $sformatf(
             "%s cache %0d: %s counts %0d, at least %0d wanted", label, c, events[k].name(),
             value[events[k]], min_count));
    foreach (silent[k])
    tb_check(value[silent[k]] == 0, $sformatf(
             "%s cache %0d: %s counts %0d in a mode that never makes it", label, c,
             silent[k].name(), value[silent[k]]));
    tb_check(value[CNT_L2_ONLY] == read_l2, $sformatf(
             "%s cache %0d: CNT_L2_ONLY counts %0d, the home node took %0d READ_L2 headers",
             label, c, value[CNT_L2_ONLY], read_l2));
    if (mode == 2)
      tb_check(value[CNT_D2P] <= value[CNT_L2_ONLY], $sformatf(
               "%s cache %0d: CNT_D2P %0d above CNT_L2_ONLY %0d", label, c, value[CNT_D2P],
               value[CNT_L2_ONLY]));
    if (mode == 3)
      tb_check(value[CNT_D2P] <= value[CNT_UNTRACKED], $sformatf(
               "%s cache %0d: CNT_D2P %0d above CNT_UNTRACKED %0d", label, c, value[CNT_D2P],
               value[CNT_UNTRACKED]));
  end
  check_pf_counters($sformatf("random_atomics %s cache 0", label), 1'b0);
endtask

// Two caches mix AMOs, LR/SC pairs, CBOs, loads, stores, RFOs and snoops on a
// few sets. The first words of the first lines are counters that both caches
// only increment with AMO ADD, and each must end at its start value plus the
// increments answered DONE. A reset makes the home copy the start value again
// and counts only increments accepted after it.
//
// +PF_STREAMS=N makes N percent of the operations loads of cache 0 on four PC
// streams, each down the low eight lines of a fresh page and cut short at
// random, so that the prefetcher fetches lines that no load asked for. The run
// then ends with the prefetch checks of the random prefetch test and fails
// unless every selected engine sent lines and a snoop took data.
//
// At 8 sets a prefetch above line 7 would alias a line of the page, so we keep
// every candidate below it. A stream's loads use one port, so that they train
// in their own order, and a stream's next page differs from the last one in
// bits 15:12 by 2 or more, so that neither table takes it for the same page.
task automatic test_random_atomics(int ops);
  paddr_t counters[$];
  word_t start_value[$];
  int counter_ids[4][$];
  longint counted_from;
  int mode;
  int lines;
  int sets;
  int resets;
  int reset_at[$];
  int period;
  int poison_period;
  int stream_pct;
  paddr_t stream_page[4];
  int stream_pos[4];
  int stream_length[4];
  bit demanded[longint];
  int watermark;
  int fresh;
  int gap;
  int streams;
  int depth;
  int mode_min;
  longint pressure_from;
  amo_model_on();
  home_lat_mode = 2;
  // A hot pool, or one that overflows its sets, on request
  if (!$value$plusargs("POOL_LINES=%d", lines)) lines = 20;
  if (!$value$plusargs("POOL_SETS=%d", sets)) sets = 3;
  if (lines < 6) lines = 6;
  make_pool(lines, sets);
  for (int k = 0; k < 4; k++) begin
    counters.push_back(pool[k] | paddr_t'(8 * k));
    start_value.push_back(refm.current(word_index(counters[k])).value);
  end
  counted_from = 0;
  if ($value$plusargs("MODE=%d", mode)) begin
    held_mode = mode;
    for (int c = 0; c < NUM_CACHES; c++) apb_write(c, REG_MODE, mode);
  end else begin
    mode = -1;
    fork
      mode_changer(400);
    join_none
  end

  // Miss pressure and the mode's counts on request
  if ($value$plusargs("WATERMARK=%d", watermark))
    for (int c = 0; c < NUM_CACHES; c++) apb_write(c, REG_WATERMARK, watermark);
  if (!$value$plusargs("FRESH_LOADS=%d", fresh)) fresh = 0;
  if (!$value$plusargs("BURST_GAP=%d", gap)) gap = 0;
  if (!$value$plusargs("STREAM_LOADS=%d", streams)) streams = 0;
  if (!$value$plusargs("DEPTH=%d", depth)) depth = 24 + fresh + streams;
  if ($value$plusargs("MODE_MIN=%d", mode_min)) begin
    tb_check(mode >= 0, "+MODE_MIN without +MODE: no mode to count");
    pf_clear_counts();
    for (int c = 1; c < NUM_CACHES; c++) apb_write(c, REG_CNT_CLEAR, 32'h1);
    pressure_from = cycle;
  end else begin
    mode_min = -1;
  end
  pressure_on = fresh > 0 || streams > 0 || mode_min >= 0;
  // A full file in the reclaim mode sends demands' reads untracked
  if ((fresh > 0 || streams > 0) && !(mode inside {0, 1, 2})) amo_ref.untracked_demands = 1'b1;
  if (fresh > 0) begin
    fork
      fresh_loads(0, fresh, gap);
    join_none
    if (NUM_CACHES > 1) begin
      fork
        fresh_loads(1, fresh, gap);
      join_none
    end
  end
  if (streams > 0) begin
    fork
      stream_loads(0, streams);
    join_none
    if (NUM_CACHES > 1) begin
      fork
        stream_loads(1, streams);
      join_none
    end
  end
  if (mode_min >= 0 && mode >= 0) begin
    fork
      mode_sampler(mode);
    join_none
  end

  if ($test$plusargs("BACKPRESSURE")) set_backpressure(20);
  fork
    snoop_injector(80);
  join_none

  // Errors, flips, poison and resets on request
  if ($value$plusargs("ERROR_PERIOD=%d", period)) begin
    fork
      error_injector(period);
    join_none
  end
  if ($value$plusargs("CMO_ERROR_PERIOD=%d", period)) begin
    fork
      cmo_error_injector(period);
    join_none
  end
  if ($value$plusargs("FLIP_PERIOD=%d", period)) begin
    fork
      flip_injector(period);
    join_none
  end
  if (!$value$plusargs("POISON_PERIOD=%d", poison_period)) poison_period = 0;
  if (!$value$plusargs("RESETS=%d", resets)) resets = 0;
  for (int r = 1; r <= resets; r++) reset_at.push_back(r * ops / (resets + 1) + urand(ops / 8));

  // Prefetcher streams on request. The poison step writes PF_CTRL behind the
  // prefetcher model's back, and fewer than 8 sets leave no room for a stream.
  if (!$value$plusargs("PF_STREAMS=%d", stream_pct)) stream_pct = 0;
  if (stream_pct > 0 && (poison_period > 0 || NUM_SETS < 8))
    tb_error("+PF_STREAMS needs 8 sets or more and goes without +POISON_PERIOD");
  foreach (pool[i]) demanded[line_key(pool[i])] = 1'b1;
  foreach (stream_pos[s]) begin
    stream_page[s] = '0;
    stream_pos[s] = 0;
    stream_length[s] = 0;
  end

  for (int i = 0; i < ops; i++) begin
    int c;
    int kind;
    int line;
    paddr_t addr;
    c = urand(NUM_CACHES);
    line = urand(pool.size());
    addr = pool[line] | paddr_t'(8 * urand(8));
    if (line < 4 && addr[5:3] == 3'(line)) addr = addr ^ 8;
    if (reset_at.size() > 0 && i == reset_at[0]) begin
      void'(reset_at.pop_front());
      atomics_reset(c, addr, counters, start_value, counted_from);
      if (mode >= 0) for (int d = 0; d < NUM_CACHES; d++) apb_write(d, REG_MODE, mode);
    end
    if (poison_period > 0 && i % poison_period == poison_period - 1)
      poison_dirty_word(c, pool[4+urand(pool.size()-4)] | paddr_t'(8 * urand(8)));
    kind = (stream_pct > 0 && chance(stream_pct)) ? 100 : urand(100);
    if (kind < 18) begin
      int k;
      k = urand(4);
      counter_ids[k].push_back(amo(c, AMO_ADD, counters[k], 1));
    end else if (kind < 28) begin
      void'(amo(c, amo_op_e'(urand(9)), addr, edge_operand(), urand(2)));
    end else if (kind < 34) begin
      paddr_t target;
      target = addr;
      if (chance(20)) begin
        target = pool[4+urand(pool.size()-4)] | paddr_t'(8 * urand(8));
      end
      if (chance(85)) void'(lr(c, addr, urand(2)));
      void'(sc(c, target, rand64(), urand(2)));
    end else if (kind < 40) begin
      st_op_e op;
      op = st_op_e'(int'(ST_OP_CBO_CLEAN) + urand(line < 4 ? 3 : 4));
      void'(cbo(c, op, addr));
    end else if (kind < 58) begin
      void'(st(c, addr, rand64(), random_mask()));
    end else if (kind < 63) begin
      void'(rfo(c, addr));
    end else if (kind < 100) begin
      int size;
      size = urand(4);
      void'(ld(c, urand(3), addr | paddr_t'(urand(8) & ~((1 << size) - 1)), size_e'(size),
               urand(2)));
    end else begin
      int s;
      s = urand(4);
      if (stream_pos[s] >= stream_length[s]) begin
        longint unsigned tag;
        tag = fresh_tag();
        tag[3:0] = 4'(stream_page[s][15:12] + 4'(2 + urand(13)));
        stream_page[s] = make_addr(tag, 0, urand(8));
        stream_pos[s] = 0;
        stream_length[s] = (s % 2 == 0) ? 4 + urand(5) : 5 + urand(3);
      end
      addr = stream_page[s] | paddr_t'(atomics_stream_line(s, stream_pos[s]) << LINE_OFF_W);
      stream_pos[s]++;
      demanded[line_key(addr)] = 1'b1;
      void'(ld_with_pc(0, s % NUM_LD_PORTS, addr, 16'h7100 + 16'(64 * s), 0));
    end
    if (i % 6 == 5) begin
      while (queued(c) > depth && !test_over) tick();
      tick(urand(3));
    end
  end
  pressure_on = 1'b0;
  wait_quiet();
  if (mode_min >= 0 && mode >= 0) check_mode_counts(mode, mode_min, pressure_from);
  injectors_off = 1'b1;
  home_err_line.delete();
  cmo_err_line.delete();
  set_backpressure(0);
  for (int k = 0; k < 4; k++) begin
    int increments;
    increments = 0;
    for (int i = 0; i < counter_ids[k].size(); i++) begin
      int id;
      id = counter_ids[k][i];
      if (store_status_is(id, STATUS_DONE) && st_log[id].accept >= counted_from) increments++;
    end
    for (int c = 0; c < NUM_CACHES; c++) begin
      int id;
      id = ld(c, k % 3, counters[k]);
      wait_load(id);
      tb_check(ld_log[id].status == STATUS_DONE &&
               ld_log[id].data == start_value[k] + word_t'(increments), $sformatf(
               "counter %0d in cache %0d reads %h after %0d increments from %h",
               k,
               c,
               ld_log[id].data,
               increments,
               start_value[k]
               ));
    end
  end
  figure("random_atomics_sc_passed", real'(amo_ref.sc_passed), "SC");
  figure("random_atomics_sc_failed", real'(amo_ref.sc_failed), "SC");
  if (resets > 0) figure("random_atomics_resets", real'(resets), "resets");
  if ($test$plusargs("FLIP_PERIOD")) begin
    figure("random_atomics_flips_armed", real'(flips_armed), "flips");
    figure("random_atomics_flips_applied", real'(flips_applied), "flips");
    tb_check(flips_applied > 0, "no armed flip was applied");
  end
  if (poison_period > 0) begin
    figure("random_atomics_poisoned_words", real'(poisoned_words), "words");
    tb_check(poisoned_words > 0, "no word was poisoned");
  end
  foreach (pool[i]) for (int w = 0; w < WORDS_PER_LINE; w++)
  void'(ld(i % NUM_CACHES, w % 3, pool[i] | paddr_t'(8 * w)));
  wait_quiet();

  // Error events of each class in both caches. The counters restart at each
  // reset, so with +RESETS they cover the traffic after the last one.
  if (poison_period > 0 || $test$plusargs("FLIP_PERIOD") || $test$plusargs("ERROR_PERIOD") ||
      $test$plusargs("CMO_ERROR_PERIOD")) begin
    string class_names[ERR_CLASSES] = '{
        "correctable", "ue_kept", "ue_clean", "tag_parity", "state_parity", "mshr_parity",
        "rq_parity", "lost_way", "error_response", "watchdog", "poison_out"};
    for (int cls = 0; cls < ERR_CLASSES; cls++) begin
      int total;
      total = 0;
      for (int c = 0; c < NUM_CACHES; c++) begin
        int count;
        read_error_counter(c, cls, count);
        total += count;
      end
      figure({"random_atomics_events_", class_names[cls]}, real'(total), "events");
    end
  end

  // Prefetcher and snoop data
  if (stream_pct > 0) begin
    int data_snoops;
    int reclaims;
    int untracked;
    data_snoops = 0;
    foreach (snp_log[i]) if (snp_log[i].has_data) data_snoops++;
    // Under the mode changer a prefetch may leave as READ_L2, which the read
    // check takes only in a mode held by +MODE
    if (mode >= 0) check_prefetch_reads(0, demanded, "atomics streams", 1'b0);
    check_pf_counters("atomics streams", 1'b0);
    figure("random_atomics_stride_lines", real'(pf_model.stride_lines), "lines");
    figure("random_atomics_delta_lines", real'(pf_model.delta_lines), "lines");
    figure("random_atomics_data_snoops", real'(data_snoops), "snoops");
    read_counter_index(int'(CNT_RECLAIM), reclaims);
    read_counter_index(int'(CNT_UNTRACKED), untracked);
    figure("random_atomics_reclaims", real'(reclaims), "entries");
    figure("random_atomics_untracked_reads", real'(untracked), "headers");
    tb_check(pf_engine == mdl_tb_pf_pkg::PF_ENGINE_DELTA || pf_model.stride_lines > 0,
             "the stride engine sent no line");
    tb_check(pf_engine == mdl_tb_pf_pkg::PF_ENGINE_STRIDE || pf_model.delta_lines > 0,
             "the delta engine sent no line");
    tb_check(data_snoops > 0, "no snoop took data");
  end
endtask

// Poisoned words, error responses to the line's read and a CmoAck with error
task automatic test_amo_errors();
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  for (int round = 0; round < 24; round++) begin
    paddr_t line_addr;
    paddr_t addr;
    longint line;
    int id;
    int id_lr;
    st_op_e op;
    line_addr = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(line_addr);
    addr = line_addr | paddr_t'(8 * urand(8));
    case (round % 4)
      // A poisoned word answers AMO, LR and SC with ERROR and keeps its poison
      0: begin
        refm.poison_home_word(word_index(addr));
        op = (round % 12 == 0) ? ST_OP_AMO : (round % 12 == 4) ? ST_OP_LR : ST_OP_SC;
        if (op == ST_OP_SC) wait_store(lr(0, addr ^ 8));
        id = seq_op(0, op, addr, rand64(), width_mask(addr, urand(2)), amo_op_e'(urand(9)));
        wait_store(id);
        tb_check(store_status_is(id, STATUS_ERROR), $sformatf(
                 "%s on a poisoned word answered %s", op.name(), st_log[id].status.name()));
        if (op == ST_OP_LR) begin
          id = sc(0, addr ^ 8, rand64());
          wait_store(id);
          tb_check(store_status_is(id, STATUS_DONE) && st_log[id].data == 1,
                   "SC after an LR answered ERROR did not fail");
        end
      end
      // An error response to the read of an AMO, LR or CBO.ZERO
      1: begin
        home_err_line[line] = 1;
        op = (round % 12 == 1) ? ST_OP_AMO : (round % 12 == 5) ? ST_OP_LR : ST_OP_CBO_ZERO;
        id = seq_op(0, op, addr, rand64(), 8'hff, amo_op_e'(urand(9)));
        wait_store(id);
        tb_check(store_status_is(id, STATUS_ERROR), $sformatf(
                 "%s whose read met an error response answered %s", op.name(),
                 st_log[id].status.name()));
        home_err_line.delete();
      end
      // A CmoAck with error fails the CBO after its effect on the line
      2: begin
        line_state(line_addr, int'(addr[5:3]), urand(3));
        cmo_err_line[line] = 1'b1;
        op = st_op_e'(int'(ST_OP_CBO_CLEAN) + urand(3));
        id = cbo(0, op, addr);
        wait_store(id);
        tb_check(store_status_is(id, STATUS_ERROR), $sformatf(
                 "%s with an error CmoAck answered %s", op.name(), st_log[id].status.name()));
        cmo_err_line.delete();
      end
      // CBO.ZERO clears poison, and a full store after an AMO error still works
      default: begin
        refm.poison_home_word(word_index(addr));
        id = amo(0, AMO_ADD, addr, 1);
        wait_store(id);
        tb_check(store_status_is(id, STATUS_ERROR), "AMO on a poisoned word not answered ERROR");
        id = cbo(0, ST_OP_CBO_ZERO, addr);
        wait_store(id);
        tb_check(store_status_is(id, STATUS_DONE), "CBO.ZERO of a poisoned line not DONE");
        id = amo(0, AMO_ADD, addr, 5);
        wait_store(id);
        tb_check(store_status_is(id, STATUS_DONE) && st_log[id].data == 0, $sformatf(
                 "AMO after CBO.ZERO answered %s %h", st_log[id].status.name(), st_log[id].data));
      end
    endcase
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, line_addr | paddr_t'(8 * w)));
    wait_quiet();
  end
endtask

// Words with an injected flip read by the sequencer. A correctable word is logged
// once by the maintenance lane; after an LR it is scrubbed, so a later load hits
// in t+5 with no record, and after an AMO it holds the new value. An
// uncorrectable word in a dirty line answers the AMO or LR with ERROR and is
// logged at every read, and a full store then clears it.
task automatic amo_record_case(st_op_e op, bit double_bit);
  paddr_t target;
  paddr_t word_addr;
  longint line;
  int set;
  int bank;
  int id;
  string what;
  err_record_t got[$];
  what = $sformatf("%s on a %s flip", op.name(), double_bit ? "double" : "single");
  fresh_error_case();
  set = urand(64);
  bank = urand(WORDS_PER_LINE);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  word_addr = target | paddr_t'(8 * bank);

  // The line in M, with the flip in a full store's word
  warm(0, target | paddr_t'(8 * ((bank + 1) % WORDS_PER_LINE)), 1'b1);
  wait_quiet();
  arm_injection(INJ_DATA, bank, double_bit);
  wait_store(st(0, word_addr, rand64()));
  wait_injected(0);
  if (double_bit) refm.mark_poison(word_index(word_addr));
  wait_quiet();

  id = (op == ST_OP_LR) ? lr(0, word_addr) : amo(0, AMO_ADD, word_addr, rand64());
  wait_store(id);
  wait_quiet();
  tb_check(store_status_is(id, double_bit ? STATUS_ERROR : STATUS_DONE), $sformatf(
           "%s: answered %s", what, st_log[id].status.name()));
  expect_record(1 << (double_bit ? CLASS_UE_DIRTY : CLASS_CORRECTABLE), 1 << UNIT_MAINTENANCE, line,
                set, 1, 1'b1, -1, 1'b0, "the word read by the sequencer");
  check_error_records(0, what, got);

  // The word read again
  id = ld(0, 0, word_addr);
  wait_load(id);
  wait_quiet();
  if (double_bit) begin
    tb_check(ld_log[id].status == STATUS_ERROR, $sformatf("%s: load of the word answered %s", what,
                                                          ld_log[id].status.name()));
    expect_record(1 << CLASS_UE_DIRTY, 1 << 0, line, set, 1, 1'b1, -1, 1'b0,
                  "the load of the uncorrectable word");
    wait_store(st(0, word_addr, rand64()));
    wait_load(ld(0, 1, word_addr));
    wait_quiet();
  end else begin
    tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].resp - ld_log[id].accept == 5, $sformatf(
             "%s: load of the word answered %s after %0d cycles, expected DONE after 5", what,
             ld_log[id].status.name(), ld_log[id].resp - ld_log[id].accept));
  end
  check_error_records(0, {what, ", read again"}, got);
endtask

task automatic test_amo_error_records();
  amo_model_on();
  home_lat_mode = 0;
  for (int round = 0; round < 8; round++)
    amo_record_case((round % 2 == 0) ? ST_OP_LR : ST_OP_AMO, round >= 4);
endtask

// The same on a line held clean in E, whose fill took the flip. A correctable
// word is logged by the maintenance lane with DIRTY at 0 and, after an LR,
// scrubbed. An uncorrectable word answers the AMO or LR with ERROR and is
// logged as kept (class 1), and the line is not invalidated, so the next load
// of the word finds it, logs it as a clean line's word and refetches the line.
task automatic amo_record_clean_case(st_op_e op, bit double_bit);
  paddr_t target;
  paddr_t word_addr;
  longint line;
  longint since;
  int set;
  int bank;
  int port;
  int id;
  string what;
  err_record_t got[$];
  what = $sformatf("%s on a %s flip in a clean line", op.name(), double_bit ? "double" : "single");
  fresh_error_case();
  set = urand(64);
  bank = urand(WORDS_PER_LINE);
  port = urand(NUM_LD_PORTS);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  word_addr = target | paddr_t'(8 * bank);

  // The line in E, with the flip written by its fill
  arm_injection(INJ_DATA, bank, double_bit);
  wait_load(ld(0, port, target | paddr_t'(8 * ((bank + 3) % WORDS_PER_LINE))));
  wait_injected(0);
  wait_quiet();

  // The home node still holds the right value, so the model takes the word as
  // poisoned only while the sequencer reads it
  if (double_bit) refm.mark_poison(word_index(word_addr));
  since = cycle;
  id = (op == ST_OP_LR) ? lr(0, word_addr) : amo(0, AMO_ADD, word_addr, rand64());
  wait_store(id);
  wait_quiet();
  tb_check(store_status_is(id, double_bit ? STATUS_ERROR : STATUS_DONE), $sformatf(
           "%s: answered %s", what, st_log[id].status.name()));
  tb_check(reads_since(0, line, since) == 0 && last_release(0, line, since) < 0, $sformatf(
           "%s: the line was read again or released", what));
  expect_record(1 << (double_bit ? CLASS_UE_DIRTY : CLASS_CORRECTABLE), 1 << UNIT_MAINTENANCE, line,
                set, 0, 1'b1, -1, 1'b0, "the word read by the sequencer");
  check_error_records(0, what, got);
  if (double_bit) begin
    version_t ver;
    ver = refm.current(word_index(word_addr));
    ver.value = refm.home_value(word_index(word_addr));
    ver.poison = 1'b0;
    ver.created = cycle;
    ver.st_accept = cycle;
    refm.add_version(word_index(word_addr), ver);
  end

  // The word read again
  since = cycle;
  id = ld(0, (port + 1) % NUM_LD_PORTS, word_addr);
  wait_load(id);
  wait_quiet();
  tb_check(ld_log[id].status == STATUS_DONE, $sformatf("%s: load of the word answered %s", what,
                                                      ld_log[id].status.name()));
  if (double_bit) begin
    tb_check(reads_since(0, line, since) == 1, $sformatf(
             "%s: %0d reads after the load of the uncorrectable word", what,
             reads_since(0, line, since)));
    expect_record(1 << CLASS_UE_CLEAN, 1 << ((port + 1) % NUM_LD_PORTS), line, set, 0, 1'b1, -1,
                  1'b0, "the load of the uncorrectable word");
  end else begin
    tb_check(ld_log[id].resp - ld_log[id].accept == 5 && reads_since(0, line, since) == 0,
             $sformatf("%s: load of the word answered after %0d cycles with %0d reads, expected a hit in 5",
                       what, ld_log[id].resp - ld_log[id].accept, reads_since(0, line, since)));
  end
  check_error_records(0, {what, ", read again"}, got);
endtask

task automatic test_amo_error_records_clean();
  amo_model_on();
  home_lat_mode = 0;
  for (int round = 0; round < 8; round++)
    amo_record_clean_case((round % 2 == 0) ? ST_OP_LR : ST_OP_AMO, round >= 4);
endtask

// A snoop swept across CBO.CLEAN, CBO.FLUSH and CBO.INVAL of a dirty line, and
// CBOs of a line whose write-back is waiting for its WbAck
task automatic test_cbo_races();
  bit written_back;
  int behind_read;
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  for (int d = -8; d < 40; d++) begin
    paddr_t line_addr;
    longint line;
    longint at;
    int id;
    int snoops_before;
    st_op_e op;
    line_addr = make_addr(fresh_tag(), 32 + urand(32), 0);
    line = line_key(line_addr);
    op = st_op_e'(int'(ST_OP_CBO_CLEAN) + (d + 8) % 3);
    line_state(line_addr, urand(8), (d % 4 == 0) ? 1 : 0);
    snoops_before = snp_log.size();
    at = cycle + 16;
    id = cbo(0, op, line_addr, at);
    snoop(0, line_addr, snp_op_e'(urand(2)), at + d);
    wait_quiet();
    tb_check(store_status_is(id, STATUS_DONE) && last_snoop(0, line, snoops_before) >= 0,
             $sformatf("%s racing a snoop at %0d: answered %s", op.name(), d,
                       st_log[id].status.name()));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(w % NUM_CACHES, w % 3, line_addr | paddr_t'(8 * w)));
    wait_quiet();
  end

  for (int round = 0; round < 6; round++) begin
    paddr_t target;
    longint line;
    longint since;
    longint released;
    int id;
    st_op_e op;
    // A set of its own, so the written line is the first way and the one evicted
    target = make_addr(fresh_tag(), 2 + 5 * round, 0);
    line = line_key(target);
    op = st_op_e'(int'(ST_OP_CBO_CLEAN) + round % 3);
    since = cycle;
    warm(0, target | paddr_t'(8 * urand(8)), 1'b1);
    wait_quiet();
    u_home.hold_wback_ack[0] = 1'b1;
    evict_by_loads(0, target, since, written_back);
    if (!written_back) begin
      tb_error($sformatf("line %h was never written back", line));
      u_home.hold_wback_ack[0] = 1'b0;
      continue;
    end
    id = cbo(0, op, target);
    tick(60);
    tb_check(link_count(0, line, cmo_of(op), since, cycle) == 0, $sformatf(
             "%s sent its CMO while the line's WRITE_BACK waited for its WbAck", op.name()));
    released = cycle;
    u_home.hold_wback_ack[0] = 1'b0;
    wait_store(id);
    tb_check(store_status_is(id, STATUS_DONE) &&
             link_count(0, line, cmo_of(op), released, cycle) == 1, $sformatf(
             "%s after the WbAck: answered %s with %0d CMOs",
             op.name(),
             st_log[id].status.name(),
             link_count(0, line, cmo_of(op), released, cycle)
             ));
    wait_quiet();
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
    wait_quiet();
  end

  // A CBO taken while a load, prefetch-class or RFO read of its line is out,
  // and loads of the line while the CBO waits. The home model refuses a CMO
  // before the read's CompAck and a read before the CmoAck.
  behind_read = 0;
  for (int round = 0; round < 24; round++) begin
    paddr_t line_addr;
    longint line;
    longint since;
    int id;
    int id_first;
    int id_late;
    st_op_e op;
    line_addr = make_addr(fresh_tag(), 32 + urand(32), 0);
    line = line_key(line_addr);
    op = st_op_e'(int'(ST_OP_CBO_CLEAN) + round % 3);
    since = cycle;
    if (round % 2) void'(rfo(0, line_addr));
    else id_first = ld(0, urand(3), line_addr | paddr_t'(8 * urand(8)));
    id = cbo(0, op, line_addr, cycle + 1 + round / 8);
    id_late = ld(0, urand(3), line_addr | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, cycle + 6);
    wait_store(id);
    wait_quiet();
    tb_check(store_status_is(id, STATUS_DONE) && link_count(0, line, cmo_of(op), since, cycle) == 1,
             $sformatf("%s behind a read of its line: answered %s with %0d CMOs", op.name(),
                       st_log[id].status.name(), link_count(0, line, cmo_of(op), since, cycle)));
    // A read sent before the CMO was installed first and then invalidated
    if (op != ST_OP_CBO_CLEAN && first_of(0, line, cmo_of(op), since) >= 0 &&
        line_reads(0, line, since, first_of(0, line, cmo_of(op), since)) > 0) begin
      behind_read++;
      tb_check(last_release(0, line, since) >= 0 &&
               last_release(0, line, since) <= first_of(0, line, cmo_of(op), since), $sformatf(
               "%s behind a read of line %h gave no release before its CMO", op.name(), line));
    end
  end
  figure("cbo_behind_read_rounds", real'(behind_read), "rounds");
  tb_check(behind_read > 0, "no CBO.FLUSH or CBO.INVAL was taken behind a read already sent");
endtask

// A read held back by a CBO lets reads of other lines pass. The home node holds
// the CmoAck, a load of the CBO's line misses behind it, and then a load of
// another line misses. The other line's read must be sent before the CmoAck,
// and the held line's read only after it.
task automatic test_cbo_read_passes();
  longint worst;
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  worst = 0;
  for (int round = 0; round < 12; round++) begin
    paddr_t line_addr;
    paddr_t other_addr;
    longint line;
    longint other;
    longint since;
    longint cmo_at;
    longint asked_at;
    longint passed_at;
    longint held_at;
    int id;
    int id_held;
    int id_other;
    st_op_e op;
    line_addr = make_addr(fresh_tag(), urand(64), 0);
    other_addr = make_addr(fresh_tag(), urand(64), urand(8));
    line = line_key(line_addr);
    other = line_key(other_addr);
    op = st_op_e'(int'(ST_OP_CBO_CLEAN) + round % 3);
    since = cycle;

    // CMO sent, CmoAck held
    home_hold_line[line] = 1'b1;
    id = cbo(0, op, line_addr);
    cmo_at = -1;
    for (int t = 0; t < 200 && cmo_at < 0; t++) begin
      tick();
      cmo_at = first_of(0, line, cmo_of(op), since);
    end
    tb_check(cmo_at >= 0, $sformatf("%s of line %h sent no CMO", op.name(), line));

    // Miss on the held line, then on another line
    id_held = ld(0, round % 3, line_addr | paddr_t'(8 * urand(8)));
    tick(8 + urand(8));
    asked_at = cycle;
    id_other = ld(0, (round + 1) % 3, other_addr);
    passed_at = -1;
    for (int t = 0; t < 150 && passed_at < 0; t++) begin
      tick();
      if (line_reads(0, other, asked_at, cycle) > 0) passed_at = cycle;
    end
    tb_check(passed_at >= 0 && !st_log.exists(id), $sformatf(
             "%s of line %h: the read of line %h %s before the CmoAck",
             op.name(),
             line,
             other,
             passed_at >= 0 ? "was sent" : "was not sent"
             ));
    tb_check(line_reads(0, line, since, cycle) == 0, $sformatf(
             "%s of line %h: a read of the line was sent before the CmoAck", op.name(), line));

    // CmoAck released, the held read follows it
    home_hold_line.delete(line);
    wait_store(id);
    wait_load(id_held);
    wait_load(id_other);
    held_at = -1;
    foreach (req_log[r])
      if (held_at < 0 && req_log[r].cache == 0 && longint'(req_log[r].line) == line &&
          req_log[r].at >= since && req_log[r].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE})
        held_at = req_log[r].at;
    tb_check(store_status_is(id, STATUS_DONE) && cmo_ack_at[0].exists(line) &&
             held_at > cmo_ack_at[0][line], $sformatf(
             "%s of line %h answered %s, its read sent at %0d, its CmoAck at %0d",
             op.name(),
             line,
             st_log[id].status.name(),
             held_at,
             cmo_ack_at[0].exists(line) ? cmo_ack_at[0][line] : -1
             ));
    if (passed_at >= 0 && passed_at - asked_at > worst) worst = passed_at - asked_at;
    wait_quiet();
  end
  figure("cbo_read_passes_worst_cycles", real'(worst), "cycles");
endtask

// An ordered request with stores beside and behind it: a STORE on port 1 in
// its cycle and every STORE accepted while it is outstanding are answered
// RETRY, and all of them are performed after it
task automatic test_ordered_retry();
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  for (int round = 0; round < 48; round++) begin
    paddr_t line_addr;
    paddr_t addr;
    longint at;
    int id;
    int id_same;
    int id_other;
    st_op_e op;
    line_addr = make_addr(fresh_tag(), urand(64), 0);
    addr = line_addr | paddr_t'(8 * urand(8));
    line_state(line_addr, int'(addr[5:3]), round % 4);
    at = cycle + 4;
    case (round % 6)
      0, 1: op = ST_OP_AMO;
      2: op = ST_OP_LR;
      3: op = ST_OP_SC;
      default: op = st_op_e'(int'(ST_OP_CBO_CLEAN) + urand(4));
    endcase
    id = seq_op(0, op, addr, rand64(), 8'hff, amo_op_e'(urand(9)), at);
    id_same = st(0, addr ^ 8, rand64(), 8'hff, at);
    id_other = st(0, make_addr(fresh_tag(), urand(64), urand(8)), rand64(), 8'hff, at);
    wait_store(id);
    wait_store(id_same);
    wait_store(id_other);
    tb_check(st_log[id_same].attempts > 1 && st_log[id_same].resp > st_log[id].resp &&
             st_log[id_other].resp > st_log[id].resp, $sformatf(
             "%s answered in %0d, the STORE beside it after %0d attempts in %0d, the next in %0d",
             op.name(),
             st_log[id].resp,
             st_log[id_same].attempts,
             st_log[id_same].resp,
             st_log[id_other].resp
             ));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, line_addr | paddr_t'(8 * w)));
    wait_quiet();
  end
endtask

// A snoop swept across an LR and its SC. With the hold-off the snoop either
// goes before the LR's pass or waits for the SC, so every SC succeeds. Without
// it, the model decides from the line's release whether the SC may succeed.
task automatic test_lr_snoop_sweep();
  int failed;
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  failed = 0;
  for (int pass = 0; pass < 2; pass++) begin
    apb_write(0, REG_LR_HOLDOFF, pass ? 0 : 64);
    for (int d = -8; d < 48; d++) begin
      paddr_t addr;
      longint line;
      longint at;
      int id_lr;
      int id_sc;
      int snoops_before;
      addr = make_addr(fresh_tag(), urand(64), urand(8));
      line = line_key(addr);
      line_state(addr & ~paddr_t'(63), int'(addr[5:3]), urand(2));
      snoops_before = snp_log.size();
      at = cycle + 16;
      id_lr = lr(0, addr, urand(2), at);
      id_sc = sc(0, addr ^ paddr_t'(8 * urand(8)), rand64(), urand(2), at + 36);
      snoop(0, addr, snp_op_e'(urand(2)), at + d);
      wait_quiet();
      tb_check(store_status_is(id_lr, STATUS_DONE) && store_status_is(id_sc, STATUS_DONE) &&
               last_snoop(0, line, snoops_before) >= 0, $sformatf(
               "LR_HOLDOFF %0d, snoop at %0d: LR %s, SC %s",
               pass ? 0 : 64,
               d,
               st_log[id_lr].status.name(),
               st_log[id_sc].status.name()
               ));
      if (pass == 0)
        tb_check(st_log[id_sc].data == 0, $sformatf(
                 "SC failed with the snoop at %0d inside the hold-off", d));
      else if (st_log[id_sc].data != 0) failed++;
      for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, (addr & ~paddr_t'(63)) | paddr_t'(8 * w)));
      wait_quiet();
    end
  end
  apb_write(0, REG_LR_HOLDOFF, 64);
  figure("lr_snoop_sweep_sc_failed", real'(failed), "rounds");
  tb_check(failed > 0, "no snoop fell between LR and SC without the hold-off");
endtask

// An LR taken while an RFO's READ_UNIQUE of its line waits for a header credit,
// with the RFO in an entry (reclaim and standard modes) or placed as an
// untracked read behind two others (watermark 0), which the LR's entry then
// cancels. Either way the LR fetches its line, so the line is dirty afterwards
// and a snoop of it returns data.
task automatic test_lr_on_rfo_read();
  amo_model_on();
  for (int round = 0; round < 16; round++) begin
    paddr_t target;
    longint since;
    bit untracked;
    int mode;
    int id_lr;
    int first;
    int found;
    string what;
    untracked = round % 2;
    mode = (!untracked && (round / 2) % 2) ? 0 : 3;
    what = $sformatf("round %0d, mode %0d, RFO %s", round, mode,
                     untracked ? "untracked" : "in an entry");
    home_credits = 0;
    home_credit_hold = 1'b1;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_MODE, 32'(mode));
    if (untracked) apb_write(0, REG_WATERMARK, 32'h0);
    since = cycle;
    target = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
    for (int k = 0; k < 2 && untracked; k++) void'(rfo(0, make_addr(fresh_tag(), 40 + k, 0)));
    void'(rfo(0, target));
    tick(4 + urand(8));
    id_lr = lr(0, target, urand(2));
    tick(20);
    tb_check(requests_for(0, target, since) == 0, $sformatf("%s: a read sent without a credit",
                                                          what));
    home_credit_hold = 1'b0;
    u_home.credits_init[0] = 16;
    wait_store(id_lr);
    tb_check(store_status_is(id_lr, STATUS_DONE), $sformatf("%s: LR answered %s", what,
                                                          st_log[id_lr].status.name()));
    tb_check(requests_for(0, target, since) == 1, $sformatf("%s: %0d reads of the line", what,
                                                          requests_for(0, target, since)));
    tb_check(st_log[id_lr].accept < first_request(0, target, since), $sformatf(
             "%s: the LR was taken in %0d, after its line's read left", what,
             st_log[id_lr].accept));
    first = snp_log.size();
    snoop(0, target, (round / 4) % 2 ? SNP_UNIQUE : SNP_SHARED);
    wait_quiet();
    found = last_snoop(0, line_key(target), first);
    tb_check(found >= 0 && snp_log[found].has_data, $sformatf(
             "%s: the snoop after the LR returned no data", what));
  end
endtask

// Whether the line is dirty, seen from the link: a snoop returns data, an
// eviction writes it back or a CBO.CLEAN sends WRITE_CLEAN
task automatic probe_dirty(paddr_t addr, int probe, output bit dirty, output string how);
  longint line;
  longint since;
  int first;
  int found;
  bit written_back;
  line = line_key(addr);
  since = cycle;
  case (probe)
    0, 1: begin
      how = (probe == 0) ? "SNP_SHARED" : "SNP_UNIQUE";
      first = snp_log.size();
      snoop(0, addr, snp_op_e'(probe));
      wait_quiet();
      found = last_snoop(0, line, first);
      tb_check(found >= 0, $sformatf("%s of line %h was never answered", how, line));
      dirty = found >= 0 && snp_log[found].has_data;
    end
    2: begin
      how = "eviction";
      for (int i = 0; i < 3 * NUM_WAYS && last_release(0, line, since) < 0; i++)
      wait_load(ld(0, i % NUM_LD_PORTS, make_addr(fresh_tag(), int'(addr[PAGE_OFF_W-1:LINE_OFF_W]), 0)));
      wait_quiet();
      tb_check(last_release(0, line, since) >= 0, $sformatf("line %h was never evicted", line));
      dirty = saw_request(0, line, REQ_WRITE_BACK, since);
    end
    default: begin
      how = "CBO.CLEAN";
      wait_store(cbo(0, ST_OP_CBO_CLEAN, addr));
      wait_quiet();
      dirty = link_count(0, line, REQ_WRITE_CLEAN, since, cycle) > 0;
    end
  endcase
endtask

// An LR swept one cycle at a time across the fill of a load's READ_SHARED,
// with the two beats back to back or ten cycles apart. An LR taken before
// the second beat waits for the fill and leaves the line in M. One taken after
// the CompAck finds the line as the fill installed it, so an E grant stays
// clean. One taken in between meets the fill's pass in either order. With an S
// grant the LR sends one READ_UNIQUE after the fill's CompAck and the line is M
// in every case. The line's state is read back by a snoop, an eviction or a
// CBO.CLEAN.
task automatic test_lr_fill_sweep();
  int regions[4];
  int window_dirty;
  int retried;
  int round;
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  regions = '{0, 0, 0, 0};
  window_dirty = 0;
  retried = 0;
  round = 0;
  for (int pass = 0; pass < 3; pass++) begin
    for (int d = 0; d < 40; d++) begin
      paddr_t addr;
      longint line;
      longint since;
      longint opened;
      longint beat0;
      longint beat1;
      longint acked;
      longint taken;
      int id_lr;
      int region;
      bit shared;
      bit want_dirty;
      bit dirty;
      string how;
      string what;
      shared = pass == 2;
      if (shared && d % 2 != 0) continue;
      addr = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
      line = line_key(addr);
      since = cycle;
      home_grant_shared = shared;
      home_hold_line[line] = 1'b1;
      void'(ld(0, urand(3), addr ^ paddr_t'(8 * urand(8))));
      while (!saw_request(0, line, REQ_READ_SHARED, since)) tick();
      tick(20);

      // The Data response leaves eight cycles in, and in the second pass its
      // beat 1 waits about ten cycles more
      opened = cycle;
      id_lr = lr(0, addr, urand(2), opened + d);
      tick(8);
      if (pass == 1) home_beat_gap_pct = 100;
      home_hold_line.delete(line);
      if (pass == 1) begin
        tick(10);
        home_beat_gap_pct = 0;
      end
      wait_store(id_lr);
      wait_quiet();
      home_grant_shared = 1'b0;

      beat0 = -1;
      acked = -1;
      foreach (ack_log[i]) begin
        if (ack_log[i].cache == 0 && ack_log[i].line == line && ack_log[i].at >= since &&
            beat0 < 0) begin
          beat0 = ack_log[i].beat0;
          acked = ack_log[i].at;
        end
      end
      beat1 = fill_done_at[0].exists(line) ? fill_done_at[0][line] : -1;
      if (shared) beat1 = beat0 + 1;
      taken = st_log[id_lr].accept;
      what = $sformatf("%s grant, gap %0d, LR taken at %0d (beats %0d and %0d, CompAck %0d)",
                       shared ? "S" : "E", pass == 1 ? 10 : 0, taken - opened, beat0 - opened,
                       beat1 - opened, acked - opened);
      tb_check(store_status_is(id_lr, STATUS_DONE) && beat0 >= 0 && beat1 > beat0, $sformatf(
               "%s: LR answered %s", what, st_log[id_lr].status.name()));
      if (st_log[id_lr].attempts > 1) retried++;
      region = (taken < beat0) ? 0 : (taken < beat1) ? 1 : (taken <= acked) ? 2 : 3;
      regions[region]++;

      // The link: no read of the LR's own after an E grant, one READ_UNIQUE after
      // the CompAck of an S grant
      if (shared) begin
        tb_check(link_count(0, line, REQ_READ_UNIQUE, since, cycle) == 1 && first_of(
                 0, line, REQ_READ_UNIQUE, since) > acked, $sformatf(
                 "%s: %0d READ_UNIQUE, the first in %0d",
                 what,
                 link_count(0, line, REQ_READ_UNIQUE, since, cycle),
                 first_of(0, line, REQ_READ_UNIQUE, since) - opened
                 ));
      end else begin
        tb_check(line_reads(0, line, since, cycle) == 1, $sformatf(
                 "%s: %0d reads of the line", what, line_reads(0, line, since, cycle)));
      end

      want_dirty = shared || region < 2;
      if (shared || region != 2)
        tb_check(refm.is_dirty(line, 0) == want_dirty, $sformatf(
                 "%s: the model holds the line %s", what, refm.is_dirty(line, 0) ? "dirty" : "clean"));
      probe_dirty(addr, round % 4, dirty, how);
      if (!shared && region == 2) begin
        if (dirty) window_dirty++;
      end else begin
        tb_check(dirty == want_dirty, $sformatf(
                 "%s: the %s found the line %s, expected %s",
                 what,
                 how,
                 dirty ? "dirty" : "clean",
                 want_dirty ? "dirty" : "clean"
                 ));
      end
      round++;
    end
  end
  figure("lr_fill_sweep_before_first_beat", real'(regions[0]), "rounds");
  figure("lr_fill_sweep_between_beats", real'(regions[1]), "rounds");
  figure("lr_fill_sweep_before_compack", real'(regions[2]), "rounds");
  figure("lr_fill_sweep_before_compack_dirty", real'(window_dirty), "rounds");
  figure("lr_fill_sweep_after_compack", real'(regions[3]), "rounds");
  figure("lr_fill_sweep_retried", real'(retried), "rounds");
  tb_check(regions[0] > 0 && regions[1] > 0 && regions[3] > 0, $sformatf(
           "the sweep missed a region: %0d before the first beat, %0d between the beats, %0d after the CompAck",
           regions[0],
           regions[1],
           regions[3]
           ));
endtask

// An LR behind a STORE or an AMO of its line that misses, and an LR followed by
// a snoop and an SC. The LR is answered RETRY while the older request is
// outstanding, sends no read and finds the line in M. With the snoop, an LR
// that waited for a load's fill leaves M, so the snoop returns data, and the
// SC after it fails.
task automatic test_lr_behind_pending();
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  for (int round = 0; round < 24; round++) begin
    paddr_t addr;
    longint line;
    longint since;
    int kind;
    int id_first;
    int id_lr;
    int id_sc;
    int first;
    int found;
    bit dirty;
    string how;
    string what;
    kind = round % 3;
    addr = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
    line = line_key(addr);
    since = cycle;
    apb_write(0, REG_LR_HOLDOFF, (kind == 2) ? 0 : 64);
    case (kind)
      0: begin
        what = "LR behind a STORE miss";
        id_first = st(0, addr ^ paddr_t'(8 * urand(8)), rand64(), random_mask());
      end
      1: begin
        what = "LR behind an AMO miss";
        id_first = amo(0, amo_op_e'(urand(9)), addr ^ paddr_t'(8 * urand(8)), rand64());
      end
      default: begin
        what = "LR on a load's fill, then a snoop and an SC";
        home_hold_line[line] = 1'b1;
        id_first = ld(0, urand(3), addr ^ paddr_t'(8 * urand(8)));
      end
    endcase
    id_lr = lr(0, addr, urand(2), cycle + 1 + urand(4));
    if (kind == 2) begin
      // The home node sends the snoop after the fill's CompAck
      while (!saw_request(0, line, REQ_READ_SHARED, since)) tick();
      tick(12);
      first = snp_log.size();
      snoop(0, addr, snp_op_e'(urand(2)));
      tick(2);
      home_hold_line.delete(line);
      while (!st_log.exists(id_lr)) tick();
      id_sc = sc(0, addr, rand64(), urand(2));
      wait_store(id_sc);
      wait_quiet();
      found = last_snoop(0, line, first);
      tb_check(store_status_is(id_lr, STATUS_DONE) && store_status_is(id_sc, STATUS_DONE) &&
               found >= 0, $sformatf("%s: LR %s, SC %s", what, st_log[id_lr].status.name(),
                                     st_log[id_sc].status.name()));
      tb_check(found >= 0 && snp_log[found].has_data, $sformatf(
               "%s: the snoop returned no data", what));
      tb_check(st_log[id_sc].data == 1, $sformatf("%s: the SC succeeded after the snoop", what));
      tb_check(line_reads(0, line, since, cycle) == 1, $sformatf(
               "%s: %0d reads of the line", what, line_reads(0, line, since, cycle)));
    end else begin
      wait_store(id_lr);
      wait_quiet();
      tb_check(store_status_is(id_first, STATUS_DONE) && store_status_is(id_lr, STATUS_DONE),
               $sformatf("%s: %s then LR %s", what, st_log[id_first].status.name(),
                         st_log[id_lr].status.name()));
      // An LR taken in the cycle of the older answer is performed after it
      tb_check(st_log[id_lr].attempts > 1 && st_log[id_lr].accept >= st_log[id_first].resp,
               $sformatf("%s: LR taken in %0d, the older request answered in %0d", what,
                         st_log[id_lr].accept, st_log[id_first].resp));
      tb_check(line_reads(0, line, since, cycle) == 1 &&
               link_count(0, line, REQ_READ_UNIQUE, since, cycle) == 1, $sformatf(
               "%s: %0d reads of the line", what, line_reads(0, line, since, cycle)));
      tb_check(refm.is_dirty(line, 0), $sformatf("%s: the model holds the line clean", what));
      probe_dirty(addr, round % 4, dirty, how);
      tb_check(dirty, $sformatf("%s: the %s found the line clean", what, how));
    end
  end
  apb_write(0, REG_LR_HOLDOFF, 64);
endtask

// An AMO, LR or CBO.ZERO whose line request waits in the retry queue is
// answered soon after a fill installs its line, and its lock stays within
// bounds. Every MSHR entry holds a demand load whose Data the home node holds
// back (RECLAIM mode). In half the rounds the op's line comes by its own
// untracked read. In the others a load of the line has sent an untracked
// READ_SHARED first, granted E, the op waits for that read's ID, and the home
// node holds the request channel from before the fill, so the CompAck that
// would free the ID cannot leave. An illegal AMO still fetches its line, is
// answered ERROR and must leave no lock behind, so a snoop of the line that
// follows its answer is answered in time.
task automatic test_rq_install_wake();
  amo_model_on();
  // The untracked fill may install the line before the op passes, so E or M
  amo_ref.untracked_demands = 1'b1;
  for (int round = 0; round < 16; round++) begin
    paddr_t fillers[$];
    paddr_t addr;
    longint line;
    longint since;
    longint beat;
    bit behind_load;
    bit illegal;
    int id;
    int first;
    int found;
    st_op_e op;
    amo_op_e code;
    logic [7:0] mask;
    string what;
    behind_load = (round / 4) % 2;
    illegal = (round % 4) == 3;
    code = AMO_XOR;
    mask = 8'hff;
    case (round % 4)
      0: op = ST_OP_LR;
      1: op = ST_OP_AMO;
      2: op = ST_OP_CBO_ZERO;
      default: begin
        op = ST_OP_AMO;
        if (round / 8) mask = 8'he6;
        else code = amo_op_e'(15);
      end
    endcase
    what = $sformatf("round %0d, %s%s, %s", round, illegal ? "illegal " : "", op.name(),
                     behind_load ? "behind a load's untracked read" : "own untracked read");
    home_credits = 16;
    home_credit_hold = 1'b0;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_MODE, 32'h3);
    since = cycle;
    addr = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
    line = line_key(addr);
    hold_demands(MSHR_ENTRIES, fillers);
    tick(40);
    if (behind_load) begin
      home_hold_line[line] = 1'b1;
      void'(ld(0, urand(3), addr ^ paddr_t'(8 * urand(8))));
      while (!saw_request(0, line, REQ_READ_SHARED, since)) tick();
      id = seq_op(0, op, addr, rand64(), mask, code, cycle + 1);
      tick(30);
      home_req_bp_pct = 100;
      home_hold_line.delete(line);
    end else begin
      id = seq_op(0, op, addr, rand64(), mask, code, cycle + 1);
      while (!saw_request(0, line, REQ_READ_UNIQUE, since)) tick();
    end
    for (int wait_cycles = 0; wait_cycles < 300 && !st_log.exists(id); wait_cycles++) tick();
    home_req_bp_pct = 0;
    first = snp_log.size();
    if (illegal) begin
      tick(20);
      snoop(0, addr, SNP_SHARED);
      for (int wait_cycles = 0; wait_cycles < 300 && last_snoop(0, line, first) < 0;
           wait_cycles++) tick();
    end
    home_hold_line.delete();
    wait_quiet();
    beat = -1;
    foreach (ack_log[i]) begin
      if (ack_log[i].cache == 0 && ack_log[i].line == line && ack_log[i].beat0 >= since) begin
        beat = ack_log[i].beat0;
      end
    end
    tb_check(store_status_is(id, illegal ? STATUS_ERROR : STATUS_DONE), $sformatf(
             "%s: answered %s", what, st_log.exists(id) ? st_log[id].status.name() : "nothing"));
    tb_check(beat >= 0 && st_log.exists(id) && st_log[id].resp <= beat + 1 + 160, $sformatf(
             "%s: answered in %0d, the fill's first beat in %0d", what,
             st_log.exists(id) ? st_log[id].resp : -1, beat));
    tb_check(line_reads(0, line, since, cycle) == 1, $sformatf("%s: %0d reads of the line", what,
             line_reads(0, line, since, cycle)));
    if (illegal) begin
      found = last_snoop(0, line, first);
      tb_check(found >= 0 && snp_log[found].done - snp_log[found].sent <= 128 + 40, $sformatf(
               "%s: the snoop after the ERROR answer took %0d cycles", what,
               (found >= 0) ? snp_log[found].done - snp_log[found].sent : -1));
    end
  end
endtask

// Dispatch
`MDL_TEST("amo_ops", test_amo_ops())
`MDL_TEST("amo_lock_snoop", test_amo_lock_snoop())
`MDL_TEST("lr_sc", test_lr_sc())
`MDL_TEST("lr_holdoff", test_lr_holdoff())
`MDL_TEST("lr_snoop_sweep", test_lr_snoop_sweep())
`MDL_TEST("lr_on_rfo_read", test_lr_on_rfo_read())
`MDL_TEST("lr_fill_sweep", test_lr_fill_sweep())
`MDL_TEST("lr_behind_pending", test_lr_behind_pending())
`MDL_TEST("rq_install_wake", test_rq_install_wake())
`MDL_TEST("cbo_states", test_cbo_states())
`MDL_TEST("cmo_ids_reused", test_cmo_ids_reused())
`MDL_TEST("cmo_watchdog_retire", test_cmo_watchdog_retire())
`MDL_TEST("cbo_zero_loads", test_cbo_zero_loads())
`MDL_TEST("amo_reset", test_seq_reset(1'b0))
`MDL_TEST("cbo_reset", test_seq_reset(1'b1))
`MDL_TEST("random_atomics", test_random_atomics(op_count(4000)))
`MDL_TEST("amo_errors", test_amo_errors())
`MDL_TEST("amo_error_records", test_amo_error_records())
`MDL_TEST("amo_error_records_clean", test_amo_error_records_clean())
`MDL_TEST("cbo_races", test_cbo_races())
`MDL_TEST("cbo_read_passes", test_cbo_read_passes())
`MDL_TEST("ordered_retry", test_ordered_retry())
