-- Coherence protocol of the cache and its home node at message level

const
  NUM_CACHES: 2;
  NUM_LINES: 1;
  -- What a run covers. The Makefile also runs the model as protocol-misses,
  -- with every miss outcome on and the ordered requests off, and as
  -- protocol-edges, where they meet (below).
  ORDERED_OPS: true;
  MISS_OUTCOMES: false;
  -- Untracked reads, READ_L2, the retry queue, and prefetches and RFOs
  UNTRACKED_READS: MISS_OUTCOMES;
  L2_READS: MISS_OUTCOMES;
  RETRY_QUEUE: MISS_OUTCOMES;
  PREFETCHES: MISS_OUTCOMES;
  -- The home node may answer any read or CMO with an error. An error answer
  -- to a read leaves the cache unrecorded, so the cache drops an S copy it
  -- still holds (home node obligation 12).
  ERROR_ANSWERS: true;
  -- protocol-edges adds CBO.ZERO, the illegal AMO, LR and SC forms and RETRY
  -- answers to requests back from the retry queue. To fit, only the line
  -- requests of AMO, LR and CBO.ZERO use the retry queue, prefetches and RFOs
  -- take no entry, and there is no CBO.CLEAN, no CBO.INVAL (the same as
  -- CBO.FLUSH here), no snoop of a cache that is not a recorded holder and no
  -- error answer to a CMO.
  EDGES: false;
  DEMAND_RETRIES: !EDGES;
  PREFETCH_ENTRIES: !EDGES;
  CBO_CLEAN: !EDGES;
  CBO_INVAL: !EDGES;
  BROADCAST: !EDGES;
  CMO_ERRORS: ERROR_ANSWERS & !EDGES;
  CBO_ZERO: EDGES;
  ILLEGAL_FORMS: EDGES;
  RETRY_ANSWERS: EDGES;

type
  Cache: scalarset(NUM_CACHES);
  Line: scalarset(NUM_LINES);
  Value: 0..1;

  LineState: enum { I, S, E, M };

  -- Outstanding read of a line, by the owner of its ID
  Outstanding: enum { NONE, TRACKED, UNTRACKED, L2_ONLY };

  Mshr: record
    valid: boolean;
    demand: boolean;
    unique: boolean;
    loads: boolean;
    store: boolean;
  end;

  RetryEntry: record
    load: boolean;
    store: boolean;
    issued: boolean;
  end;

  -- WAITING: not sent. SENT: header sent. SNOOPED: sent, data taken by a snoop.
  WriteBack: enum { WB_NONE, WB_WAITING, WB_SENT, WB_SNOOPED };

  ReqOp: enum { READ_SHARED, READ_UNIQUE, READ_L2, WRITE_BACK, WRITE_CLEAN,
                CLEAN_SHARED, CLEAN_INV, MAKE_INV };
  RspOp: enum { DATA, WB_ACK, CMO_ACK, L2_ACK };

  -- Ordered requests other than a STORE, one at a time per cache
  OrderedOp: enum { OP_NONE, OP_AMO, OP_LR, OP_CLEAN, OP_FLUSH, OP_INVAL };

  -- What the write pass of an AMO or LR turns out to be
  OpForm: enum { FORM_LEGAL, FORM_ILLEGAL, FORM_ZERO };

  -- LINE: waits for its line as the pending store miss. LOCKED: line held and
  -- locked until the write pass. READS: a CBO waits for the line's reads.
  -- DRAIN: CBO pass done, waits for the line's write-back. CMO_SENT: waits
  -- for the CmoAck.
  SeqPhase: enum { SEQ_LINE, SEQ_LOCKED, SEQ_READS, SEQ_DRAIN, SEQ_CMO_SENT };

  Sequencer: record
    op: OrderedOp;
    phase: SeqPhase;
    line: Line;
  end;

  -- undisturbed: no other cache has written the line since the LR
  Reservation: record
    valid: boolean;
    line: Line;
    undisturbed: boolean;
  end;

  Request: record
    valid: boolean;
    op: ReqOp;
    data: Value;
  end;

  Response: record
    valid: boolean;
    op: RspOp;
    unique: boolean;
    failed: boolean;
    data: Value;
  end;

  Snoop: record
    valid: boolean;
    unique: boolean;
  end;

  SnoopResponse: record
    valid: boolean;
    shared: boolean;
    has_data: boolean;
    data: Value;
  end;

  Directory: enum { D_I, D_S, D_OWNER };
  HomePhase: enum { H_IDLE, H_SNOOP, H_ACK };

  Home: record
    memory: Value;
    dir: array [Cache] of Directory;
    phase: HomePhase;
    requester: Cache;
    op: ReqOp;
    waiting: array [Cache] of boolean;
  end;

