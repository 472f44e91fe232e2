const
  NTILE: 3;
  NBURST: 2;
  NID: 2;
  NBEAT: 2;
  RETRY_LIMIT: 1;
  FAULT_BUDGET: 2;

  -- SETTLED RULES
  -- Each is true in the shipped model. Setting one to false brings back the
  -- rule of the first plan, and the checker then finds its failing case.
  REISSUE_DIVERGED: true;
  B_AFTER_LOCKSTEP: true;
  RESET_DRAINS: true;
  TABLE_POISON: true;
  RESTAGE_ON_CBUF: true;
  REDRAIN_AFTER_ORIGINAL: true;
  REPLAY_PREEMPTS: true;
  TBUF_OLDEST_ONLY: true;

type
  tile_t: 0..NTILE-1;
  ptr_t: 0..NTILE;
  burst_t: 0..NBURST-1;
  slot_t: scalarset(NID);
  qpos_t: 0..NID-1;
  qlen_t: 0..NID;
  half_t: 0..1;
  beat_t: 0..NBEAT;
  retry_t: 0..RETRY_LIMIT;
  count_t: 0..FAULT_BUDGET;

  pass_t: enum { NTT, TRANSPOSE };
  job_t: enum { J_IDLE, J_RUN, J_QUIESCE, J_STOP, J_RECORD };
  stop_t: enum { STOP_NONE, STOP_FAIL, STOP_ABORT, STOP_RESET };
  status_t: enum { ST_OK, ST_FAILED, ST_ABORTED };
  phase_t: enum { P_WAIT, P_FILL, P_DRAIN, P_REPLAY, P_DONE };
  fill_t: enum { F_EMPTY, F_READ, F_PRESENT };
  drain_t: enum { D_IDLE, D_OUT, D_REISSUE, D_RESEND, D_OKAY };
  source_t: enum { SRC_FILL, SRC_CBUF, SRC_LATE, SRC_TABLE };
  table_t: enum { TB_NEED, TB_LOAD, TB_VALID };
  mem_t: enum { M_OLD, M_GOOD, M_BAD };
  rkind_t: enum { RK_TABLE, RK_FILL };
  wkind_t: enum { WK_DRAIN, WK_RECORD };

  tile_r: record
    phase: phase_t;
    retries: retry_t;
    hits: count_t;          -- faults that struck this tile
    fill: array[burst_t] of fill_t;
    drain: array[burst_t] of drain_t;
    flag: boolean;
    src: source_t;          -- with flag, and in P_REPLAY
    bad: boolean;           -- buffer holds a wrong result
    cbuf_bad: boolean;      -- staged word corrupted, stays until restaged
    checked: boolean;       -- drain sums complete and passed
  end;

  rslot_r: record
    busy: boolean;
    kind: rkind_t;
    tile: tile_t;
    burst: burst_t;
  end;

  wslot_r: record
    busy: boolean;
    kind: wkind_t;
    tile: tile_t;
    burst: burst_t;
    sent: beat_t;
    late: boolean;          -- a beat left while the primary was diverged
    taint: boolean;         -- reissue whatever the response
  end;

  fwrite_r: record
    busy: boolean;
    kind: wkind_t;
    tile: tile_t;
    burst: burst_t;
    beats: beat_t;
    bad: boolean;
  end;

var
  job: job_t;
  pass: pass_t;
  stop: stop_t;
  status: status_t;
  commit_ptr: ptr_t;
  tiles: array[tile_t] of tile_r;
  owner: array[half_t] of array[burst_t] of tile_t;
  tbuf_owner: tile_t;
  table: table_t;
  table_bad: boolean;
  table_errors: count_t;
  diverged: boolean;
  divergences: count_t;
  resyncs: count_t;
  record_out: boolean;
  rd: array[slot_t] of rslot_r;
  wr: array[slot_t] of wslot_r;
  wq: array[qpos_t] of slot_t;
  wq_len: qlen_t;
  frd: array[slot_t] of boolean;
  fwr: array[slot_t] of fwrite_r;
  mem: array[tile_t] of array[burst_t] of mem_t;
  budget: count_t;

-- HELPERS

function HalfOf(t: tile_t): half_t;
begin
  return t % 2;
end;

