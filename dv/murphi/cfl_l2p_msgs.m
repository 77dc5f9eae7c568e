-- L2P map protocol messages

const
  LBA_COUNT: 2;
  WBUF_COUNT: 2;
  GROUP_SIZE: 2;
  VICTIM_UNITS: 2;
  HOST_UNITS: 6;
  GC_UNITS: 2;
  MAP_UNITS: 4;
  WRITE_LIMIT: 2;
  UNMAP_LIMIT: 1;
  READ_LIMIT: 2;
  EVICT_LIMIT: 1;
  VERSION_MAX: WRITE_LIMIT + 1;

  HOST_QUEUE_DEPTH: LBA_COUNT + WRITE_LIMIT;

  HOST_BASE: VICTIM_UNITS;
  GC_BASE: VICTIM_UNITS + HOST_UNITS;
  MAP_BASE: VICTIM_UNITS + HOST_UNITS + GC_UNITS;
  UNIT_COUNT: VICTIM_UNITS + HOST_UNITS + GC_UNITS + MAP_UNITS;

  -- victim contents at start
  VICTIM_LBA0: 0;
  VICTIM_MAP: 1;

type
  lba_t: 0..LBA_COUNT-1;
  wbuf_t: scalarset(WBUF_COUNT);
  ver_t: 0..VERSION_MAX;
  ppa_t: 0..UNIT_COUNT-1;
  epoch_t: 0..1;
  host_ptr_t: 0..HOST_UNITS;
  gc_ptr_t: 0..GC_UNITS;
  map_ptr_t: 0..MAP_UNITS;
  reads_t: 0..LBA_COUNT;
  count_t: 0..LBA_COUNT+1;

  sb_t: enum {SB_VICTIM, SB_HOST, SB_GC, SB_MAP};

  kind_t: enum {UNMAPPED, MAPPED, BUFFERED};
  entry_t: record
    kind: kind_t;
    ppa: ppa_t;
    wbuf: wbuf_t;
  end;
  page_t: array [lba_t] of entry_t;

  unit_state_t: enum {U_FREE, U_PLACED, U_PROGRAMMED, U_ERASED};
  content_t: enum {C_DATA, C_MAP, C_PAD};
  unit_t: record
    state: unit_state_t;
    content: content_t;
    lba: lba_t;
    ver: ver_t;
    page: page_t;
  end;

  -- host unit per LBA, serialized by the hazard CAM
  cmd_op_t: enum {OP_IDLE, OP_READ, OP_WRITE, OP_UNMAP};
  cmd_phase_t: enum {PH_MAP, PH_FLASH, PH_PARKED};
  cmd_t: record
    op: cmd_op_t;
    phase: cmd_phase_t;
    ver: ver_t;
    wbuf: wbuf_t;
    ppa: ppa_t;
    epoch: epoch_t;
  end;

  -- write buffer entry in the allocator
  wbuf_state_t: enum {W_FREE, W_PLACED, W_PROGRAMMED, W_CAS};
  wbuf_entry_t: record
    state: wbuf_state_t;
    lba: lba_t;
    ver: ver_t;
    ppa: ppa_t;
    committed: boolean;
  end;

  -- garbage collection of the victim
  gc_phase_t: enum {G_IDLE, G_LOOKUP, G_READ, G_FORCE, G_FINISH, G_DRAIN, G_DONE};
  reloc_state_t: enum {R_NONE, R_PLACED, R_CAS};
  reloc_t: record
    state: reloc_state_t;
    lba: lba_t;
    old: ppa_t;
    new: ppa_t;
  end;

  -- A miss fills from flash, or by a slot read from the metadata slot of
  -- its segment's writeback
  mshr_state_t: enum {M_IDLE, M_SLOT_READ, M_READ};

  -- requests into cfl_map
  host_req_op_t: enum {HQ_LOOKUP, HQ_WRITE, HQ_UNMAP};
  host_req_t: record
    valid: boolean;
    held: boolean;
    op: host_req_op_t;
    wbuf: wbuf_t;
    ver: ver_t;
  end;
  cas_req_t: record
    valid: boolean;
    held: boolean;
    lba: lba_t;
    ppa: ppa_t;
  end;
  gc_req_op_t: enum {GQ_LOOKUP, GQ_FORCE};
  gc_req_t: record
    valid: boolean;
    held: boolean;
    op: gc_req_op_t;
    lba: lba_t;
  end;

  -- responses out of cfl_map
  -- Lookup answers and wakes share one ordered path to cfl_cmd
  host_resp_op_t: enum {HS_LOOKUP, HS_WAKE};
  host_resp_t: record
    op: host_resp_op_t;
    lba: lba_t;
    entry: entry_t;
    epoch: epoch_t;
    wbuf: wbuf_t;
  end;
  cas_resp_t: record
    valid: boolean;
    ok: boolean;
  end;

