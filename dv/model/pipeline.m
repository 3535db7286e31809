-- Line state in the lanes of one set, cycle by cycle

const
  -- Cycles from an M-lane tag write (its S4) to the release pulse
  RELEASE_DELAY: 0;
  -- A load past S2 that hit a way invalidated in this cycle replays
  REPLAY_PAST_S2: true;
  -- Cycles from S4 of a fill to its last data write and final tag write
  MOVE_CYCLES: 2;
  -- A lane miss also replays on the line of a fill in M-lane S3
  BUSY_IN_DECISION: true;
  -- fill_busy holds until the CompAck rather than the final tag write
  BUSY_UNTIL_ACK: true;
  -- A lane op takes the busy flag with its S2 search, and the pass counts
  -- as busy from its S1
  BUSY_AT_SEARCH: true;
  -- An entry's merged loads and store are written one edge after the
  -- decision, its valid bit and line at the decision's edge
  MERGE_WRITE_LATE: true;
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_ENTRIES: 2;
  -- Cuts that keep the run within five minutes: one load and one store op
  -- in flight, STOREs and snoops only to line 0 (line 1 stays clean and
  -- serves as a victim and an untracked-fill target), RFOs only untracked
  -- (no prefetch entries, so no reclaim), and only SnpUnique
  MAX_LOADS: 1;
  MAX_STORES: 1;
  PREFETCH_ENTRIES: false;
  SNOOP_SHARED: false;

type
  Line: 0..NUM_LINES - 1;
  Way: 0..NUM_WAYS - 1;
  Entry: 0..NUM_ENTRIES - 1;
  Value: 0..1;
  Stage: 1..5;
  StoreStage: 1..4;

  LineState: enum { S, E, M };

  Tag: record
    valid: boolean;
    line: Line;
    state: LineState;
    data: Value;
  end;

  -- A load in the load lane. stale_ok: some write to its line happened
  -- while it was in flight. doomed: it hit a copy that an invalidation
  -- removed after its tag read. old_copy: that invalidation's release has
  -- been given.
  Load: record
    valid: boolean;
    line: Line;
    hit: boolean;
    way: Way;
    data: Value;
    stale_ok: boolean;
    doomed: boolean;
    old_copy: boolean;
    busy: boolean;
  end;

  StoreKind: enum { STORE, RFO };

  -- choice picks the miss policy's outcome for an RFO: entry or untracked
  Store: record
    valid: boolean;
    kind: StoreKind;
    line: Line;
    choice: 0..1;
    hit: boolean;
    way: Way;
    writable: boolean;
    busy: boolean;
  end;

  Mshr: record
    valid: boolean;
    line: Line;
    demand: boolean;
    claimed: boolean;
    loads: boolean;
    store: boolean;
  end;

  -- A merge into an entry waiting for its late write: from the load lane
  -- (0) or the store lane (1)
  Merge: record
    valid: boolean;
    entry: Entry;
  end;

  Owner: enum { NO_ID, TRACKED, UNTRACKED };

  IdEntry: record
    owner: Owner;
    entry: Entry;
    unique: boolean;
    answered: boolean;
  end;

  -- WAITING: not yet through the M lane. BUSY: install decided, until the
  -- final tag write. DONE: loads answered and entry retired at this edge.
  -- ACK: CompAck not yet sent.
  FillPhase: enum { F_NONE, F_WAITING, F_PASS, F_BUSY, F_DONE, F_ACK };

  Fill: record
    phase: FillPhase;
    line: Line;
    unique: boolean;
    tracked: boolean;
    entry: Entry;
    data: Value;
    way: Way;
    reissue: boolean;
  end;

  MKind: enum { M_FILL, M_SNOOP };

  MOp: record
    valid: boolean;
    kind: MKind;
    stage: 1..4;
    -- decided in S3, applied in S4
    tag_wr: boolean;
    tag_way: Way;
    invalidate: boolean;
    new_state: LineState;
    release: boolean;
    rel_line: Line;
    to_wb: boolean;
  end;

  WbPhase: enum { WB_NONE, WB_WAITING, WB_SENT, WB_SNOOPED };

  WbSlot: record
    phase: WbPhase;
    line: Line;
    data: Value;
  end;

  SnoopSlot: record
    valid: boolean;
    line: Line;
    unique: boolean;
    in_pass: boolean;
  end;

  Release: record
    valid: boolean;
    line: Line;
    count: 0..RELEASE_DELAY;
  end;

