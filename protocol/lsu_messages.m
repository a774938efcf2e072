-- ============================================================================
-- lsu_messages.m
-- Global ordering and AXI message model
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  NumWarps   : 2;
  NumLanes   : 2;
  NumSectors : 2;
  NumEntries : 2;
  NumSlots   : 1;
  MaxValue   : 2;
  MaxCount   : 7;

type
  warp_t   : scalarset(NumWarps);
  sector_t : scalarset(NumSectors);
  lane_t   : 0..NumLanes-1;
  entry_t  : 0..NumEntries-1;
  slot_t   : 0..NumSlots-1;
  value_t  : 0..MaxValue;
  epoch_t  : 0..1;
  count_t  : 0..MaxCount;
  reads_t  : 0..NumEntries;
  mask_t   : 0..2;

  -- Every lane of a sector reads and writes its one byte
  bytes_t   : array[lane_t] of value_t;
  flags_t   : array[lane_t] of boolean;
  sectors_t : array[lane_t] of sector_t;

  -- A load carries the values it must return, a store its data
  instr_t : record
    warp   : warp_t;
    store  : boolean;
    epoch  : epoch_t;
    live   : flags_t;
    sector : sectors_t;
    data   : bytes_t;
  end;

  coal_t : record
    busy    : boolean;
    instr   : instr_t;
    slot    : slot_t;
    pending : flags_t;
  end;

  entry_rec_t : record
    busy   : boolean;
    write  : boolean;
    sector : sector_t;
    warp   : warp_t;
    epoch  : epoch_t;
    slot   : slot_t;
    lanes  : flags_t;
  end;

  slot_rec_t : record
    busy  : boolean;
    warp  : warp_t;
    epoch : epoch_t;
    fin   : boolean;
    reads : reads_t;
    want  : bytes_t;
  end;

  addr_msg_t : record
    id     : entry_t;
    sector : sector_t;
  end;

  r_msg_t : record
    valid : boolean;
    data  : value_t;
  end;

  held_t : record
    valid : boolean;
    warp  : warp_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  coal          : coal_t;
  entries       : array[entry_t] of entry_rec_t;
  slots         : array[slot_t] of slot_rec_t;

  ar_chan       : array[entry_t] of addr_msg_t;
  ar_len        : reads_t;
  aw_chan       : array[entry_t] of addr_msg_t;
  aw_len        : reads_t;
  w_chan        : array[entry_t] of value_t;
  w_len         : reads_t;
  r_chan        : array[entry_t] of r_msg_t;
  b_chan        : array[entry_t] of boolean;

  mem           : array[sector_t] of value_t;
  golden        : array[sector_t] of value_t;

  epoch         : array[warp_t] of epoch_t;
  count         : array[warp_t] of array[epoch_t] of count_t;
  fence_pending : array[warp_t] of boolean;
  fence_epoch   : array[warp_t] of epoch_t;
  held          : held_t;

-- ============================================================================
-- Counts and fences
-- ============================================================================

procedure CountAdd(w : warp_t; e : epoch_t);
begin
  if count[w][e] = MaxCount then
    error "count overflow";
  endif;
  count[w][e] := count[w][e] + 1;
end;

procedure CountSub(w : warp_t; e : epoch_t);
begin
  if count[w][e] = 0 then
    error "count underflow";
  endif;
  count[w][e] := count[w][e] - 1;
end;

procedure CloseEpoch(w : warp_t);
begin
  fence_pending[w] := true;
  fence_epoch[w] := epoch[w];
  epoch[w] := 1 - epoch[w];
end;

-- Ghost: an access of warp w and epoch e is still held somewhere
function InFlight(w : warp_t; e : epoch_t) : boolean;
begin
  if coal.busy then
    if coal.instr.warp = w & coal.instr.epoch = e then
      return true;
    endif;
  endif;
  for id : entry_t do
    if entries[id].busy then
      if entries[id].warp = w & entries[id].epoch = e then
        return true;
      endif;
    endif;
  end;
  for s : slot_t do
    if slots[s].busy then
      if slots[s].warp = w & slots[s].epoch = e then
        return true;
      endif;
    endif;
  end;
  return false;
end;