var
  -- flash
  unit: array [ppa_t] of unit_t;
  host_ptr: host_ptr_t;
  gc_ptr: gc_ptr_t;
  map_ptr: map_ptr_t;
  valid_count: array [sb_t] of count_t;
  map_count: array [sb_t] of 0..1;

  -- host side
  cmd: array [lba_t] of cmd_t;
  ack_ver: array [lba_t] of ver_t;
  next_ver: array [lba_t] of 0..VERSION_MAX+1;
  writes: 0..WRITE_LIMIT;
  unmaps: 0..UNMAP_LIMIT;
  reads: 0..READ_LIMIT;
  quiet: boolean;

  -- allocator
  wbuf: array [wbuf_t] of wbuf_entry_t;

  -- map unit
  present: boolean;
  dirty: boolean;
  cache: page_t;
  mshr: mshr_state_t;
  mshr_ppa: ppa_t;
  directory: ppa_t;
  -- The writeback table entry holds its metadata slot (wb_page) until the
  -- program is done and no slot read of it is outstanding
  wb_active: boolean;
  wb_ppa: ppa_t;
  wb_page: page_t;
  wb_done: boolean;
  slot_read: boolean;
  evictions: 0..EVICT_LIMIT;
  epoch: epoch_t;
  epoch_reads: array [epoch_t] of reads_t;
  map_ver: array [lba_t] of ver_t;

  -- garbage collection
  gc_phase: gc_phase_t;
  gc_epoch: epoch_t;
  reloc: reloc_t;

  -- channels
  host_req: array [lba_t] of host_req_t;
  host_queue: array [0..HOST_QUEUE_DEPTH-1] of host_resp_t;
  host_queue_count: 0..HOST_QUEUE_DEPTH;
  cas_req: array [wbuf_t] of cas_req_t;
  cas_resp: array [wbuf_t] of cas_resp_t;
  gc_req: gc_req_t;
  gc_cas_req: cas_req_t;

-- functions

function sb_of(p: ppa_t): sb_t;
begin
  if p < HOST_BASE then
    return SB_VICTIM;
  elsif p < GC_BASE then
    return SB_HOST;
  elsif p < MAP_BASE then
    return SB_GC;
  else
    return SB_MAP;
  endif;
end;

function is_mapped_to(e: entry_t; p: ppa_t): boolean;
begin
  return e.kind = MAPPED & e.ppa = p;
end;

function is_buffered_in(e: entry_t; w: wbuf_t): boolean;
begin
  return e.kind = BUFFERED & e.wbuf = w;
end;

function mapped_entry(p: ppa_t): entry_t;
var e: entry_t;
begin
  undefine e;
  e.kind := MAPPED;
  e.ppa := p;
  return e;
end;

function buffered_entry(w: wbuf_t): entry_t;
var e: entry_t;
begin
  undefine e;
  e.kind := BUFFERED;
  e.wbuf := w;
  return e;
end;

function unmapped_entry(): entry_t;
var e: entry_t;
begin
  undefine e;
  e.kind := UNMAPPED;
  return e;
end;

-- The current L2P value of an LBA is the cached copy, else the
-- writeback copy in flight, else the page the directory points at.
function l2p(l: lba_t): entry_t;
begin
  if present then
    return cache[l];
  elsif wb_active & !wb_done then
    return wb_page[l];
  else
    return unit[directory].page[l];
  endif;
end;

-- Place one unit at the host stream's write point
procedure place_host(c: content_t; l: lba_t; v: ver_t);
begin
  assert host_ptr < HOST_UNITS "host stream overflow";
  undefine unit[HOST_BASE + host_ptr];
  unit[HOST_BASE + host_ptr].state := U_PLACED;
  unit[HOST_BASE + host_ptr].content := c;
  if c = C_DATA then
    unit[HOST_BASE + host_ptr].lba := l;
    unit[HOST_BASE + host_ptr].ver := v;
  endif;
  host_ptr := host_ptr + 1;
end;

-- Place one unit at the GC stream's write point
procedure place_gc(c: content_t; l: lba_t; v: ver_t);
begin
  assert gc_ptr < GC_UNITS "GC stream overflow";
  undefine unit[GC_BASE + gc_ptr];
  unit[GC_BASE + gc_ptr].state := U_PLACED;
  unit[GC_BASE + gc_ptr].content := c;
  if c = C_DATA then
    unit[GC_BASE + gc_ptr].lba := l;
    unit[GC_BASE + gc_ptr].ver := v;
  endif;
  gc_ptr := gc_ptr + 1;
