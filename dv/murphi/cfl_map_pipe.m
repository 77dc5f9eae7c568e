-- Map unit pipeline

const
  LBA_COUNT: 3;
  SEG_COUNT: 2;
  MSHR_COUNT: 2;
  WAITER_COUNT: 2;
  WBUF_COUNT: 2;
  LOOKUP_LIMIT: 2;
  WRITE_LIMIT: 2;
  UNMAP_LIMIT: 1;
  TICKET_COUNT: 8;

  -- LBAs 0 and 1 share one bank word of segment 0, LBA 2 is in segment 1
  SEG_MAIN: 0;
  SEG_OTHER: 1;

type
  lba_t: 0..LBA_COUNT-1;
  seg_t: 0..SEG_COUNT-1;
  offset_t: 0..1;
  mshr_t: 0..MSHR_COUNT-1;
  waiter_count_t: 0..WAITER_COUNT;
  waiter_t: 0..WAITER_COUNT-1;
  wbuf_t: 0..WBUF_COUNT-1;
  ticket_t: 0..TICKET_COUNT-1;
  epoch_t: 0..1;
  reads_t: 0..LBA_COUNT;

  ppa_t: enum {P_VICTIM, P_RELOC, P_HOST0, P_HOST1, P_OTHER};
  kind_t: enum {UNMAPPED, MAPPED, BUFFERED};
  entry_t: record
    kind: kind_t;
    ppa: ppa_t;
    wbuf: wbuf_t;
  end;
  word_t: array [offset_t] of entry_t;

  source_t: enum {SRC_UNIT, SRC_COMMIT, SRC_GC};
  op_t: enum {OP_LOOKUP, OP_WRITE, OP_UNMAP, OP_CAS};
  req_t: record
    valid: boolean;
    source: source_t;
    op: op_t;
    lba: lba_t;
    wbuf: wbuf_t;
    -- reference results, fixed when the request enters stage A
    ticket: ticket_t;
    expect_entry: entry_t;
    expect_ok: boolean;
  end;

  stage_t: record
    req: req_t;
    word: word_t;
    writes: boolean;
  end;

  mshr_state_t: enum {M_FREE, M_STREAM, M_SLOT_READ, M_READ, M_REPLAY};
  mshr_entry_t: record
    state: mshr_state_t;
    seg: seg_t;
    count: waiter_count_t;
    waiter: array [waiter_t] of req_t;
  end;

  -- WB_DONE: programmed and the directory moved, with the slot held for a
  -- slot read
  wb_state_t: enum {WB_FREE, WB_STREAM, WB_PROGRAM, WB_DONE};
  wb_entry_t: record
    state: wb_state_t;
    seg: seg_t;
    page: word_t;
    reading: boolean;
  end;

  wbuf_state_t: enum {W_FREE, W_WRITE, W_COMMITTED, W_CAS};
  gc_state_t: enum {GC_IDLE, GC_CAS, GC_ANSWERED, GC_FLIPPED, GC_ERASED};

var
  -- cache slot
  slot_valid: boolean;
  slot_held: boolean;
  slot_tag: seg_t;
  slot_dirty: boolean;
  bank: word_t;

  -- tables
  mshr: array [mshr_t] of mshr_entry_t;
  wbt: wb_entry_t;
  flash: array [seg_t] of word_t;
  epoch: epoch_t;
  epoch_reads: array [epoch_t] of reads_t;

  -- pipeline
  stage_a: req_t;
  stage_b: stage_t;
  stage_c: stage_t;
  stage_d: stage_t;

  -- request ports
  unit_port: req_t;
  commit_port: req_t;
  gc_port: req_t;

  -- host units, allocator and GC around the map
  lba_busy: array [lba_t] of boolean;
  read_open: array [lba_t] of boolean;
  read_ppa: array [lba_t] of ppa_t;
  read_epoch: array [lba_t] of epoch_t;
  wbuf: array [wbuf_t] of wbuf_state_t;
  wbuf_lba: array [wbuf_t] of lba_t;
  gc_state: gc_state_t;
  gc_epoch: epoch_t;
  lookups: 0..LOOKUP_LIMIT;
  writes: 0..WRITE_LIMIT;
  unmaps: 0..UNMAP_LIMIT;
  quiet: boolean;

  -- reference map and order tickets
  reference: array [lba_t] of entry_t;
  next_ticket: array [seg_t] of ticket_t;
  next_applied: array [seg_t] of ticket_t;