function FenceReady(w : warp_t) : boolean;
begin
  return fence_pending[w] & count[w][fence_epoch[w]] = 0;
end;

-- ============================================================================
-- Tables
-- ============================================================================

function NextValue(v : value_t) : value_t;
begin
  if v = 1 then
    return 2;
  endif;
  return 1;
end;

function SlotFree() : boolean;
begin
  return exists s : slot_t do !slots[s].busy end;
end;

function LowestFreeSlot() : slot_t;
begin
  for s : slot_t do
    if !slots[s].busy then
      return s;
    endif;
  end;
  error "no free slot";
end;

function EntryFree() : boolean;
begin
  return exists id : entry_t do !entries[id].busy end;
end;

function LowestFreeEntry() : entry_t;
begin
  for id : entry_t do
    if !entries[id].busy then
      return id;
    endif;
  end;
  error "no free entry";
end;

procedure FreeEntry(id : entry_t);
begin
  if !entries[id].busy then
    error "entry freed twice";
  endif;
  undefine entries[id];
  entries[id].busy := false;
end;

procedure FreeSlot(s : slot_t);
begin
  if !slots[s].busy then
    error "slot freed twice";
  endif;
  undefine slots[s];
  slots[s].busy := false;
end;

-- Reads wait for an outstanding write to the sector, writes for any access
function Hazard(sector : sector_t; write : boolean) : boolean;
begin
  for id : entry_t do
    if entries[id].busy then
      if entries[id].sector = sector & (write | entries[id].write) then
        return true;
      endif;
    endif;
  end;
  return false;
end;

-- ============================================================================
-- Coalescer
-- ============================================================================

function AnyPending() : boolean;
begin
  return exists l : lane_t do coal.pending[l] end;
end;

function Leader() : lane_t;
begin
  for l : lane_t do
    if coal.pending[l] then
      return l;
    endif;
  end;
  error "no pending lane";
end;

function Served(l : lane_t; sector : sector_t) : boolean;
begin
  if coal.pending[l] then
    return coal.instr.sector[l] = sector;
  endif;
  return false;
end;

function PassAllowed() : boolean;
var leader : lane_t;
begin
  if !AnyPending() then
    return true;
  endif;
  leader := Leader();
  return EntryFree() & !Hazard(coal.instr.sector[leader], coal.instr.store);
end;

procedure Finish();
begin
  if coal.instr.store then
    CountSub(coal.instr.warp, coal.instr.epoch);
  else
    slots[coal.slot].fin := true;
  endif;
  undefine coal;
  coal.busy := false;
end;

-- ============================================================================
-- Channel queues
-- ============================================================================

procedure PopAr();
begin
  for i : entry_t do
    if i + 1 < ar_len then
      ar_chan[i] := ar_chan[i + 1];
    endif;
  end;
  ar_len := ar_len - 1;
  undefine ar_chan[ar_len];
end;

procedure PopAw();
begin
  for i : entry_t do
    if i + 1 < aw_len then
      aw_chan[i] := aw_chan[i + 1];
    endif;
  end;
  aw_len := aw_len - 1;
  undefine aw_chan[aw_len];
end;

procedure PopW();
begin
  for i : entry_t do
    if i + 1 < w_len then
      w_chan[i] := w_chan[i + 1];
    endif;
  end;
  w_len := w_len - 1;
  undefine w_chan[w_len];
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
begin
  undefine coal;
  coal.busy := false;
  for id : entry_t do
    undefine entries[id];
    entries[id].busy := false;
    undefine r_chan[id];
    r_chan[id].valid := false;
    b_chan[id] := false;
  end;
  for s : slot_t do
    undefine slots[s];
    slots[s].busy := false;
  end;
  undefine ar_chan;
  undefine aw_chan;
  undefine w_chan;
  ar_len := 0;
  aw_len := 0;
  w_len := 0;
  for s : sector_t do
    mem[s] := 0;
    golden[s] := 0;
  end;
  for w : warp_t do
    epoch[w] := 0;
    for e : epoch_t do
      count[w][e] := 0;
    end;
    fence_pending[w] := false;
    undefine fence_epoch[w];
  end;
  undefine held;
  held.valid := false;