var
  tags: array [Way] of Tag;
  loads: array [Stage] of Load;
  stores: array [StoreStage] of Store;
  mshr: array [Entry] of Mshr;
  merges: array [0..1] of Merge;
  -- merges decided in the current step, empty between steps
  new_merge: array [0..1] of Merge;
  ids: array [Line] of IdEntry;
  fill: Fill;
  mop: MOp;
  move_count: 0..MOVE_CYCLES;
  wb: WbSlot;
  snoop: SnoopSlot;
  release: Release;
  pending_store: boolean;
  -- an M-lane tag write took effect at the last edge
  tag_written: boolean;


  memory: array [Line] of Value;
  latest: array [Line] of Value;

-- Helpers

procedure clear_load(var op: Load);
begin
  op.valid := false;
  undefine op.line;
  undefine op.hit;
  undefine op.way;
  undefine op.data;
  undefine op.stale_ok;
  undefine op.doomed;
  undefine op.old_copy;
  undefine op.busy;
end;

procedure clear_store(var op: Store);
begin
  op.valid := false;
  undefine op.kind;
  undefine op.line;
  undefine op.choice;
  undefine op.hit;
  undefine op.way;
  undefine op.writable;
  undefine op.busy;
end;

procedure clear_mshr(e: Entry);
begin
  mshr[e].valid := false;
  undefine mshr[e].line;
  undefine mshr[e].demand;
  undefine mshr[e].claimed;
  undefine mshr[e].loads;
  undefine mshr[e].store;
end;

procedure clear_id(l: Line);
begin
  ids[l].owner := NO_ID;
  undefine ids[l].entry;
  undefine ids[l].unique;
  undefine ids[l].answered;
end;

procedure clear_fill();
begin
  fill.phase := F_NONE;
  undefine fill.line;
  undefine fill.unique;
  undefine fill.tracked;
  undefine fill.entry;
  undefine fill.data;
  undefine fill.way;
  undefine fill.reissue;
end;

procedure clear_mop();
begin
  mop.valid := false;
  undefine mop.kind;
  undefine mop.stage;
  undefine mop.tag_wr;
  undefine mop.tag_way;
  undefine mop.invalidate;
  undefine mop.new_state;
  undefine mop.release;
  undefine mop.rel_line;
  undefine mop.to_wb;
end;

procedure clear_tag(w: Way);
begin
  tags[w].valid := false;
  undefine tags[w].line;
  undefine tags[w].state;
  undefine tags[w].data;
end;

function present(l: Line): boolean;
begin
  return exists w: Way do tags[w].valid & tags[w].line = l end;
end;

function entry_for(l: Line): boolean;
begin
  return exists e: Entry do mshr[e].valid & mshr[e].line = l end;
end;

function loads_in_flight(): 0..5;
var n: 0..5;
begin
  n := 0;
  for s: Stage do
    if s <= 4 & loads[s].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

function stores_in_flight(): 0..4;
var n: 0..4;
begin
  n := 0;
  for s: StoreStage do
    if s <= 3 & stores[s].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure clear_merge(k: 0..1);
begin
  merges[k].valid := false;
  undefine merges[k].entry;
  new_merge[k].valid := false;
  undefine new_merge[k].entry;
end;

-- The late write of a merge, or its write at the decision's edge
procedure note_merge(e: Entry; is_store: boolean);
begin
  if MERGE_WRITE_LATE then
    new_merge[is_store ? 1 : 0].valid := true;
    new_merge[is_store ? 1 : 0].entry := e;
  elsif is_store then
    mshr[e].store := true;
  else
    mshr[e].loads := true;
  end;
end;

function free_entry(): boolean;
begin
  return exists e: Entry do !mshr[e].valid end;
end;

-- Any write to a line lets the loads in flight on it return either value
procedure note_write(l: Line);
begin
  for s: Stage do
    if loads[s].valid & loads[s].line = l then
      loads[s].stale_ok := true;
    end;
  end;
