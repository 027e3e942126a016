Upstream deframer
=================

The deframer takes decoded codewords, walks each burst by the allocator's
records, and turns it into burst-header events, queue-status reports,
upstream messages and payload fragments. Reassembly joins the fragments of
each port ID in a shared cell buffer and sends every finished frame to the
fabric as one packet, with the errored flag in TUSER when any part of it may
be missing or damaged.

The line formats are those of *Upstream line format* in the *Clearwater-OLT
interface specification*. The streams are *Allocation records*, *Decoded
stream* and *Reports* in the architecture document, and the registers are in
*Upstream deframer registers*.

==================== ===========================================================
Module               Job
==================== ===========================================================
``cw_usd``           Top: initialization, record prefetch, lane register slice,
                     decryption point
``cw_usd_split``     Words to 8-byte lanes, HEC check and correction per lane
``cw_usd_parse``     Parser: the five modules below
``cw_usd_rtab``      Record table, burst ends and the count of skipped records
``cw_usd_walk``      Record matching and the burst walk
``cw_usd_walk_lost`` The walk's step over lost lanes
``cw_usd_loss``      Loss and skipped-byte counts per allocation ID
``cw_usd_emit``      Event registers, report and message queues, event counts
``cw_usd_rsm``       Port-ID state pipeline, cell allocation, sweep
``cw_usd_buf``       Free list, egress queue, cell and link RAMs
``cw_usd_egr``       Egress: cell chains to fabric beats, cell freeing
``cw_usd_regs``      Global counters and the configuration port
==================== ===========================================================

Ports
-----

================== ====== ===== ===============================================
Signal             Dir    Width Description
================== ====== ===== ===============================================
dec_out_*          in           Decoded stream (ready/valid)
bwa_rec_*          in     56    Allocation records (ready/valid)
usd_rpt_*          out          Reports: ``alloc`` (12), ``words`` (24),
                                ``seq`` (16)
usd_bh_valid       out    1     One-cycle pulse per good burst header
usd_bh_onu         out    8     With ``usd_bh_valid``
usd_bh_ack         out    8     Acknowledged message sequence number
usd_bh_ack_valid   out    1
usd_bh_pending     out    1     The ONU has a message waiting
usd_msg_valid      out    1     Upstream message beat (ready/valid)
usd_msg_ready      in     1
usd_msg_data       out    64    Message bytes 8k to 8k+7 in beat k, byte 8k in
                                bits 7:0
usd_msg_onu        out    8     ONU of the burst, constant over a message
usd_msg_last       out    1     On the sixth beat
dsf_sync           in     1     Frame sync, counts frame age for the sweep
rng_onu_down       in     128   ONUs marked lost or disabled (tied to 0 until
                                ranging drives it)
m_us_*             out          Fabric upstream, as in the interface
                                specification
usd_cfg_*          in/out       Configuration port, unit 6
usd_init_done      out    1     High from the end of initialization
================== ====== ===== ===============================================

Parsing
-------

The splitter hands the parser one lane per cycle through a register slice,
which keeps the parser's decision off the ``dec_out_ready`` path. Every lane
has been through ``cw_hec_check`` on its way, so a lane that is a header
arrives with its corrected value and a good or bad flag. Codewords tagged as
discovery responses have no records, so the splitter discards them and counts
them in CW_UNMATCHED.

At the first item of a burst the parser compares the tag's sequence number
with the next record (a burst record), modulo 2^16:

* equal: the burst starts, sized by the record (information bytes / 8);
* the record is older: its burst never came, so the record and its
  allocation records are taken as a missing burst;
* the record is newer: the codeword has no record and is discarded, counted
  in CW_UNMATCHED.

The burst is then walked lane by lane: burst header, the six message lanes if
the record has ``msg`` set, and for each allocation record its header lane and
``size`` payload lanes. Lanes past the burst record's size are pad. A codeword
of another burst arriving before the last codeword of this one ends the burst
early, and the missing rest is handled as lost lanes.

============================== ===============================================
Lane                           Outcome
============================== ===============================================
Burst header                   Event if the HEC is good or corrected, the ONU
                               matches the record and the codeword is
                               correctable; otherwise BH_BAD
Message lane 0                 The message is forwarded if the burst header
                               made an event, the codeword is correctable
                               and its type (byte 1) is not 0. Otherwise it
                               is dropped, and counted in MSG_DISCARDED
                               unless it is an idle message in a correctable
                               codeword
Allocation header              Report if the HEC is good or corrected, the
                               allocation ID matches the record and the
                               codeword is correctable, sent with the
                               sequence number of the codeword's tag. A bad
                               header or a mismatch skips the allocation's
                               payload
