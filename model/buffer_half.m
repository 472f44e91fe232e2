const
  NCHUNK: 4;
  NCELL: 8;
  LAT: 2;
  NID: 2;
  NATTEMPT: 2;
  FLAG_BUDGET: 1;
  BERR_BUDGET: 1;

  -- SETTLED RULES
  -- Each is true in the shipped model. Setting one to false brings back the
  -- rule of the first plan, and the checker then finds its failing case.
  GATE_ON_OKAY: true;
  RAW_GUARD: true;
  REPLAY_WAITS_PIPELINE: true;

type
  chunk_t: 0..NCHUNK-1;
  cell_t: 0..NCELL-1;
  tid_t: 0..1;
  ptr_t: 0..NCHUNK;
  attempt_t: 0..NATTEMPT-1;
  flags_t: 0..FLAG_BUDGET;
  berrs_t: 0..BERR_BUDGET;
  pos_t: 0..LAT-1;

  step_t: enum { S_FILL, S_EARLY, S_MIDDLE, S_LATE };
  stage_t: enum { EARLY, MIDDLE, LATE };
  op_t: enum { O_NO, O_ISSUED, O_DONE };
  fill_t: enum { F_EMPTY, F_REQ, F_ARRIVED, F_PRESENT };
  drain_t: enum { D_NO, D_OUT, D_ERR, D_OKAY };
  phase_t: enum { T_WAIT, T_RUN, T_REPLAY, T_DONE };

  -- Cell c holds the positions with bits (x2, x1, x0) = c. Fill chunk f is
  -- (x1, x0), drain chunk d is (x2, x1), so each fill chunk overlaps the two
  -- drain chunks f / 2 and f / 2 + 2, as bits 7 and 6 do at full size.
  tile_r: record
    phase: phase_t;
    attempt: attempt_t;
    flag: boolean;
    fill: array[chunk_t] of fill_t;
    early: array[chunk_t] of op_t;    -- by fill chunk
    middle: array[chunk_t] of op_t;   -- by (x2, x0)
    late: array[chunk_t] of op_t;     -- by drain chunk
    drain: array[chunk_t] of drain_t;
    dptr: ptr_t;                      -- drains issued, in drain order
    verdict: boolean;
  end;

  cell_r: record
    tile: tid_t;
    attempt: attempt_t;
    step: step_t;
  end;

  pipe_r: record
    tile: tid_t;
    attempt: attempt_t;
    stage: stage_t;
    index: chunk_t;
  end;

var
  tiles: array[tid_t] of tile_r;
  cells: array[cell_t] of cell_r;
  pipe: array[pos_t] of pipe_r;
  flags_left: flags_t;
  berrs_left: berrs_t;

-- GEOMETRY

function DrainOrder(k: chunk_t): chunk_t;
begin
  return (k % 2) * 2 + k / 2;
end;

function CellOf(stage: stage_t; index: chunk_t; which: tid_t): cell_t;
begin
  switch stage
  case EARLY:
    return which * 4 + index;
  case MIDDLE:
    return (index / 2) * 4 + which * 2 + index % 2;
  case LATE:
    return index * 2 + which;
  end;
end;

function FillChunkOf(c: cell_t): chunk_t;
begin
  return c % 4;
end;

function DrainChunkOf(c: cell_t): chunk_t;
begin
  return c / 2;
end;

function MiddleOf(c: cell_t): chunk_t;
begin
  return (c / 4) * 2 + c % 2;
end;

function StepOf(stage: stage_t): step_t;
begin
  switch stage
  case EARLY:
    return S_EARLY;
  case MIDDLE:
    return S_MIDDLE;
  case LATE:
    return S_LATE;
  end;
end;

function PrevStep(stage: stage_t): step_t;
begin
  switch stage
  case EARLY:
    return S_FILL;
  case MIDDLE:
    return S_EARLY;
  case LATE:
    return S_MIDDLE;
  end;
end;

-- TABLE LOOK-UPS

function Holds(c: cell_t; x: tid_t; step: step_t): boolean;
begin
  return !isundefined(cells[c].tile) & cells[c].tile = x
       & cells[c].attempt = tiles[x].attempt & cells[c].step = step;
end;

function Done(o: op_t): boolean;
begin
  return RAW_GUARD ? o = O_DONE : o != O_NO;
end;

function Older(x: tid_t): tid_t;
begin
  return 1 - x;
end;

function InPipe(x: tid_t): boolean;
begin
  return exists k: pos_t do !isundefined(pipe[k].tile) & pipe[k].tile = x end;
end;

function FillsOut(x: tid_t): boolean;
begin
  return exists f: chunk_t do tiles[x].fill[f] = F_REQ | tiles[x].fill[f] = F_ARRIVED end;
end;

