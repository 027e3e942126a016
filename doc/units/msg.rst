Message engine
==============

The message engine keeps a downstream queue of 48-byte messages for every ONU
and one for broadcast, all in a shared pool of 256 message slots. Messages
come from the CPU channel and from ranging, and once per frame a sweep hands
the framer at most one unacknowledged message per ONU. The acknowledgment in
a burst header retires the message; without one it is sent again after the
time-out, and at the retry limit the CPU gets a failure event. Ranging is
told the fate of each of its delay messages, and 16 pool slots are kept for
ranging's messages. In the other
direction the engine forwards upstream messages and discovery responses to
the CPU, together with its own events, without ever slowing the deframer.

The rules seen at the ports are in *Message protocol* and *CPU message
channels* of the *Clearwater-OLT interface specification*, and the registers
in *Message engine registers*. The streams to the framer and from the
deframer and ranging are in *Messages, message engine to framer* and
*Control-plane interfaces* of the architecture document.

================== ============================================================
Module             Job
================== ============================================================
``cw_msg``         Top: frame number, message pool, wiring
``cw_msg_ingress`` CPU transfers and ranging messages into pool slots, checks,
                   enqueue requests
``cw_msg_queue``   Per-queue state and link RAMs, operation select and write
                   back, acknowledgment buffer, events
``cw_msg_decide``  Decision of one queue operation
``cw_msg_sweep``   Per-frame sweep order
``cw_msg_free``    Free slot list and the delay before a slot's reuse
``cw_msg_egress``  Pool reads for transmit requests, byte patching, staging
                   for the framer and its count
``cw_msg_cpu_out`` Event, discovery and upstream buffers, transfers to the
                   CPU
``cw_msg_regs``    Configuration port and counters
================== ============================================================

Ports
-----

================== ====== ===== ===============================================
Signal             Dir    Width Description
================== ====== ===== ===============================================
s_cpu_*            in/out       CPU to block, as in the interface
                                specification
m_cpu_*            out/in       Block to CPU
msg_ds_valid       out    1     Message beats to the framer (ready/valid)
msg_ds_ready       in     1
msg_ds_data        out    256   Two beats per message
msg_ds_count       out    8     Whole messages staged, at most 16
msg_ds_taken       in     1     Pulse: the framer has taken a whole message
dsf_sync           in     1     Frame sync, starts the sweep
dsf_sync_frame     in     51    Frame number; the low 32 bits go into events
usd_bh_*           in           Burst-header events (``ack``, ``ack_valid``)
usd_msg_*          in/out       Upstream message beats; ready is always high
                                once initialized
usd_disc_*         in           Discovery responses (pulses)
rng_msg_*          in/out       Ranging messages (ready/valid)
msg_rng_valid      out    1     Pulse: an event about a ranging delay or
                                deactivate message
msg_rng_onu        out    8     Its ONU
msg_rng_event      out    2     0 first transmission, 1 acknowledged, 2
                                failed, 3 refused
msg_rng_kind       out    1     0 the event is about a delay, 1 about a
                                deactivate
msg_rng_age        out    4     Acknowledged: frame syncs since the sweep of
                                the last transmission, at most 15
msg_cfg_*          in/out       Configuration port, unit 9
msg_init_done      out    1     High from the end of initialization
================== ============================================================

Pool and queues
---------------

A message occupies one slot of the pool RAM (2,048 words of 64 bits, eight
words per slot, six of them used), stored as the CPU sent it. Each queue is a
linked list through a link RAM of 256 entries. The state of each of the
ONU_COUNT + 1 queues is one 64-bit word in a two-port RAM: head, tail, count
(5 bits, since ranging may add two urgent messages to 15 queued ones),
the in-flight flag with its sequence number, restart flag, retries and
time stamp, the next sequence number, the pending restart, the held flag,
and the wait flag with the broadcast number of the ONU's ID assignment.
Free slots sit in a RAM FIFO. A slot that a queue operation frees waits 20
cycles in a delay line before it returns to that FIFO, because the egress
may still be reading it for a retransmission requested just before the
acknowledgment came in.

