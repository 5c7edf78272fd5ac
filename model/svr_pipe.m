-- ============================================================================
-- svr_pipe.m : mdc hit stage, modify slot, locate and scheduler entry
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================
const
  UbDepth    : 1;      -- update buffer entries, scaled to one per two descriptors
  MshrQDepth : 2;      -- operations waiting on the one MSHR
  WqDepth    : 2;      -- scheduler write entries, the last kept for write-backs
  HostWq     : 1;      -- write entries host writes may hold
  MaxFly     : 2;      -- host line operations in flight
  DrainGuard : true;   -- no drain of the descriptor held in the modify slot

-- ============================================================================
-- Types
-- ============================================================================
type
  PageId : 0..1;       -- page 0 compressed in one chunk, page 1 fresh
  LineId : 0..1;
  Value  : 0..2;       -- zero, small, raw (named by natural class)
  Pos    : 0..2;       -- line 0, line 1, inflation slot
  Unit   : enum { NoUnit, Chunk, Frame1, Frame2 };
  UbIdx  : 0..UbDepth-1;
  MqIdx  : 0..MshrQDepth-1;
  MqCnt  : 0..MshrQDepth;
  WqIdx  : 0..WqDepth-1;
  WqCnt  : 0..WqDepth;

  Desc : record
    unit  : Unit;
    cls   : array [LineId] of Value;   -- layout class (page 0), kept class (page 1)
    slotv : boolean;
    slotl : LineId;
  end;

  Op : record
    valid  : boolean;
    replay : boolean;   -- taken from the MSHR queue
    page  : PageId;
    line  : LineId;
    write : boolean;
    value : Value;
  end;

  Place : enum { PlaceNone, PlaceData };

  LocOp : record
    op    : Op;
    place : Place;
    unit  : Unit;
    pos   : Pos;
    deadv : boolean;    -- the write leaves an old copy of the line behind
    deadu : Unit;
    deadp : Pos;
  end;

  UbEnt : record
    valid : boolean;
    page  : PageId;
    desc  : Desc;
  end;

  Way : record
    valid : boolean;
    page  : PageId;
    desc  : Desc;
    dirty : boolean;
  end;

  Mshr : record
    valid : boolean;
    page  : PageId;
    ready : boolean;    -- fill data returned
    desc  : Desc;
    cnt   : MqCnt;
    q     : array [MqIdx] of Op;
  end;

  WqKind : enum { WqHost, WqDesc };

  WqEnt : record
    kind  : WqKind;
    unit  : Unit;       -- host write address
    pos   : Pos;
    value : Value;
    page  : PageId;     -- write-back address
    desc  : Desc;
  end;

-- ============================================================================
-- State
-- ============================================================================
var
  hit    : Op;                            -- hit stage (tag compare and data read)
  mod    : Op;                            -- modify slot
  snap   : Desc;                          -- bank read carried into the modify slot
  loc    : LocOp;                         -- locate output register
  ub     : array [UbIdx] of UbEnt;
  way    : Way;                           -- one set, one way
  mshr   : Mshr;
  wq     : array [WqIdx] of WqEnt;
  wqcnt  : WqCnt;
  ddesc  : array [PageId] of Desc;        -- descriptors in DRAM
  mem    : array [Unit] of array [Pos] of Value;
  taken  : array [Unit] of boolean;       -- frames handed out
  ghost  : array [PageId] of Desc;        -- descriptors in modify-slot order
  data   : array [PageId] of array [LineId] of Value;   -- last completed write
  rdfly  : array [PageId] of array [LineId] of boolean; -- read in flight
  wrfly  : array [PageId] of array [LineId] of boolean; -- write in flight

-- ============================================================================
-- Helpers
-- ============================================================================
function UbFind(p : PageId) : -1..UbDepth-1;
begin
  for i : UbIdx do
    if ub[i].valid & ub[i].page = p then
      return i;
    endif;
  endfor;
  return -1;
end;

function UbFree() : -1..UbDepth-1;
begin
  for i : UbIdx do
    if !ub[i].valid then
      return i;
    endif;
  endfor;
  return -1;