end;

-- Place one unit at the map stream's write point
procedure place_map(c: content_t; p: page_t);
begin
  assert map_ptr < MAP_UNITS "map stream overflow";
  undefine unit[MAP_BASE + map_ptr];
  unit[MAP_BASE + map_ptr].state := U_PLACED;
  unit[MAP_BASE + map_ptr].content := c;
  if c = C_MAP then
    unit[MAP_BASE + map_ptr].page := p;
  endif;
  map_ptr := map_ptr + 1;
end;

-- Pad the open die group of a stream if it holds ppa p
procedure pad_host(p: ppa_t);
var dummy_lba: lba_t; dummy_ver: ver_t;
begin
  undefine dummy_lba;
  undefine dummy_ver;
  if unit[p].state = U_PLACED & (p - HOST_BASE) / GROUP_SIZE = host_ptr / GROUP_SIZE then
    cover "a parked read pads the host die group" true;
    while host_ptr % GROUP_SIZE != 0 do
      place_host(C_PAD, dummy_lba, dummy_ver);
    endwhile;
  endif;
end;

procedure pad_gc_open();
var dummy_lba: lba_t; dummy_ver: ver_t;
begin
  undefine dummy_lba;
  undefine dummy_ver;
  while gc_ptr % GROUP_SIZE != 0 do
    place_gc(C_PAD, dummy_lba, dummy_ver);
  endwhile;
end;

-- Pad the map stream's open die group if it holds the writeback in flight
procedure pad_map_writeback();
var dummy_page: page_t;
begin
  undefine dummy_page;
  if wb_active & !wb_done then
    if (wb_ppa - MAP_BASE) / GROUP_SIZE = map_ptr / GROUP_SIZE then
      while map_ptr % GROUP_SIZE != 0 do
        place_map(C_PAD, dummy_page);
      endwhile;
    endif;
  endif;
end;

-- Copy the segment out to the map stream and free the cache slot
procedure write_back();
begin
  assert !wb_active "second writeback of the segment in flight";
  wb_active := true;
  wb_done := false;
  slot_read := false;
  wb_ppa := MAP_BASE + map_ptr;
  wb_page := cache;
  place_map(C_MAP, cache);
  present := false;
  dirty := false;
  undefine cache;
end;

-- Free the writeback table entry and its metadata slot
procedure free_writeback();
begin
  wb_active := false;
  wb_done := false;
  slot_read := false;
  undefine wb_ppa;
  undefine wb_page;
end;

-- Start a miss, or merge into the MSHR already open. A miss to a segment
-- whose writeback is in flight reads the writeback's metadata slot and asks
-- for no pad.
procedure start_miss();
begin
  if mshr = M_IDLE then
    if wb_active then
      cover "a miss fills by slot read" true;
      mshr := M_SLOT_READ;
      slot_read := true;
    else
      mshr := M_READ;
      mshr_ppa := directory;
    endif;
  else
    cover "a second request waits behind a slot read" mshr = M_SLOT_READ;
  endif;
end;

-- Replay every request held in the MSHR
procedure replay_waiters();
begin
  for l: lba_t do
    if host_req[l].valid then
      host_req[l].held := false;
    endif;
  endfor;
  for w: wbuf_t do
    if cas_req[w].valid then
      cas_req[w].held := false;
    endif;
  endfor;
  if gc_req.valid then
    gc_req.held := false;
  endif;
  if gc_cas_req.valid then
    gc_cas_req.held := false;
  endif;
end;

procedure count_down(e: entry_t);
begin
  if e.kind = MAPPED then
    assert valid_count[sb_of(e.ppa)] > 0 "valid count underflow";
    valid_count[sb_of(e.ppa)] := valid_count[sb_of(e.ppa)] - 1;
  endif;
end;

procedure count_up(p: ppa_t);
begin
  valid_count[sb_of(p)] := valid_count[sb_of(p)] + 1;
end;

-- Send a program CAS once the entry is programmed and committed
procedure send_cas(w: wbuf_t);
begin
  assert !cas_req[w].valid "CAS slot busy";
  cas_req[w].valid := true;
  cas_req[w].held := false;
  cas_req[w].lba := wbuf[w].lba;
  cas_req[w].ppa := wbuf[w].ppa;
  wbuf[w].state := W_CAS;
end;

procedure push_host(r: host_resp_t);
begin
  assert host_queue_count < HOST_QUEUE_DEPTH "host response queue overflow";
  host_queue[host_queue_count] := r;
  host_queue_count := host_queue_count + 1;
end;

