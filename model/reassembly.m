-- Reassembly state pipeline of the upstream deframer, cycle by cycle.
--
-- Each rule is one clock edge. The parser hands one event per cycle to three
-- stages: S0 reads the port-ID state RAM, S1 waits for the read data, S2
-- decides. The decided state goes into the first write-back register and is
-- written to the RAM from there in the next cycle, so a read at S0 misses the
-- three decisions ahead of it and S2 forwards from three write-back
-- registers, the newest first. A fragment's state lives in the working
-- register from its header to its last cell. The allocation count RAM is
-- read when an allocation starts and written a cycle after the allocation
-- ends, with one forward to a read in that write cycle. Each cell event
-- stands for the payload lane that takes a new 64-byte cell.

const
  PORTS: 2;
  CELLS: 2;
  FRAMES: 2;        -- frames each port ID sends
  FRAGS: 2;         -- fragments per frame at most
  FRAG_CELLS: 1;    -- cells per fragment at most
  LOSS_MAX: 1;      -- lost or cut fragments in the whole run
  BYPASS: 3;        -- write-back registers searched at S2 (0 to 3)
  LOSS_FORWARD: true;

type
  port_t: scalarset(PORTS);
  cell_t: scalarset(CELLS);
  count_t: 0..CELLS;
  frame_t: 0..FRAMES;
  frag_t: 0..FRAGS-1;
  index_t: 0..FRAG_CELLS-1;
  fcell_t: 0..FRAG_CELLS;
  loss_t: 0..LOSS_MAX;
  kind_t: enum { EV_NONE, EV_HDR, EV_DATA, EV_CUT, EV_SWEEP };

  event_t: record
    kind: kind_t;
    port: port_t;
    first: boolean;
    last: boolean;
    fin: boolean;
    loss: loss_t;
    frame: frame_t;   -- ghost: frame the source was sending
    frag: frag_t;     -- ghost: its fragment index
    index: index_t;   -- ghost: cell index in the fragment
  end;

  pstate_t: record
    open: boolean;
    dropping: boolean;
    errored: boolean;
    head: cell_t;
    tail: cell_t;
    cells: count_t;
    snap: loss_t;
    frame: frame_t;   -- ghost: frame of the first fragment
  end;

  work_t: record
    active: boolean;
    port: port_t;
    store: boolean;
    last: boolean;
    st: pstate_t;
  end;

  wb_t: record
    valid: boolean;
    port: port_t;
    st: pstate_t;
  end;

  content_t: record
    port: port_t;
    frame: frame_t;
    frag: frag_t;
    index: index_t;
    frag_end: boolean;
    frame_end: boolean;
  end;

  egq_t: record
    port: port_t;
    head: cell_t;
    cells: count_t;
    errored: boolean;
    discard: boolean;
  end;

  source_t: record
    frame: frame_t;
    frag: frag_t;
    cells: fcell_t;
    cells_left: fcell_t;
    last: boolean;
  end;

var
  -- port-ID state pipeline
  ram: array [port_t] of pstate_t;
  s1: event_t;
  s2: event_t;
  rd1: pstate_t;
  rd2: pstate_t;
  wb: array [1..3] of wb_t;
  work: work_t;

  -- cells, links and egress queue
  links: array [cell_t] of cell_t;
  fresh: array [cell_t] of boolean;   -- above the watermark, never used
  free_list: array [0..CELLS-1] of cell_t;
  free_count: count_t;
  egq: array [0..CELLS-1] of egq_t;
  egq_count: count_t;

  -- allocation count path, one allocation ID
  loss_ram: loss_t;
  loss_write_valid: boolean;
  loss_write_data: loss_t;
  loss_forward_valid: boolean;
  loss_forward_data: loss_t;
  loss_read_s1: boolean;
  loss_rdata: loss_t;
  loss_held: loss_t;

  -- parser and line
  alloc_active: boolean;
  alloc_hit: boolean;
  alloc_closing: boolean;   -- nothing more in this allocation
  losses: loss_t;
  src: array [port_t] of source_t;

  -- ghosts
  content: array [cell_t] of content_t;
  sent_last: array [port_t] of frame_t;
  sent_any: array [port_t] of boolean;
  accounted: array [port_t] of array [frame_t] of boolean;

-- helpers