end;

function HostEntries() : WqCnt;
var n : WqCnt;
begin
  n := 0;
  for i : WqIdx do
    if i < wqcnt & wq[i].kind = WqHost then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function WqMatch(u : Unit; pos : Pos) : -1..WqDepth-1;
begin
  for i : WqIdx do
    if i < wqcnt & wq[i].kind = WqHost & wq[i].unit = u & wq[i].pos = pos then
      return i;
    endif;
  endfor;
  return -1;
end;

function WbMatch(p : PageId) : -1..WqDepth-1;
var r : -1..WqDepth-1;
begin
  r := -1;
  for i : WqIdx do
    if i < wqcnt & wq[i].kind = WqDesc & wq[i].page = p then
      r := i;
    endif;
  endfor;
  return r;
end;

function WbQueued() : boolean;
begin
  for i : WqIdx do
    if i < wqcnt & wq[i].kind = WqDesc then
      return true;
    endif;
  endfor;
  return false;
end;

-- Reads located before a write have all left locate once it is accepted, so
-- the copy it left behind is dead. The model drops it to save states.
procedure Bury(l : LocOp);
var j : -1..WqDepth-1;
begin
  if l.deadv then
    j := WqMatch(l.deadu, l.deadp);
    if j != -1 then
      for i : WqIdx do
        if i >= j & i < WqDepth - 1 then
          wq[i] := wq[i + 1];
        endif;
      endfor;
      undefine wq[WqDepth - 1];
      wqcnt := wqcnt - 1;
    endif;
    undefine mem[l.deadu][l.deadp];
  endif;
end;

procedure WqPush(e : WqEnt);
begin
  assert wqcnt < WqDepth "write queue overflow";
  wq[wqcnt] := e;
  wqcnt := wqcnt + 1;
end;

procedure WqPopHead();
begin
  for i : WqIdx do
    if i < WqDepth - 1 then
      wq[i] := wq[i + 1];
    endif;
  endfor;
  undefine wq[WqDepth - 1];
  wqcnt := wqcnt - 1;
end;

-- Placement of one operation and the descriptor after it
procedure Decide(o : Op; d : Desc; var nd : Desc; var nack : boolean;
                 var place : Place; var u : Unit; var pos : Pos;
                 var deadv : boolean; var deadp : Pos);
var f : Unit;
begin
  nd := d;
  nack := false;
  place := PlaceNone;
  u := d.unit;
  pos := o.line;
  deadv := false;
  deadp := o.line;
  if !o.write then
    if d.slotv & d.slotl = o.line then
      place := PlaceData;
      pos := 2;
    elsif d.unit != NoUnit & d.cls[o.line] != 0 then
      place := PlaceData;
    endif;
  elsif o.page = 0 then
    if o.value <= d.cls[o.line] then
      place := PlaceData;
      if d.slotv & d.slotl = o.line then
        nd.slotv := false;
        undefine nd.slotl;
        deadv := true;
        deadp := 2;
      endif;
    elsif !d.slotv | d.slotl = o.line then
      place := PlaceData;
      pos := 2;
      deadv := !d.slotv;
      nd.slotv := true;
      nd.slotl := o.line;
    else
      nack := true;
    endif;
  else
    nd.cls[o.line] := o.value;
    if d.unit = NoUnit & o.value != 0 then
      -- First non-zero write takes a frame in the modify slot
      if !taken[Frame1] then
        f := Frame1;
      elsif !taken[Frame2] then
        f := Frame2;
      else
        f := NoUnit;
      endif;
      assert f != NoUnit "no frame left for a first write";
      assert !taken[Frame1] & !taken[Frame2] "page takes a second frame";
      taken[f] := true;
      undefine mem[f];
      nd.unit := f;
      u := f;
    endif;
    if o.value != 0 then
      place := PlaceData;
    elsif d.unit != NoUnit & d.cls[o.line] != 0 then
      deadv := true;
    endif;
  endif;
end;

function InFlight() : 0..8;
var n : 0..8;
begin
  n := 0;
  for p : PageId do
    for l : LineId do
      if rdfly[p][l] | wrfly[p][l] then
        n := n + 1;
      endif;
    endfor;
  endfor;
  return n;