procedure send_lookup_resp(l: lba_t; e: entry_t; ep: epoch_t);
var r: host_resp_t;
begin
  undefine r;
  r.op := HS_LOOKUP;
  r.lba := l;
  r.entry := e;
  if e.kind = MAPPED then
    r.epoch := ep;
  endif;
  push_host(r);
end;

-- The model drops a wake that no read can see, to save states
procedure send_wake(w: wbuf_t);
var r: host_resp_t; seen: boolean;
begin
  seen := false;
  for l: lba_t do
    if cmd[l].op = OP_READ & cmd[l].phase = PH_PARKED & cmd[l].wbuf = w then
      seen := true;
    endif;
  endfor;
  for i: 0..HOST_QUEUE_DEPTH-1 do
    if i < host_queue_count then
      if host_queue[i].op = HS_LOOKUP then
        if is_buffered_in(host_queue[i].entry, w) then
          seen := true;
        endif;
      endif;
    endif;
  endfor;
  if seen then
    undefine r;
    r.op := HS_WAKE;
    r.wbuf := w;
    push_host(r);
  endif;
end;

procedure send_lookup(l: lba_t);
begin
  assert !host_req[l].valid "host request slot busy";
  undefine host_req[l];
  host_req[l].valid := true;
  host_req[l].held := false;
  host_req[l].op := HQ_LOOKUP;
end;

procedure finish_cmd(l: lba_t);
begin
  undefine cmd[l];
  cmd[l].op := OP_IDLE;
end;

procedure clear_host_req(l: lba_t);
begin
  undefine host_req[l];
  host_req[l].valid := false;
end;

-- Check the directory, then force a writeback if the map page is live
procedure gc_check_map_page();
begin
  if directory = VICTIM_MAP then
    gc_phase := G_FORCE;
    gc_req.valid := true;
    gc_req.held := false;
    gc_req.op := GQ_FORCE;
  else
    gc_phase := G_FINISH;
    pad_gc_open();
    pad_map_writeback();
  endif;
end;

-- Deliver a liveness answer to the walk
procedure gc_take_lookup(e: entry_t);
begin
  if gc_phase != G_LOOKUP | gc_req.op != GQ_LOOKUP then
    error "GC got a lookup answer it does not expect";
  endif;
  undefine gc_req;
  gc_req.valid := false;
  if is_mapped_to(e, VICTIM_LBA0) then
    cover "GC finds a live data unit" true;
    gc_phase := G_READ;
  else
    gc_check_map_page();
  endif;
end;

procedure gc_take_force();
begin
  if gc_phase != G_FORCE | gc_req.op != GQ_FORCE then
    error "GC got a writeback answer it does not expect";
  endif;
  undefine gc_req;
  gc_req.valid := false;
  gc_phase := G_FINISH;
  pad_gc_open();
  pad_map_writeback();
end;

-- start state

startstate
begin
  -- victim holds LBA 0 and the segment's map page
  for p: ppa_t do
    undefine unit[p];
    unit[p].state := U_FREE;
  endfor;
  unit[VICTIM_LBA0].state := U_PROGRAMMED;
  unit[VICTIM_LBA0].content := C_DATA;
  unit[VICTIM_LBA0].lba := 0;
  unit[VICTIM_LBA0].ver := 1;
  unit[VICTIM_MAP].state := U_PROGRAMMED;
  unit[VICTIM_MAP].content := C_MAP;
  unit[VICTIM_MAP].page[0] := mapped_entry(VICTIM_LBA0);
  unit[VICTIM_MAP].page[1] := unmapped_entry();
  host_ptr := 0;
  gc_ptr := 0;
  map_ptr := 0;
  for s: sb_t do
    valid_count[s] := 0;
    map_count[s] := 0;
  endfor;
  valid_count[SB_VICTIM] := 1;
  map_count[SB_VICTIM] := 1;

  for l: lba_t do
    finish_cmd(l);
    next_ver[l] := 2;
    clear_host_req(l);
  endfor;
  for i: 0..HOST_QUEUE_DEPTH-1 do
    undefine host_queue[i];
  endfor;
  host_queue_count := 0;
  ack_ver[0] := 1;
  ack_ver[1] := 0;
  map_ver[0] := 1;
  map_ver[1] := 0;
  writes := 0;
  unmaps := 0;
  reads := 0;
  quiet := false;

  for w: wbuf_t do
    undefine wbuf[w];
    wbuf[w].state := W_FREE;
    undefine cas_req[w];
    cas_req[w].valid := false;
    undefine cas_resp[w];
    cas_resp[w].valid := false;
  endfor;

  present := false;
  dirty := false;
  undefine cache;
  mshr := M_IDLE;
  undefine mshr_ppa;
  directory := VICTIM_MAP;
  free_writeback();
  evictions := 0;
  epoch := 0;
  epoch_reads[0] := 0;
  epoch_reads[1] := 0;

  gc_phase := G_IDLE;
  undefine gc_epoch;
  undefine reloc;
  reloc.state := R_NONE;
  undefine gc_req;
  gc_req.valid := false;
  undefine gc_cas_req;
  gc_cas_req.valid := false;
