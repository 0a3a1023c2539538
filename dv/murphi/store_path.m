-- CONSTANTS

const
  SB_SIZE    : 3;   -- store buffer entries
  SB_KEPT    : 1;   -- entries only TCM and register stores may take
  MSHRS      : 2;
  STORES     : 2;   -- most committed stores to one address
  SYS_WRITES : 1;   -- system-port writes to the flag byte
  DMA_WRITES : 1;   -- DMA writes to the shared DRAM word
  SYS_BOUND  : 4;   -- system-port starvation bound in bank cycles

-- TYPES

type
  -- A0 and A1 share line LA, B0 is in line LB, both lines map to the one set.
  -- T0 and T1 are two bytes of one DTCM word, RG is a core-local register.
  Addr      : enum { A0, A1, B0, T0, T1, RG };
  Line      : enum { LA, LB };
  Scenario  : enum { SC_DRAM, SC_BANK };
  Range     : enum { RANGE_LA, RANGE_LB, RANGE_ALL };
  Op        : enum { OP_CLEAN, OP_CLEAN_INV };
  Owner     : enum { BY_CORE, BY_RESET };
  Value     : 0..STORES;
  SbIndex   : 0..SB_SIZE-1;
  SbCount   : 0..SB_SIZE;
  MshrId    : scalarset(MSHRS);
  Words     : array [Addr] of Value;

  MshrState : enum { M_REQ, M_READ, M_FILLED, M_FAILED };
  WbState   : enum { WB_EMPTY, WB_FULL, WB_SENT };
  WalkState : enum { W_IDLE, W_WAIT, W_WALK, W_FLUSH };
  CoreState : enum { C_RUN, C_LOAD };
  ResetState: enum { RS_RUN, RS_DRAIN, RS_CLEAN, RS_IDLE_WAIT };
  SysPhase  : enum { S_IDLE, S_READ, S_WRITE };

  SbEntry : record
    addr   : Addr;
    value  : Value;
    seen_t0: Value;   -- T0 count at commit, register stores only
  end;

  CacheLine : record
    valid: boolean;
    line : Line;
    dirty: boolean;
    data : Words;
  end;

  Mshr : record
    busy : boolean;
    state: MshrState;
    line : Line;
    load : boolean;   -- a squashed load waits to replay on this line
    store: Words;     -- merged store data, undefined where none
    fill : Words;
  end;

  RMessage : record
    valid: boolean;
    failed: boolean;
    data : Words;
  end;

  WriteBack : record
    state: WbState;
    line : Line;
    data : Words;
  end;

  WMessage : record
    valid: boolean;
    line : Line;
    data : Words;
  end;

  Walk : record
    state   : WalkState;
    op      : Op;
    range   : Range;
    owner   : Owner;
    snap    : Words;   -- latest values when the operation was issued
    snap_dma: 0..DMA_WRITES;
  end;

  CoreRmw : record
    active: boolean;
    other : Value;   -- T1 as read
  end;

  SysPort : record
    phase: SysPhase;
    value: Value;
    wait : 0..SYS_BOUND+1;
    other: Value;    -- T0 as read
  end;

-- STATE

var
  scenario  : Scenario;
  sb        : array [SbIndex] of SbEntry;
  sb_count  : SbCount;
  cache     : CacheLine;
  mshr      : array [MshrId] of Mshr;
  rch       : array [MshrId] of RMessage;
  wb        : WriteBack;
  wch       : WMessage;
  bch       : boolean;
  dram      : Words;
  tcm       : Words;
  reg       : Value;
  core_rmw  : CoreRmw;
  sys       : SysPort;
  walk      : Walk;
  core      : CoreState;
  load_line : Line;
  reset     : ResetState;

  -- reference state
  latest    : Words;     -- last committed value per address
  dropped   : Words;     -- newest value dropped by a reported fill error, 0 for none
  sys_count : 0..SYS_WRITES;
  dma_count : 0..DMA_WRITES;
  b0_fresh  : boolean;   -- an invalidate of LB issued after the last DMA write has completed

-- FUNCTIONS

function line_of(a: Addr): Line;
begin
  if a = B0 then return LB; endif;
  return LA;
