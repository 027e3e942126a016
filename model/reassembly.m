-- Reassembly state pipeline of the upstream deframer, cycle by cycle.
--
-- The parser hands one event per cycle to a three-stage pipeline: S0 reads
-- the port-ID state RAM, S1 waits for the read data, S2 decides and writes
-- the state back. A fragment is a header event followed by its cell events;
-- the state lives in the working register from the header to the fragment's
-- last cell, and is written back then. The sweep uses the same slots. Reads
-- made at S0 can miss the writes of the two events ahead, so S2 takes the
-- state from the two write-back registers when their port matches.
-- Cells come from a free list and return to it when egress has sent (or
-- discarded) the frame that holds them. Each cell event stands for one
-- 64-byte cell of payload.

const
  PORTS: 2;
  CELLS: 2;
  FRAMES: 2;        -- frames each port sends
  FRAGS: 2;         -- fragments per frame at most
  FRAG_CELLS: 1;    -- cells per fragment at most
  LOSS_MAX: 1;      -- losses each port can suffer
  BYPASS: 2;        -- write-back registers searched at S2 (0 to 2)

type
  port_t: scalarset(PORTS);
  cell_t: scalarset(CELLS);
  count_t: 0..CELLS;
  frame_t: 0..FRAMES;
  frag_t: 0..FRAGS-1;
  fcell_t: 0..FRAG_CELLS;
  loss_t: 0..LOSS_MAX;
  kind_t: enum { EV_NONE, EV_HDR, EV_CELL, EV_SWEEP };

  event_t: record
    kind: kind_t;
    port: port_t;
    first: boolean;
    last: boolean;
    fin: boolean;
    bad: boolean;
    loss: loss_t;
    frame: frame_t;   -- ghost: frame the source was sending
    frag: frag_t;     -- ghost: its fragment index
  end;

  pstate_t: record
    open: boolean;
    dropping: boolean;
    errored: boolean;
    head: cell_t;
    tail: cell_t;
    cells: count_t;
    snap: loss_t;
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
    lastfrag: boolean;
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
    cells_left: fcell_t;
    last: boolean;
    loss: loss_t;
  end;

var
  -- design state
  ram: array [port_t] of pstate_t;
  s1: event_t;
  s2: event_t;
  rd1: pstate_t;
  rd2: pstate_t;
  wb: array [1..2] of wb_t;
  work: work_t;
  links: array [cell_t] of cell_t;
  free_list: array [0..CELLS-1] of cell_t;
  free_count: count_t;
  egq: array [0..CELLS-1] of egq_t;
  egq_count: count_t;

  -- environment and ghosts
  src: array [port_t] of source_t;
  content: array [cell_t] of content_t;
  sent_last: array [port_t] of frame_t;
  sent_any: array [port_t] of boolean;
  delivered: array [port_t] of array [frame_t] of array [frag_t] of boolean;
  accounted: array [port_t] of array [frame_t] of boolean;

-- helpers

procedure clear_event(var e: event_t);
begin
  undefine e;
  e.kind := EV_NONE;
end;

procedure closed_state(var st: pstate_t);
begin
  undefine st;
  st.open := false;
  st.dropping := false;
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

function forwarded(p: port_t; base: pstate_t): pstate_t;
var st: pstate_t;
begin
  st := base;
  for i := 2 to 1 by -1 do
    if i <= BYPASS & wb[i].valid & wb[i].port = p then
      st := wb[i].st;
    end;
  end;
  return st;
end;

function true_state(p: port_t): pstate_t;
begin
  if work.active & work.port = p then
    return work.st;
  end;
  return ram[p];
end;

function port_busy(p: port_t): boolean;
var st: pstate_t;
begin
  st := true_state(p);
  return st.open | st.dropping;
end;

-- S2: decide and write back; returns through the write-back registers