end;

-- host commands

ruleset l: lba_t do

  rule "host read starts"
    cmd[l].op = OP_IDLE & reads < READ_LIMIT
  ==>
  begin
    reads := reads + 1;
    cmd[l].op := OP_READ;
    cmd[l].phase := PH_MAP;
    send_lookup(l);
  end;

  -- Take a write buffer entry and place it in the host stream
  ruleset w: wbuf_t do
    rule "host write starts"
      cmd[l].op = OP_IDLE & writes < WRITE_LIMIT & wbuf[w].state = W_FREE
    ==>
    begin
      assert !cas_req[w].valid "buffer entry reused with a CAS pending";
      writes := writes + 1;
      cmd[l].op := OP_WRITE;
      cmd[l].phase := PH_MAP;
      cmd[l].ver := next_ver[l];
      next_ver[l] := next_ver[l] + 1;
      wbuf[w].state := W_PLACED;
      wbuf[w].lba := l;
      wbuf[w].ver := cmd[l].ver;
      wbuf[w].ppa := HOST_BASE + host_ptr;
      wbuf[w].committed := false;
      place_host(C_DATA, l, cmd[l].ver);
      assert !host_req[l].valid "host request slot busy";
      undefine host_req[l];
      host_req[l].valid := true;
      host_req[l].held := false;
      host_req[l].op := HQ_WRITE;
      host_req[l].wbuf := w;
      host_req[l].ver := cmd[l].ver;
    end;
  endruleset;

  rule "host unmap starts"
    cmd[l].op = OP_IDLE & unmaps < UNMAP_LIMIT
  ==>
  begin
    cmd[l].op := OP_UNMAP;
    cmd[l].phase := PH_MAP;
    unmaps := unmaps + 1;
    assert !host_req[l].valid "host request slot busy";
    undefine host_req[l];
    host_req[l].valid := true;
    host_req[l].held := false;
    host_req[l].op := HQ_UNMAP;
  end;

  -- Complete a host read on the flash side
  rule "flash completes host read"
    cmd[l].op = OP_READ & cmd[l].phase = PH_FLASH
  ==>
  var p: ppa_t;
  begin
    p := cmd[l].ppa;
    assert unit[p].state = U_PROGRAMMED "host read of an unprogrammed or erased unit";
    assert unit[p].content = C_DATA & unit[p].lba = l "host read returned another LBA's data";
    assert unit[p].ver = ack_ver[l] "host read returned stale data";
    assert epoch_reads[cmd[l].epoch] > 0 "read epoch underflow";
    epoch_reads[cmd[l].epoch] := epoch_reads[cmd[l].epoch] - 1;
    finish_cmd(l);
  end;

endruleset;

-- Stop issuing commands, so that every wait must end without help from
-- later host traffic
rule "host stops issuing"
  writes < WRITE_LIMIT | unmaps < UNMAP_LIMIT | reads < READ_LIMIT
==>
begin
  writes := WRITE_LIMIT;
  unmaps := UNMAP_LIMIT;
  reads := READ_LIMIT;
end;

-- Take the next response from cfl_map
rule "host takes map response"
  host_queue_count > 0
==>
var r: host_resp_t; l: lba_t;
begin
  r := host_queue[0];
  for i: 0..HOST_QUEUE_DEPTH-2 do
    host_queue[i] := host_queue[i+1];
  endfor;
  undefine host_queue[HOST_QUEUE_DEPTH-1];
  host_queue_count := host_queue_count - 1;

  if r.op = HS_WAKE then
    -- Wake reads parked on the entry
    for j: lba_t do
      if cmd[j].op = OP_READ & cmd[j].phase = PH_PARKED & cmd[j].wbuf = r.wbuf then
        cover "a parked read wakes" true;
        cmd[j].phase := PH_MAP;
        undefine cmd[j].wbuf;
        send_lookup(j);
      endif;
    endfor;
  else
    l := r.lba;
    if cmd[l].op = OP_READ & cmd[l].phase = PH_MAP & r.op = HS_LOOKUP then
      switch r.entry.kind
      case MAPPED:
        cmd[l].phase := PH_FLASH;
        cmd[l].ppa := r.entry.ppa;
        cmd[l].epoch := r.epoch;
      case UNMAPPED:
        assert ack_ver[l] = 0 "zero fill for a written LBA";
        finish_cmd(l);
      case BUFFERED:
        -- Park on the entry and pad its die group so the park is bounded
        cmd[l].phase := PH_PARKED;
        cmd[l].wbuf := r.entry.wbuf;
        if wbuf[r.entry.wbuf].state = W_PLACED then
          pad_host(wbuf[r.entry.wbuf].ppa);
        endif;
      endswitch;
    else
      error "host got a map response it does not expect";
    endif;
  endif;