function Running(): boolean;
begin
  return job = J_RUN & stop = STOP_NONE & !diverged;
end;

function ReadsOut(t: tile_t): boolean;
begin
  return exists i: slot_t do rd[i].busy & rd[i].kind = RK_FILL & rd[i].tile = t end;
end;

function WritesOut(t: tile_t): boolean;
begin
  return exists i: slot_t do wr[i].busy & wr[i].kind = WK_DRAIN & wr[i].tile = t end;
end;

function Outstanding(): boolean;
begin
  return exists i: slot_t do rd[i].busy | wr[i].busy end;
end;

function FabricBusy(): boolean;
begin
  return exists i: slot_t do frd[i] | fwr[i].busy end;
end;

function Preempted(u: tile_t): boolean;
begin
  return exists t: tile_t do
    t < u & HalfOf(t) = HalfOf(u) & tiles[t].phase = P_REPLAY
  end;
end;

function OwnsHalf(t: tile_t): boolean;
begin
  return forall b: burst_t do
    !isundefined(owner[HalfOf(t)][b]) & owner[HalfOf(t)][b] = t
  end;
end;

function DrainRead(t: tile_t): boolean;
begin
  return (forall b: burst_t do
            tiles[t].drain[b] != D_IDLE & tiles[t].drain[b] != D_RESEND
          end)
       & !(exists i: slot_t do
            wr[i].busy & wr[i].kind = WK_DRAIN & wr[i].tile = t & wr[i].sent < NBEAT
          end);
end;

procedure ClearTile(t: tile_t);
begin
  for b: burst_t do
    undefine tiles[t].fill[b];
    undefine tiles[t].drain[b];
  end;
  undefine tiles[t].flag;
  undefine tiles[t].src;
  undefine tiles[t].bad;
  undefine tiles[t].cbuf_bad;
  undefine tiles[t].checked;
end;

procedure StartFill(t: tile_t);
begin
  tiles[t].phase := P_FILL;
  for b: burst_t do
    tiles[t].fill[b] := F_EMPTY;
    tiles[t].drain[b] := D_IDLE;
  end;
  tiles[t].flag := false;
  undefine tiles[t].src;
  tiles[t].bad := false;
  tiles[t].cbuf_bad := false;
  tiles[t].checked := false;
end;

procedure Release(t: tile_t; b: burst_t);
begin
  if t + 2 < NTILE then
    owner[HalfOf(t)][b] := t + 2;
  else
    undefine owner[HalfOf(t)][b];
  end;
end;

procedure RequestStop(kind: stop_t);
begin
  if stop = STOP_NONE | kind = STOP_RESET then
    stop := kind;
  end;
end;

procedure Charge(t: tile_t);
begin
  if tiles[t].retries < RETRY_LIMIT then
    tiles[t].retries := tiles[t].retries + 1;
  else
    assert tiles[t].hits > RETRY_LIMIT "job fails with no more faults than the retry limit";
    RequestStop(STOP_FAIL);
  end;
end;

procedure FreeRead(i: slot_t);
begin
  rd[i].busy := false;
  undefine rd[i].kind;
  undefine rd[i].tile;
  undefine rd[i].burst;
end;

procedure FreeWrite(i: slot_t);
begin
  wr[i].busy := false;
  undefine wr[i].kind;
  undefine wr[i].tile;
  undefine wr[i].burst;
  undefine wr[i].sent;
  undefine wr[i].late;
  undefine wr[i].taint;
end;

procedure FreeFabricWrite(i: slot_t);
begin
  fwr[i].busy := false;
  undefine fwr[i].kind;
  undefine fwr[i].tile;
  undefine fwr[i].burst;
  undefine fwr[i].beats;
  undefine fwr[i].bad;
end;

procedure ClearEngine();
begin
  job := J_IDLE;
  undefine pass;
  stop := STOP_NONE;
  undefine status;
  commit_ptr := 0;
  for t: tile_t do
    tiles[t].phase := P_WAIT;
    tiles[t].retries := 0;
    tiles[t].hits := 0;
    ClearTile(t);
  end;
  for h: half_t do
    for b: burst_t do
      owner[h][b] := h;
    end;
  end;
  undefine tbuf_owner;
  undefine table;
  table_bad := false;
  table_errors := 0;
  diverged := false;
  divergences := 0;
  resyncs := 0;
  record_out := false;
  for i: slot_t do
    FreeRead(i);
    FreeWrite(i);
  end;
  for p: qpos_t do
    undefine wq[p];
  end;
  wq_len := 0;
  for t: tile_t do
    for b: burst_t do
      mem[t][b] := M_OLD;
    end;
  end;
  budget := FAULT_BUDGET;