end;

procedure send_request(l: Line; owner: Owner; unique: boolean);
begin
  if ids[l].owner != NO_ID then
    error "second request for a line";
  end;
  if present(l) & !unique then
    error "read request for a line present in the set";
  end;
  ids[l].owner := owner;
  undefine ids[l].entry;
  ids[l].unique := unique;
  ids[l].answered := false;
end;

procedure allocate(l: Line; demand: boolean; has_loads: boolean; has_store: boolean; adopt: boolean);
var chosen: boolean;
begin
  chosen := false;
  for e: Entry do
    if !chosen & !mshr[e].valid then
      chosen := true;
      mshr[e].valid := true;
      mshr[e].line := l;
      mshr[e].demand := demand;
      mshr[e].claimed := false;
      mshr[e].loads := has_loads & !MERGE_WRITE_LATE;
      mshr[e].store := has_store & !MERGE_WRITE_LATE;
      if !adopt then
        send_request(l, TRACKED, has_store | !demand);
      end;
      ids[l].owner := TRACKED;
      ids[l].entry := e;
    end;
  end;
  assert chosen "allocation without a free entry";
end;

-- A load miss or the store miss, decided in S3 from the state of earlier
-- edges (claimed: the claims of earlier edges). The entry is written at the
-- edge and its load or store by note_merge. done is false when the op must
-- replay.
procedure lane_miss(l: Line; is_store: boolean; fill_busy: boolean;
                    claimed: array [Entry] of boolean; var done: boolean);
var merged: boolean;
begin
  done := false;
  merged := false;
  if !fill_busy then
    for e: Entry do
      if mshr[e].valid & mshr[e].line = l then
        merged := true;
        if !claimed[e] then
          done := true;
          mshr[e].demand := true;
          note_merge(e, is_store);
        end;
      end;
    end;
    if !merged & !(wb.phase != WB_NONE & wb.line = l) & free_entry() then
      if ids[l].owner = UNTRACKED then
        allocate(l, true, !is_store, is_store, true);
      elsif ids[l].owner = NO_ID then
        allocate(l, true, !is_store, is_store, false);
      else
        error "miss meets a tracked ID without its entry";
      end;
      note_merge(ids[l].entry, is_store);
      done := true;
    end;
  end;
end;

-- Core and environment

ruleset l: Line do
  -- The home node answers a read. A READ_SHARED may be granted E.
  ruleset exclusive: boolean do
    rule "home answers a read"
      ids[l].owner != NO_ID & !ids[l].answered & fill.phase = F_NONE
      & (!exclusive | !ids[l].unique) & !(snoop.valid & snoop.line = l)
    ==>
    begin
      ids[l].answered := true;
      fill.phase := F_WAITING;
      fill.line := l;
      fill.unique := ids[l].unique | exclusive;
      fill.data := memory[l];
    end;
  end;

  -- Only after the CompAck of any fill of the line
  ruleset unique: boolean do
    rule "home sends a snoop"
      !snoop.valid & !(ids[l].owner != NO_ID & ids[l].answered)
      & (unique | SNOOP_SHARED) & l = 0
    ==>
    begin
      snoop.valid := true;
      snoop.line := l;
      snoop.unique := unique;
      snoop.in_pass := false;
    end;
  end;
end;

-- After the loads of the fill were answered
rule "CompAck sent"
  fill.phase = F_ACK
==>
var l: Line;
begin
  l := fill.line;
  clear_id(l);
  if fill.reissue then
    send_request(l, TRACKED, true);
    ids[l].entry := fill.entry;
  end;
  clear_fill();
end;

rule "write-back sent"
  wb.phase = WB_WAITING
==>
begin
  wb.phase := WB_SENT;
end;

rule "home takes the write-back and answers WbAck"
  wb.phase = WB_SENT | wb.phase = WB_SNOOPED
==>
begin
  -- a snooped write-back no longer belongs to the owner and is discarded
  if wb.phase = WB_SENT then
    memory[wb.line] := wb.data;
  end;
  wb.phase := WB_NONE;
  undefine wb.line;
  undefine wb.data;
end;

