Ranging and activation
======================

Ranging finds new ONUs in quiet windows, gives each an ONU ID and an
equalization delay, checks the delay with a ranging grant and then watches
every burst of the ONU in operation. Its outputs are the per-ONU
``rng_onu_active`` and ``rng_onu_down`` levels, the quiet window and ranging
grant requests to the allocator, ranging messages to the message engine and
the loss-of-burst alarm. The rules that an ONU and a testbench see are in
*Ranging and activation* of the *Clearwater-OLT interface specification*, the
signals in *Control-plane interfaces* of the architecture document, and the
registers in *Ranging registers*.

================== ============================================================
Module             Job
================== ============================================================
``cw_rng``         Top: frame count, event inputs, output levels
``cw_rng_disc``    Sub-window table, discovery queue, round-trip and delay
                   pipeline
``cw_rng_ctl``     ONU table, job sequencer, IDs held for a deactivate
``cw_rng_queues``  Offset, missing burst, discovered ONU, event and message
                   queues
``cw_rng_filter``  First two compute stages: drift filter, hold, thresholds
``cw_rng_decide``  Third compute stage: what each job does
``cw_rng_look``    Free ID search and serial number look-up
``cw_rng_ctx``     Ranging context: grant request, timers, acknowledgment
``cw_rng_quiet``   Frame count, lost ONU sweep, quiet window requests, assign
                   budget
``cw_rng_regs``    Registers, command and snapshot handshake, counters
================== ============================================================

Everything ranging does is rare next to the clock: a discovery response per
quiet window and ONU, one offset report or missing burst per burst. So one
sequencer carries out every change to the ONU table, one job at a time, and
nothing in the table can be touched by two paths at once.

ONU table
---------

Each ONU ID has an entry in a one-port RAM (``cw_ram_sp``, ONU_COUNT x 130
bits) and a state in flops.

=========== ===== =============================================================
Field       Bits  Meaning
=========== ===== =============================================================
serial      64    Serial number from the discovery response
eqd         32    Equalization delay in bits at the ONU's rate
acc         20    Drift filter accumulator (signed)
miss        4     Consecutive missing bursts, saturating at 15
rate        1     Rate from the response
hold        1     Offsets are being ignored after a corrected delay
stamp       8     Low 8 bits of the frame count when the delay was corrected
=========== ===== =============================================================

The states (3 bits per ONU), the loss-of-burst alarms, the sweep's aged bits
and the bits that mark a delay message as out sit in flops, because ``rng_onu_active``, ``rng_onu_down`` and the free
ID search need all of them every cycle. The two level vectors are registered
from the states. While CONTROL.ENABLE is clear they are all ones and all
zeros, and no job runs.

A free ONU ID is found by a two-stage priority encoder over the states (16
groups of 16 at the default size, first free group then first free ID in it),
so its answer trails a state change by two cycles. Jobs are separated by one
idle cycle, and the discovery job reads the answer in its fifth cycle, so it
always sees the states left by the job before it.

Serial numbers are looked up the same way. Each ID keeps a 12-bit fold of its
serial number (the XOR of its 12-bit pieces) in flops, written when the ID is
given out. All folds of IDs that are not free are compared with the waiting
response's fold in one cycle, and a second encoder picks the lowest match
that the sequencer has not yet checked. The discovery job reads that ID's
entry and compares the whole serial number. A match is a known ONU. A false
match marks the ID as checked and leaves the response waiting, so the next
discovery job tries the next candidate; with 128 IDs in use a new serial
number meets a false match about once in 32 responses. The job waits until
the compare and encoder stages have seen the response and the last table
write (three cycles). The folds cost 12 flops per ID (1,536 at the default
size).

The RAM is not cleared after reset. Its entries are written when an ID is
given out, and a snapshot of a free ONU shows zeros instead of the RAM word.

Sequencer
---------

A job takes six cycles and an idle one: read the entry, wait for the RAM,
three compute stages, write the entry and the state with its message, and
the gap that lets the free ID search catch up. A job sends at most
one message and starts only while the message queue (four entries) has room
for it, so a job never waits half-way. The one exception is a disable
command, which sends the disable in its write cycle and a deactivate for the
same ID in its gap cycle. While a command waits, no job other than a
snapshot starts unless the queue has room for two. The sources, highest
priority first:

============== ================================================================
Job            Work
============== ================================================================
command        Disable (and deactivate) or enable from ONU_COMMAND
offset         An arrival offset from the aligner (``usa_drift_*``)
missing        A missing burst from the aligner's empty tokens
snapshot       Copy one entry for the ONU_* registers
context        Ranging context steps: delay message, time-out, failure
event          The message engine's event about a delay message
discovery      Give a new ONU an ID from a computed response and send it
               the assign message
sweep          One ONU per frame: lost ONUs are aged, then freed
quiet          Ranging parameters message before a quiet window request
============== ================================================================

Offsets and missing bursts each wait in a four-entry queue, and the message
engine's events about delay messages in a 16-entry queue. The aligner sends
at most one of each per receiver window, and a data window lasts at least 18
words, so at seven cycles per job the queues only fill if the message engine
holds ``rng_msg_ready`` low. An event that finds its queue full is counted in
EVENT_OVERFLOW.

The drift filter is the interface specification's: *a* = *a* - (*a* >>> 3) +
*o* in the first compute stage, the drift *e* = *a* >>> 3 and its two
threshold compares and the corrected delay in the second, and the decision
in the third. The hold after a
corrected delay is the hold bit and the stamp. While hold is set and fewer
than DRIFT_HOLD frames have passed since the stamp, an offset leaves the
accumulator alone and is only checked against DRIFT_THRESHOLD2. The first
offset after that clears hold. Because the accumulator was cleared with the
correction, the filter's own result during the hold is *e* = *o* >>> 3, so
the stop compare needs no extra path (for example an ONU 411 bits late in the
frame after a correction gives *e* = 51 and is stopped at the reset
thresholds).

Ranging context
---------------

One ONU is ranged at a time. Discovered ONUs wait in an eight-entry queue of
ONU IDs, and a response that finds the queue full, or no free ID, is dropped
and counted, since the ONU answers again later. A discovered ONU is sent its
assign message by the discovery job, so it stops answering quiet windows
while it waits. Otherwise every ONU behind the first would answer each later
window and fill the queue with second IDs. The discovery job runs at most
twice per frame (a counter cleared at the frame sync), so that the message
engine's broadcast queue is never overrun. A computed response then waits in
the pipeline's last stage, and the four-entry response queue behind it, until
the next frame sync.

When the context is idle it takes the next ONU from the queue (one that has
meanwhile been disabled is skipped), sends its equalization delay, and moves
the ONU to ranging. It waits while a delay message of an earlier holder of
that ID is still out. The ranging request carries the ONU's rate from its
response (``rng_range_rate``).

The context then waits for the message engine's event that the delay has
been put on the line (``msg_rng_event`` 0), counts RANGE_DELAY frame syncs
from there, raises ``rng_range_req`` until ``bwa_range_ack`` and counts
RANGE_TIMEOUT frame syncs. It keeps the frame count of the request, the
frame count of the delay's last transmission once it is acknowledged (the
count at the acknowledgment less ``msg_rng_age``), and the offset that caused
the last correction. An offset for the ONU in this wait is first checked for
a burst sent under an older delay, because the message was lost and sent
again late (review case R20). With the delay acknowledged, that is a grant
asked for less than RANGE_DELAY frame syncs after the last transmission, and
the grant is asked for again RANGE_DELAY frames later. Without it, that is an
offset nearer the last correction's offset than zero, and the burst is
ignored until the time-out asks again. The second rule is needed because a
burst more than LATE_THRESHOLD off carries no header, so it can never be
acknowledged. Otherwise, within DRIFT_THRESHOLD1 the ONU goes into
operation, and beyond it the delay is corrected and sent and the context
starts over. A correction can replace a delay that is still out; the message
engine then ends the older delay first (superseded), and that event is only
counted off.

A delay that fails or is refused leaves the context waiting RANGE_TIMEOUT
frames, after which the same delay is sent again. A time-out asks for the
grant again. Each new request and each delay sent again counts one retry,
and when a retry is needed after RANGE_RETRIES of them, the ONU is sent
deactivate and freed.

