-- CONSTANTS

const
  QUEUE    : 2;   -- fetch queue blocks
  MAX_VER  : 3;   -- content versions per line or region
  LOADS    : 2;   -- region images (host writes and overlays) per region
  REPARTS  : 2;   -- REPART commands per run

-- TYPES

type
  -- D1 is the last block of line L0, D2 and D3 are line L1, so a bundle that
  -- starts in D1 straddles into L1. R0 is ITCM region 0, R4 lives in way 1.
  Scenario: enum { SC_FILL, SC_REGION };
  Block   : enum { D1, D2, D3, R0, R4 };
  Line    : enum { L0, L1 };
  Beat    : 0..1;
  Region  : enum { REG0, REG4 };
  RState  : enum { LOADING, SEALED, LIVE };
  Way     : enum { W0, W1 };   -- W1 stands for way 3, the first to convert
  WayMode : enum { AS_CACHE, DRAINING, AS_ITCM };
  Slot    : enum { DEMAND, PREFETCH };
  Version : 0..MAX_VER;
  F2State : enum { F2_EMPTY, F2_RAW, F2_DATA, F2_MISS };
  Command : enum { NO_CMD, OVL_LOAD, OVL_COMMIT, REPART };
  Place   : enum { IN_DRAM, IN_REG0, IN_REG4, NOWHERE };

  -- what the core does this cycle
  Event : enum { EV_NONE, EV_HOLD, EV_TO_D1, EV_TO_D3, EV_TO_R0, EV_TO_R4,
                 EV_SETUP_D2, EV_WRITE_R0, EV_BACK_EDGE, EV_INVAL };
  Arrival : enum { NO_BEAT, BEAT_OK, BEAT_ERR };

  Tag : record
    trap : boolean;
    ver  : Version;
    whole: boolean;   -- false for a partly written overlay
  end;

  Entry : record
    blk: Block;
    tag: Tag;
  end;

  CacheWay : record
    valid: boolean;
    line : Line;
    ver  : Version;
  end;

  Fill : record
    busy    : boolean;
    line    : Line;
    way     : Way;
    first   : Beat;
    got     : 0..2;
    poisoned: boolean;
    failed  : boolean;
    ver     : Version;   -- memory is read once per burst
  end;

  RegionState : record
    state: RState;
    ver  : Version;
    whole: boolean;
    bad  : boolean;   -- last transfer failed or was aborted
  end;

  Transfer : record
    open  : boolean;
    region: Region;
    beats : 0..1;
  end;

  Sequencer : record
    cmd   : Command;
    region: Region;
    step  : 0..2;
  end;

  Loop : record
    active : boolean;
    start  : Block;
    valid  : boolean;
    lb_blk : Block;   -- address the buffer was filled from
    lb_tag : Tag;
  end;

-- STATE

var
  scenario  : Scenario;
  f1_valid  : boolean;
  f1_blk    : Block;
  f2        : record state: F2State; blk: Block; tag: Tag; end;
  queue     : array [0..QUEUE-1] of Entry;
  count     : 0..QUEUE;
  cache     : array [Way] of CacheWay;
  way1      : WayMode;
  fill      : array [Slot] of Fill;
  dram_ver  : array [Line] of Version;
  region    : array [Region] of RegionState;
  xfer      : Transfer;
  seq       : Sequencer;
  loop0     : Loop;
  inval     : record active: boolean; snap: Version; end;

  -- reference state
  committed : Place;     -- where the last retired bundle came from
  need_dram : array [Line] of Version;     -- oldest version a fetch may return
  need_itcm : array [Region] of Version;
  reparts   : 0..REPARTS;

-- FUNCTIONS

function line_of(b: Block): Line;
begin
  if b = D1 then return L0; endif;
  return L1;
end;

function beat_of(b: Block): Beat;
begin
  if b = D2 then return 0; endif;
  return 1;
end;

function is_dram(b: Block): boolean;
begin
  return b = D1 | b = D2 | b = D3;
end;

function region_of(b: Block): Region;
begin
  if b = R4 then return REG4; endif;
  return REG0;
end;

function place_of(b: Block): Place;
begin
  if is_dram(b) then return IN_DRAM; endif;
  if b = R4 then return IN_REG4; endif;
  return IN_REG0;