-- A demand elsewhere reclaims a prefetch entry before its fill arrived
ruleset e: Entry do
  rule "reclaim"
    PREFETCH_ENTRIES & mshr[e].valid & !mshr[e].demand & !mshr[e].claimed
    & !(fill.phase != F_NONE & fill.line = mshr[e].line)
  ==>
  var l: Line;
  begin
    l := mshr[e].line;
    if ids[l].owner = TRACKED & ids[l].entry = e then
      ids[l].owner := UNTRACKED;
      undefine ids[l].entry;
    end;
    clear_mshr(e);
  end;
end;

-- One clock cycle. victim and keep are the choices of victim selection,
-- which count only while a fill is in M-lane S3. The core presents a load
-- of line load - 1 and a store or RFO (store_op 1 a store, 2 an RFO that
-- may take an entry, 3 an RFO sent untracked).
ruleset victim: Way; keep: boolean; load: 0..NUM_LINES;
        store_op: 0..3; store_line: Line do
  rule "clock"
    (store_op != 0 | store_line = 0)
    & ((mop.valid & mop.stage = 3 & mop.kind = M_FILL) | (victim = 0 & !keep))
    & (load = 0 | (loads_in_flight() < MAX_LOADS))
    & (store_op = 0 | (stores_in_flight() < MAX_STORES))
    & (store_op != 2 | PREFETCH_ENTRIES)
    & (store_op != 1 | store_line = 0)
  ==>
  var replay_tags: boolean;
      m_line: Line;
      m_busy: boolean;
      decision: boolean;
      claimed: array [Entry] of boolean;
      busy_before: boolean;
      busy_search: boolean;
      store_busy: boolean;
      op: Load;
      st: Store;
      e: Entry;
      w: Way;
      found: boolean;
      ok: boolean;
      wrote_tag: boolean;
  begin
    replay_tags := tag_written;
    wrote_tag := false;
    for v: Entry do
      claimed[v] := mshr[v].valid & mshr[v].claimed;
    end;
    if BUSY_UNTIL_ACK then
      busy_before := fill.phase = F_BUSY | fill.phase = F_DONE | fill.phase = F_ACK;
    else
      busy_before := fill.phase = F_BUSY;
    end;
    busy_search := busy_before | (BUSY_AT_SEARCH & fill.phase = F_PASS);
    decision := false;

    -- S5 load responses
    if loads[5].valid & loads[5].hit then
      if loads[5].old_copy then
        error "load answered after the release of its line with the old copy";
      end;
      if !loads[5].stale_ok then
        assert loads[5].data = latest[loads[5].line] "load returns a value other than the last write";
      end;
    end;

    -- Tag write at the last edge replays lane ops that read the set before it
    if replay_tags then
      for s: Stage do
        if s >= 2 & s <= 3 then
          clear_load(loads[s]);
          clear_store(stores[s]);
        end;
      end;
    end;

    -- M lane S3: decision from the state of earlier edges
    if mop.valid & mop.stage = 3 then
      mop.tag_wr := false;
      mop.release := false;
      mop.to_wb := false;
      if mop.kind = M_SNOOP then
        m_line := snoop.line;
        found := false;
        for v: Way do
          if tags[v].valid & tags[v].line = m_line then
            found := true;
            mop.tag_wr := true;
            mop.tag_way := v;
            mop.invalidate := snoop.unique;
            mop.new_state := S;
            mop.release := tags[v].state != S | snoop.unique;
            mop.rel_line := m_line;
          end;
        end;
      else
        m_line := fill.line;
        if snoop.valid & !snoop.in_pass & snoop.line = m_line then
          -- older snoop first, the fill asks again
          fill.phase := F_WAITING;
          clear_mop();
        else
          decision := true;
          fill.tracked := false;
          for v: Entry do
            if mshr[v].valid & mshr[v].line = m_line then
              fill.tracked := true;
              fill.entry := v;
              mshr[v].claimed := true;
              if exists k: 0..1 do merges[k].valid & merges[k].entry = v end then
                error "a merge lands after the fill's S3 search";
              end;
            end;
          end;
          if !fill.tracked then
            undefine fill.entry;
          end;
          found := false;
          for v: Way do
            if tags[v].valid & tags[v].line = m_line then
              found := true;
              w := v;
            end;
          end;
          if found & (tags[w].state = E | tags[w].state = M) then
            error "fill finds its line writable";
          end;
          if found then
            -- merge into the present S copy
            fill.way := w;
            fill.phase := F_BUSY;
          elsif !fill.tracked & !keep then
            -- untracked fill dropped
            fill.phase := F_DONE;
          elsif fill.tracked & !keep & !mshr[fill.entry].store & mshr[fill.entry].loads then
            -- load fill with no clean way: loads answered, nothing installed
            fill.phase := F_DONE;
          else
            -- victim: invalid way or a way with no live entry
            ok := !tags[victim].valid;
            if tags[victim].valid then
              ok := !entry_for(tags[victim].line)
                & (tags[victim].state != M | wb.phase = WB_NONE);
            end;
            if !ok then
              fill.phase := F_WAITING;
              if fill.tracked then
                mshr[fill.entry].claimed := false;
              end;
              undefine fill.tracked;
              undefine fill.entry;
              decision := false;
              clear_mop();
            else
              fill.way := victim;
              fill.phase := F_BUSY;
              if tags[victim].valid then
                mop.tag_wr := true;
                mop.tag_way := victim;
                mop.invalidate := true;
                mop.release := true;
                mop.rel_line := tags[victim].line;
                mop.to_wb := tags[victim].state = M;
              end;
            end;
          end;
        end;
      end;
    end;

    -- Load S3 (bank read, or miss decision)
    if loads[3].valid then
      if loads[3].hit then
        loads[3].data := tags[loads[3].way].data;
        if !tags[loads[3].way].valid | tags[loads[3].way].line != loads[3].line then
          error "load read a way that no longer holds its line";
        end;
      else
        if BUSY_AT_SEARCH then
          m_busy := loads[3].busy | (BUSY_IN_DECISION & decision & fill.line = loads[3].line);
        else
          m_busy := (busy_before | (BUSY_IN_DECISION & decision)) & fill.line = loads[3].line;
        end;
        -- merged loads are answered by the fill, replayed ones come again
        lane_miss(loads[3].line, false, m_busy, claimed, ok);
        clear_load(loads[3]);
      end;
    end;

    -- Store lane S3 and S4
    if stores[3].valid then
      if stores[3].kind = STORE & !stores[3].writable then
        if BUSY_AT_SEARCH then
          m_busy := stores[3].busy | (BUSY_IN_DECISION & decision & fill.line = stores[3].line);
        else
          m_busy := (busy_before | (BUSY_IN_DECISION & decision)) & fill.line = stores[3].line;
        end;
        if !pending_store then
          lane_miss(stores[3].line, true, m_busy, claimed, ok);
          if ok then
            pending_store := true;
          end;
        end;
        clear_store(stores[3]);
      elsif stores[3].kind = RFO & !stores[3].writable then
        if !entry_for(stores[3].line) & ids[stores[3].line].owner = NO_ID
           & !(wb.phase != WB_NONE & wb.line = stores[3].line)
           & !(fill.phase != F_NONE & fill.line = stores[3].line) then
          if stores[3].choice = 0 & free_entry() then
            allocate(stores[3].line, false, false, false, false);
          elsif stores[3].choice = 1 then
            send_request(stores[3].line, UNTRACKED, true);
          end;
        end;
        clear_store(stores[3]);
      end;
    end;
    if stores[4].valid & stores[4].kind = STORE then
      w := stores[4].way;
      if !tags[w].valid | tags[w].line != stores[4].line
         | tags[w].state = S then
        error "store written to a way that no longer holds its line writable";
      end;
      latest[stores[4].line] := 1 - latest[stores[4].line];
      tags[w].state := M;
      tags[w].data := latest[stores[4].line];
      note_write(stores[4].line);
    end;

    -- M lane S4: tag write, victim to the write-back buffer, release
    if mop.valid & mop.stage = 4 then
      if mop.tag_wr then
        wrote_tag := true;
        if mop.to_wb then
          assert wb.phase = WB_NONE "write-back buffer full";
          wb.phase := WB_WAITING;
          wb.line := tags[mop.tag_way].line;
          wb.data := tags[mop.tag_way].data;
        end;
        if mop.kind = M_SNOOP & tags[mop.tag_way].state = M then
          memory[snoop.line] := tags[mop.tag_way].data;
        end;
        if mop.invalidate then
          for s: Stage do
            if loads[s].valid & loads[s].hit & loads[s].line = tags[mop.tag_way].line then
              if REPLAY_PAST_S2 & s >= 3 & s <= 4 then
                clear_load(loads[s]);
              else
                loads[s].doomed := true;
              end;
            end;
          end;
          clear_tag(mop.tag_way);
        else
          tags[mop.tag_way].state := mop.new_state;
        end;
      end;
      if mop.release then
        assert !release.valid "two releases in flight";
        release.valid := true;
        release.line := mop.rel_line;
        release.count := RELEASE_DELAY;
      end;
      if mop.kind = M_SNOOP then
        if !mop.tag_wr & wb.phase != WB_NONE & wb.line = snoop.line then
          if wb.phase != WB_SNOOPED then
            memory[snoop.line] := wb.data;
          end;
          if wb.phase = WB_WAITING then
            wb.phase := WB_NONE;
            undefine wb.line;
            undefine wb.data;
          else
            wb.phase := WB_SNOOPED;
          end;
        end;
        snoop.valid := false;
        undefine snoop.line;
        undefine snoop.unique;
        undefine snoop.in_pass;
      elsif fill.phase = F_BUSY then
        move_count := MOVE_CYCLES;
      end;
      clear_mop();
    end;

    -- Release pulse, RELEASE_DELAY cycles after the tag write. A doomed load
    -- still in flight will answer after it.
    if release.valid then
      if release.count = 0 then
        for s: Stage do
          if s <= 4 & loads[s].valid & loads[s].hit & loads[s].doomed
             & loads[s].line = release.line then
            loads[s].old_copy := true;
          end;
        end;
        release.valid := false;
        undefine release.line;
        undefine release.count;
      else
        release.count := release.count - 1;
      end;
    end;

    -- Line mover: last data write and final tag write
    if fill.phase = F_BUSY & !mop.valid then
      if move_count = 0 then
        w := fill.way;
        if tags[w].valid & tags[w].line != fill.line then
          error "fill overwrites another line";
        end;
        tags[w].valid := true;
        tags[w].line := fill.line;
        tags[w].data := fill.data;
        -- the pending store merges into an E grant before the data write
        if fill.tracked & mshr[fill.entry].store & fill.unique then
          tags[w].state := M;
        elsif fill.unique then
          tags[w].state := E;
        else
          tags[w].state := S;
        end;
        wrote_tag := true;
        fill.phase := F_DONE;
      else
        move_count := move_count - 1;
      end;
    end;

    -- Fill done: merged loads answered, store performed or asked again
    if fill.phase = F_DONE then
      fill.reissue := false;
      if fill.tracked then
        e := fill.entry;
        if mshr[e].store & fill.unique then
          w := fill.way;
          latest[fill.line] := 1 - latest[fill.line];
          tags[w].data := latest[fill.line];
          note_write(fill.line);
          pending_store := false;
          clear_mshr(e);
        elsif mshr[e].store then
          -- S grant: READ_UNIQUE after the CompAck
          mshr[e].loads := false;
          mshr[e].claimed := false;
          fill.reissue := true;
        else
          clear_mshr(e);
        end;
      end;
      fill.phase := F_ACK;
    end;

    -- S2 searches take the busy flag of earlier edges
    if loads[2].valid then
      loads[2].busy := busy_search & fill.phase != F_NONE & fill.line = loads[2].line;
    end;
    if stores[2].valid then
      stores[2].busy := busy_search & fill.phase != F_NONE & fill.line = stores[2].line;
    end;

    -- Late writes of the last decision's merges
    for k: 0..1 do
      if merges[k].valid then
        if !mshr[merges[k].entry].valid then
          error "a merge lands on a freed entry";
        end;
        if k = 1 then
          mshr[merges[k].entry].store := true;
        else
          mshr[merges[k].entry].loads := true;
        end;
      end;
      if new_merge[k].valid then
        merges[k].valid := true;
        merges[k].entry := new_merge[k].entry;
        new_merge[k].valid := false;
        undefine new_merge[k].entry;
      else
        merges[k].valid := false;
        undefine merges[k].entry;
      end;
    end;

    -- Shift the lanes
    for s := 5 to 2 by -1 do
      loads[s] := loads[s - 1];
    end;
    for s := 4 to 2 by -1 do
      stores[s] := stores[s - 1];
    end;
    clear_load(loads[1]);
    clear_store(stores[1]);

    -- M lane advance and entry. M ops and store ops never share S1 to S4.
    if mop.valid then
      mop.stage := mop.stage + 1;
    end;
    store_busy := exists s: StoreStage do stores[s].valid end;
    if !mop.valid & fill.phase != F_BUSY & !store_busy then
      if snoop.valid & !snoop.in_pass then
        snoop.in_pass := true;
        mop.valid := true;
        mop.kind := M_SNOOP;
        mop.stage := 1;
      elsif fill.phase = F_WAITING then
        fill.phase := F_PASS;
        mop.valid := true;
        mop.kind := M_FILL;
        mop.stage := 1;
      end;
    end;

    -- S0 to S1: core ops read the tags of earlier edges in S1
    if load != 0 then
      op.valid := true;
      op.line := load - 1;
      op.stale_ok := false;
      op.doomed := false;
      op.old_copy := false;
      undefine op.data;
      op.hit := false;
      for v: Way do
        if tags[v].valid & tags[v].line = op.line then
          op.hit := true;
          op.way := v;
        end;
      end;
      if !op.hit then
        undefine op.way;
      end;
      loads[1] := op;
    end;
    if store_op != 0 & !mop.valid then
      st.valid := true;
      st.line := store_line;
      st.kind := store_op = 1 ? STORE : RFO;
      st.choice := store_op = 3 ? 1 : 0;
      st.hit := false;
      st.writable := false;
      for v: Way do
        if tags[v].valid & tags[v].line = st.line then
          st.hit := true;
          st.way := v;
          st.writable := tags[v].state != S;
        end;
      end;
      if !st.hit then
        undefine st.way;
      end;
      if st.kind = RFO | !st.writable then
        undefine st.way;
      end;
      stores[1] := st;
    end;

    tag_written := wrote_tag;
  end;
