-- Coherence protocol of the cache and its home node at message level

const
  NUM_CACHES: 2;
  NUM_LINES: 1;
  MAX_ERRORS: 1;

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

  ReqOp: enum { READ_SHARED, READ_UNIQUE, READ_L2, WRITE_BACK };
  RspOp: enum { DATA, WB_ACK, L2_ACK };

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
    unique: boolean;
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
  pending_store: array [Cache] of boolean;

  req: array [Cache] of array [Line] of Request;
  ack: array [Cache] of array [Line] of boolean;
  rsp: array [Cache] of array [Line] of Response;
  snp: array [Cache] of array [Line] of Snoop;
  srsp: array [Cache] of array [Line] of SnoopResponse;

  home: array [Line] of Home;

  -- Last value written to the line anywhere
  latest: array [Line] of Value;
  errors: 0..MAX_ERRORS;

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

procedure perform_store(c: Cache; l: Line);
begin
  assert state[c][l] = E | state[c][l] = M "store performed without write permission";
  latest[l] := 1 - latest[l];
  state[c][l] := M;
  copy[c][l] := latest[l];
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
    if choice != 3 & !retried & !retry[c][l].issued & outstanding[c][l] = NONE & wb[c][l] = WB_NONE then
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

-- Core operations

ruleset c: Cache; l: Line; choice: 0..3 do

  rule "load"
    !retry[c][l].load
  ==>
  begin
    load(c, l, choice, false);
  end;

  rule "load from the retry queue"
    retry[c][l].load & (choice = 0 | choice = 3)
  ==>
  begin
    load(c, l, choice, true);
  end;

  -- While a store miss is pending, a new store is answered RETRY and does nothing
  rule "store"
    !pending_store[c]
  ==>
  begin
    if state[c][l] != E & state[c][l] != M then
      pending_store[c] := true;
    end;
    store(c, l, choice, false);
  end;

  rule "store from the retry queue"
    retry[c][l].store & (choice = 0 | choice = 3)
  ==>
  begin
    store(c, l, choice, true);
  end;

  -- Prefetch (unique false) or RFO (unique true). choice 0 takes an entry,
  -- 1 sends an untracked read, 2 a READ_L2, 3 drops it.
  ruleset unique: boolean do
    rule "prefetch or RFO"
      !mshr[c][l].valid & outstanding[c][l] = NONE & wb[c][l] = WB_NONE
      & (unique ? (state[c][l] = I | state[c][l] = S) : state[c][l] = I)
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

-- Cache actions

ruleset c: Cache; l: Line do

  rule "entry sends its read"
    mshr[c][l].valid & outstanding[c][l] = NONE & wb[c][l] = WB_NONE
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

  -- Ways with a live entry are never victims
  rule "evict"
    state[c][l] != I & !mshr[c][l].valid
  ==>
  begin
    if state[c][l] = M then
      assert wb[c][l] = WB_NONE "second write-back of a line";
      wb[c][l] := WB_WAITING;
      wb_data[c][l] := copy[c][l];
    end;
    set_invalid(c, l);
  end;

  rule "send write-back"
    wb[c][l] = WB_WAITING
  ==>
  begin
    assert outstanding[c][l] = NONE "write-back with a read outstanding";
    send_request(c, l, WRITE_BACK);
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
            -- store answered ERROR
            pending_store[c] := false;
          end;
          free_mshr(c, l);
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
            state[c][l] := E;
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
    rsp[c][l].valid := false;
    undefine rsp[c][l].op;
    undefine rsp[c][l].failed;
  end;

  -- Snoop pass
  rule "snoop"
    snp[c][l].valid & !srsp[c][l].valid
  ==>
  begin
    srsp[c][l].valid := true;
    srsp[c][l].shared := false;
    srsp[c][l].has_data := false;
    if state[c][l] != I then
      assert wb[c][l] = WB_NONE "line both present and in the write-back buffer";
      if state[c][l] = M then
        srsp[c][l].has_data := true;
        srsp[c][l].data := copy[c][l];
      end;
      if snp[c][l].unique then
        set_invalid(c, l);
      else
        state[c][l] := S;
        srsp[c][l].shared := true;
      end;
    elsif wb[c][l] = WB_WAITING then
      srsp[c][l].has_data := true;
      srsp[c][l].data := wb_data[c][l];
      wb[c][l] := WB_NONE;
      undefine wb_data[c][l];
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
      & (!fail | errors < MAX_ERRORS)
    ==>
    begin
      home[l].requester := c;
      home[l].unique := req[c][l].op = READ_UNIQUE;
      if fail then
        errors := errors + 1;
        rsp[c][l].valid := true;
        rsp[c][l].op := DATA;
        rsp[c][l].failed := true;
        rsp[c][l].unique := false;
        home[l].phase := H_ACK;
      else
        home[l].phase := H_SNOOP;
        for other: Cache do
          if other != c then
            if home[l].unique then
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

  rule "home takes a write-back"
    req[c][l].valid & req[c][l].op = WRITE_BACK & home[l].phase = H_IDLE & !rsp[c][l].valid
  ==>
  begin
    if home[l].dir[c] = D_OWNER then
      home[l].memory := req[c][l].data;
      home[l].dir[c] := D_I;
    end;
    rsp[c][l].valid := true;
    rsp[c][l].op := WB_ACK;
    rsp[c][l].failed := false;
    req[c][l].valid := false;
    undefine req[c][l].op;
    undefine req[c][l].data;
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
    undefine home[l].unique;
    ack[c][l] := false;
  end;

end;

ruleset l: Line; exclusive: boolean do
  rule "home sends data"
    home[l].phase = H_SNOOP & !exists c: Cache do home[l].waiting[c] end
  ==>
  var c: Cache;
      unique: boolean;
  begin
    c := home[l].requester;
    unique := home[l].unique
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
    for l: Line do
      set_invalid(c, l);
      free_mshr(c, l);
      outstanding[c][l] := NONE;
      retry[c][l].load := false;
      retry[c][l].store := false;
      retry[c][l].issued := false;
      wb[c][l] := WB_NONE;
      undefine wb_data[c][l];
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
    undefine home[l].unique;
  end;
  errors := 0;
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

liveness "every transaction can finish"
  forall l: Line do
    home[l].phase = H_IDLE
    & forall c: Cache do
        !mshr[c][l].valid & outstanding[c][l] = NONE & wb[c][l] = WB_NONE
        & !retry[c][l].load & !retry[c][l].store
        & !req[c][l].valid & !rsp[c][l].valid & !ack[c][l]
        & !snp[c][l].valid & !srsp[c][l].valid
      end
  end;