-- functions

function seg_of(l: lba_t): seg_t;
begin
  if l = 2 then
    return SEG_OTHER;
  else
    return SEG_MAIN;
  endif;
end;

function offset_of(l: lba_t): offset_t;
begin
  if l = 1 then
    return 1;
  else
    return 0;
  endif;
end;

function host_ppa(w: wbuf_t): ppa_t;
begin
  if w = 0 then
    return P_HOST0;
  else
    return P_HOST1;
  endif;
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

function same_entry(x: entry_t; y: entry_t): boolean;
begin
  if x.kind != y.kind then
    return false;
  elsif x.kind = MAPPED then
    return x.ppa = y.ppa;
  elsif x.kind = BUFFERED then
    return x.wbuf = y.wbuf;
  else
    return true;
  endif;
end;

-- Expected and new entries of a CAS
function cas_expect(r: req_t): entry_t;
begin
  if r.source = SRC_COMMIT then
    return buffered_entry(r.wbuf);
  else
    return mapped_entry(P_VICTIM);
  endif;
end;

function cas_new(r: req_t): entry_t;
begin
  if r.source = SRC_COMMIT then
    return mapped_entry(host_ppa(r.wbuf));
  else
    return mapped_entry(P_RELOC);
  endif;
end;

function empty_req(): req_t;
var r: req_t;
begin
  undefine r;
  r.valid := false;
  return r;
end;

function empty_stage(): stage_t;
var s: stage_t;
begin
  undefine s;
  s.req.valid := false;
  return s;
end;

function mshr_for(s: seg_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].seg = s endexists;
end;

function replaying(): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_REPLAY endexists;
end;

function free_mshr(): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_FREE endexists;
end;

-- Apply a request to the reference map in acceptance order
procedure accept(var r: req_t);
var l: lba_t; e: entry_t;
begin
  l := r.lba;
  r.ticket := next_ticket[seg_of(l)];
  next_ticket[seg_of(l)] := (next_ticket[seg_of(l)] + 1) % TICKET_COUNT;
  switch r.op
  case OP_LOOKUP:
    r.expect_entry := reference[l];
  case OP_WRITE:
    reference[l] := buffered_entry(r.wbuf);
  case OP_UNMAP:
    reference[l] := unmapped_entry();
  case OP_CAS:
    e := cas_expect(r);
    r.expect_ok := same_entry(reference[l], e);
    if r.expect_ok then
      reference[l] := cas_new(r);
    endif;
  endswitch;
end;

-- Pick the MSHR state that follows the victim's stream-out. A segment
-- with its writeback in flight fills by a slot read, which holds the
-- writeback's metadata slot from now until the fill.
procedure after_stream(m: mshr_t);
begin
  if wbt.state != WB_FREE & wbt.seg = mshr[m].seg then
    mshr[m].state := M_SLOT_READ;
    wbt.reading := true;
  else
    mshr[m].state := M_READ;
  endif;
end;

-- A slot that a request in stage B, C or D uses is not a victim, because
-- that request's access would land after the stream-out or the fill
function slot_in_pipeline(): boolean;
begin
  return stage_b.req.valid | stage_c.req.valid | stage_d.req.valid;
end;