end;

procedure Retire(o : Op);
begin
  if o.write then
    wrfly[o.page][o.line] := false;
  else
    rdfly[o.page][o.line] := false;
  endif;
end;

-- ============================================================================
-- Start state
-- ============================================================================
startstate "reset"
  undefine hit;
  undefine mod;
  undefine snap;
  undefine loc;
  undefine ub;
  undefine way;
  undefine mshr;
  undefine wq;
  undefine ddesc;
  undefine mem;
  undefine ghost;

  hit.valid := false;
  mod.valid := false;
  loc.op.valid := false;
  for i : UbIdx do
    ub[i].valid := false;
  endfor;
  way.valid := false;
  mshr.valid := false;
  wqcnt := 0;

  -- Page 0: compressed, both lines small and stored, slot free
  ddesc[0].unit := Chunk;
  ddesc[0].cls[0] := 1;
  ddesc[0].cls[1] := 1;
  ddesc[0].slotv := false;
  mem[Chunk][0] := 1;
  mem[Chunk][1] := 1;

  -- Page 1: no storage, reads as zeros
  ddesc[1].unit := NoUnit;
  ddesc[1].cls[0] := 0;
  ddesc[1].cls[1] := 0;
  ddesc[1].slotv := false;

  for u : Unit do
    taken[u] := false;
  endfor;
  for p : PageId do
    ghost[p] := ddesc[p];
    for l : LineId do
      data[p][l] := p = 0 ? 1 : 0;
      rdfly[p][l] := false;
      wrfly[p][l] := false;
    endfor;
  endfor;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================
