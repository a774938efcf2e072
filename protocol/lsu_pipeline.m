-- ============================================================================
-- lsu_pipeline.m
-- Cycle model of the ordering and fence pipeline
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
  MaxCount   : 15;
  Budget     : 2;
  RoundLength : 3;
  KindsPerWarp : 12;
  NumRequests  : NumWarps * KindsPerWarp;
  NumResponses : 2 * NumEntries;

type
  warp_t   : 0..NumWarps-1;
  sector_t : 0..NumSectors-1;
  lane_t   : 0..NumLanes-1;
  entry_t  : 0..NumEntries-1;
  request_t  : 0..NumRequests;
  response_t : 0..NumResponses;
  slot_t   : 0..NumSlots-1;
  value_t  : 0..MaxValue;
  epoch_t  : 0..1;
  count_t  : 0..MaxCount;
  delta_t  : -16..16;
  reads_t  : 0..NumEntries;
  source_t : 0..2;
  choice_t : 0..3;
  budget_t : 0..Budget;
  round_t  : 0..RoundLength;

  flags_t   : array[lane_t] of boolean;
  bytes_t   : array[lane_t] of value_t;
  sectors_t : array[lane_t] of sector_t;

  -- Requests other than global ones
  other_t : enum { NoRequest, GlobalRequest, SharedLoad, SharedStore, Fence };

  -- Global instruction: a load carries the values it must return
  ginstr_t : record
    valid  : boolean;
    warp   : warp_t;
    store  : boolean;
    epoch  : epoch_t;
    live   : flags_t;
    sector : sectors_t;
    data   : bytes_t;
  end;

  loop_t : record
    valid   : boolean;
    instr   : ginstr_t;
    slot    : slot_t;
    pending : flags_t;
  end;

  -- Stage M sector request. empty: the cycle of a lane-less instruction.
  sreq_t : record
    valid  : boolean;
    empty  : boolean;
    write  : boolean;
    sector : sector_t;
    warp   : warp_t;
    epoch  : epoch_t;
    slot   : slot_t;
    lanes  : flags_t;
    data   : value_t;
    last   : boolean;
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

  axi_phase_t : enum { AxiFree, AxiQueued, AxiMemory };

  -- Request as the AXI queues and the memory hold it, by ID
  axi_rec_t : record
    phase  : axi_phase_t;
    write  : boolean;
    sector : sector_t;
    data   : value_t;
  end;

  r_reg_t : record
    valid : boolean;
    id    : entry_t;
    data  : value_t;
  end;

  b_reg_t : record
    valid : boolean;
    id    : entry_t;
  end;

  slot_rec_t : record
    busy    : boolean;
    warp    : warp_t;
    epoch   : epoch_t;
    fin     : boolean;
    reads   : reads_t;
    offered : boolean;
    want    : bytes_t;
  end;

  gres_t : record
    valid : boolean;
    slot  : slot_t;
  end;

  -- Shared pass: every lane of the modelled word, lane i on byte i
  spass_t : record
    valid : boolean;
    warp  : warp_t;
    store : boolean;
    epoch : epoch_t;
    live  : flags_t;
    data  : bytes_t;
  end;

  sres_t : record
    valid : boolean;
    warp  : warp_t;
    epoch : epoch_t;
  end;

  wb_kind_t : enum { WbLoad, WbFence };

  wb_reg_t : record
    valid : boolean;
    kind  : wb_kind_t;
    warp  : warp_t;
    epoch : epoch_t;
  end;

  held_t : record
    valid : boolean;
    warp  : warp_t;
  end;

  deltas_t : array[warp_t] of array[epoch_t] of delta_t;

-- ============================================================================
-- State
-- ============================================================================

