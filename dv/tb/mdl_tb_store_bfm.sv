// Store ports of one cache, driven as the core's TSO store buffer
module mdl_tb_store_bfm
  import mdl_pkg::*;
  import mdl_tb_pkg::*;
  import mdl_tb_amo_pkg::*;
#(
    parameter int CACHE = 0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    output logic     [NUM_ST_PORTS-1:0] st_req_valid,
    input  logic     [NUM_ST_PORTS-1:0] st_req_ready,
    output st_req_t  [NUM_ST_PORTS-1:0] st_req,
    input  logic     [NUM_ST_PORTS-1:0] st_resp_valid,
    input  st_resp_t [NUM_ST_PORTS-1:0] st_resp
);

  typedef enum int {
    SB_UNSENT,
    SB_SENT,
    SB_DONE
  } sb_state_e;

  // Store buffer entry, oldest first
  typedef struct {
    st_item_t  item;
    longint    seq;
    sb_state_e state;
    int        attempt_tag;
    int        handle;
    longint    accept;
    int        attempts;
  } sb_entry_t;

  // What a tag in flight stands for
  typedef struct {
    bit       busy;
    bit       rfo;
    longint   seq;
    st_item_t item;
    longint   accept;
  } tag_t;

  sb_entry_t sb                              [           $];
  tag_t      tags                            [NUM_ST_PORTS] [NUM_TAGS];
  longint    next_seq;
  longint    send_seq;  // next store to send
  bit        restart_due;
  longint    resend_at;
  bit        present                         [NUM_ST_PORTS];
  bit        holding                         [NUM_ST_PORTS];
  st_req_t   shown                           [NUM_ST_PORTS];
  bit        shown_rfo                       [NUM_ST_PORTS];
  longint    shown_seq                       [NUM_ST_PORTS];
  st_item_t  shown_item                      [NUM_ST_PORTS];
  int        next_tag                        [NUM_ST_PORTS];
  int        inflight;

  initial begin
    st_req_valid = '0;
    st_req = '0;
  end

  function automatic int sb_index(longint seq);
    if (sb.size() == 0) return -1;
    if (seq < sb[0].seq || seq > sb[sb.size()-1].seq) return -1;
    return int'(seq - sb[0].seq);
  endfunction

  function automatic int free_tag(int port);
    for (int i = 0; i < NUM_TAGS; i++) begin
      int tag;
      tag = (next_tag[port] + i) % NUM_TAGS;
      if (!tags[port][tag].busy) begin
        next_tag[port] = (tag + 1) % NUM_TAGS;
        return tag;
      end
    end
    return -1;
  endfunction

  // Drive. A store goes to a port only when that port is ready, in port order,
  // so that acceptance order is program order.
  always @(negedge clk) begin
    int idx;
    bit any_held;
    while (st_q[CACHE].size() > 0 && st_q[CACHE][0].not_before <= cycle) begin
      sb_entry_t entry;
      entry.item = st_q[CACHE].pop_front();
      entry.seq = next_seq++;
      entry.state = SB_UNSENT;
      entry.attempt_tag = -1;
      entry.handle = 0;
      entry.attempts = 0;
      sb.push_back(entry);
    end
    any_held = 1'b0;
    for (int p = 0; p < NUM_ST_PORTS; p++) begin
      present[p] = 1'b0;
      any_held |= holding[p];
    end
    if (rst_n) begin
      for (int p = 0; p < NUM_ST_PORTS; p++) begin
        int tag;
        // A held request stays as it was shown, and nothing younger goes
        // beside it, so that the ports still take requests in program order
        if (holding[p]) begin
          present[p] = 1'b1;
          continue;
        end
        if (!st_port_mask[p] || any_held) continue;
        if (p > 0 && present[p-1] && st_req_ready[p-1] !== 1'b1) continue;
        if ((st_req_ready[p] !== 1'b1 && !st_hold_valid) || chance(st_gap_pct)) continue;
        // Skip requests already finished, such as an atomic answered ERROR
        idx = sb_index(send_seq);
        while (idx >= 0 && sb[idx].state == SB_DONE) begin
          send_seq++;
          idx = sb_index(send_seq);
        end
        if (idx >= 0 && cycle >= resend_at && (p == 0 || !restart_due)) begin
          tag = free_tag(p);
          if (tag < 0) continue;
          shown[p] = '0;
          shown[p].tag = tag[ST_TAG_W-1:0];
          shown[p].op = sb[idx].item.op;
          shown[p].amo = sb[idx].item.amo;
          shown[p].paddr = sb[idx].item.paddr;
          shown[p].data = sb[idx].item.data;
          shown[p].mask = sb[idx].item.mask;
          shown[p].restart = restart_due && !st_drop_restart;
          if (restart_due) st_drop_restart = 1'b0;
          shown_rfo[p] = 1'b0;
          shown_seq[p] = send_seq;
          present[p] = 1'b1;
          restart_due = 1'b0;
          send_seq++;
        end else if (rfo_q[CACHE].size() > 0 && rfo_q[CACHE][0].not_before <= cycle) begin
          tag = free_tag(p);
          if (tag < 0) continue;
          shown_item[p] = rfo_q[CACHE].pop_front();
          shown[p] = '0;
          shown[p].tag = tag[ST_TAG_W-1:0];
          shown[p].op = ST_OP_RFO;
          shown[p].paddr = shown_item[p].paddr;
          shown_rfo[p] = 1'b1;
          present[p] = 1'b1;
        end
      end
    end
    for (int p = 0; p < NUM_ST_PORTS; p++) begin
      st_req_valid[p] <= present[p];
      st_req[p] <= shown[p];
    end
  end

  // Sample
  always @(posedge clk) begin
    if (!rst_n) begin
      abandon();
      for (int p = 0; p < NUM_ST_PORTS; p++) holding[p] = 1'b0;
    end else begin
      for (int p = 0; p < NUM_ST_PORTS; p++) begin
        if (st_resp_valid[p] === 1'b1) response(p, st_resp[p]);
        else if (st_resp_valid[p] !== 1'b0)
          tb_error($sformatf("cache %0d st_resp_valid[%0d] unknown", CACHE, p));
      end
      for (int p = 0; p < NUM_ST_PORTS; p++) begin
        holding[p] = 1'b0;
        if (st_req_valid[p] === 1'b1) begin
          if (st_req_ready[p] === 1'b1) accept(p);
          else if (st_hold_valid) holding[p] = 1'b1;
          else begin
            // Ready fell under a valid request; send it again in order
            if (!shown_rfo[p] && shown_seq[p] < send_seq) send_seq = shown_seq[p];
            if (shown_rfo[p]) rfo_q[CACHE].push_front(shown_item[p]);
            tb_error($sformatf("cache %0d st_req_ready[%0d] fell under a request", CACHE, p));
          end
        end
      end
      while (sb.size() > 0 && sb[0].state == SB_DONE) void'(sb.pop_front());
    end
    st_outstanding[CACHE] = inflight + sb.size() + rfo_q[CACHE].size() + st_q[CACHE].size();
  end

  // Hang report
  function automatic void report();
    int busy[NUM_ST_PORTS];
    for (int p = 0; p < NUM_ST_PORTS; p++) begin
      busy[p] = 0;
      for (int t = 0; t < NUM_TAGS; t++) if (tags[p][t].busy) busy[p]++;
    end
    $display(
        "  cache %0d store buffer: %0d entries, next seq %0d, send seq %0d, restart %0d, resend at %0d, in flight %0d, tags busy %0d %0d",
        CACHE, sb.size(), sb.size() > 0 ? sb[0].seq : -1, send_seq, restart_due, resend_at,
        inflight, busy[0], busy[1]);
  endfunction

  always @(posedge clk) if (report_now) report();

  // Reset drops everything in flight, and unsent stores stay queued
  function automatic void abandon();
    sb_entry_t keep[$];
    foreach (sb[i]) begin
      if (sb[i].state == SB_UNSENT && (sb[i].item.op == ST_OP_STORE || amo_ref != null)) begin
        keep.push_back(sb[i]);
      end
    end
    // Renumber what is kept, so that the buffer stays contiguous in sequence
    sb = keep;
    foreach (sb[i]) sb[i].seq = next_seq++;
    if (sb.size() > 0) send_seq = sb[0].seq;
    else send_seq = next_seq;
    for (int p = 0; p < NUM_ST_PORTS; p++) begin
      for (int t = 0; t < NUM_TAGS; t++) tags[p][t].busy = 1'b0;
    end
    foreach (sb[i]) sb[i].attempt_tag = -1;
    restart_due = 1'b0;
    inflight = 0;
  endfunction

  function automatic void accept(int port);
    tag_t rec;
    int   idx;
    rec.busy = 1'b1;
    rec.rfo = shown_rfo[port];
    rec.seq = shown_seq[port];
    rec.accept = cycle;
    rec.item = shown_rfo[port] ? shown_item[port] : rec.item;
    inflight++;
    if (!shown_rfo[port]) begin
      idx = sb_index(shown_seq[port]);
      rec.item = sb[idx].item;
      // A resend overtakes the answer of its earlier attempt
      if (sb[idx].state == SB_SENT) drop(sb[idx]);
      sb[idx].state = SB_SENT;
      sb[idx].attempt_tag = port * NUM_TAGS + int'(shown[port].tag);
      sb[idx].accept = cycle;
      sb[idx].attempts++;
      if (sb[idx].item.op == ST_OP_STORE)
        sb[idx].handle = refm.store_accepted(
            CACHE, sb[idx].seq, sb[idx].item.paddr, sb[idx].item.data, sb[idx].item.mask, cycle
        );
      else if (amo_ref != null)
        sb[idx].handle = amo_ref.accepted(CACHE, sb[idx].seq, sb[idx].item, cycle);
    end
    tags[port][shown[port].tag] = rec;
    tb_info($sformatf(
            "cache %0d store port %0d accepted tag %0d %s seq %0d addr %h data %h mask %h restart %0d",
            CACHE,
            port,
            shown[port].tag,
            rec.rfo ? "RFO" : rec.item.op.name(),
            rec.seq,
            rec.item.paddr,
            rec.item.data,
            rec.item.mask,
            shown[port].restart
            ));
  endfunction

  function automatic void drop(sb_entry_t entry);
    if (entry.item.op == ST_OP_STORE) refm.store_dropped(entry.handle);
    else if (amo_ref != null) amo_ref.dropped(entry.handle);
  endfunction

  function automatic void log_store(tag_t rec, int port, status_e status, int attempts,
                                    word_t data = '0);
    st_log_t done;
    done.id = rec.item.id;
    done.cache = CACHE;
    done.port = port;
    done.op = rec.rfo ? ST_OP_RFO : rec.item.op;
    done.paddr = rec.item.paddr;
    done.accept = rec.accept;
    done.resp = cycle;
    done.status = status;
    done.attempts = attempts;
    done.data = data;
    st_log[rec.item.id] = done;
  endfunction

  // A retried op is resent, and the oldest retried one restarts the stream
  function automatic void retried(int idx, tag_t rec);
    sb[idx].state = SB_UNSENT;
    stores_retried++;
    if (rec.seq < send_seq) begin
      send_seq = rec.seq;
      restart_due = 1'b1;
      resend_at = cycle + 1 + urand(st_resend_delay_max + 1);
    end
  endfunction

  function automatic void response(int port, st_resp_t resp);
    tag_t rec;
    int   idx;
    if (resp.status != STATUS_RETRY) last_progress = cycle;
    if (!tags[port][resp.tag].busy) begin
      tb_error($sformatf(
               "cache %0d store port %0d: response %s with tag %0d that has no request",
               CACHE,
               port,
               resp.status.name(),
               resp.tag
               ));
      return;
    end
    rec = tags[port][resp.tag];
    tags[port][resp.tag].busy = 1'b0;
    tb_info($sformatf(
            "cache %0d store port %0d answered tag %0d %s seq %0d %s",
            CACHE,
            port,
            resp.tag,
            rec.rfo ? "RFO" : rec.item.op.name(),
            rec.seq,
            resp.status.name()
            ));
    inflight--;

    if (rec.rfo) begin
      tb_check(resp.status == STATUS_DONE && cycle == rec.accept + 5, $sformatf(
               "cache %0d RFO id %0d: %s after %0d cycles, expected DONE after 5",
               CACHE,
               rec.item.id,
               resp.status.name(),
               cycle - rec.accept
               ));
      log_store(rec, port, resp.status, 1);
      return;
    end

    idx = sb_index(rec.seq);
    if (idx < 0 || sb[idx].attempt_tag != port * NUM_TAGS + int'(resp.tag)) begin
      // Answer to an attempt that was already superseded by a resend
      if (resp.status == STATUS_DONE)
        tb_error($sformatf("cache %0d store seq %0d: stale attempt answered DONE", CACHE, rec.seq));
      return;
    end
    sb[idx].attempt_tag = -1;

    if (sb[idx].item.op != ST_OP_STORE && amo_ref != null) begin
      sequenced(idx, rec, port, resp);
      return;
    end

    if (sb[idx].item.op != ST_OP_STORE) begin
      // Without the sequencer's model, atomics and CBOs must be answered ERROR
      tb_check(resp.status == STATUS_ERROR, $sformatf(
               "cache %0d %s id %0d: %s, expected ERROR",
               CACHE,
               sb[idx].item.op.name(),
               sb[idx].item.id,
               resp.status.name()
               ));
      sb[idx].state = SB_DONE;
      log_store(rec, port, resp.status, sb[idx].attempts);
      return;
    end

    case (resp.status)
      STATUS_DONE: begin
        for (int i = 0; i < idx; i++) begin
          if (sb[i].state != SB_DONE && (sb[i].item.op == ST_OP_STORE || amo_ref != null))
            tb_error($sformatf(
                     "cache %0d store seq %0d (addr %h) answered DONE before older store seq %0d (addr %h)",
                     CACHE,
                     rec.seq,
                     sb[idx].item.paddr,
                     sb[i].seq,
                     sb[i].item.paddr
                     ));
        end
        refm.store_done(sb[idx].handle, cycle);
        sb[idx].state = SB_DONE;
        stores_done++;
        log_store(rec, port, resp.status, sb[idx].attempts);
      end
      STATUS_RETRY: begin
        if (cycle != rec.accept + 5) store_late_retries[sb[idx].item.id]++;
        drop(sb[idx]);
        retried(idx, rec);
      end
      STATUS_ERROR: begin
        tb_check(refm.error_between(line_key(sb[idx].item.paddr), CACHE, rec.accept, cycle),
                 $sformatf(
                 "cache %0d store seq %0d (addr %h) answered ERROR without an error response",
                 CACHE,
                 rec.seq,
                 sb[idx].item.paddr
                 ));
        refm.store_dropped(sb[idx].handle);
        sb[idx].state = SB_DONE;
        log_store(rec, port, resp.status, sb[idx].attempts);
      end
      default: begin
        tb_error($sformatf(
                 "cache %0d store id %0d: status %s", CACHE, sb[idx].item.id, resp.status.name()));
        refm.store_dropped(sb[idx].handle);
        sb[idx].state = SB_DONE;
      end
    endcase
  endfunction

  // Atomics, LR, SC and CBOs keep store order and are checked by their model
  function automatic void sequenced(int idx, tag_t rec, int port, st_resp_t resp);
    if (resp.status != STATUS_RETRY) begin
      for (int i = 0; i < idx; i++) begin
        if (sb[i].state != SB_DONE)
          tb_error($sformatf(
                   "cache %0d %s seq %0d answered %s before older %s seq %0d",
                   CACHE,
                   sb[idx].item.op.name(),
                   rec.seq,
                   resp.status.name(),
                   sb[i].item.op.name(),
                   sb[i].seq
                   ));
      end
    end
    amo_ref.answered(sb[idx].handle, resp.status, resp.data, cycle);
    if (resp.status == STATUS_RETRY) begin
      if (cycle != rec.accept + 5) store_late_retries[sb[idx].item.id]++;
      retried(idx, rec);
      return;
    end
    sb[idx].state = SB_DONE;
    stores_done++;
    log_store(rec, port, resp.status, sb[idx].attempts, resp.data);
  endfunction

endmodule