For example, at Teqd 1 with the reset values, a ranging burst 100 bits late
gives a correction whose delay is sent by the sweep of frame 11, and the
grant is asked for in frame 14. If the message is lost, the burst of that
grant comes under the older delay, again about 100 bits late, and is
ignored. The retransmission goes out with the sweep of frame 19, the
time-out asks for the grant again in frame 22, and the burst of that grant,
under the new delay, lands near zero and is judged.

A disable command, or clearing ENABLE, aborts the context. Teqd 0 freezes
the unit like a clear ENABLE. A request that is
up stays up until its acknowledgment, as the interface requires, and the
context goes idle after it.

Quiet windows
-------------

With ENABLE and DISCOVERY set, a frame counter reloads from QUIET_PERIOD (at
least 8). When it expires and no quiet request is up or waiting, a quiet job
queues the ranging parameters message, and ``rng_quiet_req`` rises with
QUIET_UNITS at the third frame sync after that. The window's rate
(``rng_quiet_rate``) is chosen when the request rises: QUIET_RATE gives one
rate for every window or alternates them, so that on a PON with both rates
ONUs of either rate are found. The message engine puts a
message on the line at most three frames after it is handed over, so an ONU
that has just started has the parameters before the window's first map.
Clearing ENABLE or DISCOVERY during the wait drops the request.

Every ``bwa_quiet_ack``, also one for a window that software asked for,
puts the window's frame and start into an eight-entry queue. The reference
for measuring sub-windows moves only when the aligner accepts the quiet
descriptor whose frame and start equal the oldest entry, and that entry then
leaves the queue. We cannot move it at the acknowledgment, because a software
window can be taken right behind one of ranging's and acknowledged while the
aligner still has to accept the earlier window's later sub-windows (review
case R56). The tap registers each accepted descriptor first and compares it
with the queue head in the next cycle, and a descriptor that matches gets
distance 0. The checker asserts that an acknowledgment never finds the queue
full.

Discovery pipeline
------------------

The descriptor tap writes, for every quiet sub-window the aligner accepts, its
distance from the current window's first unit in units, (*f* - *F*) x 78,125 +
*s* - *S*, into a 256-entry table indexed by the low 8 bits of its sequence
number (``cw_ram_1r1w``, 29 bits: valid, sequence bits 15:8 and the signed
20-bit distance). The table is cleared in the 256 cycles after reset, after
which ``rng_init_done`` rises. Between a quiet descriptor's acceptance and its
response leaving the deframer, fewer than 256 descriptors are accepted,
because at most 64 windows are outstanding at the receiver and the decoder
holds six codewords.

Discovery responses (``usd_disc_*``) wait in a four-entry queue and go
through a six-stage pipeline one at a time: table read, sequence check and the
product with 16 or 40 bits per unit, the arrival position, the round-trip time
and Teqd x 78,125 x *b* from a table of eight constants, the equalization
delay and the range check, and the hand-off to the sequencer's discovery job.
A sequence number that misses in the table, or a full queue, drops the
response into DROPPED.

Delay messages
--------------

Every delay message that ranging hands over ends in exactly one event from
the message engine (acknowledged, failed or refused, with ``msg_rng_kind``
0), and a first transmission event comes before the first two. The first transmission goes
straight to the context and is not queued; only the end events are. Ranging
marks an ONU's bit when it hands over a delay and clears it at the end
event, and it ignores an end event whose ONU has no bit set. Only the context
can hand over a delay while the ONU's bit is set, when it corrects a ranging
burst before the delay is acknowledged. The bit then stays set for the new
delay, the engine ends the older one first (superseded), and the context
counts that event off without touching the bit. At most 16 bits are set at
once: a correction in operation that would set the sixteenth waits (the
filter keeps running and the next offset tries again), which leaves one for
the context. The context replaces at most one delay per retry, at most 15,
so at most 31 end events can be waiting, and the event queue has 32
entries. It never overflows, and the message engine needs no ready.

While the message engine waits for a free pool slot, ranging's message
queue stays full and only snapshot jobs start, so offsets and missing bursts
may overflow their queues (EVENT_OVERFLOW) during that time.

In operation the bit is part of the hold. The acknowledgment writes the
frame of the last transmission into the entry's stamp, so DRIFT_HOLD counts
from there. A correction that fails or is refused is sent again at once with
the value in the entry. Only one failed or refused event is taken per frame,
so that a queue that refuses is not hit every job.