var
  -- Global path
  loop          : loop_t;
  stage_m       : sreq_t;
  entries       : array[entry_t] of entry_rec_t;
  axi           : array[entry_t] of axi_rec_t;
  r_reg         : r_reg_t;
  b_reg         : b_reg_t;
  slots         : array[slot_t] of slot_rec_t;
  gres          : gres_t;
  mem           : array[sector_t] of value_t;
  golden        : array[sector_t] of value_t;

  -- Shared path
  spass         : spass_t;
  sbank         : spass_t;
  swrite        : spass_t;
  sres          : sres_t;
  smem          : bytes_t;
  sgolden       : bytes_t;

  -- Writeback, counts and fences
  wb            : wb_reg_t;
  last_source   : source_t;
  epoch         : array[warp_t] of epoch_t;
  count         : array[warp_t] of array[epoch_t] of count_t;
  fence_pending : array[warp_t] of boolean;
  fence_epoch   : array[warp_t] of epoch_t;
  held          : held_t;
  budget        : budget_t;
  requests_left : round_t;

  -- Ready terms of the next cycle, kept with the state to keep guards cheap
  takes_load    : boolean;
  takes_store   : boolean;
  takes_shared  : boolean;
  intake_open   : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function NextValue(v : value_t) : value_t;
begin
  if v = 1 then
    return 2;
  endif;
  return 1;
end;

function FenceReady(w : warp_t) : boolean;
begin
  return fence_pending[w] & count[w][fence_epoch[w]] = 0;
end;

function AnyFenceReady() : boolean;
begin
  return exists w : warp_t do FenceReady(w) end;
end;

function FenceWarp() : warp_t;
begin
  for w : warp_t do
    if FenceReady(w) then
      return w;
    endif;
  end;
  error "no fence ready";
end;

-- Ghost: an access of warp w and epoch e is held anywhere in the unit
function InFlight(w : warp_t; e : epoch_t) : boolean;
begin
  if loop.valid then
    if loop.instr.warp = w & loop.instr.epoch = e then return true; endif;
  endif;
  if stage_m.valid then
    if stage_m.warp = w & stage_m.epoch = e then return true; endif;
  endif;
  for id : entry_t do
    if entries[id].busy then
      if entries[id].warp = w & entries[id].epoch = e then return true; endif;
    endif;
  end;
  for s : slot_t do
    if slots[s].busy then
      if slots[s].warp = w & slots[s].epoch = e then return true; endif;
    endif;
  end;
  if spass.valid then
    if spass.warp = w & spass.epoch = e then return true; endif;
  endif;
  if sbank.valid then
    if sbank.warp = w & sbank.epoch = e then return true; endif;
  endif;
  if swrite.valid then
    if swrite.warp = w & swrite.epoch = e then return true; endif;
  endif;
  if sres.valid then
    if sres.warp = w & sres.epoch = e then return true; endif;
  endif;
  if wb.valid & wb.kind = WbLoad then
    if wb.warp = w & wb.epoch = e then return true; endif;
  endif;
  return false;
end;

-- ============================================================================
-- Outstanding table
-- ============================================================================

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

-- ============================================================================
-- Stage decisions
-- ============================================================================

-- Check and allocation use the table as it stands at the start of the cycle
function Allocates() : boolean;
begin
  if !stage_m.valid | stage_m.empty then
    return false;
  endif;
  return EntryFree() & !Hazard(stage_m.sector, stage_m.write);
end;

function MMoves() : boolean;
begin
  if !stage_m.valid then
    return true;
  endif;
  return stage_m.empty | Allocates();
end;

function AnyPending() : boolean;
begin
  return exists l : lane_t do loop.pending[l] end;
end;

function Leader() : lane_t;
begin
  for l : lane_t do
    if loop.pending[l] then
      return l;
    endif;
  end;
  error "no pending lane";
end;

function Served(l : lane_t; sector : sector_t) : boolean;
begin
  if loop.pending[l] then
    return loop.instr.sector[l] = sector;
  endif;
  return false;
end;

function LastPass() : boolean;
var sector : sector_t;
begin
  if !AnyPending() then
    return true;
  endif;
  sector := loop.instr.sector[Leader()];
  return forall l : lane_t do loop.pending[l] -> Served(l, sector) end;
end;

-- The loop is free at the end of the cycle
function LoopFrees() : boolean;
begin
  return !loop.valid | (MMoves() & LastPass());
end;

-- A global request enters the loop when the loop frees, a load only with a
-- free gather slot
function LoopTakes(store : boolean) : boolean;
begin
  return LoopFrees() & (store | SlotFree());
end;

-- ============================================================================
-- Shared decisions
-- ============================================================================