Encapsulation header           Starts a fragment (or idle filler) if the HEC
                               is good or corrected, ``length`` is at most
                               9,600, the padded fragment fits in the rest of
                               the allocation, and a fragment without
                               ``last`` has a length that is a multiple of 8.
                               Otherwise the rest of the allocation is skipped
                               (EH_BAD)
Payload lane                   Goes to reassembly
============================== ===============================================

The walk keeps the burst header's outcome until the message slot
(``bst_bh_good``), because a header that is bad or names another ONU leaves
no way to tell whose message follows it. Reports and fragments do not look
at it, since each allocation header is checked against its own record.

The rule on non-last fragments keeps every fragment but the last of a frame a
whole number of lanes, so reassembly never has to shift bytes. An ONU only
cuts a frame at the end of an allocation, which is always on a lane boundary,
so this costs nothing in normal traffic.

Lost codewords
~~~~~~~~~~~~~~

Three one-word items stand for lanes that never came, and the splitter
turns each into one token:

============================== ======= =======================================
Item                           Token   Lanes it stands for
============================== ======= =======================================
Burst token (``first`` set)    EMPTY   The whole burst
Rest token (``first`` clear)   LOST    ceil(info_len / 8), one codeword
Dropped item (``dropped`` set) DROP    The run of arrivals, see below
============================== ======= =======================================

The splitter looks at ``dropped`` first, because a dropped item carries the
tag of its newest arrival, which can be an empty token or a discovery
codeword. Only a discovery codeword that decoded goes on to ranging
(``usd_disc_*``), so the offset field of a dropped item, which holds a
sequence number, never reaches anything that reads arrival offsets.

A rest token is the lanes of one lost codeword of the burst being walked. The
walk skips them and goes on, and the token with ``last`` set ends the burst.
A rest token is not a missing burst, so it adds nothing to BURSTS or BH_BAD
and only its lanes are lost. The deframer has no missing-burst output of its
own: ranging counts missing bursts from the aligner's tokens with ``first``
set. When a window was cut before its first codeword, the first rest token
finds no burst being walked. It then matches its record like a first
codeword, and the burst starts with its header lost, which counts in BURSTS
and BH_BAD as for a burst token.

A dropped item has the newest arrival's sequence number *S* in its tag, the
oldest one's *F* in the offset field and, in ``corrected``, the number *n* of
codewords of burst *S* in the run. The parser never compares with *F*.
Records come in sequence order, and every record older than *F* has been used
by the time the item arrives, so the rule of the specification comes out of
the walk:

* If the burst being walked is *S* (so *F* = *S*), it loses *n* x 228 lanes
  from its current lane and the walk goes on with its next codeword. With
  ``last`` set in the tag it loses all its remaining lanes instead.
* Otherwise the burst being walked, which is *F*, ends and loses its
  remaining lanes, as for a codeword of another burst. The records older than
  *S* are then drained like those of bursts that never came, which covers *F*
  when its first codeword was in the run and every burst after it. Burst *S*
  is entered at lane 0 and handled as in the first case. If *S* has no record
  (a discovery codeword of a quiet window), the item is discarded once the
  next record is newer, or at once when the record queue is empty (the
  record table holds nothing past the walk's head and nothing waits to
  enter it). Every older record has then been used, and waiting for the
  next grant would hold back the discovery responses behind the item.

For example, burst 7 of four codewords is walked up to lane 228 when an item
with *F* = 7, *S* = 9, *n* = 2 and ``last`` clear arrives. Burst 7 loses lanes
228 onward, burst 8 is drained, and burst 9 loses lanes 0 to 455 and is walked
on from lane 456 by its codeword 2. The splitter saturates *n* x 228 at
2^17 - 1 lanes, which is more than a burst holds. Bursts entered or drained
this way count in neither BURSTS nor BH_BAD, because they are not missing
bursts. The burst tokens that merged into the item are, and the decoder
counts them in the item's ``iterations`` field, so the splitter adds that
count to BURSTS and BH_BAD when it takes the item. Every allocation that loses lanes counts as lost and adds its skipped
bytes, and the frames it touched leave errored. The bound checker asserts
that a burst still walked when a dropped item arrives is *F*, or *S* entered
in the cycle before.

Skipping lost lanes
~~~~~~~~~~~~~~~~~~~

Most lost lanes run to the end of their burst: those of a rest token (a
closed window loses every codeword after it, so the first rest token stands
for the whole rest), a burst token, a dropped item with ``last`` set, and
the rest of a burst that a codeword of another burst ended early. The walk
skips them in a fixed number of cycles, whatever the number of structures
left. It gives one cycle to the lost part of the allocation it is in and
one to that allocation's end (which marks a cut fragment, as a walk one
structure per cycle does), one each
to a lost burst header and message slot, and then one cycle in which it
drops every remaining record of the burst at once. A further rest token of
the same burst then takes two cycles.