Deactivate messages and held IDs
--------------------------------

Every deactivate that ranging hands over sets the ID's bit in
``rng_deact_out`` (flops, one per ID), and the free ID search skips every ID
with its bit set. The message engine reports each deactivate exactly once,
with ``msg_rng_kind`` set: event 0 at its first transmission, or event 2 or
3 when it ends without ever having been sent. That event clears the bit
directly, without a job, and is not queued. The state of the ID is not
touched, so the sweep still frees a lost ID after one to two passes and a
failed ranging or an enable still frees its ID at once. Only handing it to a
new ONU waits. For example, with 16 ONUs and the pool kept full by the CPU,
ONU 3 is lost and its deactivate waits at ``rng_msg_ready``. The sweep frees
ID 3 some 16 to 32 frames later, a response then gets ID 4, and ID 3 is given
out again after the deactivate's first transmission has been reported.

An ID never has two deactivates out. It is not given out while one is out,
a lost or free ID is not stopped again, and a disable command reads the bit
in its data cycle and sends no deactivate after the disable when the ID
(a lost one) already has one out. The checker asserts both rules and that
every report finds its bit set.

Known serial numbers
--------------------

A response whose serial number holds an ID is handled by the rule of the
interface specification: the assign message again in discovered and ranging,
a stop without the alarm in operation, nothing in lost and the disable
message again in disabled. KNOWN counts them. An assign or disable sent
again counts against the two broadcasts per frame.

Limits
------

* The hold stamp has 8 bits. An ONU that sends no burst for 256 frames after a
  correction can have up to DRIFT_HOLD frames of offsets held later, where
  only the second threshold applies.
* Only one ONU is ranged at a time, so a burst of discoveries is ranged in
  sequence, about RANGE_DELAY plus Teqd plus three frames each, and twice that
  when the first ranging burst needs a correction. Sixteen ONUs found
  together therefore need 100 to 200 frames.
* Only a deactivate's first transmission (or its end unsent) is reported to
  ranging. An ONU that is lost or disabled is not granted, so its deactivate
  is never acknowledged and fails after the message engine's retries.
* Refusals of ranging's broadcasts (parameters, assign, disable) are not
  reported. A refused assign is recovered when the ONU answers the next
  window, and a refused parameters message when the next window is asked
  for. A refused disable leaves the ONU without its ID through the
  deactivate behind it, and the ONU is sent the disable again when it
  answers a window. A refused enable leaves a disabled ONU silent, and
  ranging cannot tell.
* The frame counts of the context are 8 bits wide, so a grant asked for more
  than 127 frames after the delay's last transmission is taken for one asked
  before it and asked again.

Verification
------------

``make test-rng`` runs the unit testbench (``dv/rng``) four times: 16 ONUs on
seed 1, 128 ONUs on seeds 2 and 4 from a random two-state start of
``cw_rng``, and 256 ONUs on seed 3. Each run takes about a second.
``make target-rng`` runs 20 seeds at 128 ONUs, and ``make verilate-rng``
builds the testbench with Verilator and runs seed 1.

The testbench plays the allocator (quiet and ranging acknowledgments, quiet
sub-window descriptors on the tap), the aligner (offsets and empty tokens),
the deframer (decoded discovery codewords, which go through the deframer's
``cw_usd_disc`` into ``cw_rng`` as in the top) and the message engine with
random ``ready``. Unless a test plays the engine's events itself, each delay
message is reported sent 8 cycles after it is taken and acknowledged 8
cycles later. Every deactivate is reported sent once the unit is idle after
the stimulus that handed it over, and the allocator publishes each window's
first sub-window right after its acknowledgment. Its reference model in
``rng_env_pkg`` is written from the interface specification. After every stimulus the testbench waits until the
unit is idle and compares every message in order, the active and down level
of every ONU, the loss-of-burst alarm and both requests; snapshots and all
counters are read through the registers and compared with the model. The
model also reproduces the specification's example delay of 2,924,660 bits.

Directed cases:

* reset values, refused writes, unmapped addresses and command errors, and a
  command that waits while activation is off;