procedure clear_event(var e: event_t);
begin
  undefine e;
  e.kind := EV_NONE;
end;

procedure closed_state(var st: pstate_t; dropping: boolean);
begin
  undefine st;
  st.open := false;
  st.dropping := dropping;
end;

procedure egq_push(p: port_t; st: pstate_t; errored: boolean; discard: boolean);
begin
  assert egq_count < CELLS "egress queue overflow";
  egq[egq_count].port := p;
  egq[egq_count].head := st.head;
  egq[egq_count].cells := st.cells;
  egq[egq_count].errored := errored;
  egq[egq_count].discard := discard;
  egq_count := egq_count + 1;
end;

-- the newest matching write-back register wins
function forwarded(p: port_t; base: pstate_t): pstate_t;
var st: pstate_t;
begin
  st := base;
  for i := 3 to 1 by -1 do
    if i <= BYPASS then
      if wb[i].valid then
        if wb[i].port = p then
          st := wb[i].st;
        end;
      end;
    end;
  end;
  return st;
end;

-- state as the design will next see it: working register, pending write, RAM
function true_state(p: port_t): pstate_t;
begin
  if work.active then
    if work.port = p then
      return work.st;
    end;
  end;
  if wb[1].valid then
    if wb[1].port = p then
      return wb[1].st;
    end;
  end;
  return ram[p];
end;

function port_busy(p: port_t): boolean;
var st: pstate_t;
begin
  st := true_state(p);
  return st.open | st.dropping;
end;

function loss_now(): loss_t;
begin
  if loss_read_s1 then
    if LOSS_FORWARD & loss_forward_valid then
      return loss_forward_data;
    end;
    return loss_rdata;
  end;
  return loss_held;
end;

-- a new cell: freed cells first, then the watermark
function cell_available(): boolean;
begin
  if free_count > 0 then
    return true;
  end;
  return exists c: cell_t do fresh[c] endexists;
end;

function take_cell(): cell_t;
var c: cell_t;
begin
  if free_count > 0 then
    c := free_list[0];
    for i := 0 to CELLS-2 do
      if i + 1 < free_count then
        free_list[i] := free_list[i+1];
      end;
    end;
    undefine free_list[CELLS-1];
    free_count := free_count - 1;
  else
    -- cells never used are all alike, so any one stands for the watermark
    for x: cell_t do
      if fresh[x] then
        c := x;
      end;
    end;
    fresh[c] := false;
  end;
  return c;
end;

-- S2: decide; returns what goes into the first write-back register

procedure stage2(var wr: wb_t);
var st: pstate_t;
var c: cell_t;
var finish: boolean;
begin
  undefine wr;
  wr.valid := false;
  finish := false;
  switch s2.kind
  case EV_HDR:
    assert !work.active "header while a fragment is open";
    st := forwarded(s2.port, rd2);
    work.active := true;
    work.port := s2.port;
    work.last := s2.last;
    if s2.first then
      -- a new first fragment closes the open frame as errored
      if st.open then
        if st.cells > 0 then
          egq_push(s2.port, st, true, false);
        else
          accounted[s2.port][st.frame] := true;
        end;
      end;
      st.open := true;
      st.dropping := false;
      st.errored := false;
      st.cells := 0;
      undefine st.head;
      undefine st.tail;
      st.snap := s2.loss;
      st.frame := s2.frame;
      work.store := true;
    elsif st.open then
      work.store := true;
    else
      -- orphan or dropping continuation: discarded and counted
      work.store := false;
      accounted[s2.port][s2.frame] := true;
    end;
    finish := s2.fin;
  case EV_DATA:
    assert work.active & work.port = s2.port "cell outside a fragment";
    st := work.st;
    if work.store & st.open then
      if cell_available() then
        c := take_cell();
        if st.cells = 0 then
          st.head := c;
        else
          links[st.tail] := c;
        end;
        st.tail := c;
        st.cells := st.cells + 1;
        content[c].port := s2.port;
        content[c].frame := s2.frame;
        content[c].frag := s2.frag;
        content[c].index := s2.index;
        content[c].frag_end := s2.fin;
        content[c].frame_end := s2.fin & s2.last;
      else
        -- buffer full: the frame is dropped and counted
        if st.cells > 0 then
          egq_push(s2.port, st, true, true);
        end;
        closed_state(st, true);
        work.store := false;
        accounted[s2.port][s2.frame] := true;
      end;
    end;
    finish := s2.fin;
  case EV_CUT:
    assert work.active & work.port = s2.port "cut outside a fragment";
    st := work.st;
    if st.open then
      st.errored := true;
    end;
    finish := true;
  case EV_SWEEP:
    -- the port ID of the fragment in flight is left for the next round
    if !(work.active & work.port = s2.port) then
      st := forwarded(s2.port, rd2);
      if st.open | st.dropping then
        if st.open then
          if st.cells > 0 then
            egq_push(s2.port, st, true, false);
          else
            accounted[s2.port][st.frame] := true;
          end;
        end;
        closed_state(st, false);
        wr.valid := true;
        wr.port := s2.port;
        wr.st := st;
      end;
    end;
  else
  end;

  if s2.kind = EV_HDR | s2.kind = EV_DATA | s2.kind = EV_CUT then
    if finish then
      if work.last & st.open then
        if st.cells > 0 then
          egq_push(s2.port, st, st.errored | s2.loss != st.snap, false);
        else
          accounted[s2.port][st.frame] := true;
        end;
        closed_state(st, false);
      elsif work.last then
        closed_state(st, false);
      end;
      wr.valid := true;
      wr.port := s2.port;
      wr.st := st;
      undefine work;
      work.active := false;
    else
      work.st := st;
    end;
  end;