This works because the records stay in a record table (``cw_usd_rtab``)
from their arrival until both the walk and the engine below have passed
them. The table's tail is the engine's read pointer while it counts a range,
else the start of the oldest queued range, else the walk's head, so
``bwa_rec_ready`` falls when the table is full up to that tail and a skipped
record is never overwritten before it is counted. The table holds
2 x ALLOC_COUNT records, and a FIFO beside it holds the table index of
every burst's last record. A skip moves the walk's head to the record after
the burst's last one, refills the three-record read-ahead from there, and
puts the range of records it passed over in a queue of eight ranges. An
engine reads each range from a second copy of the table (allocation ID,
size and kind) and counts every allocation in it in the loss RAM, exactly
as the walk would have: the loss count rises by one and the skipped bytes by
8 x size. It reads its rows from a second copy of the loss RAM and writes
both copies in cycles that the walk leaves free, one allocation per cycle.
A row read while the update of the same row waits to be written, or in the
cycle it is written, takes that update by forwarding (the allocator never
repeats an allocation ID in a burst, but a test does). Bursts that never
came, and bursts that a dropped item covers whole, are skipped the same
way, one skip per burst.

Until the engine has written them, the walk must not start an allocation
whose row may still change. We hold per allocation ID, not per ONU, because
software can move an allocation ID to another ONU with a shadow-table commit
while records of both owners are in the table. As a record arrives, a RAM
of ALLOC_COUNT entries gives the table index of the newest earlier record of
its allocation ID, and the record is written to the table one cycle later
with that index beside it (the RAM is cleared during initialization, so the
first record of an ID has none). Every skipped record still to be counted
lies between the start of the range being counted, or of the oldest queued
range, and the walk's head. The walk therefore waits at an allocation header
while the previous record of its ID lies in that span. The range being
counted stays in the span until its last loss row is written. A previous
record that was walked, not skipped, but lies in the span also holds the
walk, which costs time only.

For example, a burst of ONU 0 with 2,040 size-0 allocations cut after its
first codeword leaves about 1,800 records to count, about 1,900 cycles of
engine time, and the eight bursts of other allocation IDs behind it are
walked meanwhile. If allocation 50 is among the skipped records and the next
burst, of ONU 12 after a commit, starts with allocation 50, the walk waits
at that header until the engine has written row 50.

The bound checker asserts that a rest token of the walked burst waits at
most four cycles at the parser before it is taken, so it costs at most five
cycles. Cycles in which the skip waits for the table are not counted: the
burst's last record has not yet arrived, or eight ranges are queued. Nor
are cycles in which a cut fragment waits for reassembly or a register read
holds the loss RAM. ``make test-usd`` measures at most four waiting cycles.
If a burst does not fit in the table, so that its last record cannot
arrive, the walk skips it one structure per cycle.

A dropped item without ``last`` for the burst being walked is followed by
more codewords of that burst, so its lanes are still skipped one structure
per cycle: the burst header, the message slot, an allocation header, or as
much of an allocation's payload as is lost, and one more cycle ends each
allocation but one of size 0, which ends with its header. A codeword of
size-0 allocations therefore costs 228 cycles, a little less than its line
time at 25 Gb/s. Meanwhile the splitter takes the next word or two and then
holds ``dec_out_ready`` low until the parser takes the token.

In ``make test-usd`` a dropped item over the rest of a two-codeword burst,
16 whole bursts of three allocations and one codeword of the next burst took
157 cycles, 155 of them with ``dec_out_ready`` low. All those bursts belong
to the ONU of the last one, which therefore waits until the engine has
counted the 48 skipped allocations, and the engine starts each range only
when the previous one is written.

A walked allocation of size 0 ends with its header lane: its row is written
in the next cycle while the walk goes on, so a burst of size-0 allocations
is walked at one lane per cycle, as fast as the line brings it.

Loss counts
~~~~~~~~~~~

Each allocation ID has a 16-bit loss count and a 32-bit count of skipped
payload bytes, kept in a RAM and read when an allocation starts. The loss
count rises by one when an allocation ends that lost lanes, skipped lanes
after a bad header, or had any lane (header included) in an uncorrectable
codeword. It also rises by one for every allocation of a drained burst
(missing, or skipped whole by a dropped item). Skipped bytes count every
payload byte from the first lost or skipped lane to the end of the
allocation, and the whole payload of a drained burst's allocations. Every
fragment event carries the loss count as it was at the start of its
allocation. The allocations that a skip passes over are counted by the
record table's engine (see *Skipping lost lanes*), and the rest by the walk.