var
  state: array [Cache] of array [Line] of LineState;
  copy: array [Cache] of array [Line] of Value;
  mshr: array [Cache] of array [Line] of Mshr;
  outstanding: array [Cache] of array [Line] of Outstanding;
  retry: array [Cache] of array [Line] of RetryEntry;
  wb: array [Cache] of array [Line] of WriteBack;
  wb_data: array [Cache] of array [Line] of Value;
  wb_clean: array [Cache] of array [Line] of boolean;
  pending_store: array [Cache] of boolean;

  seq: array [Cache] of Sequencer;
  reservation: array [Cache] of Reservation;
  holdoff: array [Cache] of boolean;

  req: array [Cache] of array [Line] of Request;
  ack: array [Cache] of array [Line] of boolean;
  rsp: array [Cache] of array [Line] of Response;
  snp: array [Cache] of array [Line] of Snoop;
  srsp: array [Cache] of array [Line] of SnoopResponse;

  home: array [Line] of Home;

  -- Last value written to the line anywhere
  latest: array [Line] of Value;

-- Helpers

procedure send_request(c: Cache; l: Line; op: ReqOp);
begin
  if req[c][l].valid then
    error "second request for a line while one is outstanding";
  end;
  req[c][l].valid := true;
  req[c][l].op := op;
end;

procedure free_mshr(c: Cache; l: Line);
begin
  mshr[c][l].valid := false;
  undefine mshr[c][l].demand;
  undefine mshr[c][l].unique;
  undefine mshr[c][l].loads;
  undefine mshr[c][l].store;
end;

procedure set_invalid(c: Cache; l: Line);
begin
  state[c][l] := I;
  undefine copy[c][l];
end;

function locked(c: Cache; l: Line): boolean;
begin
  return seq[c].op != OP_NONE & seq[c].line = l & seq[c].phase = SEQ_LOCKED;
end;

function held_off(c: Cache; l: Line): boolean;
begin
  return holdoff[c] & reservation[c].valid & reservation[c].line = l;
end;

-- A CBO keeps reads of its line from being sent until its CmoAck
function cmo_hold(c: Cache; l: Line): boolean;
begin
  return (seq[c].op = OP_CLEAN | seq[c].op = OP_FLUSH | seq[c].op = OP_INVAL)
    & seq[c].line = l;
end;

procedure clear_reservation(c: Cache);
begin
  reservation[c].valid := false;
  undefine reservation[c].line;
  undefine reservation[c].undisturbed;
  holdoff[c] := false;
end;

-- An invalidation or a downgrade from E or M, given on rel_valid_o
procedure release(c: Cache; l: Line);
begin
  if reservation[c].valid & reservation[c].line = l then
    clear_reservation(c);
  end;
end;

procedure end_ordered(c: Cache);
begin
  seq[c].op := OP_NONE;
  undefine seq[c].phase;
  undefine seq[c].line;
end;

procedure clear_retry(c: Cache; l: Line);
begin
  if !retry[c][l].load & !retry[c][l].store then
    retry[c][l].issued := false;
  end;
end;

procedure check_value(c: Cache; l: Line; v: Value);
begin
  assert v = latest[l] "load returns a value other than the last write";
end;

procedure write_line(c: Cache; l: Line);
begin
  assert state[c][l] = E | state[c][l] = M "store performed without write permission";
  latest[l] := 1 - latest[l];
  state[c][l] := M;
  copy[c][l] := latest[l];
  for other: Cache do
    if other != c & reservation[other].valid & reservation[other].line = l then
      reservation[other].undisturbed := false;
    end;
  end;
end;

-- The pending store miss holds its line. An AMO or LR locks it for its
-- write pass instead.
procedure perform_store(c: Cache; l: Line);
begin
  if seq[c].op = OP_AMO | seq[c].op = OP_LR then
    assert seq[c].phase = SEQ_LINE & seq[c].line = l "line granted to an AMO that did not ask";
    assert state[c][l] = E | state[c][l] = M "AMO locks a line without write permission";
    seq[c].phase := SEQ_LOCKED;
  else
    write_line(c, l);
  end;
  pending_store[c] := false;
end;

procedure allocate(c: Cache; l: Line; demand: boolean; unique: boolean; loads: boolean; store: boolean);
begin
  mshr[c][l].valid := true;
  mshr[c][l].demand := demand;
  mshr[c][l].unique := unique;
  mshr[c][l].loads := loads;
  mshr[c][l].store := store;
end;

-- A demand that found no line and no entry. choice 0 takes an entry, 1 goes
-- to the retry queue with an untracked read, 2 with a READ_L2, 3 with nothing.
procedure demand_miss(c: Cache; l: Line; is_store: boolean; choice: 0..3; retried: boolean);
begin
  assert !mshr[c][l].valid "demand miss with a live entry";
  if choice = 0 then
    allocate(c, l, true, is_store, !is_store, is_store);
    if outstanding[c][l] = UNTRACKED then
      -- adopt the untracked read
      outstanding[c][l] := TRACKED;
    end;
    if is_store then
      retry[c][l].store := false;
    else
      retry[c][l].load := false;
    end;
    clear_retry(c, l);
  else
    if is_store then
      retry[c][l].store := true;
    else
      retry[c][l].load := true;
    end;
    if choice != 3 & !retried & !retry[c][l].issued & outstanding[c][l] = NONE & wb[c][l] = WB_NONE
       & !cmo_hold(c, l) then
      retry[c][l].issued := true;
      if choice = 1 then
        outstanding[c][l] := UNTRACKED;
        if is_store then
          send_request(c, l, READ_UNIQUE);
        else
          send_request(c, l, READ_SHARED);
        end;
      else
        outstanding[c][l] := L2_ONLY;
        send_request(c, l, READ_L2);
      end;
    end;
  end;