end;

function is_dram(a: Addr): boolean;
begin
  return a = A0 | a = A1 | a = B0;
end;

-- Stores allowed per address. The DRAM scenario runs fills, write-backs,
-- walks and the DMA word, the bank scenario runs DTCM, register and
-- system-port traffic beside one DRAM store.
function budget(a: Addr): Value;
begin
  if scenario = SC_DRAM then
    if a = A0 then return STORES; endif;
    if a = A1 then return 1; endif;
    return 0;
  endif;
  if a = T0 then return STORES; endif;
  if a = A0 | a = RG then return 1; endif;
  return 0;
end;

function lost(a: Addr): boolean;
begin
  return latest[a] != 0 & dropped[a] = latest[a];
end;

function covers(r: Range; l: Line): boolean;
begin
  return r = RANGE_ALL | (r = RANGE_LA & l = LA) | (r = RANGE_LB & l = LB);
end;

function held(l: Line): boolean;
begin
  return walk.state != W_IDLE & covers(walk.range, l);
end;

function dram_entries(): SbCount;
var n: SbCount;
begin
  n := 0;
  for i: SbIndex do
    if i < sb_count & is_dram(sb[i].addr) then n := n + 1; endif;
  endfor;
  return n;
end;

function older_same(i: SbIndex): boolean;
begin
  return exists j: SbIndex do j < i & sb[j].addr = sb[i].addr endexists;
end;

function oldest_of(a: Addr): SbCount;
begin
  for i: SbIndex do
    if i < sb_count & sb[i].addr = a then return i; endif;
  endfor;
  return SB_SIZE;
end;

function youngest_of(a: Addr): SbCount;
var k: SbCount;
begin
  k := SB_SIZE;
  for i: SbIndex do
    if i < sb_count & sb[i].addr = a then k := i; endif;
  endfor;
  return k;
end;

function mshr_busy_for(l: Line): boolean;
begin
  return exists m: MshrId do mshr[m].busy & mshr[m].line = l endexists;
end;

function mshr_pending_for(l: Line): boolean;
begin
  return exists m: MshrId do
    mshr[m].busy & mshr[m].line = l & mshr[m].state != M_FAILED
  endexists;
end;

function mshr_free(): boolean;
begin
  return exists m: MshrId do !mshr[m].busy endexists;
end;

function write_pending(l: Line): boolean;
begin
  return wb.state != WB_EMPTY & wb.line = l;
end;

function has_store(m: MshrId): boolean;
begin
  return exists a: Addr do !isundefined(mshr[m].store[a]) endexists;
end;

function axi_idle(): boolean;
begin
  return wb.state = WB_EMPTY & !wch.valid & !bch
       & forall m: MshrId do !rch[m].valid & !(mshr[m].busy & mshr[m].state = M_READ) endforall;
end;

-- Where the latest value of a DRAM word lives, newest first.
function visible(a: Addr): Value;
var k: SbCount;
begin
  k := youngest_of(a);
  if k < SB_SIZE then return sb[k].value; endif;
  for m: MshrId do
    if mshr[m].busy & mshr[m].line = line_of(a) & !isundefined(mshr[m].store[a]) then
      return mshr[m].store[a];
    endif;
  endfor;
  if cache.valid & cache.line = line_of(a) then return cache.data[a]; endif;
  if wb.state != WB_EMPTY & wb.line = line_of(a) then return wb.data[a]; endif;
  return dram[a];
end;

-- PROCEDURES

procedure clear_words(var w: Words);
begin
  for a: Addr do undefine w[a]; endfor;
end;

procedure line_words(var w: Words; l: Line; var src: Words);
begin
  clear_words(w);
  for a: Addr do
    if is_dram(a) & line_of(a) = l then w[a] := src[a]; endif;
  endfor;
end;

procedure sb_remove(i: SbIndex);
begin
  for j: SbIndex do
    if j >= i & j + 1 < sb_count then sb[j] := sb[j + 1]; endif;
  endfor;
  undefine sb[sb_count - 1];
  sb_count := sb_count - 1;
end;

procedure free_mshr(m: MshrId);
begin
  undefine mshr[m];
  mshr[m].busy := false;