-- The inputs of a cycle are a new operation, the scheduler's ready and one
-- memory event. Reads of one line do not overlap in the model, since read
-- after read does not conflict and adds nothing here.
ruleset np : PageId; nl : LineId; kind : 0..3; ready : boolean; event : 0..2 do
  rule "cycle"
    -- kind 0 is no operation, 1 a read, 2 and 3 a write of the lower or higher value
    (kind = 0 | (!wrfly[np][nl] & !rdfly[np][nl] & InFlight() < MaxFly)) &
    (kind != 0 | (np = 0 & nl = 0))
  ==>
  var newop : Op;
      fillret : boolean;
      land : boolean;
      lacc : boolean;      -- locate output leaves this cycle
      madv : boolean;      -- modify slot leaves this cycle
      hadv : boolean;      -- hit stage does its read and leaves
      install : boolean;
      drain : boolean;
      d : Desc;
      nd : Desc;
      nack : boolean;
      deadv : boolean;
      deadp : Pos;
      place : Place;
      u : Unit;
      pos : Pos;
      i : -1..WqDepth-1;
      k : -1..UbDepth-1;
      e : WqEnt;
      v : Value;
      src : Op;
      fromq : boolean;
  begin
    -- event 1 returns a fill, event 2 lands the oldest queued write
    fillret := event = 1;
    land := event = 2;
    undefine newop;
    newop.valid := kind != 0;
    if kind != 0 then
      newop.replay := false;
      newop.page := np;
      newop.line := nl;
      newop.write := kind >= 2;
      if kind >= 2 then
        -- page 0 writes small or raw, page 1 writes zero or non-zero
        newop.value := np = 0 ? kind - 1 : kind - 2;
      endif;
    endif;

    -- ------------------------------------------------------------------------
    -- Scheduler entry from locate
    -- ------------------------------------------------------------------------
    lacc := false;
    if loc.op.valid then
      if loc.place = PlaceNone then
        lacc := true;
        if loc.op.write then
          data[loc.op.page][loc.op.line] := 0;
        else
          assert data[loc.op.page][loc.op.line] = 0 "read did not return the last completed write";
        endif;
      elsif ready then
        if loc.op.write then
          i := WqMatch(loc.unit, loc.pos);
          if i != -1 then
            wq[i].value := loc.op.value;
            lacc := true;
          elsif HostEntries() < HostWq & wqcnt < WqDepth then
            undefine e;
            e.kind := WqHost;
            e.unit := loc.unit;
            e.pos := loc.pos;
            e.value := loc.op.value;
            WqPush(e);
            lacc := true;
          endif;
          if lacc then
            data[loc.op.page][loc.op.line] := loc.op.value;
          endif;
        else
          i := WqMatch(loc.unit, loc.pos);
          if i != -1 then
            v := wq[i].value;
          else
            assert !isundefined(mem[loc.unit][loc.pos]) "read of a location never written";
            v := mem[loc.unit][loc.pos];
          endif;
          assert v = data[loc.op.page][loc.op.line] "read did not return the last completed write";
          lacc := true;
        endif;
      endif;
      if lacc then
        Retire(loc.op);
        if loc.op.write then
          Bury(loc);
        endif;
        undefine loc;
        loc.op.valid := false;
      endif;
    endif;

    -- ------------------------------------------------------------------------
    -- Write landing
    -- ------------------------------------------------------------------------
    if land & wqcnt > 0 then
      if wq[0].kind = WqHost then
        mem[wq[0].unit][wq[0].pos] := wq[0].value;
      else
        ddesc[wq[0].page] := wq[0].desc;
      endif;
      WqPopHead();
    endif;

    -- ------------------------------------------------------------------------
    -- Modify slot
    -- ------------------------------------------------------------------------
    madv := false;
    if mod.valid & !loc.op.valid then
      k := UbFind(mod.page);
      if k != -1 then
        d := ub[k].desc;
      else
        d := snap;
      endif;
      assert d = ghost[mod.page] "modify slot decided on a stale descriptor";
      Decide(mod, d, nd, nack, place, u, pos, deadv, deadp);
      if nack then
        Retire(mod);
        madv := true;
      elsif nd = d then
        madv := true;
      elsif k != -1 then
        ub[k].desc := nd;
        madv := true;
      elsif UbFree() != -1 then
        k := UbFree();
        ub[k].valid := true;
        ub[k].page := mod.page;
        ub[k].desc := nd;
        madv := true;
      else
        -- Update buffer full, so undo the frame taken above and wait
        if nd.unit != d.unit then
          taken[nd.unit] := false;
        endif;
      endif;
      if madv then
        if !nack & nd != d then
          assert way.valid & way.page = mod.page "update to a descriptor that is not cached";
          way.dirty := true;
        endif;
        ghost[mod.page] := nd;
        if !nack then
          loc.op := mod;
          loc.place := place;
          loc.unit := u;
          loc.pos := pos;
          loc.deadv := deadv;
          if deadv then
            loc.deadu := d.unit;
            loc.deadp := deadp;
          endif;
          if place = PlaceNone then
            undefine loc.unit;
            undefine loc.pos;
          endif;
        endif;
        undefine mod;
        mod.valid := false;
        undefine snap;
      endif;
    endif;

    -- ------------------------------------------------------------------------
    -- Bank port
    -- ------------------------------------------------------------------------
    install := false;
    if mshr.valid & mshr.ready & !(way.valid & way.page = mshr.page) &
       !(mod.valid & way.valid & mod.page = way.page) &
       !(way.valid & way.dirty & WbQueued()) then
      -- Victim written back with its update buffer entry merged in
      install := true;
      if way.valid then
        k := UbFind(way.page);
        if k != -1 then
          way.desc := ub[k].desc;
          undefine ub[k];
          ub[k].valid := false;
        endif;
        if way.dirty then
          undefine e;
          e.kind := WqDesc;
          e.page := way.page;
          e.desc := way.desc;
          WqPush(e);
        endif;
      endif;
      way.valid := true;
      way.page := mshr.page;
      way.desc := mshr.desc;
      way.dirty := false;
      mshr.ready := false;
      undefine mshr.desc;
    endif;

    -- MSHR replay goes ahead of new operations
    fromq := mshr.valid & !mshr.ready & mshr.cnt > 0 & way.valid & way.page = mshr.page;
    hadv := false;
    if !install & hit.valid & !mod.valid then
      hadv := true;
      src := hit;
      undefine hit;
      hit.valid := false;
      if mshr.valid & mshr.page = src.page & !src.replay then
        -- Joins the MSHR queue so that it stays behind older operations
        if mshr.cnt < MshrQDepth then
          mshr.q[mshr.cnt] := src;
          mshr.q[mshr.cnt].replay := false;
          mshr.cnt := mshr.cnt + 1;
        else
          Retire(src);
        endif;
      elsif way.valid & way.page = src.page then
        mod := src;
        mod.replay := false;
        snap := way.desc;
      elsif !mshr.valid then
        mshr.valid := true;
        mshr.page := src.page;
        mshr.ready := false;
        mshr.cnt := 1;
        mshr.q[0] := src;
        mshr.q[0].replay := false;
        for j : MqIdx do
          if j > 0 then
            undefine mshr.q[j];
          endif;
        endfor;
      else
        -- MSHR busy with another descriptor, NACK to the host port
        Retire(src);
      endif;
    endif;

    -- An entry does not drain while the modify slot holds an operation on its
    -- descriptor, because that operation carries an older bank read.
    drain := false;
    if !install & !hadv then
      for j : UbIdx do
        if !drain & ub[j].valid & !(DrainGuard & mod.valid & mod.page = ub[j].page) then
          assert way.valid & way.page = ub[j].page "update buffer entry for an uncached descriptor";
          way.desc := ub[j].desc;
          undefine ub[j];
          ub[j].valid := false;
          drain := true;
        endif;
      endfor;
    endif;

    -- ------------------------------------------------------------------------
    -- Fill return
    -- ------------------------------------------------------------------------
    if fillret & mshr.valid & !mshr.ready & isundefined(mshr.desc.unit) &
       !(way.valid & way.page = mshr.page) then
      i := WbMatch(mshr.page);
      if i != -1 then
        mshr.desc := wq[i].desc;
      else
        mshr.desc := ddesc[mshr.page];
      endif;
      mshr.ready := true;
    endif;

    -- ------------------------------------------------------------------------
    -- Hit stage intake
    -- ------------------------------------------------------------------------
    if !hit.valid then
      if fromq then
        hit := mshr.q[0];
        hit.replay := true;
        for j : MqIdx do
          if j < MshrQDepth - 1 then
            mshr.q[j] := mshr.q[j + 1];
          endif;
        endfor;
        undefine mshr.q[MshrQDepth - 1];
        mshr.cnt := mshr.cnt - 1;
        if mshr.cnt = 0 then
          undefine mshr;
          mshr.valid := false;
        endif;
      elsif newop.valid & !(mshr.valid & mshr.ready) then
        hit := newop;
        if newop.write then
          wrfly[np][nl] := true;
        else
          rdfly[np][nl] := true;
        endif;
      endif;
    endif;
  end;