end;

procedure load(c: Cache; l: Line; choice: 0..3; retried: boolean);
begin
  if state[c][l] != I then
    check_value(c, l, copy[c][l]);
    if retried then
      retry[c][l].load := false;
      clear_retry(c, l);
    end;
  elsif mshr[c][l].valid then
    mshr[c][l].loads := true;
    mshr[c][l].demand := true;
    if retried then
      retry[c][l].load := false;
      clear_retry(c, l);
    end;
  else
    demand_miss(c, l, false, choice, retried);
  end;
end;

procedure store(c: Cache; l: Line; choice: 0..3; retried: boolean);
begin
  if state[c][l] = E | state[c][l] = M then
    perform_store(c, l);
    if retried then
      retry[c][l].store := false;
      clear_retry(c, l);
    end;
  elsif mshr[c][l].valid then
    mshr[c][l].store := true;
    mshr[c][l].demand := true;
    if retried then
      retry[c][l].store := false;
      clear_retry(c, l);
    end;
  else
    demand_miss(c, l, true, choice, retried);
  end;
end;

-- Outcomes of a demand that this run allows. A hit or a merge gives the
-- same state for every choice, so it takes only choice 0.
function demand_choice(c: Cache; l: Line; is_store: boolean; choice: 0..3): boolean;
begin
  if mshr[c][l].valid
     | (is_store ? (state[c][l] = E | state[c][l] = M) : state[c][l] != I) then
    return choice = 0;
  elsif choice = 0 then
    return true;
  elsif choice = 1 then
    return RETRY_QUEUE & UNTRACKED_READS;
  elsif choice = 2 then
    return RETRY_QUEUE & L2_READS;
  else
    return RETRY_QUEUE;
  end;
end;

-- Core operations

ruleset c: Cache; l: Line; choice: 0..3 do

  rule "load"
    !retry[c][l].load & demand_choice(c, l, false, choice) & (choice = 0 | DEMAND_RETRIES)
  ==>
  begin
    load(c, l, choice, false);
  end;

  rule "load from the retry queue"
    retry[c][l].load & (choice = 0 | choice = 3) & demand_choice(c, l, false, choice)
  ==>
  begin
    load(c, l, choice, true);
  end;

  -- While a store miss or another ordered request is pending, a new store is
  -- answered RETRY and does nothing
  rule "store"
    !pending_store[c] & seq[c].op = OP_NONE & demand_choice(c, l, true, choice)
    & (choice = 0 | DEMAND_RETRIES)
  ==>
  begin
    if state[c][l] != E & state[c][l] != M then
      pending_store[c] := true;
    end;
    store(c, l, choice, false);
  end;

  rule "store from the retry queue"
    retry[c][l].store & (choice = 0 | choice = 3) & demand_choice(c, l, true, choice)
  ==>
  begin
    store(c, l, choice, true);
  end;

  -- A STORE, or the line request of an AMO, LR or CBO.ZERO, back from the
  -- retry queue may meet a hazard. It is then answered RETRY and ends.
  rule "retried store answered RETRY"
    RETRY_ANSWERS & retry[c][l].store & choice = 0
  ==>
  begin
    assert pending_store[c] "store in the retry queue that is not the pending store miss";
    retry[c][l].store := false;
    clear_retry(c, l);
    pending_store[c] := false;
    if seq[c].op != OP_NONE then
      end_ordered(c);
    end;
  end;

  -- Prefetch (unique false) or RFO (unique true). choice 0 takes an entry,
  -- 1 sends an untracked read, 2 a READ_L2. A dropped one changes nothing.
  ruleset unique: boolean do
    rule "prefetch or RFO"
      PREFETCHES & !mshr[c][l].valid & outstanding[c][l] = NONE & wb[c][l] = WB_NONE
      & (unique ? (state[c][l] = I | state[c][l] = S) : state[c][l] = I)
      & ((choice = 0 & PREFETCH_ENTRIES) | (choice = 1 & UNTRACKED_READS & !cmo_hold(c, l))
         | (choice = 2 & L2_READS & !cmo_hold(c, l)))
    ==>
    begin
      switch choice
      case 0:
        allocate(c, l, false, unique, false, false);
      case 1:
        outstanding[c][l] := UNTRACKED;
        send_request(c, l, unique ? READ_UNIQUE : READ_SHARED);
      case 2:
        outstanding[c][l] := L2_ONLY;
        send_request(c, l, READ_L2);
      else
      end;
    end;
  end;

