Statistics registers (unit 11)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The statistics unit keeps 64-bit counters per port ID and per ONU, and
detects loss of signal. Every counter is 8 bytes at its own address, low word
first. Counters start at 0 after reset, count up, wrap at 2^64 and are never
cleared by a read.

============================= =============== ==== ===============================
Offset                        Name            Type Description
============================= =============== ==== ===============================
0x00000                       STATUS          RO   Bit 0 ready: the counters have
                                                   been cleared after reset
0x00004                       LOS_FRAMES      RW   Bits 7:0 dark frame periods
                                                   before loss of signal is
                                                   declared; 0 turns detection
                                                   off. Reset 4
0x00008                       LOS_STATUS      RO   Bit 0 loss of signal; bits
                                                   15:8 dark periods counted,
                                                   saturating at 255
0x0000C                       COUNTER_HIGH    RO   Bits 63:32 of the counter
                                                   taken by the latest low-word
                                                   read; 0 after reset
0x00010 + 4 *b*               EVENTS_LOST     RO   Events that bank *b* (0 to 5)
                                                   dropped because its queue was
                                                   full, wrapping at 2^32
0x40000 + 64 *p* + 8 *f*      PORT_COUNTER    RO   Counter *f* (0 to 5) of port ID
                                                   *p*, low word; high word at +4
0x80000 + 64 *o* + 8 *f*      ONU_COUNTER     RO   Counter *f* (0 to 7) of ONU
                                                   *o*, low word; high word at +4
============================= =============== ==== ===============================