-- Decide a request in stage A, and tell whether it leaves stage A
procedure decide(r: req_t; var to_b: req_t; var left: boolean);
var s: seg_t; placed: boolean;
begin
  s := seg_of(r.lba);
  left := false;
  cover "a miss waits because the slot is in the pipeline" !mshr_for(s) & !(slot_valid & slot_tag = s) & !slot_held & slot_in_pipeline();
  cover "a request waits for a full waiter list" mshr_for(s) & (forall m: mshr_t do mshr[m].state = M_FREE | mshr[m].seg != s | mshr[m].count = WAITER_COUNT endforall);
  cover "a miss waits for a held slot" !mshr_for(s) & !(slot_valid & slot_tag = s) & slot_held;
  if mshr_for(s) then
    -- Append to the segment's waiter list
    for m: mshr_t do
      if mshr[m].state != M_FREE & mshr[m].seg = s & mshr[m].count < WAITER_COUNT then
        cover "a request merges into an MSHR" true;
        cover "a request merges into an MSHR during a slot read" mshr[m].state = M_SLOT_READ;
        mshr[m].waiter[mshr[m].count] := r;
        mshr[m].count := mshr[m].count + 1;
        left := true;
      endif;
    endfor;
  elsif slot_valid & slot_tag = s then
    to_b := r;
    left := true;
  elsif free_mshr() & !slot_held & !slot_in_pipeline() &
        !(slot_valid & slot_dirty & wbt.state != WB_FREE) then
    cover "a miss fills by slot read" wbt.state != WB_FREE & wbt.seg = s & !(slot_valid & slot_dirty);
    -- Miss with a victim. A dirty victim takes the writeback entry now.
    placed := false;
    for m: mshr_t do
      if !placed & mshr[m].state = M_FREE then
        placed := true;
        undefine mshr[m].waiter;
        mshr[m].seg := s;
        mshr[m].count := 1;
        mshr[m].waiter[0] := r;
        if slot_valid & slot_dirty then
          wbt.state := WB_STREAM;
          wbt.seg := slot_tag;
          wbt.reading := false;
          mshr[m].state := M_STREAM;
        else
          after_stream(m);
        endif;
      endif;
    endfor;
    cover "a miss evicts a dirty segment" slot_valid & slot_dirty;
    slot_held := true;
    slot_valid := false;
    slot_dirty := false;
    undefine slot_tag;
    left := true;
  endif;
end;

-- start state

startstate
begin
  slot_valid := false;
  slot_held := false;
  undefine slot_tag;
  slot_dirty := false;
  undefine bank;

  for m: mshr_t do
    undefine mshr[m];
    mshr[m].state := M_FREE;
  endfor;
  undefine wbt;
  wbt.state := WB_FREE;
  flash[SEG_MAIN][0] := mapped_entry(P_VICTIM);
  flash[SEG_MAIN][1] := unmapped_entry();
  flash[SEG_OTHER][0] := mapped_entry(P_OTHER);
  flash[SEG_OTHER][1] := unmapped_entry();
  epoch := 0;
  epoch_reads[0] := 0;
  epoch_reads[1] := 0;

  stage_a := empty_req();
  stage_b := empty_stage();
  stage_c := empty_stage();
  stage_d := empty_stage();
  unit_port := empty_req();
  commit_port := empty_req();
  gc_port := empty_req();

  for l: lba_t do
    lba_busy[l] := false;
    read_open[l] := false;
    undefine read_ppa[l];
    undefine read_epoch[l];
  endfor;
  for s: seg_t do
    next_ticket[s] := 0;
    next_applied[s] := 0;
  endfor;
  reference[0] := mapped_entry(P_VICTIM);
  reference[1] := unmapped_entry();
  reference[2] := mapped_entry(P_OTHER);
  for w: wbuf_t do
    wbuf[w] := W_FREE;
    undefine wbuf_lba[w];
  endfor;
  gc_state := GC_IDLE;
  undefine gc_epoch;
  lookups := 0;
  writes := 0;
  unmaps := 0;
  quiet := false;
end;

-- host units

ruleset l: lba_t do
  rule "host offers lookup"
    !unit_port.valid & !lba_busy[l] & !read_open[l] & lookups < LOOKUP_LIMIT
  ==>
  begin
    lookups := lookups + 1;
    lba_busy[l] := true;
    unit_port := empty_req();
    unit_port.valid := true;
    unit_port.source := SRC_UNIT;
    unit_port.op := OP_LOOKUP;
    unit_port.lba := l;
  end;

  rule "host offers unmap"
    !unit_port.valid & !lba_busy[l] & !read_open[l] & seg_of(l) = SEG_MAIN &
    unmaps < UNMAP_LIMIT
  ==>
  begin
    unmaps := unmaps + 1;
    lba_busy[l] := true;
    unit_port := empty_req();
    unit_port.valid := true;
    unit_port.source := SRC_UNIT;
    unit_port.op := OP_UNMAP;
    unit_port.lba := l;
  end;

  ruleset w: wbuf_t do
    rule "host offers write"
      !unit_port.valid & !lba_busy[l] & !read_open[l] & seg_of(l) = SEG_MAIN &
      writes < WRITE_LIMIT & wbuf[w] = W_FREE
    ==>
    begin
      writes := writes + 1;
      lba_busy[l] := true;
      wbuf[w] := W_WRITE;
      wbuf_lba[w] := l;
      unit_port := empty_req();
      unit_port.valid := true;
      unit_port.source := SRC_UNIT;
      unit_port.op := OP_WRITE;
      unit_port.lba := l;
      unit_port.wbuf := w;
    end;
  endruleset;

  -- Finish a read on the flash side and leave its epoch
  rule "host read completes"
    read_open[l]
  ==>
  begin
    assert !(gc_state = GC_ERASED & read_ppa[l] = P_VICTIM) "read of an erased block";
    assert epoch_reads[read_epoch[l]] > 0 "read epoch underflow";
    epoch_reads[read_epoch[l]] := epoch_reads[read_epoch[l]] - 1;
    read_open[l] := false;
    undefine read_ppa[l];
    undefine read_epoch[l];
  end;