end;

-- ============================================================================
-- Invariants
-- ============================================================================
invariant "frames handed out only to page 1"
  (taken[Frame1] -> ghost[1].unit = Frame1) & (taken[Frame2] -> ghost[1].unit = Frame2) &
  !taken[NoUnit] & !taken[Chunk];

invariant "update buffer holds cached descriptors only"
  forall j : UbIdx do ub[j].valid -> (way.valid & way.page = ub[j].page) endforall;

invariant "cached descriptor is current"
  way.valid ->
    (UbFind(way.page) != -1 ? ub[UbFind(way.page)].desc : way.desc) = ghost[way.page];

invariant "uncached descriptor is current in DRAM or its write-back"
  forall p : PageId do
    !(way.valid & way.page = p) ->
      ((mshr.valid & mshr.page = p & mshr.ready) ? mshr.desc = ghost[p] :
       (WbMatch(p) != -1 ? wq[WbMatch(p)].desc = ghost[p] : ddesc[p] = ghost[p]))
  endforall;

invariant "one MSHR per descriptor"
  mshr.valid -> !(way.valid & way.page = mshr.page & mshr.ready);

-- ============================================================================
-- Progress
-- ============================================================================
liveness "pipeline and write queue drain"
  !hit.valid & !mod.valid & !loc.op.valid & !mshr.valid & wqcnt = 0;