end;

procedure ClearFabric();
begin
  for i: slot_t do
    frd[i] := false;
    FreeFabricWrite(i);
  end;
end;

procedure EndJob();
begin
  assert !Outstanding() & !FabricBusy() "job ends with a request unanswered";
  if status = ST_OK then
    assert forall t: tile_t do forall b: burst_t do mem[t][b] = M_GOOD end end
      "job ends OK with wrong data in memory";
  end;
  ClearEngine();
end;

-- RESPONSES INTO THE ENGINE

procedure TakeR(i: slot_t; ok: boolean);
var t: tile_t; b: burst_t;
begin
  if !rd[i].busy then
    error "R on a read ID with no burst";
  end;

  if rd[i].kind = RK_TABLE then
    assert table = TB_LOAD "table data not expected";
    if job != J_RUN | diverged then
      table := TB_NEED;
    elsif ok then
      table := TB_VALID;
    else
      table_errors := table_errors + 1;
      if table_errors > RETRY_LIMIT then
        RequestStop(STOP_FAIL);
      end;
      if TABLE_POISON then
        table := TB_NEED;
      else
        table := TB_VALID;
        table_bad := true;
        if commit_ptr < NTILE then
          t := commit_ptr;
          if tiles[t].phase = P_FILL then
            tiles[t].hits := tiles[t].hits + 1;
            tiles[t].flag := true;
            tiles[t].src := SRC_TABLE;
          end;
        end;
      end;
    end;
  else
    t := rd[i].tile;
    b := rd[i].burst;
    if !ok then
      tiles[t].hits := tiles[t].hits + 1;
    end;
    if tiles[t].phase = P_FILL then
      assert !isundefined(owner[HalfOf(t)][b]) & owner[HalfOf(t)][b] = t
        "fill data lands in a chunk the tile does not own";
      assert tiles[t].fill[b] = F_READ "fill data not expected";
      tiles[t].fill[b] := F_PRESENT;
      if !ok then
        tiles[t].flag := true;
        tiles[t].src := SRC_FILL;
        tiles[t].bad := true;
      end;
    elsif tiles[t].phase != P_REPLAY then
      error "fill data for a tile that is not filling";
    end;
  end;

  FreeRead(i);
end;

procedure TakeB(i: slot_t; ok: boolean);
var t: tile_t; b: burst_t;
begin
  if !wr[i].busy then
    error "B on a write ID with no burst";
  end;
  assert wr[i].sent = NBEAT "B before the last W beat";

  if wr[i].kind = WK_RECORD then
    FreeWrite(i);
    if job = J_RECORD then
      if ok then
        EndJob();
      else
        record_out := false;
      end;
    elsif job != J_STOP then
      error "record response not expected";
    end;
    return;
  end;

  t := wr[i].tile;
  b := wr[i].burst;
  if !ok then
    tiles[t].hits := tiles[t].hits + 1;
  end;
  if tiles[t].phase = P_DRAIN then
    if wr[i].taint then
      tiles[t].drain[b] := D_RESEND;
      tiles[t].checked := false;
    elsif !ok then
      tiles[t].drain[b] := D_REISSUE;
      Charge(t);
    else
      tiles[t].drain[b] := D_OKAY;
      if pass = NTT & !tiles[t].flag then
        Release(t, b);
      end;
    end;
  elsif tiles[t].phase != P_REPLAY then
    error "B for a tile that is not draining";
  end;

  FreeWrite(i);
end;

-- JOB START

ruleset p: pass_t do
  rule "start job"
    job = J_IDLE
  ==>
  begin
    job := J_RUN;
    pass := p;
    if p = NTT then
      table := TB_NEED;
    end;
  end;
end;

-- TILE ISSUE AND FILL