-- A sub-word store in the bank stage writes in the next cycle, so no pass
-- may enter the banks behind it
function BankMoves(sres_taken : boolean) : boolean;
begin
  if !sbank.valid then
    return true;
  endif;
  if sbank.store then
    return true;
  endif;
  return !sres.valid | sres_taken;
end;

function PassEnters(sres_taken : boolean) : boolean;
begin
  if !spass.valid then
    return false;
  endif;
  if sbank.valid & sbank.store then
    return false;
  endif;
  return BankMoves(sres_taken);
end;

-- ============================================================================
-- Writeback choice
-- ============================================================================

function SourceValid(s : source_t) : boolean;
begin
  switch s
    case 0: return sres.valid;
    case 1: return gres.valid;
    else    return AnyFenceReady();
  endswitch;
end;

-- Round robin, starting after the last winner. 3: the register holds.
function WbChoice(taken : boolean) : choice_t;
var s : source_t;
begin
  if wb.valid & !taken then
    return 3;
  endif;
  s := last_source;
  for i : 1..3 do
    s := (last_source + i) % 3;
    if SourceValid(s) then
      return s;
    endif;
  end;
  return 3;
end;

-- ============================================================================
-- Counts
-- ============================================================================

procedure Count(var delta : deltas_t; w : warp_t; e : epoch_t; d : delta_t);
begin
  delta[w][e] := delta[w][e] + d;
end;

procedure ApplyCounts(delta : deltas_t);
var c : -32..32;
begin
  for w : warp_t do
    for e : epoch_t do
      c := count[w][e] + delta[w][e];
      if c < 0 then
        error "count underflow";
      endif;
      if c > MaxCount then
        error "count overflow";
      endif;
      count[w][e] := c;
    end;
  end;
end;

procedure CloseEpoch(w : warp_t);
begin
  fence_pending[w] := true;
  fence_epoch[w] := epoch[w];
  epoch[w] := 1 - epoch[w];
end;

-- ============================================================================
-- Requests
-- ============================================================================

-- Request codes per warp: global loads 0-3 and stores 4-7 (no lane, lane 0
-- on sector 0 or 1, lanes 0 and 1 on sectors 0 and 1), shared load 8,
-- shared byte store of lane 0 or 1 at 9 and 10, fence 11
procedure Decode(req : request_t; var greq : ginstr_t; var other : other_t; var w : warp_t);
var kind    : 0..KindsPerWarp-1;
    pattern : 0..3;
    v       : value_t;
begin
  undefine greq;
  greq.valid := false;
  other := NoRequest;
  w := 0;
  if req != 0 then
    w := (req - 1) / KindsPerWarp;
    kind := (req - 1) % KindsPerWarp;
    if kind < 8 then
      other := GlobalRequest;
      pattern := kind % 4;
      greq.valid := true;
      greq.warp := w;
      greq.store := kind >= 4;
      greq.live[0] := pattern != 0;
      greq.live[1] := pattern = 3;
      if pattern = 2 then
        greq.sector[0] := 1;
      elsif pattern != 0 then
        greq.sector[0] := 0;
      endif;
      if pattern = 3 then
        greq.sector[1] := 1;
      endif;
      if greq.store & pattern != 0 then
        v := NextValue(golden[greq.sector[0]]);
        for l : lane_t do
          if greq.live[l] then
            greq.data[l] := v;
          endif;
        end;
      endif;
    elsif kind = 8 then
      other := SharedLoad;
      greq.live[0] := true;
      greq.live[1] := true;
    elsif kind < 11 then
      other := SharedStore;
      greq.live[0] := kind = 9;
      greq.live[1] := kind = 10;
    else
      other := Fence;
    endif;
  endif;
end;

-- ============================================================================
-- Clock edge
-- ============================================================================