end;

function exists_region(r: Region): boolean;
begin
  return r = REG0 | way1 = AS_ITCM;
end;

function way_allowed(w: Way): boolean;
begin
  return w = W0 | way1 = AS_CACHE;
end;

function hit_way(l: Line): Way;
begin
  if cache[W0].valid & cache[W0].line = l then return W0; endif;
  return W1;
end;

function hits(l: Line): boolean;
begin
  return (cache[W0].valid & cache[W0].line = l) | (cache[W1].valid & cache[W1].line = l);
end;

function fill_for(l: Line): boolean;
begin
  return exists s: Slot do fill[s].busy & fill[s].line = l endexists;
end;

function held(l: Line): boolean;
begin
  return inval.active & l = L1;
end;

function victim(): Way;
begin
  if way_allowed(W1) & (!cache[W1].valid | cache[W0].valid) then return W1; endif;
  return W0;
end;

function next_beat(s: Slot): Beat;
begin
  return (fill[s].first + fill[s].got) % 2;
end;

-- PROCEDURES

procedure trap_tag(var t: Tag);
begin
  undefine t;
  t.trap := true;
end;

procedure clear_f2();
begin
  undefine f2;
  f2.state := F2_EMPTY;
end;

procedure flush_queue();
begin
  undefine queue;
  count := 0;
end;

procedure drop_region(r: Region);
var k: 0..QUEUE;
begin
  k := 0;
  for i := 0 to QUEUE-1 do
    if i < count & (is_dram(queue[i].blk) | region_of(queue[i].blk) != r) then
      queue[k] := queue[i];
      k := k + 1;
    endif;
  endfor;
  for i := 0 to QUEUE-1 do
    if i >= k then undefine queue[i]; endif;
  endfor;
  count := k;
  if f2.state != F2_EMPTY & !is_dram(f2.blk) & region_of(f2.blk) = r then clear_f2(); endif;
end;

procedure start_fill(s: Slot; l: Line; w: Way; first: Beat);
begin
  fill[s].busy := true;
  fill[s].line := l;
  fill[s].way := w;
  fill[s].first := first;
  fill[s].got := 0;
  fill[s].poisoned := false;
  fill[s].failed := false;
  fill[s].ver := dram_ver[l];
end;

procedure free_fill(s: Slot);
begin
  undefine fill[s];
  fill[s].busy := false;
end;

procedure check_issue(b: Block; var t: Tag);
begin
  if !t.trap then
    if is_dram(b) then
      assert t.ver >= need_dram[line_of(b)] "fetch returned bytes from a line an invalidate covered";
    else
      assert t.whole "fetch returned bytes of a partly written overlay";
      assert t.ver >= need_itcm[region_of(b)] "fetch returned bytes from before the region's commit";
    endif;
  endif;
end;

procedure retire(b: Block; var t: Tag);
begin
  check_issue(b, t);
  if t.trap then
    committed := NOWHERE;
  else
    committed := place_of(b);
  endif;
  if loop0.active & !loop0.valid & loop0.start = b & !t.trap then
    loop0.valid := true;
    loop0.lb_blk := b;
    loop0.lb_tag := t;
  endif;
end;

procedure invalidate_loop_buffer();
begin
  loop0.valid := false;
  undefine loop0.lb_blk;
  undefine loop0.lb_tag;
end;

-- START

-- The fill scenario starts after boot and fetches DRAM code through fills,
-- code writes, invalidates and one REPART. The region scenario starts from
-- reset and fetches ITCM code through boot, overlays and REPART both ways.
ruleset start: Scenario do startstate
begin
  scenario := start;
  f1_valid := false;
  undefine f1_blk;
  clear_f2();
  flush_queue();
  for w: Way do
    undefine cache[w];
    cache[w].valid := false;
  endfor;
  way1 := AS_CACHE;
  for s: Slot do free_fill(s); endfor;
  dram_ver[L0] := 0;
  dram_ver[L1] := 0;
  for r: Region do
    region[r].state := LOADING;
    region[r].ver := 0;
    region[r].whole := true;
    region[r].bad := false;
  endfor;
  undefine xfer;
  xfer.open := false;
  undefine seq;
  seq.cmd := NO_CMD;
  undefine loop0;
  loop0.active := false;
  loop0.valid := false;
  undefine inval;
  inval.active := false;

  committed := NOWHERE;
  need_dram[L0] := 0;
  need_dram[L1] := 0;
  need_itcm[REG0] := 0;
  need_itcm[REG4] := 0;
  reparts := 0;
  if start = SC_FILL then
    region[REG0].state := LIVE;
    region[REG0].ver := 1;
    need_itcm[REG0] := 1;
    reparts := REPARTS - 1;
  endif;