ruleset t: tile_t do
  rule "issue tile"
    Running() & tiles[t].phase = P_WAIT & (t = 0 | tiles[t - 1].phase != P_WAIT)
    & !Preempted(t)
  ==>
  begin
    StartFill(t);
  end;
end;

ruleset i: slot_t do
  rule "table AR"
    Running() & pass = NTT & table = TB_NEED & !rd[i].busy
  ==>
  begin
    if frd[i] then
      error "read ID reused before its response";
    end;
    rd[i].busy := true;
    rd[i].kind := RK_TABLE;
    frd[i] := true;
    table := TB_LOAD;
  end;
end;

ruleset t: tile_t; b: burst_t; i: slot_t do
  rule "fill AR"
    Running() & tiles[t].phase = P_FILL & !tiles[t].flag
    & tiles[t].fill[b] = F_EMPTY & !rd[i].busy & !Preempted(t)
    & !isundefined(owner[HalfOf(t)][b]) & owner[HalfOf(t)][b] = t
  ==>
  begin
    if frd[i] then
      error "read ID reused before its response";
    end;
    rd[i].busy := true;
    rd[i].kind := RK_FILL;
    rd[i].tile := t;
    rd[i].burst := b;
    frd[i] := true;
    tiles[t].fill[b] := F_READ;
  end;
end;

-- COMPUTE OR TRANSPOSE

ruleset t: tile_t; fault: boolean do
  rule "compute"
    Running() & tiles[t].phase = P_FILL & !tiles[t].flag & !Preempted(t)
    & (forall b: burst_t do tiles[t].fill[b] = F_PRESENT end)
    & (pass = NTT -> table = TB_VALID)
    & (pass = TRANSPOSE -> (TBUF_OLDEST_ONLY ? t = commit_ptr
                             : isundefined(tbuf_owner) | tbuf_owner = t))
    & (fault -> budget > 0)
  ==>
  begin
    assert OwnsHalf(t) "compute on a half the tile does not own";
    if pass = TRANSPOSE then
      assert isundefined(tbuf_owner) | tbuf_owner = t "tbuf taken by two tiles";
      tbuf_owner := t;
      if tiles[t].cbuf_bad then
        tiles[t].flag := true;
        tiles[t].src := SRC_CBUF;
        tiles[t].bad := true;
      end;
    elsif table_bad then
      tiles[t].bad := true;
    end;
    if fault then
      budget := budget - 1;
      tiles[t].hits := tiles[t].hits + 1;
      tiles[t].bad := true;
      if !tiles[t].flag then
        tiles[t].flag := true;
        tiles[t].src := SRC_LATE;
      end;
    end;
    tiles[t].phase := P_DRAIN;
  end;

  rule "corrupt staged word"
    job = J_RUN & pass = TRANSPOSE & budget > 0 & !fault
    & tiles[t].phase = P_FILL & !tiles[t].cbuf_bad
    & (forall b: burst_t do tiles[t].fill[b] = F_PRESENT end)
  ==>
  begin
    budget := budget - 1;
    tiles[t].hits := tiles[t].hits + 1;
    tiles[t].cbuf_bad := true;
  end;
end;

-- DRAIN, CHECK AND COMMIT

ruleset t: tile_t; b: burst_t; i: slot_t do
  rule "drain AW"
    Running() & tiles[t].phase = P_DRAIN & !tiles[t].flag & !Preempted(t)
    & (tiles[t].drain[b] = D_IDLE | tiles[t].drain[b] = D_REISSUE
       | tiles[t].drain[b] = D_RESEND)
    & !wr[i].busy
  ==>
  begin
    if pass = NTT then
      assert !isundefined(owner[HalfOf(t)][b]) & owner[HalfOf(t)][b] = t
        "drain reads a chunk the tile no longer owns";
    else
      assert !isundefined(tbuf_owner) & tbuf_owner = t "drain reads tbuf it does not own";
    end;
    if fwr[i].busy then
      error "write ID reused before its response";
    end;
    wr[i].busy := true;
    wr[i].kind := WK_DRAIN;
    wr[i].tile := t;
    wr[i].burst := b;
    wr[i].sent := 0;
    wr[i].late := false;
    wr[i].taint := false;
    fwr[i].busy := true;
    fwr[i].kind := WK_DRAIN;
    fwr[i].tile := t;
    fwr[i].burst := b;
    fwr[i].beats := 0;
    fwr[i].bad := false;
    wq[wq_len] := i;
    wq_len := wq_len + 1;
    tiles[t].drain[b] := D_OUT;
  end;
