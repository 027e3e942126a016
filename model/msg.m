-- Downstream message protocol of the message engine, with acknowledgment in
-- the burst header, retry, failure, ONU restarts and ONU resets.
--
-- Each rule is one step of one party: the CPU offers a message, the engine
-- sends, retransmits, gives up, takes an acknowledgment or resets an ONU,
-- the line delivers or loses the oldest item of a channel, and the ONU takes
-- a message or sends a burst header. A time-out may fire at any time while a
-- message is in flight, so early retransmissions are explored too. Loss is
-- bounded over the whole run so that the liveness check can assume the line
-- eventually delivers; ids are ghost state that the hardware does not have.

const
  ONUS: 2;
  SEQ_MOD: 4;
  QUEUE_DEPTH: 2;
  RETRY_LIMIT: 2;
  CHAN: 2;           -- items each channel direction of one ONU holds
  MSGS: 3;           -- messages the CPU offers each ONU
  LOSSES: 4;         -- items the line may lose in the whole run
  RESTARTS: 1;       -- spontaneous restarts of each ONU
  POOL: 3;           -- message slots shared by the ONUs
  EARLY_TIMEOUT: true;
  RESET_TO_ZERO: false;
  RESTART_FLAG: true;

type
  onu_t: scalarset(ONUS);
  seq_t: 0..SEQ_MOD-1;
  id_t: 1..MSGS;
  offered_t: 0..MSGS;
  count_t: 0..QUEUE_DEPTH;
  retry_t: 0..RETRY_LIMIT;
  chan_count_t: 0..CHAN;
  fate_t: enum { FATE_NONE, FATE_QUEUED, FATE_ACKED, FATE_FAILED, FATE_REFUSED };

  message_t: record
    seq: seq_t;
    restart: boolean;
    id: id_t;          -- ghost
  end;

  header_t: record
    ack_valid: boolean;
    ack: seq_t;
  end;

  engine_t: record
    queue: array [0..QUEUE_DEPTH-1] of id_t;
    count: count_t;
    held: boolean;
    in_flight: boolean;
    flight_seq: seq_t;
    flight_restart: boolean;
    retries: retry_t;
    next_seq: seq_t;
    restart_due: boolean;
  end;

  onu_state_t: record
    synced: boolean;
    last: seq_t;
    delivered: offered_t;    -- ghost: id of the last delivered message
    restarts: 0..RESTARTS;
    detached: boolean;       -- restarted, has no ONU ID yet
    reset_due: boolean;      -- ranging will assign the ID and reset the ONU
    ahead: chan_count_t;     -- messages on the line ahead of the assignment
    header_due: boolean;     -- a message came in and no header went out since
  end;

  down_t: record
    items: array [0..CHAN-1] of message_t;
    count: chan_count_t;
  end;

  up_t: record
    items: array [0..CHAN-1] of header_t;
    count: chan_count_t;
  end;

var
  engine: array [onu_t] of engine_t;
  onu: array [onu_t] of onu_state_t;
  down: array [onu_t] of down_t;
  up: array [onu_t] of up_t;
  offered: array [onu_t] of offered_t;
  fate: array [onu_t] of array [id_t] of fate_t;
  delivered: array [onu_t] of array [id_t] of boolean;
  losses: 0..LOSSES;
  pool_used: 0..POOL;

-- channels

procedure down_push(o: onu_t; m: message_t);
begin
  assert down[o].count < CHAN "message channel overflow";
  down[o].items[down[o].count] := m;
  down[o].count := down[o].count + 1;
end;

procedure down_remove(o: onu_t; i: 0..CHAN-1);
begin
  if i < onu[o].ahead then
    onu[o].ahead := onu[o].ahead - 1;
  end;
  for j: 0..CHAN-2 do
    if j >= i & j + 1 < down[o].count then
      down[o].items[j] := down[o].items[j + 1];
    end;
  end;
  down[o].count := down[o].count - 1;
  undefine down[o].items[down[o].count];
end;

procedure up_remove(o: onu_t; i: 0..CHAN-1);
begin
  for j: 0..CHAN-2 do
    if j >= i & j + 1 < up[o].count then
      up[o].items[j] := up[o].items[j + 1];
    end;
  end;
  up[o].count := up[o].count - 1;
  undefine up[o].items[up[o].count];