-- One call is one rising edge. Every decision reads the state as it stands
-- at the start of the cycle, then the registers load.
procedure Clock(req : request_t; resp : response_t);
var delta      : deltas_t;
    wb_taken   : boolean;
    choice     : choice_t;
    win_warp   : warp_t;
    win_epoch  : epoch_t;
    sres_taken : boolean;
    gres_taken : boolean;
    fence_take : boolean;
    allocates  : boolean;
    m_moves    : boolean;
    g_accept   : boolean;
    bank_moves : boolean;
    pass_enter : boolean;
    last_pass  : boolean;
    id         : entry_t;
    alloc_id   : entry_t;
    leader     : lane_t;
    sector     : sector_t;
    served     : flags_t;
    next_m     : sreq_t;
    free_id    : array[entry_t] of boolean;
    beat_slot  : array[slot_t] of reads_t;
    alloc_slot : array[slot_t] of reads_t;
    fin_slot   : array[slot_t] of boolean;
    new_slot   : slot_t;
    merged     : bytes_t;
    instr      : ginstr_t;
    sread      : bytes_t;
    held_leaves : boolean;
    pending_start : array[warp_t] of boolean;
    greq       : ginstr_t;
    other      : other_t;
    w          : warp_t;
    rsel       : entry_t;
    bsel       : entry_t;
    r_ret      : boolean;
    b_ret      : boolean;