end;

rule "W beat"
  wq_len > 0
==>
var i: slot_t; t: tile_t; wrong: boolean;
begin
  i := wq[0];
  wrong := diverged | job = J_QUIESCE;
  if wr[i].kind = WK_DRAIN then
    t := wr[i].tile;
    if tiles[t].phase = P_DRAIN then
      wrong := wrong | tiles[t].bad;
    else
      wrong := true;
    end;
  end;
  if diverged then
    wr[i].late := true;
  end;
  wr[i].sent := wr[i].sent + 1;
  fwr[i].beats := fwr[i].beats + 1;
  fwr[i].bad := fwr[i].bad | wrong;
  if wr[i].sent = NBEAT then
    for p: qpos_t do
      if p + 1 < wq_len then
        wq[p] := wq[p + 1];
      end;
    end;
    wq_len := wq_len - 1;
    undefine wq[wq_len];
  end;
end;

ruleset t: tile_t; fault: boolean do
  rule "drain sums"
    Running() & tiles[t].phase = P_DRAIN & !tiles[t].flag & !tiles[t].checked
    & DrainRead(t) & (fault -> budget > 0)
  ==>
  begin
    if fault then
      budget := budget - 1;
      tiles[t].hits := tiles[t].hits + 1;
      tiles[t].bad := true;
      tiles[t].flag := true;
      tiles[t].src := SRC_LATE;
    else
      tiles[t].checked := true;
    end;
  end;
end;

rule "commit"
  Running() & commit_ptr < NTILE
  & tiles[commit_ptr].phase = P_DRAIN & !tiles[commit_ptr].flag
  & tiles[commit_ptr].checked
  & (forall b: burst_t do tiles[commit_ptr].drain[b] = D_OKAY end)
==>
var t: tile_t;
begin
  t := commit_ptr;
  assert !tiles[t].bad "tile commits a wrong result";
  assert forall b: burst_t do mem[t][b] = M_GOOD end "committed tile has wrong data in memory";
  assert forall u: tile_t do u < t -> tiles[u].phase = P_DONE end "tiles commit out of order";
  if pass = TRANSPOSE then
    for b: burst_t do
      Release(t, b);
    end;
    undefine tbuf_owner;
  end;
  tiles[t].phase := P_DONE;
  ClearTile(t);
  commit_ptr := commit_ptr + 1;
end;

-- FLAGGED TILES AND REPLAY

ruleset t: tile_t do
  rule "flagged tile"
    Running() & (tiles[t].phase = P_FILL | tiles[t].phase = P_DRAIN) & tiles[t].flag
  ==>
  var reason: source_t; stale: boolean;
  begin
    if tiles[t].retries = RETRY_LIMIT then
      assert tiles[t].hits > RETRY_LIMIT "job fails with no more faults than the retry limit";
      RequestStop(STOP_FAIL);
    else
      tiles[t].retries := tiles[t].retries + 1;
      reason := tiles[t].src;
      stale := tiles[t].cbuf_bad;
      ClearTile(t);
      if !TBUF_OLDEST_ONLY & reason != SRC_LATE & !isundefined(tbuf_owner) then
        if tbuf_owner = t then
          undefine tbuf_owner;
        end;
      end;
      tiles[t].phase := P_REPLAY;
      tiles[t].src := reason;
      tiles[t].cbuf_bad := stale;
      if reason = SRC_TABLE then
        table := TB_NEED;
        table_bad := false;
      end;
    end;
  end;

  rule "replay"
    Running() & tiles[t].phase = P_REPLAY & !ReadsOut(t)
    & (REDRAIN_AFTER_ORIGINAL -> !WritesOut(t))
    & (forall b: burst_t do
         isundefined(owner[HalfOf(t)][b]) | owner[HalfOf(t)][b] = t
       end)
    & (pass = TRANSPOSE & tiles[t].src = SRC_LATE
       -> !isundefined(tbuf_owner) & tbuf_owner = t)
  ==>
  var restage: boolean; stale: boolean;
  begin
    for b: burst_t do
      if isundefined(owner[HalfOf(t)][b]) then
        owner[HalfOf(t)][b] := t;
      end;
    end;
    restage := pass = NTT | tiles[t].src = SRC_FILL | tiles[t].src = SRC_TABLE
               | (RESTAGE_ON_CBUF & tiles[t].src = SRC_CBUF);
    stale := tiles[t].cbuf_bad;
    StartFill(t);
    if !restage then
      for b: burst_t do
        tiles[t].fill[b] := F_PRESENT;
      end;
      tiles[t].cbuf_bad := stale;
    end;
  end;