end;

-- engine

procedure transmit(o: onu_t);
var m: message_t;
begin
  m.seq := engine[o].flight_seq;
  m.restart := engine[o].flight_restart;
  m.id := engine[o].queue[0];
  down_push(o, m);
end;

procedure queue_pop(o: onu_t);
begin
  for j: 0..QUEUE_DEPTH-2 do
    if j + 1 < engine[o].count then
      engine[o].queue[j] := engine[o].queue[j + 1];
    end;
  end;
  engine[o].count := engine[o].count - 1;
  undefine engine[o].queue[engine[o].count];
  pool_used := pool_used - 1;
  engine[o].in_flight := false;
  undefine engine[o].flight_seq;
  undefine engine[o].flight_restart;
  undefine engine[o].retries;
end;

procedure give_up(o: onu_t);
begin
  fate[o][engine[o].queue[0]] := FATE_FAILED;
  queue_pop(o);
end;

-- ONU

procedure deliver(o: onu_t; m: message_t);
begin
  if m.id <= onu[o].delivered then
    error "message delivered twice or out of order";
  end;
  onu[o].delivered := m.id;
  delivered[o][m.id] := true;
  onu[o].last := m.seq;
  onu[o].synced := true;
end;

function resolved(o: onu_t): boolean;
begin
  if offered[o] < MSGS | engine[o].count > 0 then
    return false;
  end;
  for i: id_t do
    if fate[o][i] = FATE_NONE | fate[o][i] = FATE_QUEUED then
      return false;
    end;
  end;
  return true;
end;