end;

-- Ordered requests other than a STORE

ruleset c: Cache; l: Line do

  -- An AMO or LR whose line is not held in E or M asks for it as a store miss
  ruleset op: OrderedOp; choice: 0..3 do
    rule "AMO or LR"
      ORDERED_OPS & (op = OP_AMO | op = OP_LR) & !pending_store[c] & seq[c].op = OP_NONE
      & demand_choice(c, l, true, choice)
    ==>
    begin
      holdoff[c] := false;
      if op = OP_LR then
        clear_reservation(c);
      end;
      seq[c].op := op;
      seq[c].line := l;
      if state[c][l] = E | state[c][l] = M then
        seq[c].phase := SEQ_LOCKED;
      else
        seq[c].phase := SEQ_LINE;
        pending_store[c] := true;
        store(c, l, choice, false);
      end;
    end;
  end;

  -- The read and write passes under the lock. LR_HOLDOFF may be zero.
  -- An illegal AMO or LR and a CBO.ZERO take the same steps as a legal AMO
  -- or LR up to here, so the form shows only now. An illegal form is
  -- answered ERROR and writes nothing, and CBO.ZERO reads nothing and
  -- writes the line.
  ruleset hold: boolean; form: OpForm do
    rule "write pass"
      locked(c, l)
      & (form = FORM_ILLEGAL -> ILLEGAL_FORMS)
      & (form = FORM_ZERO -> (CBO_ZERO & seq[c].op = OP_AMO))
      & (hold -> (seq[c].op = OP_LR & form = FORM_LEGAL))
    ==>
    begin
      assert state[c][l] = E | state[c][l] = M "locked line lost its write permission";
      if form = FORM_ZERO then
        write_line(c, l);
      elsif form = FORM_LEGAL then
        check_value(c, l, copy[c][l]);
        if seq[c].op = OP_AMO then
          write_line(c, l);
        else
          reservation[c].valid := true;
          reservation[c].line := l;
          reservation[c].undisturbed := true;
          holdoff[c] := hold;
        end;
      end;
      end_ordered(c);
    end;
  end;

  -- An illegal SC clears the reservation like any SC and writes nothing
  ruleset illegal: boolean do
    rule "SC"
      ORDERED_OPS & (illegal -> ILLEGAL_FORMS) & !pending_store[c] & seq[c].op = OP_NONE
    ==>
    begin
      if !illegal & reservation[c].valid & reservation[c].line = l
         & (state[c][l] = E | state[c][l] = M) then
        assert reservation[c].undisturbed "SC succeeds after another cache wrote the line";
        write_line(c, l);
      end;
      clear_reservation(c);
    end;
  end;

  rule "hold-off ends"
    holdoff[c]
  ==>
  begin
    holdoff[c] := false;
  end;

  ruleset op: OrderedOp do
    rule "CBO"
      ORDERED_OPS & ((op = OP_CLEAN & CBO_CLEAN) | op = OP_FLUSH | (op = OP_INVAL & CBO_INVAL))
      & !pending_store[c] & seq[c].op = OP_NONE
    ==>
    begin
      holdoff[c] := false;
      seq[c].op := op;
      seq[c].phase := SEQ_READS;
      seq[c].line := l;
    end;
  end;

  -- Once no read of the line is outstanding the CBO acts on the local copy
  rule "CBO pass"
    seq[c].op != OP_NONE & seq[c].line = l & seq[c].phase = SEQ_READS
    & outstanding[c][l] = NONE
  ==>
  begin
    if state[c][l] = M then
      assert wb[c][l] = WB_NONE "dirty line already in the write-back buffer";
      wb[c][l] := WB_WAITING;
      wb_data[c][l] := copy[c][l];
      wb_clean[c][l] := seq[c].op = OP_CLEAN;
    end;
    if seq[c].op = OP_CLEAN then
      if state[c][l] = M then
        state[c][l] := E;
      end;
    elsif state[c][l] != I then
      release(c, l);
      set_invalid(c, l);
    end;
    seq[c].phase := SEQ_DRAIN;
  end;

  rule "CBO sends its CMO"
    seq[c].op != OP_NONE & seq[c].line = l & seq[c].phase = SEQ_DRAIN
    & wb[c][l] = WB_NONE
  ==>
  begin
    switch seq[c].op
    case OP_CLEAN:
      send_request(c, l, CLEAN_SHARED);
    case OP_FLUSH:
      send_request(c, l, CLEAN_INV);
    else
      send_request(c, l, MAKE_INV);
    end;
    seq[c].phase := SEQ_CMO_SENT;
  end;

end;

-- Cache actions