end;

-- allocator

ruleset w: wbuf_t do

  rule "allocator takes CAS answer"
    cas_resp[w].valid
  ==>
  begin
    if wbuf[w].state != W_CAS then
      error "allocator got a CAS answer it does not expect";
    endif;
    undefine cas_resp[w];
    cas_resp[w].valid := false;
    undefine wbuf[w];
    wbuf[w].state := W_FREE;
  end;

endruleset;

-- Program a full host die group
ruleset g: 0..HOST_UNITS/GROUP_SIZE-1 do
  rule "flash programs host die group"
    forall i: 0..GROUP_SIZE-1 do
      unit[HOST_BASE + g*GROUP_SIZE + i].state = U_PLACED
    endforall
  ==>
  var p: ppa_t; found: boolean;
  begin
    for i: 0..GROUP_SIZE-1 do
      p := HOST_BASE + g*GROUP_SIZE + i;
      unit[p].state := U_PROGRAMMED;
      if unit[p].content = C_DATA then
        found := false;
        for w: wbuf_t do
          if wbuf[w].state = W_PLACED & wbuf[w].ppa = p then
            wbuf[w].state := W_PROGRAMMED;
            if wbuf[w].committed then
              send_cas(w);
            endif;
            found := true;
          endif;
        endfor;
        if !found then
          error "allocator got a program completion it does not expect";
        endif;
      endif;
    endfor;
  end;
endruleset;

-- Program a full GC die group
ruleset g: 0..GC_UNITS/GROUP_SIZE-1 do
  rule "flash programs GC die group"
    forall i: 0..GROUP_SIZE-1 do
      unit[GC_BASE + g*GROUP_SIZE + i].state = U_PLACED
    endforall
  ==>
  var p: ppa_t;
  begin
    for i: 0..GROUP_SIZE-1 do
      p := GC_BASE + g*GROUP_SIZE + i;
      unit[p].state := U_PROGRAMMED;
      if unit[p].content = C_DATA then
        if reloc.state = R_PLACED & reloc.new = p then
          reloc.state := R_CAS;
          gc_cas_req.valid := true;
          gc_cas_req.held := false;
          gc_cas_req.lba := reloc.lba;
          gc_cas_req.ppa := reloc.new;
        else
          error "GC got a program completion it does not expect";
        endif;
      endif;
    endfor;
  end;
endruleset;

-- Program a full map die group
ruleset g: 0..MAP_UNITS/GROUP_SIZE-1 do
  rule "flash programs map die group"
    forall i: 0..GROUP_SIZE-1 do
      unit[MAP_BASE + g*GROUP_SIZE + i].state = U_PLACED
    endforall
  ==>
  var p: ppa_t;
  begin
    for i: 0..GROUP_SIZE-1 do
      p := MAP_BASE + g*GROUP_SIZE + i;
      unit[p].state := U_PROGRAMMED;
      if unit[p].content = C_MAP then
        -- Point the directory at the new page, and free the writeback's
        -- slot unless a slot read of it is outstanding
        if wb_active & !wb_done & wb_ppa = p then
          map_count[sb_of(directory)] := map_count[sb_of(directory)] - 1;
          directory := p;
          map_count[sb_of(p)] := map_count[sb_of(p)] + 1;
          wb_done := true;
          cover "a writeback program completes during a slot read" slot_read;
          if !slot_read then
            free_writeback();
          endif;
        else
          error "map got a writeback completion it does not expect";
        endif;
      endif;
    endfor;
  end;
endruleset;

-- map unit

-- Fill the cache slot from the page the MSHR read
rule "map takes fill"
  mshr = M_READ
==>
begin
  assert !present "fill into a present segment";
  assert unit[mshr_ppa].state = U_PROGRAMMED "map read of an unprogrammed or erased unit";
  assert unit[mshr_ppa].content = C_MAP "map read returned a data unit";
  cache := unit[mshr_ppa].page;
  present := true;
  dirty := false;
  mshr := M_IDLE;
  undefine mshr_ppa;
  replay_waiters();
end;

-- The flash side answers a slot read from its buffer, and the map fills
-- from the beats and frees the slot if the program is already done
rule "map takes slot read fill"
  mshr = M_SLOT_READ