Port-ID counters (PORT_COUNTER, offset 8 *f* in the port ID's 64 bytes):

=== =============== ==== ======================================================
*f* Name            Bank Counts
=== =============== ==== ======================================================
0   US_FRAMES       0    Frames sent on ``m_us``, errored ones included
1   US_BYTES        0    Bytes of those frames (the sum of their TKEEP bits)
2   US_ERRORED      0    Frames sent on ``m_us`` with TUSER bit 12 set
3   DS_FRAMES       1    Frames the queue manager sent to the framer
4   DS_BYTES        1    Bytes of those frames
5   DS_DROPS        2    Frames of legal length refused at their first beat
                         (the queue manager's DROPS events)
=== =============== ==== ======================================================

ONU counters (ONU_COUNTER, offset 8 *f* in the ONU's 64 bytes):

=== =============== ==== ======================================================
*f* Name            Bank Counts
=== =============== ==== ======================================================
0   BURSTS          3    Bursts found: first codewords of a burst leaving the
                         aligner with status normal, and rest tokens that
                         stand for a whole burst (below)
1   MISSING         3    Missing bursts: aligner tokens with ``first`` set and
                         status missing
2   LATE            3    Late bursts: aligner tokens with ``first`` set and
                         status late
3   CODEWORDS       4    Codewords leaving the decoder, empty tokens excluded;
                         a dropped item counts once, for its tag's ONU,
                         whatever its ``empty`` bit
4   CORRECTED_BITS  4    Sum of the result's ``corrected`` field over those
                         codewords, 0 for a dropped item
5   UNCORRECTABLE   4    Those codewords with ``ok`` clear (dropped items
                         included)
6   HEC_CORRECTED   5    Burst, allocation and encapsulation headers of the
                         ONU's bursts whose HEC corrected one bit (the
                         deframer's HEC_CORRECTED events)
7   HEC_FAILED      5    The same headers whose HEC could not be corrected.
                         Headers lost with a missing burst or a dropped
                         codeword are not checked, so they are not counted
=== =============== ==== ======================================================

The aligner's codewords are counted at their first word (``usa_cw_sop``) and
the decoder's when their first word is taken (``dec_out_sop`` with valid and
ready), by the ``onu`` field of the tag. Codewords and tokens with status
discovery are never counted, because their tag holds no ONU, and neither
are events of an ONU ID of ``ONU_COUNT`` or more. The upstream
port-ID counters take a frame when its last beat is taken on ``m_us``, by the
port ID in TUSER bits 11:0, and the downstream ones take a frame at its last
beat to the framer, with the frame's length in bytes. Frames dropped by the
reassembly buffer are counted by the deframer (*Upstream deframer registers*),
not here.

A burst whose window closes right after its delimiter word, or that the
aligner finds while its stream is crowded (*Missing codewords*), goes out as
one rest token (``first`` clear) and no first codeword. It counts as a burst
found, in BURSTS and for loss of signal, as it does in the aligner's FOUND.
Such a rest token is told from the rest token of a cut burst by its sequence
number, which differs from that of the aligner item just before it, while a
cut burst's rest token always follows a word of its own burst. A rest token
never counts as a missing burst. Sequence numbers are 16 bits, so a whole
burst sent as a rest token would be missed only right behind 65,536 windows
in a row that sent nothing, which takes that many quiet windows without a
response.

Reading a counter
^^^^^^^^^^^^^^^^^

Each 64-bit counter reads atomically in two accesses. A read of the low word
(offset +0) returns bits 31:0 of the counter and, in the same step, copies
bits 63:32 into COUNTER_HIGH. A read of the high word (offset +4) of any
counter returns COUNTER_HIGH, so software reads the low word first and the
high word next, with no other low-word read of this unit between them. For
example, with US_BYTES of port ID 5 at 0x0000_0001_FFFF_FFF0, a read of
0xB40148 returns 0xFFFF_FFF0, and a read of 0xB4014C returns 0x0000_0001 even
if frames of port ID 5 have carried the counter past 2^33 in between.

A low-word read returns a value that includes every event that completed on
its stream up to the first cycle of the APB access phase, and no event that
completed after the cycle in which PREADY is high. An event in between is
either included in full (all counters of its bank) or not at all, and it is
never lost: it shows in the next read. The one exception is a bank whose
queue (below) has kept a read waiting for 4 cycles, where the read goes ahead
of the waiting events, and they show in the next read. Two updates of one
counter in consecutive cycles both count.

Writes to a counter, to any read-only register or to an unmapped offset
answer PSLVERR and change nothing, and so do accesses to an ONU of
``ONU_COUNT`` or more, an ONU region offset of 0x84000 or more, or a field *f*
past the tables above.

Banks and lost events
^^^^^^^^^^^^^^^^^^^^^

The counters of one bank share a RAM word per port ID or ONU and a
read-modify-write pipeline that takes one event or one software read per
cycle. Events wait in a queue of 4 per bank and go first. A software read
waits behind them for at most 4 cycles and then takes the next slot. An
event that finds its bank's queue full is dropped and counted once in that
bank's EVENTS_LOST, which also sets global alarm bit 7. The port-ID banks get
at most one event every two cycles, because a frame is at least two beats, so
they never drop. The ONU banks can only drop when their events come in an
unbroken run of many cycles while software keeps reading the same bank.

Loss of signal
^^^^^^^^^^^^^^

Loss of signal is judged per frame period, the time from one frame sync (as
defined in *Shadow tables*) to the next. Frame *Q*'s sync ends period
*Q* - 1, and upstream frame *F* lies in period *F* + Teqd, since it begins
(*F* + Teqd) x 45,000 cycles after T0. A period is due when a window was
commanded for its upstream frame (``win_frame``), in whichever earlier period
the command came. A period is dark when either holds:

* the aligner reported at least one missing burst (a token with ``first`` set
  and status missing) and found no burst (no first codeword or token with
  status normal, late or discovery, and no rest token that stands for a
  whole burst);
* the period was due but the receiver delivered no word (``rx_valid``) in it.

For example, with Teqd at 1, the commands for upstream frame 20 come in
periods 19 to 21 and make period 21 due; period 21 is dark if no receiver
word comes in it. Periods in which windows are only commanded are not due,
so the start of traffic is never dark. The due periods are kept for frame
numbers modulo 8, and the current Teqd is used when a period ends.

A receiver word or aligner result in the cycle of a frame sync belongs to
the period that the sync starts. The aligner's results reach the unit a few
cycles after the receiver words they come from, so a burst that ends just
before a frame sync can count in the following period. A period with a burst
found and no dark condition is light.

At each frame sync a dark period adds one to the dark count (saturating at
255), a light one clears it, and a period with neither leaves it unchanged.
Then LOS_STATUS bit 0 is set if LOS_FRAMES is not 0 and the dark count is at
least LOS_FRAMES, and cleared otherwise, so a change of LOS_FRAMES shows at
the next frame sync. For example, with LOS_FRAMES at 4 and every burst
missing from frame 10 on, bit 0 rises at the sync that ends frame 13 and
falls at the sync that ends the first frame with a burst found. While bit 0
is high, global alarm bit 0 is set in every cycle.

Initialization
^^^^^^^^^^^^^^

After reset the unit clears its six RAMs in parallel, one entry per cycle,
and raises ``stat_init_done`` 4,096 cycles after reset. Events before that
are not counted.