end;

-- ============================================================================
-- Request port
-- ============================================================================

-- Pattern m: no lane, lane 0 alone, or both lanes (lane 1 alone mirrors
-- lane 0 alone). A store writes the value that its first sector does not
-- hold, so a stale read differs from the value it should have returned.
procedure Take(w : warp_t; store : boolean; m : mask_t; s0 : sector_t; s1 : sector_t);
var v : value_t;
    s : slot_t;
begin
  v := NextValue(golden[s0]);
  undefine coal;
  coal.busy := true;
  coal.instr.warp := w;
  coal.instr.store := store;
  coal.instr.epoch := epoch[w];
  coal.instr.live[0] := m >= 1;
  coal.instr.live[1] := m = 2;
  coal.instr.sector[0] := s0;
  coal.instr.sector[1] := s1;
  for l : lane_t do
    if !coal.instr.live[l] then
      undefine coal.instr.sector[l];
    elsif store then
      coal.instr.data[l] := v;
      golden[coal.instr.sector[l]] := v;
    else
      coal.instr.data[l] := golden[coal.instr.sector[l]];
    endif;
  end;
  coal.pending := coal.instr.live;
  CountAdd(w, epoch[w]);

  if !store then
    s := LowestFreeSlot();
    coal.slot := s;
    slots[s].busy := true;
    slots[s].warp := w;
    slots[s].epoch := epoch[w];
    slots[s].fin := false;
    slots[s].reads := 0;
    slots[s].want := coal.instr.data;
  endif;
end;

-- The intake and instruction queue are one stage here: a request is taken
-- when the coalescer is free, and a load only with a free gather slot
ruleset w : warp_t; m : mask_t; s0 : sector_t; s1 : sector_t do
  rule "store"
    !held.valid & !coal.busy & (m = 2 | s0 = s1)
  ==>
  begin
    Take(w, true, m, s0, s1);
  end;

  rule "load"
    !held.valid & !coal.busy & (m = 2 | s0 = s1) & SlotFree()
  ==>
  begin
    Take(w, false, m, s0, s1);
  end;
end;

-- A second fence of a warp stops the intake until the first one completes
ruleset w : warp_t do
  rule "fence"
    !held.valid
  ==>
  begin
    if fence_pending[w] then
      held.valid := true;
      held.warp := w;
    else
      CloseEpoch(w);
    endif;
  end;
end;

ruleset w : warp_t do
  rule "fence done"
    FenceReady(w)
  ==>
  begin
    if InFlight(w, fence_epoch[w]) then
      error "fence completed before an earlier access";
    endif;
    fence_pending[w] := false;
    undefine fence_epoch[w];
    if held.valid then
      if held.warp = w then
        undefine held;
        held.valid := false;
        CloseEpoch(w);
      endif;
    endif;
  end;
end;

-- ============================================================================
-- Coalescer and outstanding table
-- ============================================================================

-- Check and allocation in one step. A lane-less instruction only finishes.
rule "coalescer pass"
  coal.busy & PassAllowed()
==>
var leader : lane_t;
    sector : sector_t;
    id     : entry_t;
    served : flags_t;
begin
  if AnyPending() then
    leader := Leader();
    sector := coal.instr.sector[leader];
    id := LowestFreeEntry();
    for l : lane_t do
      served[l] := Served(l, sector);
    end;

    entries[id].busy := true;
    entries[id].write := coal.instr.store;
    entries[id].sector := sector;
    entries[id].warp := coal.instr.warp;
    entries[id].epoch := coal.instr.epoch;
    entries[id].lanes := served;

    if coal.instr.store then
      aw_chan[aw_len].id := id;
      aw_chan[aw_len].sector := sector;
      aw_len := aw_len + 1;
      w_chan[w_len] := coal.instr.data[leader];
      w_len := w_len + 1;
      CountAdd(coal.instr.warp, coal.instr.epoch);
    else
      entries[id].slot := coal.slot;
      ar_chan[ar_len].id := id;
      ar_chan[ar_len].sector := sector;
      ar_len := ar_len + 1;
      slots[coal.slot].reads := slots[coal.slot].reads + 1;
    endif;

    for l : lane_t do
      if served[l] then
        coal.pending[l] := false;
      endif;
    end;
  endif;

  if !AnyPending() then
    Finish();
  endif;