end;
endruleset;

-- HOST, DMA AND MEMORY EVENTS

ruleset r: Region do
  rule "host sends OVL_LOAD"
    scenario = SC_REGION & seq.cmd = NO_CMD
  ==>
  begin
    seq.cmd := OVL_LOAD;
    seq.region := r;
    seq.step := 0;
  end;

  rule "host sends OVL_COMMIT"
    scenario = SC_REGION & seq.cmd = NO_CMD
  ==>
  begin
    seq.cmd := OVL_COMMIT;
    seq.region := r;
    seq.step := 0;
  end;

  rule "host writes region"
    scenario = SC_REGION & exists_region(r) & region[r].state = LOADING
    & !(xfer.open & xfer.region = r) & region[r].ver < LOADS
  ==>
  begin
    region[r].ver := region[r].ver + 1;
    region[r].whole := true;
  end;
endruleset;

rule "host sends REPART"
  seq.cmd = NO_CMD & reparts < REPARTS
==>
begin
  seq.cmd := REPART;
  undefine seq.region;
  seq.step := 0;
  reparts := reparts + 1;
end;

ruleset ok: boolean do
  rule "DMA writes overlay beat"
    xfer.open
  ==>
  var r: Region;
  begin
    r := xfer.region;
    if !ok then
      region[r].bad := true;
      region[r].whole := false;
      undefine xfer;
      xfer.open := false;
    elsif xfer.beats = 0 then
      region[r].ver := region[r].ver + 1;
      region[r].whole := false;
      xfer.beats := 1;
    else
      region[r].whole := true;
      region[r].state := SEALED;
      undefine xfer;
      xfer.open := false;
    endif;
  end;
endruleset;

rule "code written to L1"
  scenario = SC_FILL & dram_ver[L1] < 1
==>
begin
  dram_ver[L1] := dram_ver[L1] + 1;
end;

-- CLOCK