Every change to a queue goes through one operation unit. An operation reads
the state word, then the link entry of the head slot, decides in the third
cycle and writes back in the fourth, so operations never overlap and need
no forwarding. The unit takes, in order of priority:

#. ONU resets from the register (so that the register access finishes within
   12 cycles);
#. acknowledgments from a four-entry buffer fed by ``usd_bh_valid``;
#. resets from an accepted ranging 0x41, one operation per given-up message;
#. enqueue requests from the ingress;
#. sweep steps.

An enqueue normally links the slot behind the tail. A ranging delay or
deactivate is linked in front of the head instead, after the message in
flight (if any) is taken off, which one operation does because the head's
link has already been read. It is refused only when it found no slot, never
for the depth of the queue, so that a queue the CPU has filled for a held
ONU cannot keep a delay from it.

The ingress gives a CPU transfer a slot only while more than 16 are free
(``MSG_KEPT_SLOTS``), so a CPU that fills the pool leaves 16 slots to
ranging. Ranging's deactivates share those slots and are never acknowledged
by a lost ONU, so they can use them all. A ranging message therefore waits
at ``rng_msg_ready`` for a free slot instead of being refused: slots come
back as messages end, within (RETRY_LIMIT + 1) x TIMEOUT frames, well
before a lost ONU's ID is freed.

The queue decision also tells ranging about its delay and deactivate
messages, which two per-slot bits mark. For a delay (``msg_rng_kind`` 0) it
reports the first transmission (the sweep that sends the message for the
first time), the acknowledgment with the frame syncs since the sweep of the
last transmission (``msg_rng_age``), the failure for any reason (retry limit,
ONU reset, assignment, superseded) and the refusal. Every delay thus ends in
exactly one of the last three. A deactivate (``msg_rng_kind`` 1) gets exactly
one event: the first transmission (event 0), or, when it ends without ever
having been sent, its failure (event 2, given up by an ID assignment) or
refusal (event 3). Once a deactivate has been sent, its acknowledgment or
failure is not reported, because a lost ONU may never answer. Ranging holds
a lost ID until it has seen this event, so that a deactivate waiting for a
slot or for the sweep cannot let the ID be given out again. The events come
from the queue decision, at most one per operation, and ranging keeps a
queue deep enough for them, so there is no ready.

At four cycles per operation the unit handles a CPU message every seven
cycles, every burst header and the sweep with a large margin. The sweep
starts at each frame sync (or as soon as the previous one ends) and takes
the broadcast queue and the next ONU in turns, starting at the ONU that the
frame's rotation gives, so a CPU that keeps the broadcast queue full gets at
most every other message. It waits before each step until the egress has
room for one more message. A sweep of 128 ONUs is 256 operations, about
1,000 cycles when the egress has room.

An ID assignment must reach the line before the ONU's next message. We
number the broadcasts as they are queued and sent (two 10-bit counters), and
the assignment's reset operation stores the 0x41's number and a wait flag in
the ONU's state word. An ONU step passes over the ONU while that number is
still among the queued broadcasts. Between the 0x41 going out and the ONU's
next step at most 2 x ONU_COUNT broadcasts are sent, so the 10-bit numbers
cannot wrap onto a queued one.

Ingress and egress
------------------

A CPU transfer to ONU 0xFF is a broadcast unless header bit 32 is set, which
makes it a unicast message for ONU 255 (only valid in the 256-ONU build), and
a ranging message is a broadcast when its type is 0x40, 0x41 or 0x44. The
broadcast queue is queue ONU_COUNT, so all 256 IDs keep their own queue.

The ingress takes a free slot at the header beat of a CPU transfer, writes
the data beats into it and, at ``tlast``, sends one enqueue request that
says whether the transfer was good. The operation unit then links the slot
into its queue, refuses it with a 0x83 event, or frees it and counts a bad
transfer. A ranging message is written as six words (bytes 0 to 15 from its
fields, zeros after) between CPU transfers, ahead of a waiting transfer,
once a slot is free for it. ``s_cpu_tready`` is low while a request waits,
while a ranging message that has a slot is taken, and while the event buffer
lacks room for one refusal. A ranging message that waits for a slot does not
close it, so the CPU's transfers are still taken (and refused).