endruleset;

-- allocator and GC

ruleset w: wbuf_t do
  rule "allocator offers commit CAS"
    wbuf[w] = W_COMMITTED & !commit_port.valid
  ==>
  begin
    wbuf[w] := W_CAS;
    commit_port := empty_req();
    commit_port.valid := true;
    commit_port.source := SRC_COMMIT;
    commit_port.op := OP_CAS;
    commit_port.lba := wbuf_lba[w];
    commit_port.wbuf := w;
  end;
endruleset;

rule "GC offers relocation CAS"
  gc_state = GC_IDLE
==>
begin
  gc_state := GC_CAS;
  gc_port := empty_req();
  gc_port.valid := true;
  gc_port.source := SRC_GC;
  gc_port.op := OP_CAS;
  gc_port.lba := 0;
end;

rule "GC flips read epoch"
  gc_state = GC_ANSWERED
==>
begin
  cover "the flip leaves a read to drain" epoch_reads[epoch] > 0;
  gc_epoch := epoch;
  epoch := 1 - epoch;
  gc_state := GC_FLIPPED;
end;

rule "GC erases victim"
  gc_state = GC_FLIPPED & epoch_reads[gc_epoch] = 0
==>
begin
  for l: lba_t do
    if read_open[l] then
      assert read_ppa[l] != P_VICTIM "erase under an outstanding read";
    endif;
  endfor;
  gc_state := GC_ERASED;
end;

-- map side events

ruleset m: mshr_t do
  -- Stream the dirty victim out to the writeback entry
  rule "map streams out victim"
    mshr[m].state = M_STREAM
  ==>
  begin
    assert wbt.state = WB_STREAM "stream-out without a writeback entry";
    wbt.page := bank;
    wbt.state := WB_PROGRAM;
    after_stream(m);
  end;

  -- The flash side answers a slot read from the writeback's metadata slot.
  -- It is issued once the page has been streamed out.
  rule "slot read completes"
    mshr[m].state = M_SLOT_READ & !(wbt.state = WB_STREAM & wbt.seg = mshr[m].seg)
  ==>
  begin
    if wbt.state = WB_FREE | wbt.seg != mshr[m].seg | !wbt.reading then
      error "slot read of a freed metadata slot";
    endif;
    cover "a slot read completes after its writeback program" wbt.state = WB_DONE;
    bank := wbt.page;
    slot_valid := true;
    slot_tag := mshr[m].seg;
    slot_dirty := false;
    mshr[m].state := M_REPLAY;
    wbt.reading := false;
    if wbt.state = WB_DONE then
      undefine wbt;
      wbt.state := WB_FREE;
    endif;
  end;

  -- Fill the slot from the page the directory points at
  rule "map read completes"
    mshr[m].state = M_READ
  ==>
  begin
    assert !((wbt.state = WB_STREAM | wbt.state = WB_PROGRAM) & wbt.seg = mshr[m].seg) "map read while the segment's writeback is in flight";
    bank := flash[mshr[m].seg];
    slot_valid := true;
    slot_tag := mshr[m].seg;
    slot_dirty := false;
    mshr[m].state := M_REPLAY;
  end;
endruleset;

-- Update the directory once the writeback is programmed
rule "writeback program done"
  wbt.state = WB_PROGRAM
==>
begin
  flash[wbt.seg] := wbt.page;
  cover "a writeback program completes during a slot read" wbt.reading;
  if wbt.reading then
    wbt.state := WB_DONE;
  else
    undefine wbt;
    wbt.state := WB_FREE;
  endif;
end;

-- clock

-- Stage B keeps its request when stage D writes the bank or stage C holds
function b_stalls(hold: boolean): boolean;
begin
  return stage_b.req.valid & ((stage_d.req.valid & stage_d.writes) | hold);