begin
  Decode(req, greq, other, w);
  r_ret := resp >= 1 & resp <= NumEntries;
  b_ret := resp > NumEntries;
  if r_ret then
    rsel := resp - 1;
  endif;
  if b_ret then
    bsel := resp - NumEntries - 1;
  endif;
  sread := smem;
  held_leaves := false;
  if held.valid then
    held_leaves := !fence_pending[held.warp];
  endif;
  for i : warp_t do
    pending_start[i] := fence_pending[i];
  end;
  for i : warp_t do
    for e : epoch_t do
      delta[i][e] := 0;
    end;
  end;
  for i : entry_t do
    free_id[i] := false;
  end;
  for s : slot_t do
    beat_slot[s] := 0;
    alloc_slot[s] := 0;
    fin_slot[s] := false;
  end;

  -- Writeback port and source choice
  wb_taken := wb.valid;
  choice := WbChoice(wb_taken);
  sres_taken := choice = 0;
  gres_taken := choice = 1;
  fence_take := choice = 2;
  switch choice
    case 0:
      win_warp := sres.warp;
      win_epoch := sres.epoch;
    case 1:
      win_warp := slots[gres.slot].warp;
      win_epoch := slots[gres.slot].epoch;
    case 2:
      win_warp := FenceWarp();
      win_epoch := fence_epoch[win_warp];
  endswitch;

  -- Combinational decisions
  allocates := Allocates();
  m_moves := MMoves();
  g_accept := false;
  if greq.valid & (!held.valid | held_leaves) then
    g_accept := LoopTakes(greq.store);
  endif;
  bank_moves := BankMoves(sres_taken);
  pass_enter := PassEnters(sres_taken);

  -- Registered R, one cycle after its handshake
  if r_reg.valid then
    id := r_reg.id;
    if !entries[id].busy then
      error "R for a free entry";
    endif;
    if entries[id].write then
      error "R for a write entry";
    endif;
    alias slot : slots[entries[id].slot] do
      if !slot.busy | slot.reads = 0 then
        error "R for a slot that waits on no read";
      endif;
      for l : lane_t do
        if entries[id].lanes[l] then
          if isundefined(slot.want[l]) then
            error "lane filled twice";
          endif;
          if r_reg.data != slot.want[l] then
            error "load returned a value other than the last earlier store";
          endif;
          undefine slot.want[l];
        endif;
      end;
    end;
    beat_slot[entries[id].slot] := 1;
    free_id[id] := true;
  endif;

  -- Registered B
  if b_reg.valid then
    id := b_reg.id;
    if !entries[id].busy then
      error "B for a free entry";
    endif;
    if !entries[id].write then
      error "B for a read entry";
    endif;
    Count(delta, entries[id].warp, entries[id].epoch, -1);
    free_id[id] := true;
  endif;

  -- Stage M: hazard check and allocation in one cycle. Completion goes
  -- with the last sector's allocation.
  if allocates then
    alloc_id := LowestFreeEntry();
    if axi[alloc_id].phase != AxiFree then
      error "ID reused while outstanding";
    endif;
    entries[alloc_id].busy := true;
    entries[alloc_id].write := stage_m.write;
    entries[alloc_id].sector := stage_m.sector;
    entries[alloc_id].warp := stage_m.warp;
    entries[alloc_id].epoch := stage_m.epoch;
    entries[alloc_id].lanes := stage_m.lanes;
    axi[alloc_id].phase := AxiQueued;
    axi[alloc_id].write := stage_m.write;
    axi[alloc_id].sector := stage_m.sector;
    if stage_m.write then
      axi[alloc_id].data := stage_m.data;
      Count(delta, stage_m.warp, stage_m.epoch, 1);
    else
      entries[alloc_id].slot := stage_m.slot;
      alloc_slot[stage_m.slot] := 1;
    endif;
  endif;
  if stage_m.valid & m_moves & stage_m.last then
    if stage_m.write then
      Count(delta, stage_m.warp, stage_m.epoch, -1);
    else
      fin_slot[stage_m.slot] := true;
    endif;
  endif;

  -- AXI queues and memory. The memory takes every request in the cycle it
  -- is valid and answers in any order across IDs, performing the access in
  -- the cycle of its response.
  undefine r_reg;
  r_reg.valid := false;
  undefine b_reg;
  b_reg.valid := false;
  if r_ret then
    r_reg.valid := true;
    r_reg.id := rsel;
    r_reg.data := mem[axi[rsel].sector];
    undefine axi[rsel];
    axi[rsel].phase := AxiFree;
  endif;
  if b_ret then
    mem[axi[bsel].sector] := axi[bsel].data;
    b_reg.valid := true;
    b_reg.id := bsel;
    undefine axi[bsel];
    axi[bsel].phase := AxiFree;
  endif;
  for i : entry_t do
    if axi[i].phase = AxiQueued then
      if !allocates | i != alloc_id then
        axi[i].phase := AxiMemory;
      endif;
    endif;
  end;

  -- Entries freed by R and B
  for i : entry_t do
    if free_id[i] then
      undefine entries[i];
      entries[i].busy := false;
    endif;
  end;

  -- Coalescer loop into stage M
  undefine next_m;
  next_m.valid := false;
  if loop.valid & m_moves then
    last_pass := LastPass();
    next_m.valid := true;
    next_m.warp := loop.instr.warp;
    next_m.epoch := loop.instr.epoch;
    next_m.write := loop.instr.store;
    next_m.last := last_pass;
    if !loop.instr.store then
      next_m.slot := loop.slot;
    endif;
    if AnyPending() then
      leader := Leader();
      sector := loop.instr.sector[leader];
      next_m.empty := false;
      next_m.sector := sector;
      for l : lane_t do
        served[l] := Served(l, sector);
      end;
      next_m.lanes := served;
      if loop.instr.store then
        next_m.data := loop.instr.data[leader];
      endif;
      for l : lane_t do
        if served[l] then
          loop.pending[l] := false;
        endif;
      end;
    else
      next_m.empty := true;
    endif;
    if last_pass then
      undefine loop;
      loop.valid := false;
    endif;
  endif;
  if m_moves then
    stage_m := next_m;
  endif;

  -- Intake into the loop; a load takes its gather slot here
  if held_leaves then
    CloseEpoch(held.warp);
    undefine held;
    held.valid := false;
  endif;
  if g_accept then
    instr := greq;
    instr.epoch := epoch[greq.warp];
    for l : lane_t do
      if instr.live[l] then
        if instr.store then
          golden[instr.sector[l]] := instr.data[l];
        else
          instr.data[l] := golden[instr.sector[l]];
        endif;
      endif;
    end;
    Count(delta, greq.warp, epoch[greq.warp], 1);
    budget := budget - 1;
    requests_left := requests_left - 1;
    loop.valid := true;
    loop.instr := instr;
    loop.pending := instr.live;
    if !instr.store then
      new_slot := LowestFreeSlot();
      loop.slot := new_slot;
    endif;
  endif;

  -- Gather slots
  if gres_taken then
    if !slots[gres.slot].busy then
      error "slot freed twice";
    endif;
    undefine slots[gres.slot];
    slots[gres.slot].busy := false;
    undefine gres;
    gres.valid := false;
  endif;
  for s : slot_t do
    if slots[s].busy then
      if !gres.valid & !slots[s].offered & slots[s].fin & slots[s].reads = 0 then
        for l : lane_t do
          if !isundefined(slots[s].want[l]) then
            error "load written back with a lane not filled";
          endif;
        end;
        gres.valid := true;
        gres.slot := s;
        slots[s].offered := true;
      endif;
      slots[s].reads := slots[s].reads + alloc_slot[s] - beat_slot[s];
      if fin_slot[s] then
        slots[s].fin := true;
      endif;
    endif;
  end;
  if g_accept & !instr.store then
    slots[new_slot].busy := true;
    slots[new_slot].warp := instr.warp;
    slots[new_slot].epoch := instr.epoch;
    slots[new_slot].fin := false;
    slots[new_slot].reads := 0;
    slots[new_slot].offered := false;
    slots[new_slot].want := instr.data;
  endif;

  -- Shared banks. The bank stage reads the word as it stands at the start
  -- of the cycle, the write stage writes it at the end.
  if sres_taken then
    undefine sres;
    sres.valid := false;
  endif;
  if sbank.valid & swrite.valid then
    error "two bank accesses in one cycle";
  endif;
  if swrite.valid then
    smem := swrite.data;
    Count(delta, swrite.warp, swrite.epoch, -1);
    undefine swrite;
    swrite.valid := false;
  endif;
  if sbank.valid & bank_moves then
    if sbank.store then
      for l : lane_t do
        if sbank.live[l] then
          merged[l] := sbank.data[l];
        else
          merged[l] := sread[l];
        endif;
      end;
      swrite := sbank;
      swrite.data := merged;
    else
      for l : lane_t do
        if sbank.live[l] then
          if sread[l] != sbank.data[l] then
            error "shared load returned a value other than the last earlier store";
          endif;
        endif;
      end;
      sres.valid := true;
      sres.warp := sbank.warp;
      sres.epoch := sbank.epoch;
    endif;
    undefine sbank;
    sbank.valid := false;
  endif;
  if pass_enter then
    sbank := spass;
    undefine spass;
    spass.valid := false;
  endif;

  -- Writeback register
  if wb_taken then
    if wb.kind = WbLoad then
      Count(delta, wb.warp, wb.epoch, -1);
    endif;
    undefine wb;
    wb.valid := false;
  endif;
  if choice != 3 then
    last_source := choice;
    wb.valid := true;
    wb.warp := win_warp;
    if fence_take then
      wb.kind := WbFence;
    else
      wb.kind := WbLoad;
      wb.epoch := win_epoch;
    endif;
  endif;

  -- Fence taken by the writeback unit
  if fence_take then
    if InFlight(win_warp, win_epoch) then
      error "fence completed before an earlier access";
    endif;
    fence_pending[win_warp] := false;
    undefine fence_epoch[win_warp];
  endif;

  -- Intake: fences and shared requests
  if !greq.valid & !held.valid & other = Fence then
    requests_left := requests_left - 1;
    if pending_start[w] | fence_pending[w] then
      held.valid := true;
      held.warp := w;
    else
      CloseEpoch(w);
    endif;
  endif;
  if !greq.valid & !held.valid & (other = SharedLoad | other = SharedStore) & !spass.valid then
    undefine spass;
    spass.valid := true;
    spass.warp := w;
    spass.epoch := epoch[w];
    spass.store := other = SharedStore;
    spass.live := greq.live;
    for l : lane_t do
      if !spass.live[l] then
        undefine spass.data[l];
      elsif spass.store then
        spass.data[l] := NextValue(sgolden[l]);
        sgolden[l] := spass.data[l];
      else
        spass.data[l] := sgolden[l];
      endif;
    end;
    Count(delta, w, epoch[w], 1);
    budget := budget - 1;
    requests_left := requests_left - 1;
  endif;

  ApplyCounts(delta);