procedure stage2(var wr: wb_t);
var st: pstate_t;
var c: cell_t;
begin
  undefine wr;
  wr.valid := false;
  switch s2.kind
  case EV_HDR:
    assert !work.active "header while a fragment is open";
    st := forwarded(s2.port, rd2);
    work.active := true;
    work.port := s2.port;
    work.last := s2.last;
    if s2.first then
      if st.open then
        -- a new first fragment closes the open frame as errored
        if st.cells > 0 then
          egq_push(s2.port, st, true, false);
        end;
      end;
      st.open := true;
      st.dropping := false;
      st.errored := s2.bad;
      st.cells := 0;
      undefine st.head;
      undefine st.tail;
      st.snap := s2.loss;
      work.store := true;
    elsif st.open then
      if s2.bad then
        st.errored := true;
      end;
      work.store := true;
    else
      -- orphan or dropping continuation: discarded and counted
      work.store := false;
      accounted[s2.port][s2.frame] := true;
    end;
    work.st := st;
  case EV_CELL:
    assert work.active & work.port = s2.port "cell outside a fragment";
    st := work.st;
    if work.store & st.open then
      if free_count > 0 then
        c := free_list[0];
        for i := 0 to CELLS-2 do
          if i + 1 < free_count then
            free_list[i] := free_list[i+1];
          end;
        end;
        undefine free_list[CELLS-1];
        free_count := free_count - 1;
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
        content[c].lastfrag := s2.fin & s2.last;
        if s2.bad then
          st.errored := true;
        end;
      else
        -- buffer full: the frame is dropped and counted
        if st.cells > 0 then
          egq_push(s2.port, st, true, true);
        end;
        closed_state(st);
        st.dropping := true;
        work.store := false;
        accounted[s2.port][s2.frame] := true;
      end;
    end;
    if s2.fin then
      if work.last & st.open then
        egq_push(s2.port, st, st.errored | s2.loss != st.snap, false);
        closed_state(st);
      elsif work.last & st.dropping then
        closed_state(st);
      end;
      ram[s2.port] := st;
      wr.valid := true;
      wr.port := s2.port;
      wr.st := st;
      undefine work;
      work.active := false;
    else
      work.st := st;
    end;
  case EV_SWEEP:
    -- the port whose fragment is in the working register is left alone
    if !(work.active & work.port = s2.port) then
      st := forwarded(s2.port, rd2);
      if st.open | st.dropping then
        if st.open & st.cells > 0 then
          egq_push(s2.port, st, true, false);
        end;
        closed_state(st);
        ram[s2.port] := st;
        wr.valid := true;
        wr.port := s2.port;
        wr.st := st;
      end;
    end;
  else
  end;
end;

-- one clock edge with a new event at S0

procedure tick(e: event_t);
var wr: wb_t;
var rd0: pstate_t;
begin
  -- S0 reads the RAM before this cycle's write lands
  if e.kind = EV_HDR | e.kind = EV_SWEEP then
    rd0 := ram[e.port];
  else
    undefine rd0;
  end;
  stage2(wr);
  wb[2] := wb[1];
  wb[1] := wr;
  s2 := s1;
  rd2 := rd1;
  s1 := e;
  rd1 := rd0;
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

procedure source_next_frag(p: port_t; last: boolean);
begin
  if last then
    src[p].frame := src[p].frame + 1;
    src[p].frag := 0;
  else
    src[p].frag := src[p].frag + 1;
  end;
end;

startstate
begin
  for p: port_t do
    closed_state(ram[p]);
    src[p].frame := 0;
    src[p].frag := 0;
    src[p].cells_left := 0;
    undefine src[p].last;
    src[p].loss := 0;
    sent_any[p] := false;
    undefine sent_last[p];
    for f: frame_t do
      accounted[p][f] := false;
      for k: frag_t do
        delivered[p][f][k] := false;
      end;
    end;
  end;
  clear_event(s1);
  clear_event(s2);
  undefine rd1;
  undefine rd2;
  for i := 1 to 2 do
    undefine wb[i];
    wb[i].valid := false;
  end;
  undefine work;
  work.active := false;
  undefine links;
  undefine content;
  free_count := 0;
  for c: cell_t do
    free_list[free_count] := c;
    free_count := free_count + 1;
  end;
  undefine egq;
  egq_count := 0;
end;

-- parser: idle cycle (a bubble into an empty pipeline changes nothing)
rule "bubble"
  s1.kind != EV_NONE | s2.kind != EV_NONE | wb[1].valid | wb[2].valid
