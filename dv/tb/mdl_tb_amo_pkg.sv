// Reference model of atomics, reservations and cache-block operations
package mdl_tb_amo_pkg;
  import mdl_pkg::*;
  import mdl_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // RV64A arithmetic
  // ---------------------------------------------------------------------------

  // Width of an atomic from its byte mask: a doubleword, or a word in either half
  function automatic bit amo_is_word(logic [7:0] mask);
    return mask != 8'hff;
  endfunction

  function automatic int amo_offset(logic [7:0] mask);
    return (mask == 8'hf0) ? 4 : 0;
  endfunction

  function automatic bit amo_mask_legal(logic [7:0] mask);
    return mask inside {8'hff, 8'h0f, 8'hf0};
  endfunction

  // New memory value of the operated bytes, at the low end
  function automatic word_t amo_result(amo_op_e op, word_t old, word_t operand, bit word32);
    word_t result;
    longint signed old_s;
    longint signed operand_s;
    longint unsigned old_u;
    longint unsigned operand_u;
    if (word32) begin
      old_s = longint'(signed'(old[31:0]));
      operand_s = longint'(signed'(operand[31:0]));
      old_u = {32'h0, old[31:0]};
      operand_u = {32'h0, operand[31:0]};
    end else begin
      old_s = signed'(old);
      operand_s = signed'(operand);
      old_u = old;
      operand_u = operand;
    end
    case (op)
      AMO_SWAP: result = operand;
      AMO_ADD:  result = old + operand;
      AMO_XOR:  result = old ^ operand;
      AMO_AND:  result = old & operand;
      AMO_OR:   result = old | operand;
      AMO_MIN:  result = (old_s < operand_s) ? old : operand;
      AMO_MAX:  result = (old_s > operand_s) ? old : operand;
      AMO_MINU: result = (old_u < operand_u) ? old : operand;
      AMO_MAXU: result = (old_u > operand_u) ? old : operand;
      default:  result = 'x;
    endcase
    if (word32) result = {32'h0, result[31:0]};
    return result;
  endfunction

  // The old value as the core sees it: a word is sign-extended to 64 bits
  function automatic word_t amo_old_value(word_t memory_word, logic [7:0] mask);
    if (!amo_is_word(mask)) return memory_word;
    return extract(memory_word, amo_offset(mask), SIZE_W, 1'b1);
  endfunction

  // Memory word after the operation, the other half of a word atomic unchanged
  function automatic word_t amo_new_word(amo_op_e op, word_t memory_word, word_t data,
                                         logic [7:0] mask);
    word_t old;
    word_t operand;
    word_t result;
    int offset;
    offset = amo_offset(mask);
    old = memory_word >> (8 * offset);
    operand = data >> (8 * offset);
    result = amo_result(op, old, operand, amo_is_word(mask));
    return merge_bytes(memory_word, result << (8 * offset), mask);
  endfunction

  function automatic bit op_is_cbo(st_op_e op);
    return op inside {ST_OP_CBO_CLEAN, ST_OP_CBO_FLUSH, ST_OP_CBO_INVAL, ST_OP_CBO_ZERO};
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the sequencer's operations, in store order
  // ---------------------------------------------------------------------------

  typedef enum int {
    SC_MUST_PASS,
    SC_MUST_FAIL,
    SC_EITHER
  } sc_expect_e;

  typedef struct {
    int       cache;
    longint   seq;
    st_item_t item;
    longint   accept;
    longint   first;  // acceptance of the request's first attempt that the cache took
    bit       illegal;
    int       writes[$];  // the golden model's in-flight handles, one a word
  } seq_op_t;

  typedef struct {
    bit     valid;
    paddr_t addr;
    longint accept;  // the LR's acceptance and answer
    longint answer;
  } resv_t;

  // Link events that bound the answers, kept by the home model
  longint fill_done_at[MAX_CACHES][longint];  // second beat of the line's last Data response
  longint cmo_ack_at[MAX_CACHES][longint];  // the line's last CmoAck
  longint cmo_retire_at[MAX_CACHES][longint];  // earliest watchdog retirement of the line's CMO
  bit cmo_err_line[longint];  // the next CMO of these lines is answered with error
  word_t snoop_data[MAX_CACHES][longint];  // last snoop data per word, X without data

  localparam int SEQ_ANSWER_BOUND = 160;
  localparam int CMO_ANSWER_BOUND = 16;
  localparam int WD_OFFER_BOUND = 57;

  class mdl_tb_amo_ref;
    seq_op_t ops[int];
    int next_handle;
    resv_t resv[MAX_CACHES];
    bit cmo_failed[longint];  // key: line * MAX_CACHES + cache, a CmoAck with error
    sc_expect_e sc_expected[MAX_CACHES];
    longint first_taken[MAX_CACHES][longint];  // key: seq, until an answer other than RETRY
    longint open_fill[longint];  // key: line * MAX_CACHES + cache, the grant of an open state

    // Set by a test that fills the MSHR file in the reclaim mode, where a demand
    // with no entry to take or reclaim sends an untracked read and waits in the
    // retry queue. An LR whose READ_UNIQUE went out that way finds the line in E
    // when its fill was installed before it came back, and leaves it clean. The
    // bench cannot tell such a read from a tracked one, so every fetched line's
    // state stays open then.
    bit untracked_demands;

    // Set by a test whose write-back buffer can never fill, so that no fill
    // waits for a slot and a write-back in flight excuses no late answer
    bit slots_never_full;

    // Counts for the tests
    int sc_passed;
    int sc_failed;

    function automatic int accepted(int cache, longint seq, st_item_t item, longint now);
      seq_op_t op;
      op.cache = cache;
      op.seq = seq;
      op.item = item;
      op.accept = now;
      op.first = first_taken[cache].exists(seq) ? first_taken[cache][seq] : now;
      op.illegal = item.op inside {ST_OP_AMO, ST_OP_LR, ST_OP_SC} && !amo_mask_legal(item.mask) ||
          item.op == ST_OP_AMO && int'(item.amo) > int'(AMO_MAXU);
      case (item.op)
        ST_OP_AMO, ST_OP_SC:
        op.writes.push_back(refm.store_accepted(cache, seq, item.paddr, item.data, item.mask, now));
        ST_OP_CBO_ZERO: begin
          for (int w = 0; w < WORDS_PER_LINE; w++)
          op.writes.push_back(refm.store_accepted(
                              cache, seq, line_base(item.paddr) | paddr_t'(8 * w), '0, 8'hff, now));
        end
        default: ;
      endcase
      next_handle++;
      ops[next_handle] = op;
      return next_handle;
    endfunction

    function automatic paddr_t line_base(paddr_t addr);
      return {addr[PA_W-1:LINE_OFF_W], {LINE_OFF_W{1'b0}}};
    endfunction

    // A resend overtakes the earlier attempt, and a RETRY has no effect
    function automatic void dropped(int handle);
      if (!ops.exists(handle)) return;
      foreach (ops[handle].writes[i]) refm.store_dropped(ops[handle].writes[i]);
      ops.delete(handle);
    endfunction

    function automatic void answered(int handle, status_e status, word_t data, longint now);
      seq_op_t op;
      if (!ops.exists(handle)) return;
      op = ops[handle];
      if (op.item.op == ST_OP_SC) sc_expected[op.cache] = sc_expectation(op);
      if (op.item.op inside {ST_OP_LR, ST_OP_SC} && !(status == STATUS_RETRY && now == op.accept + 5))
        resv[op.cache].valid = 1'b0;
      // An attempt answered RETRY in t+5 was not taken and had no effect. One
      // answered RETRY later may have left a read or a wait for a fill behind.
      if (status != STATUS_RETRY) begin
        answer_time(op, now);
        first_taken[op.cache].delete(op.seq);
      end else if (now != op.accept + 5 && !first_taken[op.cache].exists(op.seq)) begin
        first_taken[op.cache][op.seq] = op.accept;
      end
      case (status)
        STATUS_DONE: begin
          checks++;
          if (op.illegal)
            tb_error($sformatf(
                     "cache %0d illegal %s (mask %h, amo %0d) answered DONE",
                     op.cache,
                     op.item.op.name(),
                     op.item.mask,
                     op.item.amo
                     ));
          else
            case (op.item.op)
              ST_OP_AMO: amo_performed(op, data, now);
              ST_OP_LR:  lr_performed(op, data, now);
              ST_OP_SC:  sc_performed(op, data, now);
              default:   cbo_performed(op, now);
            endcase
          foreach (op.writes[i]) refm.store_dropped(op.writes[i]);
          ops.delete(handle);
        end
        STATUS_RETRY: begin
          dropped(handle);
        end
        STATUS_ERROR: begin
          checks++;
          if (!error_allowed(op, now))
            tb_error($sformatf(
                     "cache %0d %s addr %h answered ERROR without an error response or poison",
                     op.cache,
                     op.item.op.name(),
                     op.item.paddr
                     ));
          if (op.item.op inside {ST_OP_AMO, ST_OP_LR}) fetched_unwritten(op);
          dropped(handle);
        end
        default: begin
          tb_error($sformatf(
                   "cache %0d %s addr %h answered %s",
                   op.cache,
                   op.item.op.name(),
                   op.item.paddr,
                   status.name()
                   ));
          dropped(handle);
        end
      endcase
    endfunction

    function automatic bit error_allowed(seq_op_t op, longint now);
      longint line;
      line = line_key(op.item.paddr);
      if (op.illegal) return 1'b1;
      if (refm.error_between(line, op.cache, op.accept, now)) return 1'b1;
      if (cmo_failed.exists(line * MAX_CACHES + op.cache)) begin
        cmo_failed.delete(line * MAX_CACHES + op.cache);
        return op_is_cbo(op.item.op) && op.item.op != ST_OP_CBO_ZERO;
      end
      if (op.item.op inside {ST_OP_AMO, ST_OP_LR, ST_OP_SC}) begin
        version_t ver;
        ver = refm.current(word_index(op.item.paddr));
        // A failing SC reads no word
        if (op.item.op == ST_OP_SC && sc_expected[op.cache] == SC_MUST_FAIL) return 1'b0;
        return ver.poison;
      end
      return 1'b0;
    endfunction

    // Answers come from t+6, and within the bounds of the specification after
    // the line is held, its fill arrived or its CmoAck arrived
    function automatic void answer_time(seq_op_t op, longint now);
      longint line;
      longint from;
      line = line_key(op.item.paddr);
      checks++;
      if (op_is_cbo(op.item.op) && op.item.op != ST_OP_CBO_ZERO) begin
        from = cmo_ack_at[op.cache].exists(line) ? cmo_ack_at[op.cache][line] : -1;
        // A retirement stands in for the CmoAck
        if (from < op.accept && cmo_retire_at[op.cache].exists(line) &&
            cmo_retire_at[op.cache][line] >= op.accept) begin
          from = cmo_retire_at[op.cache][line];
          if (now < from || now > from + WD_OFFER_BOUND + CMO_ANSWER_BOUND)
            tb_error($sformatf(
                     "cache %0d %s line %h answered in %0d, retirement due from %0d to %0d",
                     op.cache,
                     op.item.op.name(),
                     line,
                     now,
                     from,
                     from + WD_OFFER_BOUND
                     ));
          return;
        end
        if (from < op.accept) begin
          tb_error($sformatf(
                   "cache %0d %s line %h answered in %0d without a CmoAck",
                   op.cache,
                   op.item.op.name(),
                   line,
                   now
                   ));
        end else if (now > from + CMO_ANSWER_BOUND)
          tb_error($sformatf(
                   "cache %0d %s line %h answered %0d cycles after its CmoAck, bound %0d",
                   op.cache,
                   op.item.op.name(),
                   line,
                   now - from,
                   CMO_ANSWER_BOUND
                   ));
        return;
      end
      if (now < op.accept + 6) begin
        tb_error($sformatf(
                 "cache %0d %s addr %h answered %0d cycles after acceptance, before t+6",
                 op.cache,
                 op.item.op.name(),
                 op.item.paddr,
                 now - op.accept
                 ));
        return;
      end
      from = op.accept;
      if (fill_done_at[op.cache].exists(line) && fill_done_at[op.cache][line] >= op.accept)
        from = fill_done_at[op.cache][line];
      if (now > from + SEQ_ANSWER_BOUND &&
          (slots_never_full || !writeback_sent(op.cache, op.accept, now)))
        tb_error($sformatf(
                 "cache %0d %s addr %h answered %0d cycles after acceptance or its fill, bound %0d",
                 op.cache,
                 op.item.op.name(),
                 op.item.paddr,
                 now - from,
                 SEQ_ANSWER_BOUND
                 ));
    endfunction

    function automatic bit writeback_sent(int cache, longint since, longint last);
      foreach (req_log[i]) begin
        if (req_log[i].cache == cache && req_log[i].at >= since && req_log[i].at <= last &&
            req_log[i].op == REQ_WRITE_BACK)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic void need_ownership(seq_op_t op);
      checks++;
      if (refm.dir_get(line_key(op.item.paddr), op.cache) != DIR_E)
        tb_error($sformatf(
                 "cache %0d performed %s on line %h without ownership (home: %0d)",
                 op.cache,
                 op.item.op.name(),
                 line_key(
                     op.item.paddr
                 ),
                 refm.dir_get(
                     line_key(op.item.paddr), op.cache
                 )
                 ));
    endfunction

    // A snoop may take the line after the new value is written and before the
    // answer, so the write is checked against the ownership it had then
    function automatic void write_owned(seq_op_t op, int handle, longint now);
      longint line;
      dir_e   held;
      line = line_key(op.item.paddr);
      held = refm.dir_get(line, op.cache);
      if (held == DIR_E || !snooped_owner(op.cache, line, op.accept, now)) begin
        refm.store_done(handle, now);
        return;
      end
      refm.dir_set(line, op.cache, DIR_E);
      refm.store_done(handle, now);
      refm.dir_set(line, op.cache, held);
      refm.set_clean(line, op.cache);
    endfunction

    function automatic bit snooped_owner(int cache, longint line, longint since, longint last);
      foreach (snp_log[i]) begin
        if (snp_log[i].cache == cache && snp_log[i].line == line && snp_log[i].held == DIR_E &&
            snp_log[i].has_data && snp_log[i].done >= since && snp_log[i].done <= last)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // AMO: the old value is the word as the older stores left it, and the new
    // value is written in its place
    function automatic void amo_performed(seq_op_t op, word_t data, longint now);
      version_t ver;
      int handle;
      ver = refm.current(word_index(op.item.paddr));
      checks++;
      if (ver.poison)
        tb_error($sformatf(
                 "cache %0d AMO %s addr %h answered DONE on a poisoned word",
                 op.cache,
                 op.item.amo.name(),
                 op.item.paddr
                 ));
      else if (data !== amo_old_value(ver.value, op.item.mask))
        tb_error($sformatf(
                 "cache %0d AMO %s addr %h mask %h operand %h: old value %h, model %h",
                 op.cache,
                 op.item.amo.name(),
                 op.item.paddr,
                 op.item.mask,
                 op.item.data,
                 data,
                 amo_old_value(
                     ver.value, op.item.mask
                 )
                 ));
      handle = op.writes[0];
      refm.inflight[handle].data = amo_new_word(op.item.amo, ver.value, op.item.data, op.item.mask);
      write_owned(op, handle, now);
    endfunction

    function automatic void lr_performed(seq_op_t op, word_t data, longint now);
      version_t ver;
      longint   line;
      ver = refm.current(word_index(op.item.paddr));
      need_ownership(op);
      checks++;
      if (data !== amo_old_value(ver.value, op.item.mask))
        tb_error($sformatf(
                 "cache %0d LR addr %h mask %h: value %h, model %h",
                 op.cache,
                 op.item.paddr,
                 op.item.mask,
                 data,
                 amo_old_value(
                     ver.value, op.item.mask
                 )
                 ));
      line = line_key(op.item.paddr);
      fetched(op, line);
      resv[op.cache].valid  = 1'b1;
      resv[op.cache].addr   = op.item.paddr;
      resv[op.cache].accept = op.accept;
      resv[op.cache].answer = now;
    endfunction

    // Whether an SC must succeed, must fail or may do either. A release of the
    // line between the LR's answer and the SC clears the reservation. One while
    // the LR or the SC is in flight may fall on either side of its pass.
    function automatic sc_expect_e sc_expectation(seq_op_t op);
      resv_t  r;
      longint line;
      longint released;
      r = resv[op.cache];
      line = line_key(op.item.paddr);
      if (!r.valid || line_key(r.addr) != line) return SC_MUST_FAIL;
      released = rel_log[op.cache].exists(line) ? rel_log[op.cache][line] : -1;
      if (released > r.answer && released < op.accept) return SC_MUST_FAIL;
      if (released >= r.accept) return SC_EITHER;
      return SC_MUST_PASS;
    endfunction

    function automatic void sc_performed(seq_op_t op, word_t data, longint now);
      sc_expect_e want;
      want = sc_expected[op.cache];
      checks++;
      if (data !== 64'd0 && data !== 64'd1) begin
        tb_error($sformatf(
                 "cache %0d SC addr %h: result %h, expected 0 or 1", op.cache, op.item.paddr, data
                 ));
        return;
      end
      if (want == SC_MUST_PASS && data != 0)
        tb_error($sformatf(
                 "cache %0d SC addr %h failed with its reservation intact", op.cache, op.item.paddr
                 ));
      if (want == SC_MUST_FAIL && data == 0)
        tb_error(
            $sformatf(
            "cache %0d SC addr %h succeeded without a valid reservation", op.cache, op.item.paddr));
      if (data == 0 && refm.current(word_index(op.item.paddr)).poison)
        tb_error($sformatf(
                 "cache %0d SC addr %h succeeded on a poisoned word", op.cache, op.item.paddr));
      if (data == 0) begin
        sc_passed++;
        write_owned(op, op.writes[0], now);
      end else begin
        sc_failed++;
      end
    endfunction

    // The home model checks that a CMO finds every older store at the home node.
    // A CBO.CLEAN leaves the line clean whatever state an LR left open.
    function automatic void cbo_performed(seq_op_t op, longint now);
      if (op.item.op == ST_OP_CBO_ZERO) foreach (op.writes[i]) write_owned(op, op.writes[i], now);
      if (op.item.op == ST_OP_CBO_CLEAN) open_fill.delete(line_key(op.item.paddr) * MAX_CACHES + op.cache);
    endfunction

    // Line state after an AMO, LR or CBO.ZERO. A request taken before the
    // second beat of the fill that serves it waits for that fill and installs
    // the line in M, whichever read the fill answers. One taken after the fill's
    // CompAck found its line held and leaves the state alone. In between, the
    // request's pass and the fill's pass meet in the cache in either order, so
    // the line may be M or as the fill installed it until a write-back, a
    // WRITE_CLEAN or a new grant settles it. An attempt that waited in the retry
    // queue and was then answered RETRY hands its read or its wait to the next,
    // so the first taken attempt counts.
    function automatic void fetched(seq_op_t op, longint line);
      longint grant;
      longint last_beat;
      grant = refm.grant_time(line, op.cache);
      last_beat = fill_done_at[op.cache].exists(line) ? fill_done_at[op.cache][line] : -1;
      if (grant < op.first && fill_acked(op.cache, line, grant, op.first)) return;
      if ((last_beat >= grant && last_beat < op.first) || untracked_demands)
        open_fill[line*MAX_CACHES+op.cache] = grant;
      else refm.dirty[line*MAX_CACHES+op.cache] = 1'b1;
    endfunction

    // A copy whose state the meeting of the request and the fill left open
    function automatic bit state_open(int cache, longint line);
      longint key;
      longint grant;
      key = line * MAX_CACHES + cache;
      grant = refm.grant_time(line, cache);
      if (!open_fill.exists(key) || open_fill[key] != grant || refm.dir_get(line, cache) != DIR_E)
        return 1'b0;
      foreach (req_log[i]) begin
        if (req_log[i].cache == cache && longint'(req_log[i].line) == line &&
            req_log[i].at > grant && req_log[i].op inside {REQ_WRITE_BACK, REQ_WRITE_CLEAN})
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function automatic bit fill_acked(int cache, longint line, longint grant, longint since);
      foreach (ack_log[i]) begin
        if (ack_log[i].cache == cache && ack_log[i].line == line && ack_log[i].beat0 >= grant &&
            ack_log[i].at < since)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // An AMO or LR answered ERROR on its word (poison, or an illegal request)
    // still left its line in the state of a performed request
    function automatic void fetched_unwritten(seq_op_t op);
      longint line;
      line = line_key(op.item.paddr);
      if (refm.dir_get(line, op.cache) == DIR_E) fetched(op, line);
    endfunction

    // A CBO.CLEAN in flight on the line, whose WRITE_CLEAN may answer snoops
    function automatic bit clean_outstanding(int cache, longint line);
      foreach (ops[h]) begin
        if (ops[h].cache == cache && ops[h].item.op == ST_OP_CBO_CLEAN && line_key(
                ops[h].item.paddr
            ) == line)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic void reset_sync();
      ops.delete();
      open_fill.delete();
      for (int c = 0; c < MAX_CACHES; c++) first_taken[c].delete();
      for (int c = 0; c < MAX_CACHES; c++) resv[c].valid = 1'b0;
    endfunction
  endclass

  mdl_tb_amo_ref amo_ref;

endpackage