end;

ruleset t: tile_t; u: tile_t do
  rule "squash younger tile"
    REPLAY_PREEMPTS & Running() & t < u & HalfOf(t) = HalfOf(u) & tiles[t].phase = P_REPLAY
    & (exists b: burst_t do
         !isundefined(owner[HalfOf(t)][b]) & owner[HalfOf(t)][b] = u
       end)
    & !ReadsOut(u) & !WritesOut(u)
  ==>
  begin
    for b: burst_t do
      if !isundefined(owner[HalfOf(t)][b]) & owner[HalfOf(t)][b] = u then
        owner[HalfOf(t)][b] := t;
      end;
    end;
    if tiles[u].phase != P_WAIT then
      tiles[u].phase := P_WAIT;
      ClearTile(u);
    end;
  end;
end;

-- LOCKSTEP MISMATCH, QUIESCE AND RESYNC

rule "primary diverges"
  job = J_RUN & stop = STOP_NONE & !diverged & budget > 0
==>
begin
  budget := budget - 1;
  divergences := divergences + 1;
  diverged := true;
end;

rule "mismatch seen"
  diverged
==>
begin
  diverged := false;
  job := J_QUIESCE;
  for i: slot_t do
    if wr[i].busy & REISSUE_DIVERGED then
      if wr[i].late | wr[i].sent < NBEAT then
        wr[i].taint := true;
      end;
    end;
  end;
end;

rule "resync"
  job = J_QUIESCE & !Outstanding()
==>
begin
  assert wq_len = 0 "W beats still owed after the quiesce";
  resyncs := resyncs + 1;
  assert resyncs <= divergences "resync without a mismatch";
  if resyncs > RETRY_LIMIT then
    RequestStop(STOP_FAIL);
  end;
  for t: tile_t do
    if tiles[t].phase = P_FILL then
      StartFill(t);
    end;
  end;
  if pass = NTT & table = TB_LOAD then
    table := TB_NEED;
  end;
  job := J_RUN;
end;

-- ABORT, FAILURE, RESET AND THE COMPLETION RECORD

rule "abort"
  (job = J_RUN | job = J_QUIESCE) & stop = STOP_NONE & budget > 0
==>
begin
  budget := budget - 1;
  stop := STOP_ABORT;
end;

rule "engine reset request"
  job != J_IDLE & stop != STOP_RESET & budget > 0
==>
begin
  budget := budget - 1;
  if RESET_DRAINS then
    stop := STOP_RESET;
    if job = J_RECORD then
      job := J_STOP;
    end;
  else
    ClearEngine();
  end;
end;

rule "reset pin with the fabric"
  job != J_IDLE & budget > 0
==>
begin
  ClearEngine();
  ClearFabric();
end;

rule "stop issuing"
  job = J_RUN & stop != STOP_NONE & !diverged
==>
begin
  job := J_STOP;
end;

rule "stopped"
  job = J_STOP & !Outstanding()
==>
begin
  assert wq_len = 0 "W beats still owed after the stop";
  if stop = STOP_RESET then
    assert !FabricBusy() "engine reset with a request still in the fabric";
    ClearEngine();
  else
    job := J_RECORD;
    status := (stop = STOP_FAIL) ? ST_FAILED : ST_ABORTED;
  end;
end;

rule "job complete"
  Running() & commit_ptr = NTILE
==>
begin
  job := J_RECORD;
  status := ST_OK;
end;