end;

-- ============================================================================
-- Clock rules
-- ============================================================================

-- A response is returned only for a request that the memory holds
function ResponseOk(resp : response_t) : boolean;
begin
  if resp = 0 then
    return true;
  elsif resp <= NumEntries then
    return axi[resp - 1].phase = AxiMemory & !axi[resp - 1].write;
  else
    return axi[resp - NumEntries - 1].phase = AxiMemory &
           axi[resp - NumEntries - 1].write;
  endif;
end;

function IntakeOpen() : boolean;
begin
  if held.valid then
    return !fence_pending[held.warp];
  endif;
  return true;
end;

procedure UpdateReady();
begin
  takes_load := LoopTakes(false);
  takes_store := LoopTakes(true);
  takes_shared := !spass.valid | PassEnters(WbChoice(wb.valid) = 0);
  intake_open := IntakeOpen();
end;

-- An offer that would not be taken equals no offer, so it is left out
function RequestTaken(req : request_t) : boolean;
var kind : 0..KindsPerWarp-1;
begin
  if req = 0 then
    return true;
  endif;
  if !intake_open | requests_left = 0 then
    return false;
  endif;
  kind := (req - 1) % KindsPerWarp;
  if kind = 11 then
    return true;
  elsif budget = 0 then
    return false;
  elsif kind < 4 then
    return takes_load;
  elsif kind < 8 then
    return takes_store;
  endif;
  return takes_shared;