end;

-- one clock edge: event e at S0, and the parser's allocation count port

procedure tick(e: event_t; read: boolean; write: boolean; inc: boolean);
var wr: wb_t;
var rd0: pstate_t;
var now: loss_t;
begin
  -- S0 reads the RAM before this cycle's write lands
  if e.kind = EV_HDR | e.kind = EV_SWEEP then
    rd0 := ram[e.port];
  else
    undefine rd0;
  end;
  if wb[1].valid then
    ram[wb[1].port] := wb[1].st;
  end;

  stage2(wr);
  wb[3] := wb[2];
  wb[2] := wb[1];
  wb[1] := wr;
  s2 := s1;
  rd2 := rd1;
  s1 := e;
  rd1 := rd0;

  -- allocation count: read and write ports, then the write lands
  if write | (alloc_active & !read) then
    now := loss_now();
  else
    undefine now;
  end;
  if read then
    loss_rdata := loss_ram;
    loss_forward_valid := loss_write_valid;
    if loss_write_valid then
      loss_forward_data := loss_write_data;
    else
      undefine loss_forward_data;
    end;
  else
    undefine loss_rdata;
    loss_forward_valid := false;
    undefine loss_forward_data;
  end;
  if loss_write_valid then
    loss_ram := loss_write_data;
  end;
  loss_write_valid := write;
  if write then
    if inc then
      loss_write_data := now + 1;
    else
      loss_write_data := now;
    end;
  else
    undefine loss_write_data;
  end;
  loss_read_s1 := read;
  if alloc_active & !read then
    loss_held := now;
  else
    undefine loss_held;
  end;
end;

function source_busy(): boolean;
begin
  for p: port_t do
    if src[p].cells_left > 0 then
      return true;
    end;
  end;
  return false;
end;

function busy_port(): port_t;
begin
  for p: port_t do
    if src[p].cells_left > 0 then
      return p;
    end;
  end;
  error "no busy port";
end;

function work_left(): boolean;
begin
  for p: port_t do
    if src[p].frame < FRAMES then
      return true;
    end;
  end;
  return false;
end;

function pipeline_busy(): boolean;
begin
  return s1.kind != EV_NONE | s2.kind != EV_NONE |
         wb[1].valid | wb[2].valid | wb[3].valid |
         loss_write_valid | loss_read_s1;
end;

procedure source_next_frag(p: port_t; last: boolean);
begin
  if last then
    src[p].frame := src[p].frame + 1;
    src[p].frag := 0;
  else
    src[p].frag := src[p].frag + 1;
  end;
  src[p].cells_left := 0;
  undefine src[p].cells;
  undefine src[p].last;
  -- An ONU cuts a frame only at the end of an allocation, and lost lanes
  -- take the rest of the allocation with them.
  if !last then
    alloc_closing := true;
  end;
end;