ruleset ev: Event; beat_slot: Slot; arrival: Arrival do
  rule "cycle"
    (arrival = NO_BEAT -> beat_slot = DEMAND)
    & (arrival != NO_BEAT -> (fill[beat_slot].busy & fill[beat_slot].got < 2))
    & (ev = EV_BACK_EDGE -> loop0.active)
    & (ev = EV_INVAL -> (scenario = SC_FILL & !inval.active))
    & (scenario = SC_REGION -> (ev != EV_TO_D1 & ev != EV_TO_D3 & ev != EV_SETUP_D2))
    & (scenario = SC_FILL -> ev != EV_TO_R4)
  ==>
  var b: Beat;
  var s: Slot;
  var r: Region;
  var l: Line;
  var t: Tag;
  var issued: boolean;
  var flushed: boolean;
  begin
    issued := false;
    flushed := false;

    -- fill beat
    if arrival != NO_BEAT then
      s := beat_slot;
      b := next_beat(s);
      if arrival = BEAT_ERR then
        fill[s].failed := true;
      endif;
      if f2.state = F2_MISS & line_of(f2.blk) = fill[s].line & beat_of(f2.blk) = b
         & !fill[s].poisoned then
        if arrival = BEAT_OK then
          f2.state := F2_DATA;
          f2.tag.trap := false;
          f2.tag.ver := fill[s].ver;
          f2.tag.whole := true;
        elsif s = DEMAND then
          -- the failing words reach the bundle, which traps precisely
          f2.state := F2_DATA;
          trap_tag(f2.tag);
        endif;
      endif;
      fill[s].got := fill[s].got + 1;
      if fill[s].got = 2 then
        if !fill[s].poisoned & !fill[s].failed then
          assert !(fill[s].way = W1 & way1 = AS_ITCM) "fill installed into a converted way";
          cache[fill[s].way].valid := true;
          cache[fill[s].way].line := fill[s].line;
          cache[fill[s].way].ver := fill[s].ver;
        endif;
        free_fill(s);
      endif;
    endif;

    -- command sequencer
    if seq.cmd = OVL_LOAD then
      r := seq.region;
      if (committed = IN_REG0 & r = REG0) | (committed = IN_REG4 & r = REG4)
         | !exists_region(r) | xfer.open | region[r].ver >= LOADS then
        -- refused with an error code, one overlay transfer at a time
      else
        -- bundles fetched from the old image must not retire after this
        drop_region(r);
        invalidate_loop_buffer();
        region[r].state := LOADING;
        region[r].bad := false;
        xfer.open := true;
        xfer.region := r;
        xfer.beats := 0;
      endif;
      undefine seq;
      seq.cmd := NO_CMD;
    elsif seq.cmd = OVL_COMMIT then
      r := seq.region;
      if !exists_region(r) | region[r].bad | region[r].state = LIVE then
        undefine seq;
        seq.cmd := NO_CMD;
      elsif xfer.open & xfer.region = r then
        -- wait for the transfer to end
      elsif region[r].state = LOADING then
        region[r].state := SEALED;
      else
        -- mark copies older than the image before the design drops them
        need_itcm[r] := region[r].ver;
        drop_region(r);
        invalidate_loop_buffer();
        region[r].state := LIVE;
        undefine seq;
        seq.cmd := NO_CMD;
      endif;
    elsif seq.cmd = REPART then
      if seq.step = 0 & (committed = IN_REG4 | (xfer.open & xfer.region = REG4)) then
        undefine seq;
        seq.cmd := NO_CMD;
      elsif way1 = AS_ITCM then
        -- region 4 goes back to the cache
        need_itcm[REG4] := region[REG4].ver + 1;
        drop_region(REG4);
        invalidate_loop_buffer();
        way1 := AS_CACHE;
        undefine seq;
        seq.cmd := NO_CMD;
      elsif seq.step = 0 then
        way1 := DRAINING;
        seq.step := 1;
      elsif !exists s2: Slot do fill[s2].busy & fill[s2].way = W1 endexists then
        undefine cache[W1];
        cache[W1].valid := false;
        invalidate_loop_buffer();
        way1 := AS_ITCM;
        region[REG4].state := LOADING;
        region[REG4].ver := region[REG4].ver + 1;
        region[REG4].whole := true;
        region[REG4].bad := false;
        undefine seq;
        seq.cmd := NO_CMD;
      endif;
    endif;

    -- range invalidate of L1, one set
    if inval.active then
      for w: Way do
        if cache[w].valid & cache[w].line = L1 then
          undefine cache[w];
          cache[w].valid := false;
        endif;
      endfor;
      need_dram[L1] := inval.snap;
      undefine inval;
      inval.active := false;
      -- younger bundles are refetched
      flush_queue();
      clear_f2();
      f1_valid := false;
      undefine f1_blk;
      invalidate_loop_buffer();
      flushed := true;
    endif;
    if ev = EV_INVAL then
      inval.active := true;
      inval.snap := dram_ver[L1];
      for s2: Slot do
        if fill[s2].busy & fill[s2].line = L1 then fill[s2].poisoned := true; endif;
      endfor;
    endif;

    -- loop set-up and loop-state writes
    if ev = EV_SETUP_D2 | ev = EV_WRITE_R0 then
      if ev = EV_SETUP_D2 then
        loop0.start := D2;
      else
        loop0.start := R0;
      endif;
      loop0.active := true;
      invalidate_loop_buffer();
    endif;

    -- back edge and redirects
    if !flushed & ev = EV_BACK_EDGE then
      if loop0.valid then
        assert loop0.lb_blk = loop0.start "loop buffer fed another loop's code";
        t := loop0.lb_tag;
        retire(loop0.lb_blk, t);
        issued := true;
        flush_queue();
        clear_f2();
        if loop0.start = D2 then
          f1_valid := true;
          f1_blk := D3;
        else
          f1_valid := false;
          undefine f1_blk;
        endif;
      else
        flush_queue();
        clear_f2();
        f1_valid := true;
        f1_blk := loop0.start;
      endif;
      flushed := true;
    endif;
    if !flushed & (ev = EV_TO_D1 | ev = EV_TO_D3 | ev = EV_TO_R0 | ev = EV_TO_R4) then
      flush_queue();
      clear_f2();
      f1_valid := true;
      switch ev
        case EV_TO_D1: f1_blk := D1;
        case EV_TO_D3: f1_blk := D3;
        case EV_TO_R0: f1_blk := R0;
        else f1_blk := R4;
      endswitch;
      flushed := true;
    endif;

    -- aligner
    if !flushed & !issued & ev != EV_HOLD & count > 0 then
      if queue[0].blk = D1 & !queue[0].tag.trap then
        -- the last bundle of D1 straddles into D2
        if count = 2 then
          assert queue[1].blk = D2 "straddle without its next block";
          retire(queue[0].blk, queue[0].tag);
          retire(queue[1].blk, queue[1].tag);
          if queue[1].tag.trap then
            clear_f2();
            f1_valid := false;
            undefine f1_blk;
            flushed := true;
          endif;
          flush_queue();
        endif;
      else
        retire(queue[0].blk, queue[0].tag);
        if queue[0].tag.trap then
          -- the trap redirects to the handler, which the model does not fetch
          flush_queue();
          clear_f2();
          f1_valid := false;
          undefine f1_blk;
          flushed := true;
        else
          if count = 2 then queue[0] := queue[1]; endif;
          undefine queue[count - 1];
          count := count - 1;
        endif;
      endif;
    endif;

    -- F2
    if f2.state = F2_RAW then
      r := region_of(f2.blk);
      if !(exists_region(r) & region[r].state = LIVE) then
        trap_tag(f2.tag);
      endif;
      f2.state := F2_DATA;
    elsif f2.state = F2_MISS then
      l := line_of(f2.blk);
      if held(l) then
        -- wait for the walk
      elsif hits(l) then
        f2.state := F2_DATA;
        f2.tag.trap := false;
        f2.tag.ver := cache[hit_way(l)].ver;
        f2.tag.whole := true;
      elsif !fill_for(l) & !fill[DEMAND].busy then
        start_fill(DEMAND, l, victim(), beat_of(f2.blk));
        if l = L0 & !hits(L1) & !fill_for(L1) & !fill[PREFETCH].busy & !held(L1) then
          start_fill(PREFETCH, L1, victim(), 0);
        endif;
      endif;
    elsif f2.state = F2_DATA & count < QUEUE then
      queue[count].blk := f2.blk;
      queue[count].tag := f2.tag;
      count := count + 1;
      clear_f2();
    endif;

    -- F1
    if f1_valid & f2.state = F2_EMPTY then
      f2.blk := f1_blk;
      if is_dram(f1_blk) then
        l := line_of(f1_blk);
        if !held(l) & hits(l) then
          f2.state := F2_DATA;
          f2.tag.trap := false;
          f2.tag.ver := cache[hit_way(l)].ver;
          f2.tag.whole := true;
        else
          f2.state := F2_MISS;
          undefine f2.tag;
        endif;
      else
        r := region_of(f1_blk);
        f2.state := F2_RAW;
        if exists_region(r) then
          f2.tag.trap := false;
          f2.tag.ver := region[r].ver;
          f2.tag.whole := region[r].whole;
        else
          trap_tag(f2.tag);
        endif;
      endif;
      switch f1_blk
        case D1: f1_blk := D2;
        case D2: f1_blk := D3;
      else
        f1_valid := false;
        undefine f1_blk;
      endswitch;
    endif;

  end;
endruleset;

-- INVARIANTS

invariant "retired code stays LIVE"
  (committed = IN_REG0 -> region[REG0].state = LIVE)
  & (committed = IN_REG4 -> (way1 = AS_ITCM & region[REG4].state = LIVE));

invariant "no hit in a converted way"
  way1 = AS_ITCM -> !cache[W1].valid;

invariant "one fill per line"
  !(fill[DEMAND].busy & fill[PREFETCH].busy & fill[DEMAND].line = fill[PREFETCH].line);

liveness "fetch settles"
  seq.cmd = NO_CMD & !inval.active & !xfer.open
  & !fill[DEMAND].busy & !fill[PREFETCH].busy & f2.state != F2_MISS;