end;

-- Each rule is one clock edge under one choice of inputs: the request
-- offered and the R or B answered in this cycle
ruleset req : request_t; resp : response_t do
  rule "clock"
    ResponseOk(resp) & RequestTaken(req)
  ==>
  begin
    Clock(req, resp);
    UpdateReady();
  end;
end;
-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
begin
  undefine loop;
  loop.valid := false;
  undefine stage_m;
  stage_m.valid := false;
  for id : entry_t do
    undefine entries[id];
    entries[id].busy := false;
    undefine axi[id];
    axi[id].phase := AxiFree;
  end;
  undefine r_reg;
  r_reg.valid := false;
  undefine b_reg;
  b_reg.valid := false;
  for s : slot_t do
    undefine slots[s];
    slots[s].busy := false;
  end;
  undefine gres;
  gres.valid := false;
  for s : sector_t do
    mem[s] := 0;
    golden[s] := 0;
  end;

  undefine spass;
  spass.valid := false;
  undefine sbank;
  sbank.valid := false;
  undefine swrite;
  swrite.valid := false;
  undefine sres;
  sres.valid := false;
  for l : lane_t do
    smem[l] := 0;
    sgolden[l] := 0;
  end;

  undefine wb;
  wb.valid := false;
  last_source := 2;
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
  budget := Budget;
  requests_left := RoundLength;
  UpdateReady();
end;

function Idle() : boolean;
begin
  return !loop.valid & !stage_m.valid & !r_reg.valid & !b_reg.valid &
         !gres.valid & !spass.valid & !sbank.valid & !swrite.valid &
         !sres.valid & !wb.valid & !held.valid &
         (forall id : entry_t do !entries[id].busy end) &
         (forall s : slot_t do !slots[s].busy end) &
         (forall w : warp_t do !fence_pending[w] end);
end;

-- Not a clock edge: once the budget is spent and the unit has drained, the
-- next round of requests may start from the memory as it is
rule "next round"
  requests_left = 0 & Idle()
==>
begin
  budget := Budget;
  requests_left := RoundLength;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "one request per ID"
  forall id : entry_t do
    (axi[id].phase != AxiFree ->
       entries[id].busy & entries[id].write = axi[id].write &
       !(r_reg.valid & r_reg.id = id) & !(b_reg.valid & b_reg.id = id)) &
    !(r_reg.valid & b_reg.valid & r_reg.id = b_reg.id)
  end;

invariant "sector order"
  forall i : entry_t do
    forall j : entry_t do
      (i != j & entries[i].busy & entries[j].busy) ->
        (entries[i].sector != entries[j].sector |
         (!entries[i].write & !entries[j].write))
    end
  end;

invariant "memory image"
  (loop.valid & loop.instr.store) |
  (stage_m.valid & stage_m.write) |
  (exists id : entry_t do entries[id].busy & entries[id].write end) |
  (forall s : sector_t do mem[s] = golden[s] end);

invariant "shared image"
  (spass.valid & spass.store) | (sbank.valid & sbank.store) | swrite.valid |
  (forall l : lane_t do smem[l] = sgolden[l] end);

-- Bounded progress: a fence whose earlier accesses are all complete is
-- offered in this cycle, whatever later accesses of its warp are in flight
invariant "fence progress"
  forall w : warp_t do
    (fence_pending[w] & !InFlight(w, fence_epoch[w])) -> FenceReady(w)
  end;