The RAM's read port reads the row of the record at the head of the record
queue in every cycle that has one, and the parser takes the data in the cycle
after it consumes that record. A register read holds the parser's record
reads for one cycle and takes the port then. An updated row is written a cycle after the parser
decides it, from registers, so neither a parser decision nor an adder reaches
the RAM pins. A read of the same row in that write cycle would return the old
word, so the new word is forwarded to it. So is the update to a read made in
the very cycle the update is decided, which happens when a size-0 allocation
is followed by its own ID: that allocation ends with its header, so its
update is decided in the next cycle, while the walk already reads the next
row.

Reassembly
----------

Each port ID has one state word in a two-port RAM: open and dropping flags,
errored flag, head and tail cell, length, the loss count and allocation ID
taken at the first fragment, the ONU, the frame number at the first fragment,
and the four per-port-ID counters. Events run through three stages: S0 reads
the state, S1 waits for the RAM, and S2 decides. The decided state goes into
the first write-back register and is written to the RAM from there in the
next cycle, which keeps the decision off the RAM pins. The state of the
fragment in flight lives in the working register from its header to its last
lane and is written back then.

A read at S0 misses the writes of the three events ahead of it, so S2 takes
the state from three write-back registers when their port ID matches, the
newest first. The port matches are compared at S1. With one register fewer
the state read can be stale: the Murphi model below shows two sweeps of one
port ID three cycles apart queueing the same cell twice. The testbench
covers back-to-back events of one port with zero to three idle lanes between
them, one case for each register.

============================== ===============================================
At S2                          Outcome
============================== ===============================================
First fragment, no open frame  A new frame opens; loss count, allocation ID,
                               ONU and frame number are taken
First fragment, frame open     The open frame leaves errored, then the new one
                               opens
Later fragment, frame open     Joins the frame; if it would take the frame past
                               9,600 bytes the frame leaves errored and the
                               fragment is discarded
Later fragment, nothing open   Discarded, counted in FRAGS_DISCARDED (not
                               counted again while the port is dropping)
Payload lane                   Written to the frame's cell; a new cell is taken
                               at every 64 bytes
No free cell                   The frame is dropped and counted in
                               FRAMES_DROPPED; the cells it holds go to egress
                               to be freed unsent, and its later fragments are
                               discarded up to its last one
Last lane of the last fragment The frame leaves, errored if any lane came from
                               an uncorrectable codeword, a fragment was cut by
                               lost lanes, or the loss count or allocation ID
                               differs from the one taken at the first fragment
Cut (lost lanes in a fragment) The frame is marked errored. If the fragment is
                               the frame's last, the frame leaves at once (or
                               counts in FRAGS_DISCARDED with no payload), so
                               a later fragment of the port finds nothing open
============================== ===============================================

A frame that closes with no payload is counted in FRAGS_DISCARDED and not
sent. Frames leave the egress queue in the order in which they finish,
whatever their port ID.

The cell buffer holds ``USR_CELLS`` cells of 64 bytes in four banks of 8-byte
lanes, so a lane write never needs a write mask. Cell links sit in their own
RAM. Free cells come from a FIFO of freed cells or, while that is empty, from
a watermark that walks through cells never used since reset, so nothing has
to be written to build the free list. Each queued frame owns at least one
cell, so an egress queue as deep as the buffer never fills.

Sweep
~~~~~

A sweep visits one port ID in a free S0 slot at most every 8 cycles. When no
slot has been free for 128 cycles it holds the parser for one cycle to make
one. A full round over 4,096 port IDs therefore takes 32,768 cycles when the
line is quiet and at most 524,288 cycles (about 11.7 frames) under
continuous traffic. A visit closes an open frame that has been open longer
than the age limit, or whose first fragment came from an ONU with
``rng_onu_down`` set. The age is the number of ``dsf_sync`` pulses since the
first fragment, counted modulo 256, far beyond the longest round, and a
frame is closed once its age is more than AGE_LIMIT. A frame closed for its
age has therefore been open for more than AGE_LIMIT frames, and for at most
AGE_LIMIT + 1 frames and one round. The frame leaves errored and its cells
are freed after egress. The port ID
whose fragment is in the working register is skipped until the next round.

Egress
~~~~~~

Egress follows each frame's chain two beats per cell and frees every cell as
its last read is issued. It issues a read only when the four-beat output
buffer has room for it, so ``m_us_tready`` may stay low for any time. While
it does, the buffer fills and arriving frames are dropped and counted.

Initialization and reset
------------------------