ruleset c: Cache; l: Line do

  rule "entry sends its read"
    mshr[c][l].valid & outstanding[c][l] = NONE & wb[c][l] = WB_NONE & !cmo_hold(c, l)
  ==>
  begin
    outstanding[c][l] := TRACKED;
    if mshr[c][l].unique | mshr[c][l].store then
      send_request(c, l, READ_UNIQUE);
    else
      send_request(c, l, READ_SHARED);
    end;
  end;

  -- A demand takes a prefetch entry for another line. A sent prefetch goes on
  -- untracked, an unsent one is dropped. A beat already accepted makes the
  -- entry unreclaimable, which the model gets by taking fills in one step.
  rule "reclaim"
    mshr[c][l].valid & !mshr[c][l].demand
  ==>
  begin
    if outstanding[c][l] = TRACKED then
      outstanding[c][l] := UNTRACKED;
    end;
    free_mshr(c, l);
  end;

  -- Ways with a live entry and locked lines are never victims
  rule "evict"
    state[c][l] != I & !mshr[c][l].valid & !locked(c, l)
  ==>
  begin
    if state[c][l] = M then
      assert wb[c][l] = WB_NONE "second write-back of a line";
      wb[c][l] := WB_WAITING;
      wb_data[c][l] := copy[c][l];
      wb_clean[c][l] := false;
    end;
    release(c, l);
    set_invalid(c, l);
  end;

  rule "send write-back"
    wb[c][l] = WB_WAITING
  ==>
  begin
    assert outstanding[c][l] = NONE "write-back with a read outstanding";
    send_request(c, l, wb_clean[c][l] ? WRITE_CLEAN : WRITE_BACK);
    req[c][l].data := wb_data[c][l];
    wb[c][l] := WB_SENT;
  end;

  -- Fill pass. A snoop still queued for the line goes first.
  ruleset install: boolean do
    rule "data response"
      rsp[c][l].valid & rsp[c][l].op = DATA & !snp[c][l].valid
    ==>
    var v: Value;
        unique: boolean;
    begin
      if outstanding[c][l] != TRACKED & outstanding[c][l] != UNTRACKED then
        error "Data without an outstanding read";
      end;
      if ack[c][l] then
        error "Data while the previous CompAck is unsent";
      end;
      unique := rsp[c][l].unique;
      if rsp[c][l].failed then
        if outstanding[c][l] = TRACKED then
          if mshr[c][l].store then
            -- store, AMO or LR answered ERROR
            pending_store[c] := false;
            if seq[c].op != OP_NONE then
              end_ordered(c);
            end;
          end;
          free_mshr(c, l);
        end;
        if state[c][l] = S then
          release(c, l);
          set_invalid(c, l);
        end;
      else
        v := rsp[c][l].data;
        assert v = latest[l] "Data response older than the last write";
        if outstanding[c][l] = TRACKED then
          if state[c][l] = E | state[c][l] = M then
            error "tracked fill finds its line writable";
          end;
          if mshr[c][l].store & !unique then
            -- S grant for a store: install, acknowledge, then ask again
            if state[c][l] = I & install then
              state[c][l] := S;
              copy[c][l] := v;
            end;
            mshr[c][l].loads := false;
            mshr[c][l].unique := true;
          elsif mshr[c][l].store then
            -- an AMO or LR that fetched its line installs it in M
            state[c][l] := seq[c].op = OP_NONE ? E : M;
            copy[c][l] := v;
            perform_store(c, l);
            free_mshr(c, l);
          else
            -- loads are answered with v. A load fill with no clean way
            -- answers them without installing.
            if install | !mshr[c][l].loads then
              state[c][l] := unique ? E : S;
              copy[c][l] := v;
            end;
            free_mshr(c, l);
          end;
        else
          if mshr[c][l].valid then
            error "untracked fill meets a live entry";
          end;
          if state[c][l] = E | state[c][l] = M then
            error "untracked fill finds its line writable";
          end;
          if state[c][l] = S & unique then
            state[c][l] := E;
          elsif state[c][l] = I & install then
            state[c][l] := unique ? E : S;
            copy[c][l] := v;
          end;
        end;
      end;
      outstanding[c][l] := NONE;
      ack[c][l] := true;
      rsp[c][l].valid := false;
      undefine rsp[c][l].op;
      undefine rsp[c][l].unique;
      undefine rsp[c][l].failed;
      undefine rsp[c][l].data;
    end;
  end;

  rule "L2Ack"
    rsp[c][l].valid & rsp[c][l].op = L2_ACK
  ==>
  begin
    if outstanding[c][l] != L2_ONLY then
      error "L2Ack without a READ_L2";
    end;
    outstanding[c][l] := NONE;
    rsp[c][l].valid := false;
    undefine rsp[c][l].op;
    undefine rsp[c][l].failed;
  end;

  rule "WbAck"
    rsp[c][l].valid & rsp[c][l].op = WB_ACK
  ==>
  begin
    if wb[c][l] != WB_SENT & wb[c][l] != WB_SNOOPED then
      error "WbAck without a write-back";
    end;
    wb[c][l] := WB_NONE;
    undefine wb_data[c][l];
    undefine wb_clean[c][l];
    rsp[c][l].valid := false;
    undefine rsp[c][l].op;
    undefine rsp[c][l].failed;
  end;

  rule "CmoAck"
    rsp[c][l].valid & rsp[c][l].op = CMO_ACK
  ==>
  begin
    if seq[c].op = OP_NONE | seq[c].line != l | seq[c].phase != SEQ_CMO_SENT then
      error "CmoAck without a CMO";
    end;
    end_ordered(c);
    rsp[c][l].valid := false;
    undefine rsp[c][l].op;
    undefine rsp[c][l].failed;
  end;

  -- Snoop pass. A snoop to a locked or held-off line waits in the queue. A
  -- line is present and in the write-back buffer only with the WRITE_CLEAN
  -- of a CBO.CLEAN, and the data then come from the buffer.
  rule "snoop"
    snp[c][l].valid & !srsp[c][l].valid & !locked(c, l) & !held_off(c, l)
  ==>
  begin
    srsp[c][l].valid := true;
    srsp[c][l].shared := false;
    srsp[c][l].has_data := false;
    if state[c][l] != I then
      assert wb[c][l] = WB_NONE | wb_clean[c][l] "line both present and in the write-back buffer";
      if state[c][l] = M then
        assert wb[c][l] = WB_NONE "dirty line with a WRITE_CLEAN buffered";
        srsp[c][l].has_data := true;
        srsp[c][l].data := copy[c][l];
      end;
      if snp[c][l].unique then
        release(c, l);
        set_invalid(c, l);
      else
        if state[c][l] != S then
          release(c, l);
        end;
        state[c][l] := S;
        srsp[c][l].shared := true;
      end;
    end;
    if wb[c][l] = WB_WAITING then
      srsp[c][l].has_data := true;
      srsp[c][l].data := wb_data[c][l];
      wb[c][l] := WB_NONE;
      undefine wb_data[c][l];
      undefine wb_clean[c][l];
    elsif wb[c][l] = WB_SENT then
      srsp[c][l].has_data := true;
      srsp[c][l].data := wb_data[c][l];
      wb[c][l] := WB_SNOOPED;
    end;
    snp[c][l].valid := false;
    undefine snp[c][l].unique;
  end;