end;

startstate
begin
  for w: Way do
    clear_tag(w);
  end;
  for s: Stage do
    clear_load(loads[s]);
  end;
  for s: StoreStage do
    clear_store(stores[s]);
  end;
  for e: Entry do
    clear_mshr(e);
  end;
  for k: 0..1 do
    clear_merge(k);
  end;
  for l: Line do
    clear_id(l);
    memory[l] := 0;
    latest[l] := 0;
  end;
  clear_fill();
  clear_mop();
  move_count := 0;
  wb.phase := WB_NONE;
  undefine wb.line;
  undefine wb.data;
  snoop.valid := false;
  undefine snoop.line;
  undefine snoop.unique;
  undefine snoop.in_pass;
  release.valid := false;
  undefine release.line;
  undefine release.count;
  pending_store := false;
  tag_written := false;
end;

invariant "at most one copy of a line in the set"
  forall a: Way do
    forall b: Way do
      (a != b & tags[a].valid & tags[b].valid) -> tags[a].line != tags[b].line
    end
  end;

invariant "at most one MSHR entry per line"
  forall a: Entry do
    forall b: Entry do
      (a != b & mshr[a].valid & mshr[b].valid) -> mshr[a].line != mshr[b].line
    end
  end;

invariant "every valid copy holds the last write"
  forall w: Way do
    tags[w].valid -> tags[w].data = latest[tags[w].line]
  end;

-- An entry retires when its loads are answered, before the CompAck frees
-- the ID, so the ID names a retired entry until then
invariant "every entry has its read outstanding"
  forall e: Entry do
    mshr[e].valid -> (ids[mshr[e].line].owner = TRACKED & ids[mshr[e].line].entry = e)
  end;

invariant "a tracked ID has its entry"
  forall l: Line do
    (ids[l].owner = TRACKED & !(fill.phase = F_ACK & fill.line = l))
    -> (mshr[ids[l].entry].valid & mshr[ids[l].entry].line = l)
  end;