function FillsInFlight(x: tid_t): 0..NCHUNK;
var n: 0..NCHUNK;
begin
  n := 0;
  for f: chunk_t do
    if tiles[x].fill[f] = F_REQ | tiles[x].fill[f] = F_ARRIVED then
      n := n + 1;
    end;
  end;
  return n;
end;

function DrainsOut(x: tid_t): 0..NCHUNK;
var n: 0..NCHUNK;
begin
  n := 0;
  for d: chunk_t do
    if tiles[x].drain[d] = D_OUT then
      n := n + 1;
    end;
  end;
  return n;
end;

function Computed(x: tid_t): boolean;
begin
  return forall d: chunk_t do tiles[x].late[d] = O_DONE end;
end;

function IsLast(x: tid_t): boolean;
begin
  return x = 1;
end;

-- Tile 0 is older in the half. Its overlapping drain chunks must be answered
-- before tile 1 may fill the chunk.
function FillFree(x: tid_t; f: chunk_t): boolean;
var y: tid_t; d0: chunk_t; d1: chunk_t;
begin
  if x = 0 then
    return true;
  end;
  y := Older(x);
  if tiles[y].phase != T_RUN then
    return tiles[y].phase = T_DONE;
  end;
  d0 := f / 2;
  d1 := f / 2 + 2;
  if GATE_ON_OKAY then
    return tiles[y].drain[d0] = D_OKAY & tiles[y].drain[d1] = D_OKAY;
  else
    return tiles[y].drain[d0] != D_NO & tiles[y].drain[d1] != D_NO;
  end;
end;

function OpReady(x: tid_t; stage: stage_t; i: chunk_t): boolean;
begin
  switch stage
  case EARLY:
    return tiles[x].early[i] = O_NO & tiles[x].fill[i] = F_PRESENT;
  case MIDDLE:
    return tiles[x].middle[i] = O_NO
         & Done(tiles[x].early[i % 2]) & Done(tiles[x].early[i % 2 + 2]);
  case LATE:
    return tiles[x].late[i] = O_NO
         & Done(tiles[x].middle[(i / 2) * 2]) & Done(tiles[x].middle[(i / 2) * 2 + 1]);
  end;
end;

function DrainReady(x: tid_t): boolean;
var d: chunk_t;
begin
  if tiles[x].dptr = NCHUNK | DrainsOut(x) = NID then
    return false;
  end;
  d := DrainOrder(tiles[x].dptr);
  if IsLast(x) then
    return tiles[x].late[d] = O_DONE;
  else
    return Computed(x);
  end;
end;

-- UPDATES

procedure ResetTables(x: tid_t);
begin
  for i: chunk_t do
    tiles[x].fill[i] := F_EMPTY;
    tiles[x].early[i] := O_NO;
    tiles[x].middle[i] := O_NO;
    tiles[x].late[i] := O_NO;
    tiles[x].drain[i] := D_NO;
  end;
  tiles[x].dptr := 0;
  tiles[x].flag := false;
  undefine tiles[x].verdict;
end;

procedure ClearTables(x: tid_t);
begin
  for i: chunk_t do
    undefine tiles[x].fill[i];
    undefine tiles[x].early[i];
    undefine tiles[x].middle[i];
    undefine tiles[x].late[i];
    undefine tiles[x].drain[i];
  end;
  undefine tiles[x].dptr;
  undefine tiles[x].flag;
  undefine tiles[x].verdict;
end;

procedure Init();
begin
  for x: tid_t do
    tiles[x].phase := T_WAIT;
    tiles[x].attempt := 0;
    ClearTables(x);
  end;
  for c: cell_t do
    undefine cells[c];
  end;
  for k: pos_t do
    undefine pipe[k];
  end;
  flags_left := FLAG_BUDGET;
  berrs_left := BERR_BUDGET;
end;

-- A cell that still holds drain data of a live tile may only be overwritten
-- once that drain chunk has been answered OKAY.
procedure WriteCell(c: cell_t; x: tid_t; step: step_t);
var y: tid_t;
begin
  if !isundefined(cells[c].tile) & cells[c].tile != x then
    y := cells[c].tile;
    if tiles[y].phase = T_RUN & cells[c].step = S_LATE then
      assert tiles[y].drain[DrainChunkOf(c)] = D_OKAY
        "drain data overwritten before its B response was OKAY";
    end;
    assert tiles[y].phase != T_RUN | cells[c].step = S_LATE
      "write into a chunk that another live tile is computing";
  end;
  cells[c].tile := x;
  cells[c].attempt := tiles[x].attempt;
  cells[c].step := step;
end;