end;

-- Home node

procedure start_snoop(c: Cache; l: Line; unique: boolean);
begin
  if snp[c][l].valid then
    error "second snoop to a cache for one line";
  end;
  snp[c][l].valid := true;
  snp[c][l].unique := unique;
  home[l].waiting[c] := true;
end;

ruleset c: Cache; l: Line do

  -- A READ_UNIQUE may also snoop caches that are not recorded as holders
  ruleset broadcast: boolean; fail: boolean do
    rule "home takes a read"
      req[c][l].valid & (req[c][l].op = READ_SHARED | req[c][l].op = READ_UNIQUE)
      & home[l].phase = H_IDLE & !rsp[c][l].valid
      & (!fail | ERROR_ANSWERS) & !(fail & broadcast) & (broadcast -> BROADCAST)
    ==>
    begin
      home[l].requester := c;
      home[l].op := req[c][l].op;
      if fail then
        rsp[c][l].valid := true;
        rsp[c][l].op := DATA;
        rsp[c][l].failed := true;
        rsp[c][l].unique := false;
        home[l].dir[c] := D_I;
        home[l].phase := H_ACK;
      else
        home[l].phase := H_SNOOP;
        for other: Cache do
          if other != c then
            if home[l].op = READ_UNIQUE then
              if home[l].dir[other] != D_I | broadcast then
                start_snoop(other, l, true);
              end;
            elsif home[l].dir[other] = D_OWNER then
              start_snoop(other, l, false);
            end;
          end;
        end;
      end;
      req[c][l].valid := false;
      undefine req[c][l].op;
    end;
  end;

  rule "home takes a READ_L2"
    req[c][l].valid & req[c][l].op = READ_L2 & home[l].phase = H_IDLE & !rsp[c][l].valid
  ==>
  begin
    rsp[c][l].valid := true;
    rsp[c][l].op := L2_ACK;
    rsp[c][l].failed := false;
    req[c][l].valid := false;
    undefine req[c][l].op;
  end;

  -- WRITE_CLEAN keeps the owner, WRITE_BACK ends it. Either is discarded
  -- from a cache that is no longer the owner.
  rule "home takes a write-back"
    req[c][l].valid & (req[c][l].op = WRITE_BACK | req[c][l].op = WRITE_CLEAN)
    & home[l].phase = H_IDLE & !rsp[c][l].valid
  ==>
  begin
    if home[l].dir[c] = D_OWNER then
      home[l].memory := req[c][l].data;
      if req[c][l].op = WRITE_BACK then
        home[l].dir[c] := D_I;
      end;
    end;
    rsp[c][l].valid := true;
    rsp[c][l].op := WB_ACK;
    rsp[c][l].failed := false;
    req[c][l].valid := false;
    undefine req[c][l].op;
    undefine req[c][l].data;
  end;

  -- CLEAN_SHARED snoops an owner of another cache with SNP_SHARED, the others
  -- every other cache that may hold the line with SNP_UNIQUE. The issuing
  -- cache is not snooped. An error answer performs nothing.
  ruleset broadcast: boolean; fail: boolean do
    rule "home takes a CMO"
      req[c][l].valid
      & (req[c][l].op = CLEAN_SHARED | req[c][l].op = CLEAN_INV | req[c][l].op = MAKE_INV)
      & home[l].phase = H_IDLE & !rsp[c][l].valid
      & (!fail | CMO_ERRORS) & !(fail & broadcast)
      & (broadcast -> (BROADCAST & req[c][l].op != CLEAN_SHARED))
    ==>
    begin
      if fail then
        rsp[c][l].valid := true;
        rsp[c][l].op := CMO_ACK;
        rsp[c][l].failed := true;
      else
        home[l].requester := c;
        home[l].op := req[c][l].op;
        home[l].phase := H_SNOOP;
        for other: Cache do
          if other != c then
            if home[l].op = CLEAN_SHARED then
              if home[l].dir[other] = D_OWNER then
                start_snoop(other, l, false);
              end;
            elsif home[l].dir[other] != D_I | broadcast then
              start_snoop(other, l, true);
            end;
          end;
        end;
      end;
      req[c][l].valid := false;
      undefine req[c][l].op;
    end;
  end;

  rule "home takes a snoop response"
    srsp[c][l].valid
  ==>
  begin
    if home[l].phase != H_SNOOP | !home[l].waiting[c] then
      error "snoop response not expected";
    end;
    -- Snoop data count only from the recorded owner. A sent write-back
    -- answers a snoop with its data even after the home has taken it.
    if srsp[c][l].has_data & home[l].dir[c] = D_OWNER then
      home[l].memory := srsp[c][l].data;
    end;
    home[l].dir[c] := srsp[c][l].shared ? D_S : D_I;
    home[l].waiting[c] := false;
    srsp[c][l].valid := false;
    undefine srsp[c][l].shared;
    undefine srsp[c][l].has_data;
    undefine srsp[c][l].data;
  end;

  rule "home takes a CompAck"
    ack[c][l]
  ==>
  begin
    if home[l].phase != H_ACK | home[l].requester != c then
      error "CompAck not expected";
    end;
    home[l].phase := H_IDLE;
    undefine home[l].requester;
    undefine home[l].op;
    ack[c][l] := false;
  end;