After reset the port-ID state and allocation counter RAMs are cleared, one
row of each per cycle, so at the default sizes the 4,096 port IDs set the
time: ``usd_init_done`` rises about 4,100 cycles after the release, well
inside the specification's 8,320. Until then ``dec_out_ready``, ``bwa_rec_ready`` and
``m_us_tvalid`` are low. Records go through a four-entry prefetch FIFO into
the record table, so ``bwa_rec_ready`` is high from the first cycle after
initialization whether or not a codeword is waiting, and stays high while
the table has room.

Decryption point
----------------

Every parser event passes the decryption point in ``cw_usd`` between the
parser and reassembly. With ``AES_HOOK`` set (as at the top), the events go
out on ``usd_dcr_*`` to the AES unit with the fragment's key index, the
burst's ONU, the lane's index in the burst and the burst's sequence number,
and come back on ``aes_dcr_*`` in order with the payload lanes decrypted.
Reassembly's hold then goes to the AES unit (``usd_ev_hold``), and the
parser obeys the AES unit's hold (``aes_dcr_hold``) instead. The sequence
number comes from the tag of the token the event was made from, and the
lane's parity from its position in its codeword, which is its parity in the
burst since a full codeword has 228 lanes. With ``AES_HOOK`` clear, as in the
unit testbench, the events go straight to reassembly and nothing is
decrypted. The AES unit document describes the other side.

Configuration port
------------------

Direct registers answer in the cycle after the request. Per-port-ID reads
take a free S0 slot. Per-allocation-ID reads hold the parser's record reads
for one cycle and take the allocation RAM's read port then. The testbench checks that every read answers within the port's
12 cycles.
``usd_cfg_req`` must be low in the cycle after ``usd_cfg_ack``.

Murphi model
------------

``model/reassembly.m`` follows the reassembly pipeline as built, one rule per
clock edge. S0 reads the port-ID state RAM, S1 holds the read data, and S2
decides with the same three forwarding steps as the RTL, the newest first.
The decided state goes into the first write-back register and reaches the
RAM in the next cycle, after that cycle's read. The working register, the
cell links, cells taken from the freed-cell list or else from the watermark,
the egress queue and the drop rule are all in it. So is the allocation count
path: the row is read when an allocation starts, written a cycle after the
allocation ends, and forwarded to a read in the write cycle. The loss count
that a header or last cell carries is the one the parser sees in that cycle.

The environment sends fragments of each port ID in order, one cell per
fragment, in allocations of one allocation ID. A fragment that is not the
last of its frame ends its allocation, and lost lanes (a whole fragment, or
a fragment cut after its header) take the rest of the allocation with them,
as the line format and the parser guarantee. Sweep visits go into any cycle
without a parser event. The checks are:

* every cell has exactly one owner (never used, freed, an open frame or a
  queued frame);
* a frame sent without the errored flag holds exactly the cells of one frame,
  from its first fragment to its last, in order, all of its own port ID;
* frames of a port ID leave in order and at most once;
* once traffic stops and nothing is open, every frame went out or was
  counted;
* from every state, a state with all cells free and the pipeline empty can be
  reached (a Rumur liveness property).

=================================== ============================= ============ ======= =========
Target                              Size                          States       Time    Result
=================================== ============================= ============ ======= =========
``model-reassembly``                2 port IDs, 2 cells, 2 frames 5,563,179    94 s    no error
                                    of up to 2 fragments, no
                                    liveness
``model-reassembly-drain``          as above, 1 frame each,       115,102      5 s     no error
                                    liveness
``model-reassembly-loss``           1 port ID, 1 frame of up to   5,648        < 1 s   no error
                                    3 fragments, liveness
``model-reassembly-bypass``         first row, 2 write-back       973          < 1 s   fails, as
                                    registers                                          it must
``model-reassembly-loss-forward``   third row, no allocation      7,347        < 1 s   fails, as
                                    count forward                                      it must
=================================== ============================= ============ ======= =========

All sizes allow one lost or cut fragment in the whole run. The states and
times are from one ``make model`` on 8 threads, which took 2 minutes 14
seconds with compilation. The two failing runs stop at their first error.
At full size the liveness proof was stopped after a minute, proving about
4,000 states a second with 5.5 million to go, so the full size is checked for
safety only and the liveness property runs at one frame per port ID. A safety
run with 3 cells had passed 11.5 million states when it was stopped at five
minutes. A lost middle fragment needs a frame of three fragments, which is
why the allocation count forward has its own smaller pair of runs.