end;

procedure allocate(m: MshrId; l: Line);
begin
  mshr[m].busy := true;
  mshr[m].state := M_REQ;
  mshr[m].line := l;
  mshr[m].load := false;
  clear_words(mshr[m].store);
  clear_words(mshr[m].fill);
end;

-- Squash the waiting load and give up failed fills nobody will replay.
procedure abandon_load();
begin
  for m: MshrId do
    if mshr[m].busy & mshr[m].line = load_line then
      mshr[m].load := false;
      if mshr[m].state = M_FAILED then free_mshr(m); endif;
    endif;
  endfor;
  core := C_RUN;
  undefine load_line;
end;

procedure check_load(a: Addr; v: Value);
begin
  if a = B0 then
    assert !b0_fresh | v = latest[B0] "load of B0 returned data older than the invalidate";
  else
    assert lost(a) | v = latest[a] "load did not see the latest committed store";
  endif;
end;

-- START

ruleset start: Scenario do startstate
begin
  scenario := start;
  undefine sb;
  sb_count := 0;
  undefine cache;
  cache.valid := false;
  for m: MshrId do
    free_mshr(m);
    undefine rch[m];
    rch[m].valid := false;
  endfor;
  undefine wb;
  wb.state := WB_EMPTY;
  undefine wch;
  wch.valid := false;
  bch := false;
  clear_words(dram);
  dram[A0] := 0;
  dram[A1] := 0;
  dram[B0] := 0;
  clear_words(tcm);
  tcm[T0] := 0;
  tcm[T1] := 0;
  reg := 0;
  undefine core_rmw;
  core_rmw.active := false;
  undefine sys;
  sys.phase := S_IDLE;
  undefine walk;
  walk.state := W_IDLE;
  core := C_RUN;
  undefine load_line;
  reset := RS_RUN;

  for a: Addr do
    latest[a] := 0;
    dropped[a] := 0;
  endfor;
  sys_count := 0;
  dma_count := 0;
  b0_fresh := true;
end;
endruleset;

-- CORE STORES

ruleset a: Addr do
  rule "commit store"
    reset = RS_RUN & core = C_RUN
    & (a = A0 | a = A1 | a = T0 | a = RG)
    & latest[a] < budget(a)
    & sb_count < SB_SIZE
    & (!is_dram(a) | dram_entries() < SB_SIZE - SB_KEPT)
  ==>
  begin
    latest[a] := latest[a] + 1;
    sb[sb_count].addr := a;
    sb[sb_count].value := latest[a];
    if a = RG then sb[sb_count].seen_t0 := latest[T0]; endif;
    sb_count := sb_count + 1;
  end;
endruleset;

-- CORE LOADS

ruleset a: Addr do
  rule "load DRAM"
    reset = RS_RUN & core = C_RUN & is_dram(a)
  ==>
  var k: SbCount;
  begin
    k := youngest_of(a);
    if k < SB_SIZE then
      check_load(a, sb[k].value);
    elsif cache.valid & cache.line = line_of(a) then
      check_load(a, cache.data[a]);
    else
      -- the bundle is squashed and waits for the line
      core := C_LOAD;
      load_line := line_of(a);
      if !held(line_of(a)) then
        if mshr_busy_for(line_of(a)) then
          for m: MshrId do
            if mshr[m].busy & mshr[m].line = line_of(a) then mshr[m].load := true; endif;
          endfor;
        else
          for m: MshrId do
            if !mshr[m].busy & !mshr_busy_for(line_of(a)) then
              allocate(m, line_of(a));
              mshr[m].load := true;
            endif;
          endfor;
        endif;
      endif;
    endif;
  end;
endruleset;

rule "load T0"
  reset = RS_RUN & core = C_RUN
==>
var k: SbCount;
begin
  k := youngest_of(T0);
  if k < SB_SIZE then
    check_load(T0, sb[k].value);
  else
    check_load(T0, tcm[T0]);
  endif;
end;

rule "load register"
  reset = RS_RUN & core = C_RUN
  & oldest_of(T0) = SB_SIZE & oldest_of(RG) = SB_SIZE