end;

-- The CMO's snoops are done. No other cache holds the line dirty, or at all
-- after CLEAN_INV and MAKE_INV, and the home level holds the last write.
ruleset l: Line do
  rule "home sends a CmoAck"
    home[l].phase = H_SNOOP
    & (home[l].op = CLEAN_SHARED | home[l].op = CLEAN_INV | home[l].op = MAKE_INV)
    & !exists c: Cache do home[l].waiting[c] end
  ==>
  var c: Cache;
  begin
    c := home[l].requester;
    assert home[l].memory = latest[l] "CMO completes with the home level stale";
    for other: Cache do
      if home[l].op = CLEAN_SHARED then
        assert state[other][l] != M "CLEAN_SHARED completes with a dirty copy";
      else
        assert state[other][l] = I "CLEAN_INV or MAKE_INV completes with a copy left";
      end;
    end;
    if home[l].op != CLEAN_SHARED then
      home[l].dir[c] := D_I;
    end;
    rsp[c][l].valid := true;
    rsp[c][l].op := CMO_ACK;
    rsp[c][l].failed := false;
    home[l].phase := H_IDLE;
    undefine home[l].requester;
    undefine home[l].op;
  end;
end;

ruleset l: Line; exclusive: boolean do
  rule "home sends data"
    home[l].phase = H_SNOOP
    & (home[l].op = READ_SHARED | home[l].op = READ_UNIQUE)
    & !exists c: Cache do home[l].waiting[c] end
  ==>
  var c: Cache;
      unique: boolean;
  begin
    c := home[l].requester;
    unique := home[l].op = READ_UNIQUE
      | (exclusive & !exists other: Cache do other != c & home[l].dir[other] != D_I end);
    for other: Cache do
      if other != c & unique then
        assert home[l].dir[other] = D_I "E granted while another cache holds the line";
      end;
    end;
    rsp[c][l].valid := true;
    rsp[c][l].op := DATA;
    rsp[c][l].failed := false;
    rsp[c][l].unique := unique;
    rsp[c][l].data := home[l].memory;
    home[l].dir[c] := unique ? D_OWNER : D_S;
    home[l].phase := H_ACK;
  end;
end;