With two write-back registers the model fails on cell ownership. A first
fragment of port ID 0 ends with its only cell, and a sweep visit of port ID 0
in the next cycle closes the frame and sends it to egress. A second visit of
the same port ID three cycles after the first reads the RAM in the cycle in
which the first visit's write lands, finds the frame still open and queues
its cell a second time. Without the forward on the allocation count RAM the
model fails on data: a three-fragment frame whose middle fragment is lost
ends an allocation with the loss count raised, the next allocation starts in
the following cycle and reads the old count, and the frame leaves unmarked
without its middle fragment. Copies of the full-size model with one or no
write-back register, or with sweep visits allowed on the port ID in the
working register, also fail on cell ownership (run by hand, not by a make
target). With the pipeline as built, no run finds an error.

The model leaves out payload lanes that do not take a new cell, partial cells
shared by two fragments, byte lengths and the 9,600-byte limit, fragments
with no payload, lanes from uncorrectable codewords (a cut fragment stands
for the errored path), a second allocation ID and the allocation ID check,
the per-port-ID counters and register reads (a register read only fills a
free S0 slot), and frame age (every modeled visit closes what is open).
The freed-cell FIFO hands a cell back at once. Egress takes a whole frame in
one step. The link and egress queue writes are made at S2. The RTL writes
the egress queue one cycle after the link, which the model does not show; it
changes nothing the model checks, because egress reads a link only after it
has taken the frame from the queue, and every queue entry is delayed alike.

Writing the model settled two points. A sweep visit never touches the port
ID in the working register, since closing a frame under a fragment in flight
would strand its remaining lanes. The loss count check relies on a lost
middle fragment being in an earlier allocation than the frame's next
fragment, which the rule that an ONU cuts frames only at allocation ends
guarantees. A lost fragment followed by a later fragment of the same frame
in the same allocation would go unnoticed, but the parser never delivers
that sequence, because lost lanes skip the rest of their allocation.

Testbench
---------

``dv/usd`` has a burst generator that fills allocations with random frames
fragmented at allocation ends, a receiver model written from the rules above,
and a scoreboard that checks every fabric frame against the model in order
per port ID: the errored flag always, and for good frames every byte. A test
plans the arrivals at the decoder (codewords, burst and rest tokens, discovery
codewords) and the runs of them that leave as dropped items, and the model
reads the resulting decoded stream by the specification's rule, marking the
lanes each burst loses before it walks the burst. Reports, burst-header
events and messages are checked in order, and at the end of each case the
per-port-ID and per-allocation-ID counters, BURSTS, BH_BAD, MSG_SENT,
MSG_DISCARDED, CW_UNMATCHED and the number of discovery responses passed on
are compared with the model. ``cw_usd_checker`` is bound
to ``cw_usd`` and checks that no cell is taken twice or freed while free, that
frames of a port ID enter and leave the egress queue in the order in which
they took their first cell, that the egress queue and free list never refuse,
the output handshakes, the shape of TKEEP, and that the ports stay closed
until initialization ends, within 8,320 cycles. A second checker,
``cw_usd_write_checker``, checks that the parser never reads an allocation
row while a register read holds the port, and that the port matches taken at S1 equal the compare at S2. A third,
``cw_usd_drop_checker``, checks the walked burst at a dropped item (above)
and that a dropped item never reaches ``usd_disc_valid``. A fourth,
``cw_usd_skip_checker``, bounds the wait of a rest token, checks that
taking a burst's last record pops its own entry of the burst-end FIFO, that
a skip never goes backwards, and that no loss row is read while a skipped
record of its allocation ID waits to be counted. For that check it keeps its
own copy of the table's allocation IDs and a count per ID of skipped records
not yet written to the loss RAM. It also counts the skips and those over the
table's end for the testbench. A fifth, ``cw_usd_rsm_checker``, is bound to
reassembly. It checks that every frame that took a cell leaves once, and
that the sweep closes only a frame whose ONU is down or that has seen more
than AGE_LIMIT syncs since its first fragment. On a copy of reassembly that
closed frames at AGE_LIMIT syncs, it fired in ``make test-usd-age``.

Applied by hand to copies of the RTL, a free list that hands out the same
cell twice made the ownership and order checks fire, and a missing second
write-back register made the scoreboard fail the back-to-back case. Eight
faults in the token handling, each applied alone, made ``make test-usd``
fail: a dropped item's ``last`` inverted, 224 lanes per codeword, rest tokens
taken as burst tokens, the discovery check ahead of the dropped one, no
saturation of the lane count, and dropped items counted in BURSTS, BH_BAD or
CW_UNMATCHED. The dropped-run and cut cases also fail on a copy of the
deframer that takes a dropped item as one lost codeword. For the record
table, a copy whose engine left out the last allocation of each range failed
the lost-fragment case, and a copy without the walk's hold (made when the
hold was per ONU) failed the lost-fragment and random-error cases with
frames that left unmarked. A deframer that holds per ONU instead of per
allocation ID fails the moved-allocation case: frames leave unmarked, and the
skip checker reports loss row 50 read while its skipped record waits. Copies without any one of the three forwards of the loss counts
(the update waiting to be written, the one just written, and the one
decided in the read cycle), and one in which a lost size-0 allocation wrote
no update, failed the skip-run case.