==>
begin
  check_load(RG, reg);
end;

rule "replay load"
  core = C_LOAD & !mshr_pending_for(load_line) & !held(load_line)
==>
begin
  -- a failed fill traps the replayed bundle precisely
  for m: MshrId do
    if mshr[m].busy & mshr[m].line = load_line & mshr[m].state = M_FAILED then
      free_mshr(m);
    endif;
  endfor;
  core := C_RUN;
  undefine load_line;
end;

rule "interrupt abandons load"
  core = C_LOAD
==>
begin
  abandon_load();
end;

-- CACHE MAINTENANCE

rule "clean LA"
  reset = RS_RUN & core = C_RUN & walk.state = W_IDLE & dram_entries() = 0
==>
begin
  walk.state := W_WAIT;
  walk.op := OP_CLEAN;
  walk.range := RANGE_LA;
  walk.owner := BY_CORE;
  clear_words(walk.snap);
  walk.snap[A0] := latest[A0];
  walk.snap[A1] := latest[A1];
end;

rule "clean and invalidate LB"
  reset = RS_RUN & core = C_RUN & walk.state = W_IDLE & dram_entries() = 0
==>
begin
  walk.state := W_WAIT;
  walk.op := OP_CLEAN_INV;
  walk.range := RANGE_LB;
  walk.owner := BY_CORE;
  walk.snap_dma := dma_count;
end;

rule "walk waits for covered MSHRs"
  walk.state = W_WAIT
  & !exists m: MshrId do mshr[m].busy & covers(walk.range, mshr[m].line) endexists
==>
begin
  walk.state := W_WALK;
end;

rule "walk set"
  walk.state = W_WALK
  & !(cache.valid & covers(walk.range, cache.line) & cache.dirty & wb.state != WB_EMPTY)
==>
begin
  if cache.valid & covers(walk.range, cache.line) then
    if cache.dirty then
      wb.state := WB_FULL;
      wb.line := cache.line;
      wb.data := cache.data;
      cache.dirty := false;
    endif;
    if walk.op = OP_CLEAN_INV then
      undefine cache;
      cache.valid := false;
    endif;
  endif;
  walk.state := W_FLUSH;
end;

rule "walk done"
  walk.state = W_FLUSH
  & !(wb.state != WB_EMPTY & covers(walk.range, wb.line))
==>
begin
  if walk.owner = BY_CORE & walk.op = OP_CLEAN then
    for a: Addr do
      if !isundefined(walk.snap[a]) then
        assert dram[a] >= walk.snap[a] | dropped[a] >= walk.snap[a] "clean finished before an older store reached DRAM";
      endif;
    endfor;
  endif;
  if walk.owner = BY_CORE & walk.range = RANGE_LB & walk.snap_dma = dma_count then
    b0_fresh := true;
  endif;
  undefine walk;
  walk.state := W_IDLE;
end;

-- STORE BUFFER TO D-CACHE

ruleset i: SbIndex do
  rule "drain DRAM store"
    i < sb_count & is_dram(sb[i].addr) & !older_same(i)
  ==>
  var a: Addr;
  var l: Line;
  var done: boolean;
  begin
    a := sb[i].addr;
    l := line_of(a);
    done := false;
    if cache.valid & cache.line = l then
      cache.data[a] := sb[i].value;
      cache.dirty := true;
      done := true;
    elsif mshr_busy_for(l) then
      -- the store data moves into the MSHR, a failed one waits for its replay
      for m: MshrId do
        if mshr[m].busy & mshr[m].line = l & mshr[m].state != M_FAILED then
          mshr[m].store[a] := sb[i].value;
          done := true;
        endif;
      endfor;
    elsif !held(l) then
      for m: MshrId do
        if !done & !mshr[m].busy then
          allocate(m, l);
          mshr[m].store[a] := sb[i].value;
          done := true;
        endif;
      endfor;
    endif;
    if done then
      sb_remove(i);
    endif;
  end;
endruleset;

-- D-CACHE FILLS