The egress reads the six words of each transmit request at one word per
cycle, puts the ONU ID, sequence number and flags (bit 1 marks a broadcast)
into bytes 0, 2 and 3 and
writes two beats into a 32-beat staging FIFO. ``msg_ds_count`` counts whole
messages in the FIFO. It only grows between the framer's reads, so the value
the framer samples at a TC header always has its messages ready. The sweep
never has more than 16 messages requested or staged, and at most two waiting
for the reader.

A message keeps its place among the 16 until ``msg_ds_taken`` reports it in
the framer, not just until its second beat leaves the engine. The top places
a skid buffer in front of the framer that can hold one whole message and
adds it to the framer's count, so a message in there must still count here,
or a TC frame could carry 17. The top raises ``msg_ds_taken`` a cycle after
the framer takes the message's second beat, so the sweep resumes a cycle
after the framer's read.

CPU channel out
---------------

Events (0x83, 0x84 and 0x85) wait in a 512-entry RAM FIFO. Each accepted
unicast message keeps one place in it until its event is written, so an
event always has room. Upstream messages go into a data FIFO of 96 words and
a header FIFO of 16 entries, written at the message's last beat, so a
transfer starts only when the whole message is in. An upstream message whose
first beat finds less than a whole message of room is dropped, and so is a
discovery response that finds the four-entry discovery FIFO full. The output
takes the three classes in turn, one whole transfer at a time.

Verification
------------

``make test-msg`` runs the unit testbench (``dv/msg``) on two seeds and once
from a random initial state, with ONU_COUNT = 16 and a 600-cycle frame, and
the registers and ``onu_255`` tests in the 256-ONU build. The
testbench has a CPU driver, a skid buffer and count in front of the framer
model built as the top builds them, a framer model that samples the count
after each frame sync, checks that it is at most 16 and takes exactly that
many messages, an ONU model written from
*ONU behaviour* with lossy links in both directions and a round trip of two
frames, and a scoreboard. It checks every message's bytes, sequence number
and flags, one first-transmission event per delay put on the line and one
acknowledged, failed or refused event per delay, retransmission spacing and the retry limit, one message in flight
per ONU, in-order delivery without duplicates, one event per accepted
message, acknowledgment events only for delivered messages, the counters and
the free slot count. The bound checker ``cw_msg_checker`` asserts the
handshakes, closed ports before initialization, ``usd_msg_ready`` high after
it, room in every buffer that has no ready, one queue operation at a time,
slot ownership, seven-beat transfers to the CPU, ranging events only from
queue operations and CPU transfers never taking a kept slot. It also
follows the owner of every pool slot (free, the ingress or one queue) and
asserts that a slot is linked only from the ingress, freed only by the queue
that holds it and met at a head or tail only by that queue, and that a
message in flight ends by the (RETRY_LIMIT + 1) x TIMEOUT-th sweep step of
its ONU after its first transmission. ``make formal`` proves the same rules
on a build of one ONU and four pool slots (``msg_queue`` in the verification
plan).

======================== ======================================================
Test                     What it covers
======================== ======================================================
registers                Reset values, errors for unmapped, read-only and bad
                         ONU_RESET writes
round_trip               Three messages to each of four ONUs and a broadcast,
                         every one acknowledged once
bad_transfers            Short, long, header-only, wrong type, message type 0
                         and bad ONU transfers: counted, no event, slots back
full_queue               Six messages to a silent ONU: two refused, the rest
                         fail one by one with a reset after each
retry_failure            Retry limit, failure event, the ONU held until reset,
                         then sequence 1 with ``restart``
reset_keeps_sequence     Model counterexample ``model-msg-zero``: the ONU took
                         sequence 0 and lost its acknowledgments; after the
                         reset the next message is sequence 1 and delivered
onu_restart              Model counterexample ``model-msg-noflag`` and the
                         restarted ONU: a message without ``restart`` is
                         ignored and fails, the restart message is delivered