==================================== =========================================
Case                                 What it does
==================================== =========================================
back-to-back fragments               The model's two stale-read cases on one
                                     port ID, then its counters
clean traffic                        30 random bursts, 60% decoder valid, 70%
                                     fabric ready, 30% report and message
                                     ready, 400 counter reads during the
                                     traffic
header errors                        One-bit errors in burst, allocation and
                                     encapsulation headers (3 corrected); two-
                                     bit errors in an encapsulation and an
                                     allocation header
lost fragments                       A 9,000-byte frame over four grants whose
                                     second is uncorrectable and third missing
random errors                        40 bursts, each with one of: missing,
                                     uncorrectable codeword, a codeword
                                     dropped alone, one-bit or two-bit header
                                     error
age and ONU-down sweep               An abandoned partial frame closed by ONU
                                     down; with AGE_LIMIT 3 another stays open
                                     after three syncs and leaves after the
                                     fourth
buffer full                          Fabric stalled while 30 bursts arrive with
                                     a 1,024-cell buffer; drops counted and
                                     every other frame exact
throughput                           12 three-codeword bursts back to back
unmatched                            A discovery response, a codeword older
                                     than every record, and records whose
                                     burst never came
reset in mid-traffic                 Reset during traffic, then a word and a
                                     record taken in the first cycle after
                                     initialization
frame limit                          Open frames of 8,000 bytes meet later
                                     fragments of 8,400 bytes, one port after
                                     a missing burst and one directly; both
                                     frames leave errored and the fragments
                                     are discarded
bursts cut by the aligner            Five-codeword bursts cut inside codeword
                                     1, 3 and 4 (rest tokens of three, one and
                                     no codewords) and at the start of
                                     codeword 0, 2 and 4, each followed by a
                                     whole burst
allocations of size 0                Size-0 allocations in a good burst, a
                                     missing burst and a dropped codeword
burst-header errors                  A two-bit error (no event, BH_BAD, its
                                     message slot in MSG_DISCARDED) and a
                                     one-bit error (corrected event)
read after initialization            Per-allocation and per-port-ID counter
                                     reads raised in the first cycle after
                                     initialization
idle lanes between fragments         Fragment ends and headers of one port ID
                                     with zero to three idle lanes between
header rules and exact fills         Encapsulation headers refused for a
                                     fragment over 9,600 bytes, a non-last
                                     fragment that is not whole lanes and an
                                     item past its allocation; fragments that
                                     exactly fill their allocation
dropped runs in and across bursts    Codewords 1 to 3 of six; from codeword 2
                                     of a walked burst over a whole burst to
                                     codeword 1 of a third; a run ending with
                                     the last codeword of the next burst; runs
                                     of one (first, middle and last codeword,
                                     a one-codeword burst); a count of 575
                                     codewords. Frames run from burst to burst
                                     over two allocation IDs
dropped runs with tokens and quiet   Runs over a burst token, ending with a
windows                              burst token, starting with one while no
                                     burst is walked, ending with a rest token
                                     of two codewords, a rest token alone; a
                                     run over a quiet window with two
                                     discovery codewords, one whose newest
                                     arrival is a discovery codeword and one
                                     that starts with one; five runs ending
                                     in a quiet window with no grant after
                                     them, between discovery codewords
dropped run across the sequence      From codeword 1 of burst 65,534 over
wrap                                 65,535 and 0 to codeword 1 of burst 1
random dropped runs                  40 random plans (missing, cut and
                                     uncorrectable bursts, quiet windows) with
                                     runs of one to six arrivals
long dropped run                     One run over 16 whole bursts of three
                                     allocations; reports its cycles
skip runs                            Sixteen bursts cut at or inside codeword
                                     1 or 2 twenty lanes into a run of 65
                                     allocations (size 0, or 0 to 6 words,
                                     two IDs repeated in the skipped part),
                                     and four with that codeword dropped
                                     alone, each followed by a burst of
                                     another ONU and one of its own; at
                                     least eight skips and one over the
                                     table's end are required
moved allocation                     Allocation 50 in bursts of ONU 9, each
                                     second one cut in codeword 1 ahead of
                                     56 size-0 allocations and allocation
                                     50, then a burst of ONU 12 that starts
                                     with allocation 50; eight rounds, and
                                     the walk must wait at least 8 cycles
==================================== =========================================