==>
begin
  assert !present "fill into a present segment";
  if !wb_active | !slot_read then
    error "slot read of a freed metadata slot";
  endif;
  cover "a slot read completes after its writeback program" wb_done;
  cache := wb_page;
  slot_read := false;
  if wb_done then
    free_writeback();
  endif;
  present := true;
  dirty := false;
  mshr := M_IDLE;
  undefine mshr_ppa;
  replay_waiters();
end;

rule "map evicts clean segment"
  present & !dirty & evictions < EVICT_LIMIT
==>
begin
  evictions := evictions + 1;
  present := false;
  undefine cache;
end;

rule "map evicts dirty segment"
  present & dirty & !wb_active & evictions < EVICT_LIMIT
==>
begin
  evictions := evictions + 1;
  write_back();
end;

ruleset l: lba_t do
  rule "map takes host request"
    host_req[l].valid & !host_req[l].held
  ==>
  var r: host_req_t; old: entry_t;
  begin
    if !present then
      start_miss();
      host_req[l].held := true;
    else
      r := host_req[l];
      clear_host_req(l);
      switch r.op
      case HQ_LOOKUP:
        -- Join the read epoch in the cycle the PPA is resolved
        if cache[l].kind = MAPPED then
          epoch_reads[epoch] := epoch_reads[epoch] + 1;
          cover "a read resolves into the victim" sb_of(cache[l].ppa) = SB_VICTIM;
        endif;
        send_lookup_resp(l, cache[l], epoch);
      case HQ_WRITE:
        old := cache[l];
        count_down(old);
        cache[l] := buffered_entry(r.wbuf);
        dirty := true;
        map_ver[l] := r.ver;
        -- The entry's CAS is held until this point
        wbuf[r.wbuf].committed := true;
        if wbuf[r.wbuf].state = W_PROGRAMMED then
          send_cas(r.wbuf);
        endif;
        ack_ver[l] := r.ver;
        finish_cmd(l);
      case HQ_UNMAP:
        old := cache[l];
        count_down(old);
        cache[l] := unmapped_entry();
        dirty := true;
        map_ver[l] := 0;
        ack_ver[l] := 0;
        finish_cmd(l);
      endswitch;
    endif;
  end;
endruleset;

ruleset w: wbuf_t do
  rule "map takes program CAS"
    cas_req[w].valid & !cas_req[w].held
  ==>
  var l: lba_t;
  begin
    if !present then
      start_miss();
      cas_req[w].held := true;
    else
      l := cas_req[w].lba;
      assert !cas_resp[w].valid "CAS answer slot busy";
      cas_resp[w].valid := true;
      if is_buffered_in(cache[l], w) then
        cache[l] := mapped_entry(cas_req[w].ppa);
        count_up(cas_req[w].ppa);
        dirty := true;
        cas_resp[w].ok := true;
      else
        cover "a newer write or unmap fails the program CAS" true;
        cas_resp[w].ok := false;
      endif;
      undefine cas_req[w];
      cas_req[w].valid := false;
      send_wake(w);
    endif;
  end;
endruleset;

rule "map takes GC request"
  gc_req.valid & !gc_req.held
==>
begin
  if gc_req.op = GQ_FORCE & (directory != VICTIM_MAP | (wb_active & !wb_done)) then
    -- The page leaves the victim when the writeback in flight lands
    gc_take_force();
  elsif !present then
    start_miss();
    gc_req.held := true;
  elsif gc_req.op = GQ_LOOKUP then
    gc_take_lookup(cache[gc_req.lba]);
  else
    -- Evict the segment with a writeback, even when it is clean
    cover "GC forces the writeback of a live map page" true;
    write_back();
    gc_take_force();
  endif;
end;

rule "map takes GC CAS"
  gc_cas_req.valid & !gc_cas_req.held
==>
var l: lba_t;
begin
  if !present then
    start_miss();
    gc_cas_req.held := true;
  else
    if reloc.state != R_CAS then
      error "GC got a CAS answer it does not expect";
    endif;
    l := gc_cas_req.lba;
    if is_mapped_to(cache[l], reloc.old) then
      count_down(cache[l]);
      cache[l] := mapped_entry(gc_cas_req.ppa);
      count_up(gc_cas_req.ppa);
      dirty := true;
    else
      cover "a host write or unmap fails the GC CAS" true;
    endif;
    undefine gc_cas_req;
    gc_cas_req.valid := false;
    undefine reloc;
    reloc.state := R_NONE;
  endif;
end;

-- garbage collection

rule "GC starts on the victim"
  gc_phase = G_IDLE
==>
begin
  gc_phase := G_LOOKUP;
  gc_req.valid := true;
  gc_req.held := false;
  gc_req.op := GQ_LOOKUP;
  gc_req.lba := unit[VICTIM_LBA0].lba;