ruleset i: slot_t do
  rule "record AW"
    job = J_RECORD & !record_out & !wr[i].busy
  ==>
  begin
    assert !(exists j: slot_t do wr[j].busy | rd[j].busy end) "record before every burst was answered";
    assert !FabricBusy() "record before every burst was answered";
    if status = ST_OK then
      assert commit_ptr = NTILE "record OK with a tile not committed";
      assert forall t: tile_t do forall b: burst_t do mem[t][b] = M_GOOD end end
        "record OK with wrong data in memory";
    end;
    wr[i].busy := true;
    wr[i].kind := WK_RECORD;
    wr[i].sent := 0;
    wr[i].late := false;
    wr[i].taint := false;
    fwr[i].busy := true;
    fwr[i].kind := WK_RECORD;
    fwr[i].beats := 0;
    fwr[i].bad := false;
    wq[wq_len] := i;
    wq_len := wq_len + 1;
    record_out := true;
  end;
end;

-- FABRIC

ruleset i: slot_t; ok: boolean do
  rule "fabric R"
    frd[i] & (!ok -> budget > 0)
  ==>
  begin
    if !ok then
      budget := budget - 1;
    end;
    frd[i] := false;
    TakeR(i, ok);
  end;

  rule "fabric B"
    fwr[i].busy & fwr[i].beats = NBEAT & (!ok -> budget > 0)
    & (B_AFTER_LOCKSTEP -> !diverged)
  ==>
  var k: wkind_t; t: tile_t; b: burst_t; good: boolean;
  begin
    if !ok then
      budget := budget - 1;
    end;
    k := fwr[i].kind;
    if k = WK_DRAIN then
      t := fwr[i].tile;
      b := fwr[i].burst;
      good := ok & !fwr[i].bad;
      mem[t][b] := good ? M_GOOD : M_BAD;
    end;
    FreeFabricWrite(i);
    TakeB(i, ok);
  end;
end;

-- FAULT BUDGET
-- Dropping the rest of the budget lets the deadlock check see every state
-- with no disturbance left to rescue it.

rule "no more faults"
  budget > 0
==>
begin
  budget := 0;
end;

startstate "idle"
begin
  ClearEngine();
  ClearFabric();
end;

-- PROPERTIES

invariant "retry counters only count real faults"
  forall t: tile_t do tiles[t].retries <= tiles[t].hits end;

invariant "tbuf holds the oldest transposed tile"
  TBUF_OLDEST_ONLY & job = J_RUN & !isundefined(tbuf_owner) -> tbuf_owner = commit_ptr;

invariant "no W beats owed to an idle ID"
  forall p: qpos_t do p < wq_len -> wr[wq[p]].busy end;

invariant "engine and fabric agree on busy IDs"
  job != J_IDLE -> forall i: slot_t do rd[i].busy = frd[i] & wr[i].busy = fwr[i].busy end;

-- CASES THAT MUST BE REACHED

cover "replaying tile takes a chunk back from a younger tile"
  job = J_RUN & pass = NTT & tiles[0].phase = P_REPLAY
  & !isundefined(owner[0][0]) & owner[0][0] = 2;

cover "burst resent after a mismatch"
  job = J_RUN & exists t: tile_t do
    tiles[t].phase = P_DRAIN & exists b: burst_t do tiles[t].drain[b] = D_RESEND end
  end;

cover "burst reissued after a write error"
  exists t: tile_t do
    tiles[t].phase = P_DRAIN & exists b: burst_t do tiles[t].drain[b] = D_REISSUE end
  end;

cover "table reload after a table error"
  job = J_RUN & pass = NTT & table_errors > 0 & table = TB_NEED;

cover "transpose tile restaged after a cbuf flag"
  job = J_RUN & pass = TRANSPOSE
  & exists t: tile_t do tiles[t].phase = P_REPLAY & tiles[t].src = SRC_CBUF end;

cover "transpose repeated after a late flag"
  job = J_RUN & pass = TRANSPOSE
  & exists t: tile_t do tiles[t].phase = P_REPLAY & tiles[t].src = SRC_LATE end;

cover "replayed tile commits"
  job = J_RECORD & status = ST_OK & exists t: tile_t do tiles[t].retries = RETRY_LIMIT end;

cover "failed job writes its record"
  job = J_RECORD & status = ST_FAILED & record_out;

cover "aborted job writes its record"
  job = J_RECORD & status = ST_ABORTED & record_out;

cover "engine reset waits for outstanding bursts"
  job = J_STOP & stop = STOP_RESET & Outstanding();