* responses in three sub-windows over two frames at both rates, an unknown
  sequence number, round-trip times below zero and beyond Teqd, and a failed
  decode;
* ranging on time, after a correction, after every retry has timed out, with a
  correction below zero, and with a disable while the grant request is up;
* drift below the first threshold, a steady drift that is corrected, offsets
  ignored during the hold, and a step beyond the second threshold;
* missing bursts with one found in between, tokens that must not count (not
  first, late), loss of burst, and the lost ONU freed by the sweep within one
  to two passes;
* disable and enable of an ONU in operation;
* a correction that the engine gives up for a newer one and then loses: the
  next ranging burst, under the older delay, corrects nothing, and the grant
  after the time-out and the late acknowledgment ends ranging;
* a refused delay sent again after RANGE_TIMEOUT;
* a correction in operation that fails, is sent again, and holds offsets
  until its acknowledgment and DRIFT_HOLD frames after its last
  transmission;
* a serial number answering again while discovered (same ID, assign again),
  in operation (stopped), lost (dropped) and disabled (disable again);
* ENABLE refused at Teqd 0 and DRIFT_HOLD's reset value of 8;
* a lost ID whose deactivate waits at a stalled engine (``rng_msg_ready``
  low) through the sweep that frees it: a response then gets another ID, and
  the ID is given out again only after the deactivate is reported sent
  (review case R50, at every ONU count including 16);
* a disable and an enable while the engine is stalled: the deactivate
  follows the disable and the ID stays out of use until it is reported, and
  a lost ID with its deactivate out gets no second one with its disable
  (review case R58);
* a correction at Teqd 3 whose delay goes out one TC frame late, with
  DRIFT_HOLD at its reset value: the delay's first transmission is reported
  in frame *t* and its acknowledgment in *t* + 6 with age 6, and an offset
  of 100 bits under the old delay arrives in every frame from *t* + 1 to *t*
  + 7, the last frame in which such a burst can be measured. None of them
  may correct or stop the ONU, and the same offset in frame *t* + 8 must be
  filtered and correct, so the hold ends exactly DRIFT_HOLD frames after the
  last transmission;
* a software window acknowledged in map *m* + 3 before the aligner accepts
  the sub-windows of maps *m* + 1 and *m* + 2 of ranging's window from unit
  60,000 of map *m*: responses in all three are measured from their own
  window's start (review case R56);
* 24 back-to-back events that overflow the event queues (the count is checked
  against the bound given by the queue depth and job length);
* activation frozen with events, responses and frame syncs arriving;
* the discovered queue full, then the whole ONU table full;
* the quiet request three frame syncs after the parameters message, and four
  responses in one window that all get an ID, two assign messages in that
  frame and two after the next frame sync;
* a window that software asked for, acknowledged without a request, whose
  response is measured from its own start;
* QUIET_RATE at 1 (two windows at 25 Gb/s) and then at 2 (10, 25 and 10 Gb/s);
* reset with a response in flight and a register read in the first cycle
  after initialization.

At the top level, the activation tests of the test plan (``make
test-act-<name>``) run a missed assign, a lost correction, a refused assign,
a pool kept full by the CPU, Teqd 3 and 25 Gb/s ONUs through the whole block.

A random phase of 600 steps follows, with ONU agents that have their own
round-trip time and drift, random register settings, stale and failed
responses, commands and backpressure. The bound checker
(``dv/checkers/cw_rng_checker.sv``) asserts the request and message
handshakes, room in every internal queue (the delay event queue and the
queue of acknowledged windows included), the count of delay messages out
against the per-ONU bits and its bound of 16, one deactivate out per ID at
most, a report for every deactivate out and no ID given out while its
deactivate is out, a response either taken or its candidate checked, one
job at a time with
table writes only in the write phase, the level rules and the configuration
answer within 12 cycles.

Results
-------

=============================== ============================================
Run                             Result
=============================== ============================================
``make test-rng``               4 runs, 8,619 to 13,352 checks each, 0 failed
``make target-rng``             20 seeds at 128 ONUs, 0 failed
``make verilate-rng``           seed 1 passes
``make synth-unit UNIT=rng``    26,972 cells, 6,925 registers, slack 261 ps
                                (272 ps with an ideal clock) at 360 MHz at
                                the slow corner
=============================== ============================================