end;

-- ============================================================================
-- Memory
-- ============================================================================

-- The memory takes each channel in order but the two channels in any
-- order, and answers in any order across IDs
rule "memory read"
  ar_len > 0
==>
begin
  alias msg : ar_chan[0] do
    if r_chan[msg.id].valid | b_chan[msg.id] then
      error "AR with an ID in use";
    endif;
    r_chan[msg.id].valid := true;
    r_chan[msg.id].data := mem[msg.sector];
  end;
  PopAr();
end;

rule "memory write"
  aw_len > 0 & w_len > 0
==>
begin
  alias msg : aw_chan[0] do
    if r_chan[msg.id].valid | b_chan[msg.id] then
      error "AW with an ID in use";
    endif;
    mem[msg.sector] := w_chan[0];
    b_chan[msg.id] := true;
  end;
  PopAw();
  PopW();
end;

-- ============================================================================
-- Responses
-- ============================================================================

ruleset id : entry_t do
  rule "R"
    r_chan[id].valid
  ==>
  var s : slot_t;
  begin
    if !entries[id].busy then
      error "R for a free entry";
    endif;
    if entries[id].write then
      error "R for a write entry";
    endif;
    s := entries[id].slot;
    if !slots[s].busy | slots[s].reads = 0 then
      error "R for a slot that waits on no read";
    endif;

    for l : lane_t do
      if entries[id].lanes[l] then
        if isundefined(slots[s].want[l]) then
          error "lane filled twice";
        endif;
        if r_chan[id].data != slots[s].want[l] then
          error "load returned a value other than the last earlier store";
        endif;
        undefine slots[s].want[l];
      endif;
    end;
    slots[s].reads := slots[s].reads - 1;

    FreeEntry(id);
    undefine r_chan[id];
    r_chan[id].valid := false;
  end;

  rule "B"
    b_chan[id]
  ==>
  begin
    if !entries[id].busy then
      error "B for a free entry";
    endif;
    if !entries[id].write then
      error "B for a read entry";
    endif;
    CountSub(entries[id].warp, entries[id].epoch);
    FreeEntry(id);
    b_chan[id] := false;
  end;
end;

-- ============================================================================
-- Writeback
-- ============================================================================

ruleset s : slot_t do
  rule "load writeback"
    slots[s].busy & slots[s].fin & slots[s].reads = 0
  ==>
  begin
    for l : lane_t do
      if !isundefined(slots[s].want[l]) then
        error "load written back with a lane not filled";
      endif;
    end;
    CountSub(slots[s].warp, slots[s].epoch);
    FreeSlot(s);
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

-- One message per ID, and only for an entry of its kind
invariant "one request per ID"
  forall id : entry_t do
    (r_chan[id].valid -> entries[id].busy & !entries[id].write) &
    (b_chan[id] -> entries[id].busy & entries[id].write) &
    !(r_chan[id].valid & b_chan[id]) &
    forall i : entry_t do
      (i < ar_len -> ar_chan[i].id != id | !r_chan[id].valid) &
      (i < aw_len -> aw_chan[i].id != id | !b_chan[id])
    end
  end;

invariant "sector order"
  forall i : entry_t do
    forall j : entry_t do
      (i != j & entries[i].busy & entries[j].busy) ->
        (entries[i].sector != entries[j].sector |
         (!entries[i].write & !entries[j].write))
    end
  end;

-- With no store in flight the memory holds every accepted store in order
invariant "memory image"
  ((coal.busy & coal.instr.store) |
   (exists id : entry_t do entries[id].busy & entries[id].write end)) |
  (forall s : sector_t do mem[s] = golden[s] end);

-- Bounded progress: a fence whose earlier accesses are all complete can
-- complete now, whatever later accesses of its warp are in flight
invariant "fence progress"
  forall w : warp_t do
    (fence_pending[w] & !InFlight(w, fence_epoch[w])) -> FenceReady(w)
  end;

liveness "fences drain"
  forall w : warp_t do
    !fence_pending[w]
  end;