``make test-top-usd-move`` moves an allocation ID from ONU 4 to ONU 1 by a
shadow-table commit at the top level (see the verification plan). At the
top the line time that follows a cut burst usually lets the engine finish
before the next burst arrives, so the test places the cut burst last in the
frame and holds the decoder with three uncorrectable codewords just ahead of
it. The count then runs past the new owner's first burst. The test counts
the bursts of ONU 1 in which the walk holds at allocation 1900 while the
engine has still to write row 1900, and fails when there is none, so a shift
of the stimulus cannot turn the test into a silent pass. It runs on seeds 1,
2 and 3, and on each the walk held once, for 570 cycles. A walk that holds
per ONU waits 0 cycles there and fails the test: a frame that starts in the
new owner's burst takes the loss count before the engine raises it, and
leaves errored although it lost nothing.

Two more cases have make targets of their own and stay out of the seeded
runs:

======================== ======================================================
Target                   What it does
======================== ======================================================
``test-usd-bad-header``  ONUs 3 and 4 send a message in every burst over three
                         frames. In the second frame ONU 3's header has two
                         bit errors and ONU 4's names ONU 6 with a good HEC.
                         The model expects those two slots dropped and counted
                         in MSG_DISCARDED, BH_BAD 2, and the other four
                         messages sent with their own ONU's ID
``test-usd-age``         Syncs every 60,000 cycles, each rest a sweep round
                         after a sync. With AGE_LIMIT 1, a frame that starts
                         before a sync and ends after it (open under a frame)
                         leaves intact, and one open across two syncs leaves
                         errored with its rest discarded. With AGE_LIMIT 2, a
                         frame open across two syncs for under two frames
                         leaves intact. A short frame follows each rest
======================== ======================================================

``make test-usd`` runs the testbench in the simulator with seeds 1 and 2, and
``make target-usd`` with seeds 3 to 10. ``make usd-verilator`` builds and runs
it under Verilator.

Results
~~~~~~~

========================================== ========== ========================
Result                                     Target     Measured
========================================== ========== ========================
Cycles per three-codeword 25 Gb/s burst    702        596 (``make test-usd``,
(64 ONUs back to back)                                seed 1)
Cycles from reset release to               8,320      4,098 (``make test-usd``,
``usd_init_done``                                     seed 1)
Cycles to skip one dropped item over 16    none       157 (``make test-usd``,
whole bursts of three allocations of the   stated     all seeds)
next burst's ONU
Waiting cycles of a rest token at the      none       at most 4 in skip runs
parser (the bound checker asserts 4)       stated     (``make test-usd``)
Longest ``dec_out_ready`` hold, 2,040      none       4 cycles, decoder
size-0 allocations cut after codeword 0,   dropped    DROPPED 0
eight 25 Gb/s bursts behind (R44)                     (``test-top-usd-skip``)
Setup slack at 360 MHz, slow corner,       >= 0 ps    +138 ps layout estimate,
default build (``make synth-unit``)                   +45 ps ideal clock
Setup slack, 1,024-cell layout build       >= 0 ps    +130 ps layout estimate,
(``make synth-unit``)                                 +106 ps ideal clock
Shortest period, default build             2,778 ps   1,060 ps (1,051 ps for
(``make synth-unit SYN_GOAL=speed``)                  the layout build)
========================================== ========== ========================

Known limits
------------

* The setup slack above is small because synthesis spends spare time on
  area, not because the logic is deep: built for speed, the RTL before the
  record table reached a period of 1,060 ps (not run again since). The
  worst path on both figures is reassembly's write-back compare into its
  working register, and the parser's decision to its lane count follows.
  These paths trade places from one run to the next, and other runs of the
  record table gave between +31 and +65 ps by the estimate, on the path from
  the token slice's read pointer through the parser's decision.
  The RAM inputs of the parser, the record table and reassembly are driven
  from registers. The slack figures are from the final deframer of this
  branch, with the lines ``usd`` and ``usd_64k`` of the run list. Its worst
  paths are reassembly's write-back compare and the token slice through the
  walk's decision into the copy of the record table's head. The head queue
  is a ring with that copy because a walk decision that selects among all
  three 69-bit entries missed the ideal-clock figure by 33 ps in one run
  with ``AES_HOOK`` set.
* The skip waits for the engine only at an allocation whose ID has an
  earlier record in the span still being counted, one cycle each, and
  ranges are counted one after another with a few cycles between them. A
  burst right behind a skipped burst with the same allocation IDs therefore
  waits, and the long dropped run above, whose bursts all carry IDs 56 to
  58, takes 157 cycles, where a walk of one structure per cycle with no
  engine to wait for would take 126.
* A dropped item that ends inside the burst being walked, without ``last``,
  is still skipped one structure per cycle.
* ``PORT_COUNT`` must be 4,096, because port IDs index the state RAM directly.