procedure Shift(x: tid_t; stage: stage_t; i: chunk_t; issue: boolean);
begin
  for k: pos_t do
    if LAT - 1 - k > 0 then
      pipe[LAT - 1 - k] := pipe[LAT - 2 - k];
    end;
  end;
  if issue then
    pipe[0].tile := x;
    pipe[0].attempt := tiles[x].attempt;
    pipe[0].stage := stage;
    pipe[0].index := i;
  else
    undefine pipe[0];
  end;
end;

-- CLOCK
-- Every clock gives the banks of the half to exactly one access. A result
-- leaving the pipeline always takes them, otherwise the arbiter may pick any
-- ready access, which covers the plan's priority of fill and drain over compute.

rule "clock, write-back"
  !isundefined(pipe[LAT - 1].tile)
==>
var x: tid_t; stage: stage_t; i: chunk_t;
begin
  x := pipe[LAT - 1].tile;
  stage := pipe[LAT - 1].stage;
  i := pipe[LAT - 1].index;
  assert tiles[x].phase != T_WAIT & pipe[LAT - 1].attempt = tiles[x].attempt
    "result of an abandoned attempt lands in the buffer";
  for w: tid_t do
    WriteCell(CellOf(stage, i, w), x, StepOf(stage));
  end;
  if tiles[x].phase = T_RUN then
    switch stage
    case EARLY:
      tiles[x].early[i] := O_DONE;
    case MIDDLE:
      tiles[x].middle[i] := O_DONE;
    case LATE:
      tiles[x].late[i] := O_DONE;
    end;
  end;
  undefine pipe[LAT - 1];
  Shift(x, stage, i, false);
end;

rule "clock, idle"
  isundefined(pipe[LAT - 1].tile) & exists k: pos_t do !isundefined(pipe[k].tile) end
==>
begin
  Shift(0, EARLY, 0, false);
end;

ruleset x: tid_t; f: chunk_t do
  rule "clock, fill write"
    isundefined(pipe[LAT - 1].tile) & tiles[x].phase = T_RUN & tiles[x].fill[f] = F_ARRIVED
  ==>
  begin
    for w: tid_t do
      WriteCell(CellOf(EARLY, f, w), x, S_FILL);
    end;
    tiles[x].fill[f] := F_PRESENT;
    Shift(x, EARLY, f, false);
  end;
end;

ruleset x: tid_t; stage: stage_t; i: chunk_t do
  rule "clock, compute read"
    isundefined(pipe[LAT - 1].tile) & tiles[x].phase = T_RUN & !tiles[x].flag
    & OpReady(x, stage, i)
  ==>
  begin
    for w: tid_t do
      assert Holds(CellOf(stage, i, w), x, PrevStep(stage))
        "stage reads a position its previous step has not written";
    end;
    switch stage
    case EARLY:
      tiles[x].early[i] := O_ISSUED;
    case MIDDLE:
      tiles[x].middle[i] := O_ISSUED;
    case LATE:
      tiles[x].late[i] := O_ISSUED;
    end;
    Shift(x, stage, i, true);
  end;
end;

-- The drain sums give their verdict with the last drain read, because their
-- pipeline is shorter than any B response.
ruleset x: tid_t; pass: boolean do
  rule "clock, drain read"
    isundefined(pipe[LAT - 1].tile) & tiles[x].phase = T_RUN & !tiles[x].flag
    & DrainReady(x)
    & (!pass -> tiles[x].dptr = NCHUNK - 1 & flags_left > 0)
  ==>
  var d: chunk_t;
  begin
    d := DrainOrder(tiles[x].dptr);
    for w: tid_t do
      assert Holds(CellOf(LATE, d, w), x, S_LATE) "drain reads a position that is not final";
    end;
    tiles[x].drain[d] := D_OUT;
    tiles[x].dptr := tiles[x].dptr + 1;
    if tiles[x].dptr = NCHUNK then
      if pass then
        tiles[x].verdict := true;
      else
        flags_left := flags_left - 1;
        tiles[x].flag := true;
      end;
    end;
    Shift(x, EARLY, 0, false);
  end;
end;

ruleset x: tid_t; d: chunk_t do
  rule "clock, drain reissue"
    isundefined(pipe[LAT - 1].tile) & tiles[x].phase = T_RUN & tiles[x].drain[d] = D_ERR
    & DrainsOut(x) < NID
  ==>
  begin
    for w: tid_t do
      assert Holds(CellOf(LATE, d, w), x, S_LATE) "reissued burst reads overwritten data";
    end;
    tiles[x].drain[d] := D_OUT;
    Shift(x, EARLY, 0, false);
  end;
end;

-- AXI SIDE

ruleset x: tid_t; f: chunk_t do
  rule "fill AR"
    tiles[x].phase = T_RUN & !tiles[x].flag & tiles[x].fill[f] = F_EMPTY
    & FillsInFlight(x) < NID & FillFree(x, f)
  ==>
  begin
    tiles[x].fill[f] := F_REQ;
  end;

  rule "fill R arrives"
    tiles[x].phase != T_WAIT & tiles[x].phase != T_DONE & tiles[x].fill[f] = F_REQ
  ==>
  begin
    tiles[x].fill[f] := F_ARRIVED;
  end;