ruleset m: MshrId do
  -- a fill to a line with a write-back in flight waits for its B response
  rule "send AR"
    mshr[m].busy & mshr[m].state = M_REQ & !write_pending(mshr[m].line) & !rch[m].valid
  ==>
  begin
    mshr[m].state := M_READ;
  end;

  ruleset failed: boolean do
    rule "memory returns R"
      mshr[m].busy & mshr[m].state = M_READ & !rch[m].valid
    ==>
    begin
      rch[m].valid := true;
      rch[m].failed := failed;
      line_words(rch[m].data, mshr[m].line, dram);
    end;
  endruleset;

  rule "MSHR takes R"
    rch[m].valid
  ==>
  begin
    if !mshr[m].busy | mshr[m].state != M_READ then
      error "R response to an MSHR that does not expect one";
    endif;
    if rch[m].failed then
      if has_store(m) then
        -- the imprecise interrupt reports the address and the store data is dropped
        for a: Addr do
          if !isundefined(mshr[m].store[a]) then
            dropped[a] := mshr[m].store[a];
          endif;
        endfor;
        clear_words(mshr[m].store);
      endif;
      if mshr[m].load then
        mshr[m].state := M_FAILED;
      else
        free_mshr(m);
      endif;
    else
      mshr[m].fill := rch[m].data;
      mshr[m].state := M_FILLED;
    endif;
    undefine rch[m];
    rch[m].valid := false;
  end;

  rule "install line"
    mshr[m].busy & mshr[m].state = M_FILLED
    & !(cache.valid & cache.dirty & wb.state != WB_EMPTY)
  ==>
  begin
    assert !(cache.valid & cache.line = mshr[m].line) "fill for a line the cache holds";
    if cache.valid & cache.dirty then
      wb.state := WB_FULL;
      wb.line := cache.line;
      wb.data := cache.data;
    endif;
    cache.valid := true;
    cache.line := mshr[m].line;
    cache.dirty := has_store(m);
    cache.data := mshr[m].fill;
    for a: Addr do
      if !isundefined(mshr[m].store[a]) then cache.data[a] := mshr[m].store[a]; endif;
    endfor;
    free_mshr(m);
  end;
endruleset;

-- WRITE-BACK BUFFER

rule "send AW and W"
  wb.state = WB_FULL & !wch.valid
==>
begin
  wch.valid := true;
  wch.line := wb.line;
  wch.data := wb.data;
  wb.state := WB_SENT;
end;

rule "memory takes W"
  wch.valid & !bch
==>
begin
  for a: Addr do
    if is_dram(a) & line_of(a) = wch.line then
      assert wch.data[a] >= dram[a] "write-back older than DRAM";
      dram[a] := wch.data[a];
    endif;
  endfor;
  undefine wch;
  wch.valid := false;
  bch := true;
end;

rule "buffer takes B"
  bch
==>
begin
  if wb.state != WB_SENT then
    error "B response the write-back buffer does not expect";
  endif;
  undefine wb;
  wb.state := WB_EMPTY;
  bch := false;
end;

-- DTCM STORES AND REGISTERS

rule "register store drains"
  oldest_of(RG) < SB_SIZE & oldest_of(T0) > oldest_of(RG)
==>
var i: SbIndex;
begin
  i := oldest_of(RG);
  assert sb[i].value = reg + 1 "register write skipped or repeated";
  assert tcm[T0] >= sb[i].seen_t0 "register write passed an older TCM store";
  reg := sb[i].value;
  sb_remove(i);
end;

rule "system write requested"
  scenario = SC_BANK & sys.phase = S_IDLE & sys_count < SYS_WRITES
==>
begin
  sys_count := sys_count + 1;
  sys.phase := S_READ;
  sys.value := sys_count;
  sys.wait := 0;
end;