ruleset o: onu_t do

  rule "CPU offers a message"
    offered[o] < MSGS
  ==>
  var id: id_t;
  begin
    offered[o] := offered[o] + 1;
    id := offered[o];
    if engine[o].count < QUEUE_DEPTH & pool_used < POOL then
      engine[o].queue[engine[o].count] := id;
      engine[o].count := engine[o].count + 1;
      pool_used := pool_used + 1;
      fate[o][id] := FATE_QUEUED;
    else
      fate[o][id] := FATE_REFUSED;
    end;
  end;

  rule "engine sends the next message"
    !engine[o].held & !engine[o].in_flight & engine[o].count > 0 &
    down[o].count < CHAN
  ==>
  begin
    engine[o].in_flight := true;
    engine[o].flight_seq := engine[o].next_seq;
    engine[o].flight_restart := engine[o].restart_due & RESTART_FLAG;
    engine[o].restart_due := false;
    engine[o].retries := 0;
    engine[o].next_seq := (engine[o].next_seq + 1) % SEQ_MOD;
    transmit(o);
  end;

  -- Without early time-outs a time-out fires only once the message or its
  -- acknowledgment has been lost, as with TIMEOUT above the round trip.
  rule "time-out, send again"
    !engine[o].held & engine[o].in_flight &
    engine[o].retries < RETRY_LIMIT & down[o].count < CHAN &
    (EARLY_TIMEOUT | (down[o].count = 0 & up[o].count = 0 & !onu[o].header_due))
  ==>
  begin
    engine[o].retries := engine[o].retries + 1;
    transmit(o);
  end;

  rule "time-out at the retry limit, give up"
    !engine[o].held & engine[o].in_flight & engine[o].retries = RETRY_LIMIT &
    (EARLY_TIMEOUT | (down[o].count = 0 & up[o].count = 0 & !onu[o].header_due))
  ==>
  begin
    give_up(o);
    engine[o].held := true;
  end;

  rule "engine takes a burst header"
    up[o].count > 0
  ==>
  var h: header_t;
  begin
    h := up[o].items[0];
    up_remove(o, 0);
    if engine[o].in_flight & h.ack_valid then
      if h.ack = engine[o].flight_seq then
        if !delivered[o][engine[o].queue[0]] then
          error "message acknowledged but never delivered";
        end;
        fate[o][engine[o].queue[0]] := FATE_ACKED;
        queue_pop(o);
      end;
    end;
  end;

  -- The CPU resets a held ONU. An ONU that has restarted is reset when
  -- ranging assigns its ID again; the assignment follows on the line every
  -- message already sent, and the ONU takes none of those.
  rule "ONU reset"
    engine[o].held | onu[o].reset_due
  ==>
  begin
    if engine[o].in_flight then
      give_up(o);
    end;
    engine[o].held := false;
    engine[o].restart_due := true;
    if onu[o].reset_due then
      onu[o].reset_due := false;
      onu[o].ahead := down[o].count;
    end;
    if RESET_TO_ZERO then
      engine[o].next_seq := 0;
    end;
  end;

  -- A detached ONU takes its ID before any message sent after the reset.
  rule "ONU takes a message"
    down[o].count > 0 &
    !(onu[o].detached & !onu[o].reset_due & onu[o].ahead = 0)
  ==>
  var m: message_t;
  begin
    m := down[o].items[0];
    down_remove(o, 0);
    if !onu[o].detached then
      onu[o].header_due := true;
    end;
    if onu[o].detached then
      -- no ONU ID yet, so the message is not for this ONU
    elsif m.restart then
      if !(onu[o].synced & m.seq = onu[o].last) then
        deliver(o, m);
      end;
    elsif onu[o].synced then
      if m.seq = (onu[o].last + 1) % SEQ_MOD then
        deliver(o, m);
      elsif m.seq != onu[o].last then
        error "ONU meets a message its state does not expect";
      end;
    end;
  end;

  rule "ONU sends a burst header"
    up[o].count < CHAN & !onu[o].detached
  ==>
  begin
    onu[o].header_due := false;
    up[o].items[up[o].count].ack_valid := onu[o].synced;
    if onu[o].synced then
      up[o].items[up[o].count].ack := onu[o].last;
    end;
    up[o].count := up[o].count + 1;
  end;

  rule "ONU restarts"
    onu[o].restarts < RESTARTS
  ==>
  begin
    onu[o].restarts := onu[o].restarts + 1;
    onu[o].synced := false;
    undefine onu[o].last;
    onu[o].detached := true;
    onu[o].reset_due := true;
    onu[o].ahead := 0;
    onu[o].header_due := false;
  end;

  rule "ONU takes its ID"
    onu[o].detached & !onu[o].reset_due & onu[o].ahead = 0
  ==>
  begin
    onu[o].detached := false;
  end;

  ruleset i: 0..CHAN-1 do

    rule "line loses a message"
      i < down[o].count & losses < LOSSES
    ==>
    begin
      losses := losses + 1;
      down_remove(o, i);
    end;

    rule "line loses a burst header"
      i < up[o].count & losses < LOSSES
    ==>
    begin
      losses := losses + 1;
      up_remove(o, i);
    end;

  end;

end;

startstate
begin
  for o: onu_t do
    undefine engine[o];
    engine[o].count := 0;
    engine[o].held := false;
    engine[o].in_flight := false;
    engine[o].next_seq := 0;
    engine[o].restart_due := true;
    undefine onu[o];
    onu[o].synced := false;
    onu[o].delivered := 0;
    onu[o].restarts := 0;
    onu[o].detached := false;
    onu[o].reset_due := false;
    onu[o].ahead := 0;
    onu[o].header_due := false;
    undefine down[o];
    down[o].count := 0;
    undefine up[o];
    up[o].count := 0;
    offered[o] := 0;
    for i: id_t do
      fate[o][i] := FATE_NONE;
      delivered[o][i] := false;
    end;
  end;
  losses := 0;
  pool_used := 0;
end;

invariant "one message in flight at most, and it heads its queue"
  forall o: onu_t do
    engine[o].in_flight -> engine[o].count > 0
  end;

invariant "an acknowledged message was delivered"
  forall o: onu_t do
    forall i: id_t do
      fate[o][i] = FATE_ACKED -> delivered[o][i]
    end
  end;

invariant "no failure without a loss, a restart or an early time-out"
  EARLY_TIMEOUT | losses > 0 |
  forall o: onu_t do
    onu[o].restarts > 0 |
    forall i: id_t do
      fate[o][i] != FATE_FAILED
    end
  end;

liveness "every message ends acknowledged, failed or refused"
  forall o: onu_t do
    resolved(o)
  end;