startstate
begin
  for c: Cache do
    pending_store[c] := false;
    end_ordered(c);
    clear_reservation(c);
    for l: Line do
      set_invalid(c, l);
      free_mshr(c, l);
      outstanding[c][l] := NONE;
      retry[c][l].load := false;
      retry[c][l].store := false;
      retry[c][l].issued := false;
      wb[c][l] := WB_NONE;
      undefine wb_data[c][l];
      undefine wb_clean[c][l];
      req[c][l].valid := false;
      undefine req[c][l].op;
      undefine req[c][l].data;
      ack[c][l] := false;
      rsp[c][l].valid := false;
      undefine rsp[c][l].op;
      undefine rsp[c][l].unique;
      undefine rsp[c][l].failed;
      undefine rsp[c][l].data;
      snp[c][l].valid := false;
      undefine snp[c][l].unique;
      srsp[c][l].valid := false;
      undefine srsp[c][l].shared;
      undefine srsp[c][l].has_data;
      undefine srsp[c][l].data;
    end;
  end;
  for l: Line do
    latest[l] := 0;
    home[l].memory := 0;
    for c: Cache do
      home[l].dir[c] := D_I;
      home[l].waiting[c] := false;
    end;
    home[l].phase := H_IDLE;
    undefine home[l].requester;
    undefine home[l].op;
  end;
end;

-- Properties

invariant "single writer"
  forall l: Line do
    forall a: Cache do
      (state[a][l] = E | state[a][l] = M)
      -> forall b: Cache do b = a | state[b][l] = I end
    end
  end;

invariant "every copy holds the last write"
  forall l: Line do
    forall c: Cache do
      state[c][l] != I -> copy[c][l] = latest[l]
    end
  end;

invariant "home records every writable copy"
  forall l: Line do
    forall c: Cache do
      (state[c][l] = E | state[c][l] = M) -> home[l].dir[c] = D_OWNER
    end
  end;

invariant "memory is current when no cache owns dirty data"
  forall l: Line do
    (forall c: Cache do
       state[c][l] != M & wb[c][l] = WB_NONE
       & !(srsp[c][l].valid & srsp[c][l].has_data)
     end)
    -> home[l].memory = latest[l]
  end;

-- An error answer on its way may have unrecorded an S copy already
invariant "home records every copy"
  forall l: Line do
    forall c: Cache do
      state[c][l] != I
      -> (home[l].dir[c] != D_I
          | (state[c][l] = S & rsp[c][l].valid & rsp[c][l].op = DATA & rsp[c][l].failed))
    end
  end;

invariant "a locked line is writable"
  forall l: Line do
    forall c: Cache do
      locked(c, l) -> (state[c][l] = E | state[c][l] = M)
    end
  end;

invariant "the reservation is on a present line"
  forall c: Cache do
    reservation[c].valid -> state[c][reservation[c].line] != I
  end;

invariant "a hold-off belongs to the reservation"
  forall c: Cache do
    holdoff[c] -> reservation[c].valid
  end;

-- Each scope must reach what it is run for. A cover that is never hit fails
-- the run.
cover "a CBO waits for an untracked read"
  !EDGES | exists c: Cache do
    seq[c].op = OP_FLUSH & seq[c].phase = SEQ_READS & outstanding[c][seq[c].line] = UNTRACKED
  end;

cover "a CBO waits for a READ_L2"
  !EDGES | exists c: Cache do
    seq[c].op = OP_FLUSH & seq[c].phase = SEQ_READS & outstanding[c][seq[c].line] = L2_ONLY
  end;

cover "an AMO's line request waits in the retry queue for its untracked read"
  !EDGES | exists c: Cache do
    seq[c].op = OP_AMO & retry[c][seq[c].line].store & outstanding[c][seq[c].line] = UNTRACKED
  end;

cover "an LR's line request waits in the retry queue for its READ_L2"
  !EDGES | exists c: Cache do
    seq[c].op = OP_LR & retry[c][seq[c].line].store & outstanding[c][seq[c].line] = L2_ONLY
  end;

cover "an untracked read is answered with an error"
  !(ERROR_ANSWERS & UNTRACKED_READS) | exists c: Cache do exists l: Line do
    rsp[c][l].valid & rsp[c][l].op = DATA & rsp[c][l].failed & outstanding[c][l] = UNTRACKED
  end end;

cover "an error answer meets an S copy"
  !ERROR_ANSWERS | exists c: Cache do exists l: Line do
    rsp[c][l].valid & rsp[c][l].op = DATA & rsp[c][l].failed & state[c][l] = S
  end end;

liveness "every transaction can finish"
  forall l: Line do
    home[l].phase = H_IDLE
    & forall c: Cache do
        !mshr[c][l].valid & outstanding[c][l] = NONE & wb[c][l] = WB_NONE
        & seq[c].op = OP_NONE & !holdoff[c] & !pending_store[c]
        & !retry[c][l].load & !retry[c][l].store
        & !req[c][l].valid & !rsp[c][l].valid & !ack[c][l]
        & !snp[c][l].valid & !srsp[c][l].valid
      end
  end;