procedure sweep_event(var e: event_t; sweep: boolean; p: port_t);
begin
  clear_event(e);
  if sweep then
    e.kind := EV_SWEEP;
    e.port := p;
  end;
end;

startstate
begin
  for p: port_t do
    closed_state(ram[p], false);
    src[p].frame := 0;
    src[p].frag := 0;
    src[p].cells_left := 0;
    undefine src[p].cells;
    undefine src[p].last;
    sent_any[p] := false;
    undefine sent_last[p];
    for f: frame_t do
      accounted[p][f] := false;
    end;
  end;
  clear_event(s1);
  clear_event(s2);
  undefine rd1;
  undefine rd2;
  for i := 1 to 3 do
    undefine wb[i];
    wb[i].valid := false;
  end;
  undefine work;
  work.active := false;
  undefine links;
  undefine content;
  for c: cell_t do
    fresh[c] := true;
  end;
  undefine free_list;
  free_count := 0;
  undefine egq;
  egq_count := 0;
  loss_ram := 0;
  loss_write_valid := false;
  undefine loss_write_data;
  loss_forward_valid := false;
  undefine loss_forward_data;
  loss_read_s1 := false;
  undefine loss_rdata;
  undefine loss_held;
  alloc_active := false;
  alloc_hit := false;
  alloc_closing := false;
  losses := 0;
end;

-- Parser cycles without an event, each with or without a sweep visit in the
-- free S0 slot. A sweep visit that finds nothing to close changes nothing, so
-- every modeled visit finds the port's frame over age or its ONU down.

ruleset p: port_t; sweep: boolean do
  rule "idle"
    sweep | pipeline_busy()
  ==>
  var e: event_t;
  begin
    sweep_event(e, sweep, p);
    tick(e, false, false, false);
  end;

  rule "allocation start"
    !alloc_active & work_left()
  ==>
  var e: event_t;
  begin
    sweep_event(e, sweep, p);
    alloc_active := true;
    alloc_hit := false;
    alloc_closing := false;
    tick(e, true, false, false);
  end;

  rule "allocation end"
    alloc_active & !source_busy()
  ==>
  var e: event_t;
  var hit: boolean;
  begin
    sweep_event(e, sweep, p);
    hit := alloc_hit;
    alloc_active := false;
    alloc_hit := false;
    alloc_closing := false;
    tick(e, false, true, hit);
  end;
end;

-- a whole fragment lost on the line: the allocation's loss count rises at its end
ruleset p: port_t; last: boolean; sweep: boolean; q: port_t do
  rule "lose fragment"
    alloc_active & !alloc_closing & !source_busy() & src[p].frame < FRAMES &
    losses < LOSS_MAX &
    (last | src[p].frag < FRAGS-1)
  ==>
  var e: event_t;
  begin
    sweep_event(e, sweep, q);
    losses := losses + 1;
    alloc_hit := true;
    accounted[p][src[p].frame] := true;
    source_next_frag(p, last);
    alloc_closing := true;
    tick(e, false, false, false);
  end;
end;

-- header of the next fragment of port p
ruleset p: port_t; last: boolean; ncells: 1..FRAG_CELLS do
  rule "header"
    alloc_active & !alloc_closing & !source_busy() & src[p].frame < FRAMES &
    (last | src[p].frag < FRAGS-1)
  ==>
  var e: event_t;
  begin
    undefine e;
    e.kind := EV_HDR;
    e.port := p;
    e.first := src[p].frag = 0;
    e.last := last;
    e.fin := false;
    if e.first then
      e.loss := loss_now();
    end;
    e.frame := src[p].frame;
    src[p].cells := ncells;
    src[p].cells_left := ncells;
    src[p].last := last;
    tick(e, false, false, false);
  end;
end;

-- next cell of the fragment in progress
rule "cell"
  source_busy()
==>
var e: event_t;
var p: port_t;
begin
  p := busy_port();
  undefine e;
  e.kind := EV_DATA;
  e.port := p;
  e.last := src[p].last;
  e.fin := src[p].cells_left = 1;
  if e.fin then
    e.loss := loss_now();
  end;
  e.frame := src[p].frame;
  e.frag := src[p].frag;
  e.index := src[p].cells - src[p].cells_left;
  if e.fin then
    source_next_frag(p, e.last);
  else
    src[p].cells_left := src[p].cells_left - 1;
  end;
  tick(e, false, false, false);