end;

ruleset x: tid_t; d: chunk_t; ok: boolean do
  rule "drain B"
    tiles[x].phase != T_WAIT & tiles[x].phase != T_DONE & tiles[x].drain[d] = D_OUT
    & (!ok -> berrs_left > 0)
  ==>
  begin
    if ok then
      tiles[x].drain[d] := D_OKAY;
    else
      berrs_left := berrs_left - 1;
      tiles[x].drain[d] := D_ERR;
    end;
  end;
end;

-- SEQUENCING

rule "second tile starts"
  tiles[1].phase = T_WAIT
  & (tiles[0].phase = T_DONE | tiles[0].phase = T_RUN & !tiles[0].flag & Computed(0))
==>
begin
  tiles[1].phase := T_RUN;
  ResetTables(1);
end;

rule "first tile starts"
  tiles[0].phase = T_WAIT & tiles[1].phase = T_WAIT
==>
begin
  tiles[0].phase := T_RUN;
  ResetTables(0);
end;

ruleset x: tid_t do
  rule "flag during fill or compute"
    tiles[x].phase = T_RUN & !tiles[x].flag & !Computed(x) & flags_left > 0
  ==>
  begin
    flags_left := flags_left - 1;
    tiles[x].flag := true;
  end;

  rule "commit"
    tiles[x].phase = T_RUN & !tiles[x].flag & !isundefined(tiles[x].verdict)
    & (forall d: chunk_t do tiles[x].drain[d] = D_OKAY end)
    & (x = 1 -> tiles[0].phase = T_DONE)
  ==>
  begin
    tiles[x].phase := T_DONE;
    ClearTables(x);
    if x = 1 then
      Init();
    end;
  end;

  rule "flagged tile stops"
    tiles[x].phase = T_RUN & tiles[x].flag
  ==>
  begin
    tiles[x].phase := T_REPLAY;
  end;

  -- Only the older tile can take the half back from the younger one.
  rule "squash younger tile"
    x = 0 & tiles[0].phase = T_REPLAY & tiles[1].phase = T_RUN
    & (REPLAY_WAITS_PIPELINE -> !InPipe(1))
    & !(exists f: chunk_t do tiles[1].fill[f] = F_REQ end)
    & DrainsOut(1) = 0
  ==>
  begin
    tiles[1].phase := T_WAIT;
    ClearTables(1);
  end;

  rule "replay"
    tiles[x].phase = T_REPLAY
    & (REPLAY_WAITS_PIPELINE -> !InPipe(x))
    & !(exists f: chunk_t do tiles[x].fill[f] = F_REQ end)
    & DrainsOut(x) = 0
    & (x = 0 -> tiles[1].phase = T_WAIT)
    & tiles[x].attempt < NATTEMPT - 1
  ==>
  begin
    tiles[x].attempt := tiles[x].attempt + 1;
    tiles[x].phase := T_RUN;
    ResetTables(x);
  end;
end;

rule "no more faults"
  flags_left > 0 | berrs_left > 0
==>
begin
  flags_left := 0;
  berrs_left := 0;
end;

startstate "idle"
begin
  Init();
end;

-- PROPERTIES

invariant "at most two fill bursts in flight"
  forall x: tid_t do
    tiles[x].phase = T_RUN -> FillsInFlight(x) <= NID
  end;

invariant "tiles commit in order"
  tiles[1].phase = T_DONE -> tiles[0].phase = T_DONE;

cover "fill of the next tile meets a drain still waiting for B"
  tiles[0].phase = T_RUN & tiles[1].phase = T_RUN
  & (exists f: chunk_t do tiles[1].fill[f] = F_PRESENT end)
  & (exists d: chunk_t do tiles[0].drain[d] = D_OUT end);

cover "last tile drains while it still computes"
  tiles[1].phase = T_RUN & tiles[1].dptr > 0 & !Computed(1);

cover "flagged tile refills while the previous tile still drains"
  tiles[1].phase = T_RUN & tiles[1].attempt > 0
  & (exists d: chunk_t do tiles[0].phase = T_RUN & tiles[0].drain[d] = D_OUT end);

cover "older tile takes the half back after its check failed"
  tiles[0].phase = T_RUN & tiles[0].attempt > 0 & tiles[1].phase = T_WAIT
  & (exists c: cell_t do !isundefined(cells[c].tile) & cells[c].tile = 1 end);

cover "burst reissued from the buffer"
  exists x: tid_t do
    tiles[x].phase = T_RUN & exists d: chunk_t do tiles[x].drain[d] = D_ERR end
  end;