end;

-- Copy a live unit into the GC stream
rule "GC reads and places live unit"
  gc_phase = G_READ
==>
var p: ppa_t;
begin
  p := VICTIM_LBA0;
  assert unit[p].state = U_PROGRAMMED & unit[p].content = C_DATA "GC read of a bad unit";
  reloc.state := R_PLACED;
  reloc.lba := unit[p].lba;
  reloc.old := p;
  reloc.new := GC_BASE + gc_ptr;
  place_gc(C_DATA, unit[p].lba, unit[p].ver);
  gc_check_map_page();
end;

-- Flip the read epoch after the last CAS
rule "GC flips read epoch"
  gc_phase = G_FINISH & reloc.state = R_NONE & directory != VICTIM_MAP
==>
begin
  cover "the flip leaves a read to drain" epoch_reads[epoch] > 0;
  gc_epoch := epoch;
  epoch := 1 - epoch;
  gc_phase := G_DRAIN;
end;

rule "GC erases victim after drain"
  gc_phase = G_DRAIN & epoch_reads[gc_epoch] = 0
==>
begin
  assert valid_count[SB_VICTIM] = 0 "victim erased with live units";
  for l: lba_t do
    if cmd[l].op = OP_READ & cmd[l].phase = PH_FLASH then
      assert sb_of(cmd[l].ppa) != SB_VICTIM "erase under an outstanding read";
    endif;
  endfor;
  if mshr = M_READ then
    assert sb_of(mshr_ppa) != SB_VICTIM "erase under an outstanding map read";
  endif;
  assert map_count[SB_VICTIM] = 0 "victim erased with a live map page";
  for p: 0..VICTIM_UNITS-1 do
    undefine unit[p];
    unit[p].state := U_ERASED;
  endfor;
  gc_phase := G_DONE;
end;

-- invariants

function live_in(l: lba_t; s: sb_t): count_t;
var e: entry_t;
begin
  e := l2p(l);
  if e.kind = MAPPED & sb_of(e.ppa) = s then
    return 1;
  else
    return 0;
  endif;
end;

function l2p_current(l: lba_t): boolean;
var e: entry_t;
begin
  e := l2p(l);
  switch e.kind
  case MAPPED:
    return unit[e.ppa].state = U_PROGRAMMED & unit[e.ppa].content = C_DATA &
           unit[e.ppa].lba = l & unit[e.ppa].ver = map_ver[l];
  case BUFFERED:
    return wbuf[e.wbuf].state != W_FREE & wbuf[e.wbuf].lba = l &
           wbuf[e.wbuf].ver = map_ver[l];
  else
    return map_ver[l] = 0;
  endswitch;
end;

invariant "valid counts match the map"
  forall s: sb_t do
    valid_count[s] = live_in(0, s) + live_in(1, s)
  endforall;

invariant "map page counts match the directory"
  forall s: sb_t do
    map_count[s] = (sb_of(directory) = s ? 1 : 0)
  endforall;

invariant "a held writeback slot holds the directory's page"
  wb_active & wb_done ->
    (slot_read & forall l: lba_t do
       wb_page[l].kind = unit[directory].page[l].kind &
       (wb_page[l].kind = MAPPED -> wb_page[l].ppa = unit[directory].page[l].ppa) &
       (wb_page[l].kind = BUFFERED -> wb_page[l].wbuf = unit[directory].page[l].wbuf)
     endforall);

invariant "L2P holds the latest data"
  forall l: lba_t do
    l2p_current(l)
  endforall;

invariant "directory points at a map page"
  unit[directory].state = U_PROGRAMMED & unit[directory].content = C_MAP;

-- A final state without work toggles a bit, so that the stuttering check
-- flags only states where work is left and nothing can move
function quiescent(): boolean;
begin
  return
    (forall l: lba_t do cmd[l].op = OP_IDLE & !host_req[l].valid endforall) &
    host_queue_count = 0 &
    (forall w: wbuf_t do
       wbuf[w].state = W_FREE |
       (wbuf[w].state = W_PLACED & wbuf[w].committed & host_ptr % GROUP_SIZE != 0 &
        (wbuf[w].ppa - HOST_BASE) / GROUP_SIZE = host_ptr / GROUP_SIZE)
     endforall) &
    mshr = M_IDLE & !gc_req.valid & !gc_cas_req.valid &
    (gc_phase = G_IDLE | gc_phase = G_DONE);
end;

rule "all work finished"
  quiescent() & writes = WRITE_LIMIT & unmaps = UNMAP_LIMIT & reads = READ_LIMIT
==>
begin
  quiet := !quiet;
end;