end;

-- lost lanes cut the fragment in progress
rule "cut"
  source_busy() & losses < LOSS_MAX
==>
var e: event_t;
var p: port_t;
begin
  p := busy_port();
  undefine e;
  e.kind := EV_CUT;
  e.port := p;
  e.last := src[p].last;
  e.fin := true;
  e.loss := loss_now();
  e.frame := src[p].frame;
  e.frag := src[p].frag;
  losses := losses + 1;
  alloc_hit := true;
  source_next_frag(p, e.last);
  alloc_closing := true;
  tick(e, false, false, false);
end;

-- egress: send or discard the oldest queued frame, check it, free its cells
rule "egress"
  egq_count > 0
==>
var q: egq_t;
var c: cell_t;
var prev: content_t;
var whole: boolean;
var next: cell_t;
begin
  q := egq[0];
  for i := 0 to CELLS-2 do
    if i + 1 < egq_count then
      egq[i] := egq[i+1];
    end;
  end;
  undefine egq[CELLS-1];
  egq_count := egq_count - 1;
  assert q.cells > 0 "empty frame queued";

  c := q.head;
  whole := content[c].frag = 0 & content[c].index = 0;
  for i := 1 to CELLS do
    if i <= q.cells then
      assert content[c].port = q.port "cell of another port ID";
      accounted[q.port][content[c].frame] := true;
      if i > 1 then
        if content[c].frame != prev.frame then
          whole := false;
        elsif prev.frag_end then
          whole := whole & content[c].frag = prev.frag + 1 & content[c].index = 0;
        else
          whole := whole & content[c].frag = prev.frag & content[c].index = prev.index + 1;
        end;
      end;
      prev := content[c];
      if i = q.cells then
        whole := whole & content[c].frame_end;
      else
        c := links[c];
      end;
    end;
  end;

  if !q.discard then
    assert q.errored | whole "frame sent as good but incomplete or mixed";
    if sent_any[q.port] then
      assert content[q.head].frame > sent_last[q.port] "frames of a port ID out of order or twice";
    end;
    sent_any[q.port] := true;
    sent_last[q.port] := content[q.head].frame;
  end;

  -- free the cells in chain order
  c := q.head;
  for i := 1 to CELLS do
    if i <= q.cells then
      next := c;
      if i < q.cells then
        next := links[c];
      end;
      undefine links[c];
      undefine content[c];
      free_list[free_count] := c;
      free_count := free_count + 1;
      c := next;
    end;
  end;
end;

-- owners of a cell: the watermark, the free list, an open frame, a queued frame
function chain_has(head: cell_t; cells: count_t; c: cell_t): boolean;
var x: cell_t;
begin
  x := head;
  for k := 1 to CELLS do
    if k <= cells then
      if x = c then
        return true;
      end;
      if k < cells then
        x := links[x];
      end;
    end;
  end;
  return false;
end;

function owners(c: cell_t): 0..16;
var n: 0..16;
var st: pstate_t;
begin
  n := 0;
  if fresh[c] then
    n := n + 1;
  end;
  for i := 0 to CELLS-1 do
    if i < free_count then
      if free_list[i] = c then
        n := n + 1;
      end;
    end;
  end;
  for p: port_t do
    st := true_state(p);
    if st.open then
      if st.cells > 0 then
        if chain_has(st.head, st.cells, c) then
          n := n + 1;
        end;
      end;
    end;
  end;
  for i := 0 to CELLS-1 do
    if i < egq_count then
      if chain_has(egq[i].head, egq[i].cells, c) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function cells_free(): count_t;
var n: count_t;
begin
  n := free_count;
  for c: cell_t do
    if fresh[c] then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "cell ownership"
  forall c: cell_t do owners(c) = 1 endforall;

-- once every frame is sent and nothing is open, each frame went out or was
-- counted
invariant "nothing lost silently"
  (forall p: port_t do
     src[p].frame = FRAMES & !port_busy(p)
   endforall &
   !work.active & !pipeline_busy() & egq_count = 0)
  ->
  forall p: port_t do forall f: 0..FRAMES-1 do accounted[p][f] endforall endforall;

liveness "drains"
  !source_busy() & !pipeline_busy() & !alloc_active &
  egq_count = 0 & cells_free() = CELLS;