assign_reset             Ranging 0x41 ahead of a CPU transfer: the in-flight
                         and queued messages of the ONU fail with the reset
                         bits, the next one restarts the sequence
supersede                A ranging delay gives up the unacknowledged message,
                         passes a queued one and restarts the sequence
assign_order             A 0x41 accepted in mid-sweep, alone and behind two
                         CPU broadcasts, reaches the line before the delay
                         that follows it
kept_slots               Without sweeps the CPU fills 240 slots and is
                         refused there, unicast and broadcast, while a
                         ranging delay still takes one of the 16 kept slots
delay_past_depth         A ranging delay for a queue at QUEUE_DEPTH is
                         accepted, the CPU's third message refused
onu_255                  256-ONU build: CPU transfers to ONU 255 (header bit
                         32) and a ranging delay reach ONU 255 as unicast
                         messages, broadcasts carry flag bit 1
upstream_backpressure    20 upstream messages and 6 discovery responses
                         against a stalled ``m_cpu``: 16 and 4 kept in order
                         with exact bytes, UP_DROPPED 6
reset_mid_traffic        ``rst_n`` while CPU transfers and upstream messages
                         flow: ports closed, pool, stream and counters clear,
                         ports open in the first ready cycle, messages flow
deactivate_events        A deactivate to a silent ONU gives one
                         first-transmission event and none at its failure;
                         one given up by an assignment before the sweep gives
                         one failure event
ranging_wait_open        The pool full and a ranging deactivate waiting for
                         a slot: ``s_cpu_tready`` stays high, a CPU transfer
                         is taken and refused with 0x83
broadcast_flood          The CPU keeps the broadcast queue full while
                         ranging sends eight delays: each is sent within
                         ONU_COUNT / 4 + 1 frame syncs, no two unicast
                         messages meet on the line, broadcasts keep at least
                         half the line
assign_drops_deactivate  With frame syncs held, a ranging deactivate and a CPU
                         message for ONU 5 and then an assignment of ID 5: both
                         end unsent in 0x84 events with status bits 1 and 2,
                         the delay and message that follow are acknowledged
ack_meets_reset          An ONU reset requested from 20 cycles before to 4
                         after the header that acknowledges the message: one
                         event each time, 0x84 when the reset ended two
                         cycles before the header, 0x85 when it began two
                         cycles after
burst_period_rule        A burst every TIMEOUT - 4 frames (Teqd 1 in the
                         grant rule) gets each message acknowledged at the
                         first transmission, an ONU with no burst fails its
                         delivered message at the retry limit
random_loss              80 messages to 16 ONUs with 20% loss each way, CPU
                         backpressure and framer gaps; failures reset by the
                         CPU
stage_limit              Sixteen unicast messages and two broadcasts wait for
                         the first sweep: the next TC header names 16 while
                         one waits in the skid buffer, the one after names 2
                         (``make test-msg-stage``, run alone)
======================== ======================================================

The whole run takes about 7 s. ``make msg-verilator`` runs the same
testbench under Verilator on seed 1. Synthesis (``make synth-unit UNIT=msg``) of
the default build gives 18,267 cells and 5,016 registers with a setup slack
of 184 ps at 360 MHz at the slow corner (385 ps with an ideal clock). With an
ideal clock the tightest path is the combinational ``rng_msg_type`` to
``rng_msg_ready``, which also waits for a free slot. The estimate's worst
path runs from the queue's operation register ``u_queue.op_valid_s2`` to the
read of the state RAM, through the buffer tree of that register's wide
fanout.

The Murphi model's runs and what they found are in *Message protocol* of the
interface specification (``make model``, outside CI).

Limits
------

* An acknowledgment needs a burst header, and the engine does not ask the
  allocator for grants (see *Message protocol*).
* The sequence can alias only after 255 consecutive failures of one ONU whose
  headers still arrive, each followed by an ONU reset.
* At most 16 messages go out per frame.
* A deactivate to an ONU that is no longer granted is never acknowledged and
  fails after the retries. Ranging hears only of its first transmission.