end;

-- Stage A takes a port's request only when no replay or waiting request
-- has it
function a_open(hold: boolean): boolean;
begin
  return !b_stalls(hold) & !replaying() & !stage_a.valid;
end;

function port_valid(pick: 1..3): boolean;
begin
  switch pick
  case 1:
    return unit_port.valid;
  case 2:
    return commit_port.valid;
  else
    return gc_port.valid;
  endswitch;
end;

-- The arbiter's choice is free among the ports that offer a request.
-- Stage C may hold in any cycle, as the valid-count port or the response
-- queue may be busy.
ruleset pick: 0..3; hold: boolean do
  rule "clock"
    (hold -> stage_c.req.valid) &
    ((pick = 0 & !(a_open(hold) & (unit_port.valid | commit_port.valid | gc_port.valid))) |
     (pick != 0 & a_open(hold) & port_valid(pick)))
  ==>
  var d_writes: boolean; d_word: word_t; word: word_t; r: req_t; ok: boolean;
      next_b: stage_t; next_c: stage_t; next_d: stage_t; b_stall: boolean;
      to_b: req_t; left: boolean; chosen: req_t; done: boolean; l: lba_t;
      external: boolean; expected: entry_t;
  begin
    d_writes := stage_d.req.valid & stage_d.writes;
    if d_writes then
      d_word := stage_d.word;
    endif;
    next_b := empty_stage();
    next_c := empty_stage();
    next_d := empty_stage();

    -- Stage C: modify, forwarding from stage D
    if hold then
      -- Keep taking stage D's word while holding, or its write is lost
      cover "stage C holds under stage D's write" d_writes;
      next_c := stage_c;
      if d_writes then
        next_c.word := d_word;
      endif;
    elsif stage_c.req.valid then
      r := stage_c.req;
      l := r.lba;
      if d_writes then
        cover "stage C takes stage D's word" true;
        word := d_word;
      else
        word := stage_c.word;
      endif;
      assert r.ticket = next_applied[seg_of(l)] "requests to one segment applied out of order";
      next_applied[seg_of(l)] := (next_applied[seg_of(l)] + 1) % TICKET_COUNT;
      next_d.req := r;
      next_d.writes := false;
      switch r.op
      case OP_LOOKUP:
        assert same_entry(word[offset_of(l)], r.expect_entry) "lookup returned a wrong entry";
        lba_busy[l] := false;
        -- Reads of the other segment only serve to evict, so they skip the epoch
        if word[offset_of(l)].kind = MAPPED & seg_of(l) = SEG_MAIN then
          epoch_reads[epoch] := epoch_reads[epoch] + 1;
          read_open[l] := true;
          read_ppa[l] := word[offset_of(l)].ppa;
          read_epoch[l] := epoch;
          assert !(gc_state = GC_ERASED & read_ppa[l] = P_VICTIM) "lookup resolved into an erased block";
        endif;
      case OP_WRITE:
        if wbuf[r.wbuf] != W_WRITE then
          error "allocator got a commit it does not expect";
        endif;
        word[offset_of(l)] := buffered_entry(r.wbuf);
        next_d.writes := true;
        wbuf[r.wbuf] := W_COMMITTED;
        lba_busy[l] := false;
      case OP_UNMAP:
        word[offset_of(l)] := unmapped_entry();
        next_d.writes := true;
        lba_busy[l] := false;
      case OP_CAS:
        expected := cas_expect(r);
        ok := same_entry(word[offset_of(l)], expected);
        assert ok = r.expect_ok "CAS outcome differs from the applied order";
        cover "a GC CAS fails" !ok & r.source = SRC_GC;
        cover "a commit CAS fails" !ok & r.source = SRC_COMMIT;
        if ok then
          word[offset_of(l)] := cas_new(r);
          next_d.writes := true;
        endif;
        if r.source = SRC_COMMIT then
          if wbuf[r.wbuf] != W_CAS then
            error "allocator got a CAS answer it does not expect";
          endif;
          wbuf[r.wbuf] := W_FREE;
          undefine wbuf_lba[r.wbuf];
        else
          if gc_state != GC_CAS then
            error "GC got a CAS answer it does not expect";
          endif;
          gc_state := GC_ANSWERED;
        endif;
      endswitch;
      if next_d.writes then
        next_d.word := word;
      else
        next_d := empty_stage();
      endif;
    endif;

    -- Stage B: read the bank unless stage D writes it this cycle
    b_stall := b_stalls(hold);
    cover "stage B stalls on stage D's write" b_stall;
    if stage_b.req.valid & !b_stall then
      assert slot_valid & slot_tag = seg_of(stage_b.req.lba) "stage B reads a slot that is being filled or streamed out";
      next_c.req := stage_b.req;
      next_c.word := bank;
      next_c.writes := false;
    elsif b_stall then
      next_b := stage_b;
    endif;

    -- Stage A: replay, else the waiting request, else the arbiter's pick
    undefine to_b;
    to_b.valid := false;
    external := false;
    if !b_stall then
      done := false;
      for m: mshr_t do
        if !done & mshr[m].state = M_REPLAY then
          done := true;
          cover "a replay passes a request waiting in stage A" stage_a.valid;
          to_b := mshr[m].waiter[0];
          for i: 0..WAITER_COUNT-2 do
            mshr[m].waiter[i] := mshr[m].waiter[i+1];
          endfor;
          undefine mshr[m].waiter[WAITER_COUNT-1];
          mshr[m].count := mshr[m].count - 1;
          if mshr[m].count = 0 then
            undefine mshr[m];
            mshr[m].state := M_FREE;
            slot_held := false;
          endif;
        endif;
      endfor;
      if !done & stage_a.valid then
        chosen := stage_a;
        decide(chosen, to_b, left);
        if left then
          stage_a := empty_req();
        endif;
      elsif !done & pick != 0 then
        external := true;
        switch pick
        case 1:
          chosen := unit_port;
          unit_port := empty_req();
        case 2:
          chosen := commit_port;
          commit_port := empty_req();
        case 3:
          chosen := gc_port;
          gc_port := empty_req();
        endswitch;
        accept(chosen);
        decide(chosen, to_b, left);
        if !left then
          stage_a := chosen;
        endif;
      endif;
    endif;
    assert external = (pick != 0) "arbiter pick not taken";
    if to_b.valid then
      next_b.req := to_b;
    endif;

    -- Stage D: write the word back. Stage A above saw the slot as it was
    -- before this edge.
    if d_writes then
      assert slot_valid & slot_tag = seg_of(stage_d.req.lba) "stage D writes a slot that is being filled or streamed out";
      bank := d_word;
      slot_dirty := true;
    endif;

    stage_b := next_b;
    stage_c := next_c;
    stage_d := next_d;
  end;