-- One DTCM bank cycle for the row that holds T0 and T1. A locked
-- read-modify-write finishes first, a starved system request wins next, then
-- the core.
ruleset contention: boolean do
  rule "bank cycle"
    core_rmw.active | sys.phase != S_IDLE | oldest_of(T0) < SB_SIZE
  ==>
  var i: SbIndex;
  var sys_won: boolean;
  begin
    sys_won := false;
    if core_rmw.active then
      i := oldest_of(T0);
      assert core_rmw.other = tcm[T1] "core read-modify-write overwrote a system write";
      assert sb[i].value = tcm[T0] + 1 "TCM store skipped or repeated";
      tcm[T0] := sb[i].value;
      undefine core_rmw;
      core_rmw.active := false;
      sb_remove(i);
    elsif sys.phase = S_WRITE then
      assert sys.other = tcm[T0] "system read-modify-write overwrote a core store";
      tcm[T1] := sys.value;
      undefine sys;
      sys.phase := S_IDLE;
      sys_won := true;
    elsif sys.phase = S_READ & sys.wait >= SYS_BOUND then
      sys.other := tcm[T0];
      sys.phase := S_WRITE;
      sys_won := true;
    elsif contention then
      -- a core load takes the bank
    elsif oldest_of(T0) < SB_SIZE & !(sys.phase = S_READ & sys.wait >= SYS_BOUND - 1) then
      -- no read-modify-write starts that would push a waiting system request past its bound
      core_rmw.active := true;
      core_rmw.other := tcm[T1];
    elsif sys.phase = S_READ then
      sys.other := tcm[T0];
      sys.phase := S_WRITE;
      sys_won := true;
    endif;
    if sys.phase = S_READ & !sys_won then
      sys.wait := sys.wait + 1;
    endif;
    if sys.phase = S_WRITE then
      sys.wait := 0;
    endif;
  end;
endruleset;

-- DMA AND CORE RESET

rule "DMA writes B0"
  scenario = SC_DRAM & dma_count < DMA_WRITES
==>
begin
  dma_count := dma_count + 1;
  dram[B0] := dma_count;
  latest[B0] := dma_count;
  b0_fresh := false;
end;

rule "host requests core reset"
  reset = RS_RUN
==>
begin
  if core = C_LOAD then abandon_load(); endif;
  reset := RS_DRAIN;
end;

rule "reset starts clean"
  reset = RS_DRAIN & sb_count = 0 & walk.state = W_IDLE
==>
begin
  walk.state := W_WAIT;
  walk.op := OP_CLEAN;
  walk.range := RANGE_ALL;
  walk.owner := BY_RESET;
  reset := RS_CLEAN;
end;

rule "reset clean done"
  reset = RS_CLEAN & walk.state = W_IDLE
==>
begin
  reset := RS_IDLE_WAIT;
end;

rule "core reset asserted"
  reset = RS_IDLE_WAIT & axi_idle()
  & forall m: MshrId do !mshr[m].busy endforall
==>
begin
  for a: Addr do
    if a = A0 | a = A1 then
      assert lost(a) | dram[a] = latest[a] "core reset lost a committed store";
    endif;
  endfor;
  assert tcm[T0] = latest[T0] & reg = latest[RG] "core reset lost a TCM or register store";
  undefine cache;
  cache.valid := false;
  for m: MshrId do free_mshr(m); endfor;
  reset := RS_RUN;
end;

-- INVARIANTS

invariant "latest committed store is visible"
  forall a: Addr do (a = A0 | a = A1) -> (lost(a) | visible(a) = latest[a]) endforall;

invariant "DRAM stores stay out of the kept entries"
  dram_entries() <= SB_SIZE - SB_KEPT;

invariant "system port starvation bound"
  sys.phase != S_READ | sys.wait <= SYS_BOUND;

invariant "failed fill held only for a waiting load"
  forall m: MshrId do
    (mshr[m].busy & mshr[m].state = M_FAILED)
      -> (mshr[m].load & core = C_LOAD & load_line = mshr[m].line)
  endforall;

invariant "one MSHR per line"
  forall m: MshrId do forall n: MshrId do
    (m != n & mshr[m].busy & mshr[n].busy) -> mshr[m].line != mshr[n].line
  endforall endforall;

invariant "one locked read-modify-write"
  !(core_rmw.active & sys.phase = S_WRITE);

liveness "store path drains"
  sb_count = 0 & core = C_RUN & reset = RS_RUN & walk.state = W_IDLE
  & wb.state = WB_EMPTY & !core_rmw.active & sys.phase = S_IDLE
  & forall m: MshrId do !mshr[m].busy endforall;