==>
var e: event_t;
begin
  clear_event(e);
  tick(e);
end;

-- parser: header of the next fragment of port p
ruleset p: port_t; last: boolean; ncells: 1..FRAG_CELLS do
  rule "header"
    !source_busy() & src[p].frame < FRAMES &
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
    e.bad := false;
    e.loss := src[p].loss;
    e.frame := src[p].frame;
    e.frag := src[p].frag;
    src[p].cells_left := ncells;
    src[p].last := last;
    tick(e);
  end;
end;

-- parser: next cell of the fragment in progress
ruleset bad: boolean do
  rule "cell"
    source_busy()
  ==>
  var e: event_t;
  var p: port_t;
  begin
    p := busy_port();
    undefine e;
    e.kind := EV_CELL;
    e.port := p;
    e.last := src[p].last;
    e.fin := src[p].cells_left = 1;
    e.bad := bad;
    e.loss := src[p].loss;
    e.frame := src[p].frame;
    e.frag := src[p].frag;
    src[p].cells_left := src[p].cells_left - 1;
    if e.fin then
      source_next_frag(p, e.last);
      undefine src[p].last;
    end;
    tick(e);
  end;
end;

-- a whole fragment lost on the line: the allocation's loss count rises
ruleset p: port_t; last: boolean do
  rule "lose fragment"
    !source_busy() & src[p].frame < FRAMES & src[p].loss < LOSS_MAX &
    (last | src[p].frag < FRAGS-1)
  ==>
  begin
    src[p].loss := src[p].loss + 1;
    accounted[p][src[p].frame] := true;
    source_next_frag(p, last);
  end;
end;

-- sweep visit of port p that finds its frame over age or its ONU down
ruleset p: port_t do
  rule "sweep"
    true
  ==>
  var e: event_t;
  begin
    undefine e;
    e.kind := EV_SWEEP;
    e.port := p;
    tick(e);
  end;
end;

-- egress: send or discard the oldest queued frame, check it, free its cells
rule "egress"
  egq_count > 0
==>
var q: egq_t;
var c: cell_t;
var expect: frag_t;
var whole: boolean;
var prev_frame: frame_t;
var prev_frag: frag_t;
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
  whole := true;
  expect := 0;
  for i := 1 to CELLS do
    if i <= q.cells then
      assert content[c].port = q.port "cell of another port";
      if !q.discard & !(i > 1 & content[c].frame = prev_frame & content[c].frag = prev_frag) then
        assert !delivered[q.port][content[c].frame][content[c].frag] "fragment delivered twice";
        delivered[q.port][content[c].frame][content[c].frag] := true;
      end;
      prev_frame := content[c].frame;
      prev_frag := content[c].frag;
      accounted[q.port][content[c].frame] := true;
      if content[c].frame != content[q.head].frame then
        whole := false;
      elsif content[c].frag != expect then
        if content[c].frag = expect + 1 then
          expect := content[c].frag;
        else
          whole := false;
        end;
      end;
      if i = q.cells then
        whole := whole & content[c].lastfrag;
      else
        c := links[c];
      end;
    end;
  end;

  if !q.discard then
    assert q.errored | whole "frame sent as good but incomplete or mixed";
    if sent_any[q.port] then
      assert content[q.head].frame > sent_last[q.port] "frames of a port out of order";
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

-- owners of a cell: the free list, an open frame and a queued frame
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

invariant "cell ownership"
  forall c: cell_t do owners(c) = 1 endforall;

-- once every frame is sent and nothing is open, each frame went out or was
-- counted
invariant "nothing lost silently"
  (forall p: port_t do
     src[p].frame = FRAMES & !port_busy(p)
   endforall &
   !work.active & s1.kind = EV_NONE & s2.kind = EV_NONE &
   egq_count = 0)
  ->
  forall p: port_t do forall f: 0..FRAMES-1 do accounted[p][f] endforall endforall;

liveness "drains"
  !source_busy() & s1.kind = EV_NONE & s2.kind = EV_NONE &
  egq_count = 0 & free_count = CELLS;