endruleset;

-- A final state without work toggles a bit, so that the stuttering check
-- flags only states where work is left and nothing can move
function quiescent(): boolean;
begin
  return !stage_a.valid & !stage_b.req.valid & !stage_c.req.valid &
         !stage_d.req.valid & !unit_port.valid & !commit_port.valid &
         !gc_port.valid &
         (forall m: mshr_t do mshr[m].state = M_FREE endforall) &
         wbt.state = WB_FREE;
end;

rule "all work finished"
  quiescent() & lookups = LOOKUP_LIMIT & writes = WRITE_LIMIT & unmaps = UNMAP_LIMIT
==>
begin
  quiet := !quiet;
end;

-- invariants

function current_entry(l: lba_t): entry_t;
var s: seg_t;
begin
  s := seg_of(l);
  if slot_valid & slot_tag = s then
    return bank[offset_of(l)];
  elsif wbt.state = WB_PROGRAM & wbt.seg = s then
    return wbt.page[offset_of(l)];
  else
    return flash[s][offset_of(l)];
  endif;
end;

function in_flight(l: lba_t): boolean;
begin
  return (stage_a.valid & stage_a.lba = l) |
         (stage_b.req.valid & stage_b.req.lba = l) |
         (stage_c.req.valid & stage_c.req.lba = l) |
         (stage_d.req.valid & stage_d.req.lba = l) |
         (exists m: mshr_t do
            exists i: waiter_t do
              mshr[m].state != M_FREE & i < mshr[m].count & mshr[m].waiter[i].lba = l
            endexists
          endexists);
end;

function holds_reference(l: lba_t): boolean;
var e: entry_t;
begin
  e := current_entry(l);
  return same_entry(e, reference[l]);
end;

invariant "map holds the reference value"
  forall l: lba_t do
    in_flight(l) |
    (wbt.state = WB_STREAM & wbt.seg = seg_of(l)) |
    holds_reference(l)
  endforall;
