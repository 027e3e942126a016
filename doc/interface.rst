Clearwater-OLT interface specification
======================================

Clearwater-OLT terminates one 50G TDM-PON channel. This document gives
everything that can be seen at its ports and registers: signals and their
timing, the formats on the optical line, the register map, and the outcome
wherever two requests meet on one address or resource. A testbench can be
written from it without reading the RTL. Numbers that verification needs are
given here once; the design documents refer to them.

Conventions
-----------

* One clock, ``clk``, at 360 MHz. A 125 us frame is exactly 45,000 cycles.
* Every port is synchronous to ``clk`` and sampled on its rising edge.
* A ready/valid transfer happens in a cycle where both are high. Once valid is
  raised it stays high, with its data unchanged, until the transfer.
* In every 256-bit or 64-bit data bus and in ``ser_data``, byte *k* of the
  bus is bits ``[8k+7:8k]`` (byte 0 in the least significant lane), as in
  AXI4-Stream.
* On the optical line, bytes go out in order and each byte is sent most
  significant bit first.
* An 8-byte *structure* is a 64-bit value sent most significant byte first:
  bits 63:56 are its first byte. Bits 63:13 hold the fields and bits 12:0 the
  HEC.

HEC
~~~

Every 8-byte structure ends in a 13-bit HEC, the CRC of bits 63:13 with the
generator g(x) = x^13 + x^4 + x^3 + x + 1, register cleared, no final
inversion, bit 63 first. The whole 64-bit structure is then a multiple of
g(x). Since g(x) is primitive, each single-bit error gives its own nonzero
syndrome, and receivers correct single-bit errors. Any other nonzero syndrome
marks the structure as bad. Note that the code has minimum distance 3 only, so
a double-bit error whose syndrome equals that of a single-bit error (about
0.8% of them) is miscorrected into a wrong structure; the LDPC decoder below
makes such errors rare.

Top-level ports
---------------

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

========== ===== ===== =========================================================
Signal     Dir   Width Description
========== ===== ===== =========================================================
clk        in    1     360 MHz clock
rst_n      in    1     Active-low reset, asserted asynchronously, released
                       synchronously inside the block
irq        out   1     Level interrupt: OR of the unmasked sticky alarms
========== ===== ===== =========================================================

Fabric downstream (AXI4-Stream slave)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ===== ===== ====================================================
Signal         Dir   Width Description
============== ===== ===== ====================================================
s_ds_tvalid    in    1
s_ds_tready    out   1     Low while not ready after reset, for one cycle
                           after a one-beat frame, after an over-long frame
                           and while the queue manager's internal queues
                           are full
s_ds_tdata     in    256   Frame bytes, first byte in byte 0 of the first beat
s_ds_tkeep     in    32    Contiguous from byte 0; all ones except on the last
                           beat
s_ds_tlast     in    1     Last beat of a frame
s_ds_tuser     in    12    Port ID, constant over a frame
============== ===== ===== ====================================================

Frames are 64 to 9,600 bytes. A frame outside that range is dropped whole and
counted as a length error for its port ID. The decision to accept or drop a
frame is taken at its first beat (see *Queue manager* below); a dropped frame
is still taken from the bus at full speed.

Fabric upstream (AXI4-Stream master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ===== ===== ====================================================
Signal         Dir   Width Description
============== ===== ===== ====================================================
m_us_tvalid    out   1
m_us_tready    in    1     May be low at any time
m_us_tdata     out   256
m_us_tkeep     out   32    Contiguous from byte 0
m_us_tlast     out   1
m_us_tuser     out   13    Bits 11:0 port ID, bit 12 errored flag; constant
                           over a frame
============== ===== ===== ====================================================

Only whole frames are sent, and the beats of one frame are consecutive on the
bus (valid may still drop between them). Frames leave in the order they are
completed, which keeps the order of each port ID.

A frame leaves with the errored flag set when any of these holds:

* the loss count of its allocation ID changed between its first and last
  fragment, or its fragments came from two allocation IDs;
* one of its fragments came from an uncorrectable codeword;
* one of its fragments lost lanes. If that fragment's header has ``last``
  set, the frame leaves errored at the cut (or, with no payload yet, is
  counted as discarded), and a later fragment of its port ID finds no open
  frame. Otherwise the frame stays open for its later fragments;
* a new first fragment arrived for its port ID while it was open (the open
  frame leaves errored, and the new one starts);
* a fragment would take it past 9,600 bytes (the open frame leaves errored and
  the fragment is discarded);
* the background sweep closed it, because it stayed open longer than the
  age limit (a deframer register, in frames, 0 turning the check off) or its
  ONU was marked lost or disabled.

The age limit is checked in frame syncs. A frame counts as open longer than
AGE_LIMIT frames once more than AGE_LIMIT frame syncs have come since its
first fragment arrived, and the sweep closes it at its next visit of the
port ID. A frame that has seen AGE_LIMIT syncs or fewer is never closed for
its age. For example, with AGE_LIMIT 1 a frame that starts in the last
burst before a sync and ends in a burst of the next frame leaves intact.

An allocation's loss count rises at the end of any allocation that lost or
skipped payload, or touched an uncorrectable codeword, and for every
allocation of a missing or late burst or of a burst that a dropped item
skips whole. An encapsulation header is bad when its HEC cannot be
corrected, its length is over 9,600, its padded fragment does not fit the
rest of the allocation, or a fragment without ``last`` has a length that is
not a multiple of 8. A bad header costs the rest of its allocation, counted
as skipped bytes of that allocation ID from the header's first byte, so its
own 8 bytes are among them.

A frame is dropped only when it needs a cell and none is free. The cells it
holds are then freed, its later fragments are discarded, and it is counted
once for its port ID. A frame that closes with no payload is counted as
discarded and not sent.

Serializer (ready/valid master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ===== ===== ====================================================
Signal         Dir   Width Description
============== ===== ===== ====================================================
ser_valid      out   1
ser_ready      in    1     The serializer takes 625 words in every 720 cycles
                           on average; its pattern may be regular or bursty
ser_data       out   160   20 line bytes; byte 0 goes out first
============== ===== ===== ====================================================

Once the first word of the first frame has been sent, ``ser_valid`` is high
in every cycle in which ``ser_ready`` is high, until the next reset. The
block delays its first ``ser_valid`` until it holds enough words to guarantee
this for any ``ready`` pattern whose gaps last at most 64 cycles.

Burst receiver (valid only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ===== ===== ====================================================
Signal         Dir   Width Description
============== ===== ===== ====================================================
rx_valid       in    1     One word of 160 samples
rx_start       in    1     With rx_valid: first word of a window
rx_data        in    640   Sample *i* in bits ``[4i+3:4i]``, sample 0 earliest
============== ===== ===== ====================================================

A sample is 4 bits. Bit 3 is the hard decision (1 for a received one). Bits
2:0 are its reliability, 0 least and 7 most reliable. A receiver with hard
decisions only sends reliability 7 on every sample. The block cannot stall
the receiver.

Receiver windows (valid only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============== ===== ===== ====================================================
Signal         Dir   Width Description
============== ===== ===== ====================================================
win_valid      out   1     One window command
win_quiet      out   1     0 for an expected burst, 1 for a quiet sub-window
win_frame      out   16    Upstream frame number, low 16 bits
win_start      out   17    Unit where the window opens, 0 to 78,124
win_length     out   18    Window length in units
win_rate       out   1     0 for 10 Gb/s, 1 for 25 Gb/s
============== ===== ===== ====================================================

For a data or ranging burst with start unit *s* and coded length *L* at *b*
bits per unit, the window opens at unit *s* - MARGIN - *d*, where *d* =
ceil(64 / *b*) covers the delimiter (4 units at 10 Gb/s, 2 at 25 Gb/s), and
lasts MARGIN + *d* + ceil(*L* / bytes per unit) + ALLOWANCE units. MARGIN and
ALLOWANCE are aligner registers (reset values 32 and 16). A window whose start
falls below unit 0 opens in the previous upstream frame, with 78,125 added to
its start. A quiet sub-window's command is the sub-window itself. Receiver
words outside a commanded window, and an ``rx_start`` with no command
pending, are ignored. After a reset the receiver must drop the commands it
has queued.

The start and length above give each window's nominal extent. A window never
opens before the end of the window commanded just before it. When its nominal
start is earlier than that end, the command opens at that end instead (in the
following upstream frame if that is where the end falls), and its length is
reduced by the same number of units, so the window still ends where it
nominally would. A window whose nominal end is not later than the previous
window's end is commanded as a single unit starting at that end. The rule
applies to data, ranging and quiet windows at either rate. Clipping changes no
measurement: arrival offsets, the late threshold and discovery positions are
still counted from the nominal start. A delimiter that begins before the
clipped start is not found, so the allocator must leave at least ALLOWANCE +
*d* units between the coded end of one burst and the start unit of the next.
For example, with the reset values and bursts one 37-unit overhead apart, the
second window opens 13 units late at 25 Gb/s and 15 units late at 10 Gb/s and
keeps 776 and 272 bits of early margin.

A receiver may deliver the first word of a window from the cycle after its
command, and must deliver every commanded window, starting at once if its
start unit has already passed. If the next window's ``rx_start`` comes
before the current window has all its words, the aligner closes the current
window there and counts it (CUT_SHORT). A data burst that was still being
searched then becomes a missing token. A burst cut inside a codeword ends that
codeword early with a word of zero samples. If the burst had codewords after
the cut one (or the cut falls at a codeword boundary), one empty token follows
that stands for all of them, and the decoder passes it on as one empty token
per missing codeword (see *Missing codewords* below).

A window whose words stop is closed in the same way by a time-out. Once its
first word has arrived, a window that receives no word for WINDOW_TIMEOUT
cycles (an aligner register, reset value 64, 0 turning the time-out off) is
closed in the following cycle and counted in TIMED_OUT instead of CUT_SHORT.
A time-out close that falls in the cycle of the next window's ``rx_start``
counts in CUT_SHORT.
The close sends down what a cut sends: a missing token when the burst was
not found yet, otherwise the word of zero samples and the empty token for the
codewords that did not come. At line pace a word arrives every 2.3 cycles at
25 Gb/s and every 5.8 cycles at 10 Gb/s, so the reset value leaves a wide
margin.

Early closes must leave the aligner time to send what they make (the close
rule). Count one for every window closed early, by an ``rx_start`` or by the
time-out, and take one off for every cycle in which neither a receiver word
comes nor a window closes, never going below zero. The receiver must keep
this count at two or less. For example, two windows in a row closed early by
the next ``rx_start`` with their words in consecutive cycles reach two, and
the receiver must then leave a cycle without a word before it closes a third
window early. A receiver that delivers every window whole, or sends its words
at line pace, never comes near the limit.

Missing codewords
~~~~~~~~~~~~~~~~~

Every codeword of a burst that was found reaches the deframer, decoded or as
an empty token. When a window closes early, the *r* codewords of its burst
that never started go from the aligner to the decoder as one empty token with
count *r*, because the receiver cannot be stalled while *r* tokens go out.
The decoder's output can be, so the decoder sends *r* one-word empty tokens
in its place: the first *r* - 1 with ``info_len`` 1,824 and ``last`` clear,
the last with the burst's last ``info_len`` and ``last`` set. All have
``first`` clear and status missing. The deframer takes each as the lanes of
one lost codeword, and the aligner counts the *r* in CLOSED_CW.

The rest token is the stream item right after the closing word of the cut
codeword, or comes alone when the close falls at a codeword boundary. When
the window closes right after the delimiter word, no codeword has started, so
*r* is the burst's whole codeword count *n* and ``first`` is still clear. A
quiet window sends no rest token. A burst lies within one upstream frame, so
*r* is at most 181 at 25 Gb/s and 73 at 10 Gb/s. The codeword cut by the
close is not counted in CLOSED_CW. A codeword after the first has started
once a word after the one that holds the end of the codeword before it has
come. One that has not started is among the *r*, so it is counted in
CLOSED_CW and never decoded.

The aligner sends at most one item a cycle, in the order of the receiver
words that made them, so the items of a close come before those of the next
window. While the receiver keeps the close rule (*Receiver windows*), every
burst found on time is cut into its codewords and every discovery response
found is sent. Only when the rule is broken can a burst be found while four
or more items, the close items of the same word included, still wait to go
out. Such a burst is not cut. Its *n* codewords go as one rest token, as if
its window had closed right after the delimiter word, and FOUND and the
drift report count it as found. A discovery response found then is dropped
and counted in DISCOVERY.

When the decoder must drop arrivals (see *Decoded stream* in the
architecture document), one dropped item stands for a run of them, and it
names the oldest sequence number of the run and the number of codewords of
the newest burst. The deframer takes every record from the oldest to the
newest sequence number as lost, exactly as far as the dropped codewords
reach, marks the frames they touched errored and goes on with the next
codeword.

Commands come in line-time order, at least 2,000 cycles before the window
opens, with at most 64 commands outstanding (issued, and their window's first
word not yet delivered), so a receiver queue of 64 commands suffices. For each command the receiver resets its clock recovery at the start
unit and then delivers exactly ceil(length x bits per unit / 160) words, the
first with ``rx_start``. Word *k* of a window holds the line bits from
``start x bits_per_unit + 160k`` onward, counted within the upstream frame, so
the block measures arrival offsets from word counts alone. Windows never
overlap.

Registers (APB4 slave)
~~~~~~~~~~~~~~~~~~~~~~

============== ===== ===== ====================================================
Signal         Dir   Width Description
============== ===== ===== ====================================================
paddr          in    24    Byte address; bits 1:0 ignored
psel           in    1
penable        in    1
pwrite         in    1
pwdata         in    32
pstrb          in    4     Only all-ones writes are supported; other values
                           answer PSLVERR
pprot          in    3     Ignored
prdata         out   32
pready         out   1     At most 16 cycles after the access phase begins
pslverr        out   1
============== ===== ===== ====================================================

CPU message channels (AXI4-Stream)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================ ===== ===== ==================================================
Signal           Dir   Width Description
================ ===== ===== ==================================================
s_cpu_tvalid     in    1     CPU to block
s_cpu_tready     out   1
s_cpu_tdata      in    64
s_cpu_tlast      in    1     On the seventh beat
m_cpu_tvalid     out   1     Block to CPU
m_cpu_tready     in    1
m_cpu_tdata      out   64
m_cpu_tlast      out   1     On the seventh beat
================ ===== ===== ==================================================

Every transfer in either direction is exactly seven beats: a header beat and
six data beats that carry the 48-byte message, bytes 0 to 7 in the first data
beat. A transfer whose ``tlast`` is not on the seventh beat is discarded and
counted.

===== ======= =================================================================
Bits  Field   Meaning
===== ======= =================================================================
63:56 type    0x01 send to ONU (CPU to block); 0x81 upstream message, 0x82
              discovery response, 0x83 refused (queue full), 0x84 failed
              (retry limit), 0x85 acknowledged (block to CPU)
55:48 onu     ONU ID
47:40 seq     Message sequence number (block to CPU)
39:32 status  Block to CPU: event status bits (see *Message protocol*);
              CPU to block: bit 32 set with ONU 0xFF addresses ONU 255
              (in a build of 256 ONUs; in a smaller build the transfer is
              discarded and counted in CPU_BAD like any ONU past the last),
              the other bits are ignored
31:0  frame   Block to CPU: downstream frame counter, low 32 bits
===== ======= =================================================================

Reset and initialization
------------------------

``rst_n`` resets the whole block, configuration included; there is a single
clock domain, so there is no partial reset. ``rst_n`` reaches the logic
through a three-stage synchronizer, so the logic leaves reset at the third
rising edge of ``clk`` at which ``rst_n`` is high, and acts from the next
edge on. An APB access whose access phase begins before then keeps PREADY
low, and is answered as if its access phase had begun in the cycle before
that next edge. For example, an access to a global register whose access
phase begins in the cycle after the first edge with ``rst_n`` high (cycle A)
completes in A + 3, against A + 1 otherwise. After the release every unit clears the tables it keeps in RAM. The block is ready at most
8,320 cycles after the release, when the global status register's ready bit
is set. Until then:

* ``s_ds_tready``, ``s_cpu_tready``, ``m_us_tvalid``, ``m_cpu_tvalid``,
  ``ser_valid`` and ``win_valid`` are low, and ``rx_valid`` is ignored;
* every APB access except a read of the global status register completes with
  PSLVERR, reads returning 0.

The first cycle in which ready is set, every port behaves normally.

Downstream line format
----------------------

PHY frame
~~~~~~~~~

A downstream PHY frame is 781,250 bytes, sent in 39,062.5 serializer words. It
is the 34-byte PSBd followed by 361 codewords of 2,160 bytes and one shortened
codeword of 1,456 bytes (1,120 information and 336 parity bytes). Frames follow
each other without gaps, so consecutive frames start alternately at byte 0 and
at byte 10 of a serializer word.

The PSBd is never scrambled:

====== ===== ==================================================================
Offset Bytes Content
====== ===== ==================================================================
0      10    Sync pattern 0x5A3C_F0E1_96C3_0F87_A55A
10     8     Frame counter structure: bits 63:13 frame counter (51 bits), HEC
18     8     PON ID structure: bits 63:32 the framer's PON_ID register, bits
             31:13 zero, HEC
26     8     Operation structure: bits 63:56 the framer's PROFILE register,
             bits 55:13 zero, HEC
====== ===== ==================================================================

The frame counter starts at 0 with the first frame after reset and increments
by one per frame. The PSBd of frame 0 starts at byte 0 of the first word the
serializer takes after reset.

Scrambler
~~~~~~~~~

Every bit after the PSBd is XORed with a frame-synchronous sequence from the
58-bit linear feedback register S with polynomial x^58 + x^39 + 1. For each
line bit, in order, the register computes ``b = S[57] ^ S[38]``, shifts
``S = {S[56:0], b}``, and the line bit is the data bit XOR ``b``. At the first
bit after the PSBd, S is ``{frame_counter[50:0], 7'h7f}``.

Codewords
~~~~~~~~~

The code is the LDPC (17280, 14592) code of the *LDPC code* document. A full
codeword is 1,824 information bytes followed by 336 parity bytes. The last
codeword of each frame is shortened to 1,120 information bytes: its missing
information bits are zeros that are not sent.

TC frame
~~~~~~~~

The information bytes of the 362 codewords of a frame, in order, form the TC
frame of 659,584 bytes (20,612 words of 32 bytes). Every item in it starts on
an 8-byte boundary:

#. the TC header (8 bytes);
#. the map partition, one 8-byte allocation structure per map entry;
#. the message partition, 48 bytes per message;
#. the payload partition, encapsulated frames up to the end of the TC frame.

TC header:

======= ============ ==========================================================
Bits    Field        Meaning
======= ============ ==========================================================
63:51   map_count    Allocation structures in the map partition (0 to 4,096)
50:43   msg_count    Messages in the message partition (0 to 255)
42:27   frame        Frame counter, low 16 bits
26:13   reserved     0
12:0    hec
======= ============ ==========================================================

Allocation structure. The map in downstream frame *N* describes upstream frame
*N*. Structures of one burst are consecutive; the first has ``burst`` set and
carries the burst's start unit. A quiet window (``quiet`` set) uses allocation
ID 0xFFF.

======= ============ ==========================================================
Bits    Field        Meaning
======= ============ ==========================================================
63:52   alloc        Allocation ID (0xFFF for a quiet window)
51      burst        First structure of a burst
50      msg          The burst carries a 48-byte message slot
49      quiet        Quiet window for discovery responses
48      ranging      Directed ranging grant for the burst's ONU
47:31   start        Burst: unit of the first FEC data bit; quiet window: its
                     first unit; 0 in later structures of a burst
30:14   size         Allocation payload in 8-byte words, excluding its header;
                     quiet window: length in units
13      rate         Quiet window: rate of the responses it is for, 0 for
                     10 Gb/s, 1 for 25 Gb/s; otherwise 0
12:0    hec
======= ============ ==========================================================

Message partition. A downstream message is 48 bytes: byte 0 ONU ID, byte 1
type, byte 2 sequence number, byte 3 flags, bytes 4 to 47 payload. A message
for every ONU has flag bit 1 (``broadcast``) set and 0xFF in byte 0. Every
ONU ID from 0 to 255 can therefore be addressed alone, and an ONU takes a
message as its own only when ``broadcast`` is clear and byte 0 equals its ID.
Type 0 is an idle message, which is never sent downstream.

Encapsulation. Each frame, or fragment of a frame, is an 8-byte header followed
by its payload, padded with zero bytes to a multiple of 8 bytes.

======= ============ ==========================================================
Bits    Field        Meaning
======= ============ ==========================================================
63:50   length       Payload bytes of this fragment (idle: bytes of filler)
49:38   port         Port ID
37      first        Fragment holds the frame's first byte
36      last         Fragment holds the frame's last byte
35:34   key          00 clear, 10 key slot 0, 11 key slot 1
33      idle         Idle filler: the next ``length`` bytes carry nothing
32:13   reserved     0
12:0    hec
======= ============ ==========================================================

When the payload partition ends inside a frame, the frame is cut there and
continues first thing in the next TC frame's payload partition under a new
header with ``first`` clear. A whole frame has both ``first`` and ``last``
set. If fewer than 16 bytes remain in a partition, they are filled with an idle
header whose length covers the rest. Idle filler is sent only when no queue
holds a frame.

Upstream line format
--------------------

Time units and frames
~~~~~~~~~~~~~~~~~~~~~

Upstream time is counted in units of 1.6 ns, 78,125 per frame. A unit is 16
bits (2 bytes) at 10 Gb/s and 40 bits (5 bytes) at 25 Gb/s. The block's time
base starts at T0, the cycle in which the serializer takes the first word of
downstream frame 0. Upstream frame *N* begins (N + Teqd) x 45,000 cycles after
T0, where Teqd is the equalization target (a register, a whole number of
frames from 0 to 3), and unit *u* of it begins 0.576 u cycles later. An ONU
applies its equalization delay so that its bursts arrive at the units the map
gave. The map in downstream frame *N* is complete at least 9,000 cycles before
upstream frame *N* begins.

Bursts
~~~~~~

A burst on the line is the ONU's preamble (byte 0xAA repeated, length in its
profile), a 64-bit delimiter and the FEC data. The delimiter of a data burst is
0x39B8_F4A7_0554_FAD0; a discovery response uses 0x6BB4_D3FD_23B0_2845. The
start unit of the map is the unit of the first FEC data bit, so the delimiter
occupies the 64 bits before it. The allocator leaves each ONU's guard,
preamble and delimiter time before the start unit.

The FEC data of a burst is its information bytes, cut into codewords. With
*I* information bytes (a multiple of 8), a burst of *n* = ceil(I / 1,824)
codewords has ``I + 336n`` coded bytes, and the grant is that rounded up to a
whole unit. The 0 to 4 pad bytes of the rounding are zeros appended to the
last codeword's information part, so the coded length of the burst is exactly
the grant in bytes, L. The receiver cuts L as full codewords of 2,160 bytes
while more than 2,160 bytes remain, and the rest (344 to 2,160 bytes) as the
last codeword. When I is a multiple of 1,824, L is a multiple of 2,160 and
there is no pad.

The FEC data is scrambled as downstream, with S at the first FEC data bit set
to ``{frame[23:0], start[16:0], 17'h1ffff}``, where *frame* is the upstream
frame number and *start* the burst's start unit.

Information bytes of a burst, in order:

#. the burst header (8 bytes);
#. the message slot (48 bytes, an upstream message or an idle message of type
   0 with the ONU ID in byte 0 and zeros elsewhere), when the map set ``msg``;
#. for each allocation of the burst, in map order, the allocation header (8
   bytes) and ``size`` x 8 bytes of encapsulated frames, filled with idle
   encapsulation;
#. the pad bytes.

Burst header:

======= ============ ==========================================================
Bits    Field        Meaning
======= ============ ==========================================================
63:56   onu          ONU ID
55:48   ack          Last downstream message sequence number received
47      ack_valid    ``ack`` is meaningful
46      pending      The ONU has an upstream message waiting
45:13   reserved     0
12:0    hec
======= ============ ==========================================================

An allocation of size 0 is legal: it carries its header alone, so a burst of
one such allocation has 16 information bytes.

Allocation header:

======= ============ ==========================================================
Bits    Field        Meaning
======= ============ ==========================================================
63:52   alloc        Allocation ID
51:28   report       Queue status: backlog in 8-byte words, saturating
27:13   reserved     0
12:0    hec
======= ============ ==========================================================

Upstream encapsulation uses the downstream header. A frame may be fragmented
at the end of any allocation; its rest continues at the start of that
allocation ID's next grant.

A discovery response in a quiet window carries one shortened codeword of 32
information bytes: bytes 0 to 7 the serial number, bytes 8 to 11 the random
delay the ONU waited, in bits at its rate, byte 12 its rate (0 or 1), and
zeros. It uses the discovery delimiter and is scrambled with *frame* 0 and
*start* 0, because the ONU cannot know in which sub-window its response will
arrive.

Queue reports
~~~~~~~~~~~~~

The ``report`` field of an allocation header is the allocation's backlog as
the ONU sees it once it has filled this allocation's payload in this burst.
Every frame still queued counts 8 bytes of encapsulation header plus its
remaining bytes rounded up to a multiple of 8, and the sum is given in 8-byte
words, saturating at 2^24 - 1. A frame cut at the end of the allocation needs a
new header for its rest, so a grant of *G* words that ends in a cut lowers the
backlog by *G* - 1 words.

A report refers to the map that granted its burst, map *F* (the map in
downstream frame *F*). By the time it reaches the allocator, the maps after
*F* have already gone out, and the ONU had not seen their grants when it wrote
the report. The allocator therefore takes those grants off. When a report
counts in map *M* (see *Where requests meet*), the allocation's demand
becomes

   *D* = max(0, report - *T*)

where *T* is the sum of *G* - 1 over the grants of *G* >= 1 words (the
``size`` field) that the allocation was given as a non-fixed allocation in
maps *F* + 1 to *M* - 1. Each grant counts one word short because that is the
least it lowers the backlog: a grant that ends in a cut frame leaves a new
header to send, and a grant of one word carries no data at all. Taking off
whole grants would leave a tail of a few words that grants of one word never
drain. A poll (size 0) counts 0. The allocator keeps the grants of its five
most recent maps only (*M* - 5 to *M* - 1), so a report from map *M* - 6 has
all five taken off. A report from map *M* - 7 or earlier is stale, because the
grants of map *F* + 1 are no longer kept. It is dropped, as if it had not
been sent, and counted in STALE_REPORTS. Fixed grants are never taken off,
and the grants of fallback maps are 0. The subtraction is in whole words and
saturates at 0, and a saturated report is treated like any other.

Five maps cover Teqd of 3. Upstream frame *F* ends (*F* + Teqd + 1) x 45,000
cycles after T0, and a report decoded less than one frame time later is taken
before map *F* + Teqd + 3 starts, so it counts in map *F* + Teqd + 3 at the
latest, with at most Teqd + 2 maps of grants between its own and that one.
The rule counts maps, not time, so it holds unchanged across a change of
Teqd. Frames already granted simply reach the allocator one map later or
earlier, and stay inside the five kept maps while Teqd is at most 3. A report
that the deframer holds longer is dropped rather than granted twice, and the
allocation is granted again from its next report, which a poll brings.

No input that this specification allows holds a report that long. From the
end of a burst, its reports wait only for the decoder and the deframer. At
most six codewords are in the decoder, each ending within 12 iterations
(about 8,000 cycles for all six at P = 2), and the deframer walks at least
one allocation a cycle. ``m_us_tready`` does not hold reports back, because
the deframer drops frames rather than stall (see *Fabric upstream*).

After a reset no grants are kept, so the first reports are taken whole.
Grants stay with their allocation ID across a commit, as demand does.

For example, with Teqd of 2, allocation 40 reports 4,200 words in its burst of
map 10. The report counts in map 14, and maps 11, 12 and 13 granted 1,000
words each, so *T* is 2,997 and its demand becomes 1,203. Without the rule it
would be granted the 3,000 words again. Because of the word per grant, a
backlog is granted a few words more than its size.

Encryption
~~~~~~~~~~

Payload bytes of port IDs marked for encryption are encrypted with AES-128 in
counter mode under the ONU's key in the slot given by the header's ``key``
field. Encryption covers every 8-byte lane that holds payload, including the
pad bytes that complete its last lane; headers are never encrypted. The 128-bit
counter block, sent to AES most significant byte first, is:

======= ============ ==========================================================
Bits    Field        Meaning
======= ============ ==========================================================
127     direction    0 downstream, 1 upstream
126:76  frame        Frame counter (downstream) or upstream frame number
75:59   start        0 downstream; upstream, the burst's start unit
58:32   reserved     0
31:0    block        Downstream: 16-byte block index in the TC frame;
                     upstream: 16-byte block index in the burst's
                     information bytes
======= ============ ==========================================================

Byte *i* of the AES output is XORed onto byte *16 x block + i* of the TC frame
or of the burst's information bytes. The start unit makes two bursts of one
ONU in one frame use different counter blocks, so no keystream repeats under
one key.

The downstream counter block takes the TC frame's 51-bit frame counter and the
block index counted from byte 0 of the TC header. Upstream, *frame* is the
burst's upstream frame number *N* (the map in downstream frame *N* granted the
burst) in full 51 bits, and *start* is the burst's start unit from that map.
The block index counts from byte 0 of the burst header, so the first payload
block of a burst has index 1 or more. A key field of 01 is not a key slot. Its
payload is passed on unchanged, as for 00.

Each ONU has two key slots of 128 bits, written over APB (see *AES key
registers*). One slot is active. The framer puts key field ``1s`` into the
header of every encapsulated frame of an encrypted port ID, where *s* is the
ONU's active slot when the framer starts that TC frame. Fragments continued
from the previous TC frame take the slot of the TC frame that carries them.
Upstream, the OLT decrypts each fragment with the slot its header names,
whichever slot is active, so an ONU switches its upstream key at its own
frame boundary.

Software changes a key in three steps. It writes the new key into the
inactive slot (KEY0 to KEY3, then KEY_WRITE), sets SWITCH_FRAME to the switch
frame *S* (low 32 bits of the frame counter), and arms the ONU with
SWITCH_ARM. The switch takes effect at the first TC frame the framer starts
after the SWITCH_ARM write with frame counter *F* at or past *S*, that is
with (*F* - *S*) modulo 2^32 below 2^31. Call that frame *S'*; it is *S*
unless the switch was armed too late. From TC frame *S'* on, the armed slot is
active and carries the ONU's downstream payload. One SWITCH_FRAME serves all
ONUs armed at the same time, and it can only be rewritten once every armed
switch has taken effect.

The framer starts TC frame *S* during line frame *S* - 1, about 200 cycles
before the frame sync of *S*. No port shows that moment, but the registers
do: in the cycle the framer starts TC frame *S'*, the ONU's active slot in
ONU_STATE flips, its armed bit clears, its lock starts, and STATUS bit 0
clears if no other ONU has a switch armed. A SWITCH_ARM that counts (see below) before the frame sync of frame
*S* - 1 therefore takes effect at *S*. One that counts after that sync may
take effect at *S* or at *S* + 1, and either is correct. The key field of the
ONU's headers on the line shows which.

The slot that became inactive at *S'* stays locked until the frame sync of
downstream frame *S'* + Teqd + 2, the cycle in which that frame's PSBd is
handed to the serializer. Upstream bursts of frames up to *S'* - 1 may still
carry its key index until then. A KEY_WRITE to a locked slot answers PSLVERR
and changes nothing. Teqd is the value when the switch takes effect.

A KEY_WRITE, SWITCH_ARM or SWITCH_FRAME write counts as of the cycle after
the first cycle of its APB access phase (cycle A + 1 in the register unit's
access timing), as a COMMIT does. A KEY_WRITE that counts in the frame sync
cycle of *S'* + Teqd + 2 or earlier finds the slot locked, and one that counts
in a later cycle finds it free.

After a reset, the frame counter and so every counter block start again from
frame 0. Software must therefore load new keys after every reset. A key used
before the reset would repeat its keystream.

For example, with Teqd = 3, software writes ONU 5's new key into slot 1 while
slot 0 is active, writes SWITCH_FRAME = 1,000 and arms ONU 5 during frame
990. TC frames up to 999 carry ONU 5's payload under slot 0 and key field 10,
and TC frames from 1,000 on under slot 1 and key field 11. Slot 0 is locked
until the PSBd of frame 1,005 goes out, so a KEY_WRITE to it in frame 1,001
answers PSLVERR. A fragment cut at the end of TC frame 999 is sent under slot
0 there and its rest under slot 1 in TC frame 1,000, and each part decrypts
with the slot its own header names.

Upstream, the OLT learns a burst's frame and start unit from the burst
descriptors the aligner takes, in a table of the last 128 data and ranging
bursts by sequence number. A burst whose entry was overwritten before its
payload reached decryption, which needs the aligner to run 128 descriptors
ahead of the deframer, is not decrypted: its payload lanes pass unchanged,
every frame they belong to leaves with the errored flag, and US_UNMATCHED
counts each such lane.

Ranging and activation
----------------------

An ONU joins in three steps. It answers a quiet window with a discovery
response, ranging gives it an ONU ID and an equalization delay by downstream
message, and a ranging grant then checks that its bursts arrive where the map
puts them. From then on the ONU is in operation and is granted like any other.
Activation is off after reset, and every ONU then counts as in operation, so a
statically provisioned system needs none of this.

Ranging messages
~~~~~~~~~~~~~~~~

Ranging sends the messages below through the message engine. They use the
downstream message format (byte 0 ONU ID, byte 1 type, byte 2 sequence number,
byte 3 flags). The messages with 0xFF in byte 0 below are broadcasts and
carry the ``broadcast`` flag. Payload bytes not listed are zero, and
multi-byte fields are sent most significant byte first.

===== ================= ====== ===================== ===========================
Type  Name              Byte 0 Payload               ONU action
===== ================= ====== ===================== ===========================
0x40  Ranging           0xFF   Byte 4: Teqd in       Keeps Teqd. An ONU answers
      parameters               frames (0 to 3)       quiet windows only once it
                                                     has received this message
0x41  Assign ONU ID     0xFF   Bytes 4 to 11: serial The ONU with this serial
                               number; byte 12: ONU  number takes the ONU ID and
                               ID                    stops answering quiet
                                                     windows
0x42  Equalization      ONU ID Bytes 4 to 7:         Uses the delay from the
      delay                    equalization delay in upstream frame after the
                               bits at the ONU's     downstream frame that
                               rate                  carries the message
0x43  Deactivate        ONU ID None                  Forgets its ONU ID and
                                                     delay, and answers quiet
                                                     windows again
0x44  Disable           0xFF   Bytes 4 to 11: serial Byte 12 of 1: the ONU with
                               number; byte 12: 1    this serial number forgets
                               disable, 0 enable     its ONU ID and sends
                                                     nothing until it is enabled.
                                                     Byte 12 of 0: it answers
                                                     quiet windows again
===== ================= ====== ===================== ===========================

Ranging sends the ranging parameters each time it asks the allocator for a
quiet window, and raises the request three frame syncs after handing the
message to the message engine. The message is then on the line before the
map that holds the window's first sub-window, so an ONU that has just started
takes the right window start.

Discovery
~~~~~~~~~

A quiet window is placed in the maps as one or more quiet structures, the
sub-windows. The window's first unit is the start of its first sub-window, in
the upstream frame of the map that holds it. An ONU without an ONU ID that is
not disabled and has the ranging parameters answers a quiet window once:

* it takes the start unit *R* of the first quiet structure in a map as the
  window's first unit, and ignores quiet structures in the next three maps;
* it draws a random delay *D* in bits at its own rate;
* with its equalization delay set to Teqd frames (Teqd x 78,125 x *b* bits),
  it sends preamble, discovery delimiter and the response (see *Bursts*) so
  that the delimiter's first bit leaves *R* x *b* + *D* bits into that
  upstream frame.

An ONU at zero round-trip time then lands its delimiter exactly *D* bits after
the window's first unit. The ONU chooses *D* so that *D*, its round-trip time
and the response (2,944 coded bits after the delimiter) fit in the window. A
response is found only in a sub-window of its own rate. Responses that
overlap are lost, and an ONU that has no ONU ID a few frames after its answer
answers a later window.

The allocator acknowledges every window it places, whether ranging or
software (QUIET) asked for it, with the frame and first unit of the window's
first sub-window (``bwa_quiet_ack``). It takes a length above 156,250 units
(250 us) as 156,250, and a length of 0 gives no window (*Quiet windows* in
the *Bandwidth allocator* unit document). Each ranging window has one rate,
which ranging chooses by its QUIET_RATE register and passes with its request.
An acknowledgment that comes while ranging's own request is up also answers
that request.

Ranging measures every response from the start of its own window, whether
ranging or software asked for it. It keeps each acknowledged window until
the aligner accepts the quiet descriptor with that window's frame and first
unit, and from then on measures every quiet sub-window from that window. The
sub-windows of a window that are accepted after a later window's
acknowledgment are therefore still measured from their own window. For
example, at Teqd 2 ranging's window of 156,250 units from unit 60,000 is
acknowledged in map *m*, and a software window is acknowledged in map *m* +
3 before the aligner has accepted the sub-windows of maps *m* + 1 and *m* +
2. A response in the sub-window at unit 0 of frame *m* + 1 is at distance
18,125 units from its window's start. Up to eight acknowledged windows can
wait for their first sub-window, and an acknowledgment beyond that is
dropped. The allocator acknowledges a window before it publishes that map's
descriptors, and the aligner accepts each descriptor before its window
opens, so no more than Teqd + 2 windows wait.

Round-trip time and equalization delay
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let the window start at unit *S* of upstream frame *F*, and let a response be
found in the sub-window that starts at unit *s* of upstream frame *f*, with
its delimiter's first bit *p* bits after the sub-window's nominal first unit
(``usd_disc_position``). With *b* bits per unit at the response's rate (16 or
40) and *D* the random delay from the response:

* arrival position *A* = ((*f* - *F*) x 78,125 + *s* - *S*) x *b* + *p*
* round-trip time *RTT* = *A* - *D*
* equalization delay *EqD* = Teqd x 78,125 x *b* - *RTT*

A response whose *RTT* is negative or larger than Teqd x 78,125 x *b* is
discarded and counted (RANGE_ERROR). The serial number of any other response
is then looked up among the ONU IDs that are not free. A serial number that
is not found is given the lowest free ONU ID and is sent the assign message,
unless no ID is free or eight ONUs already wait for ranging, in which case
the response is dropped and counted (DROPPED). A serial number that is found
is never given a second ID. The response is counted in KNOWN and handled by
the state of the ID that holds it:

=========== ===================================================================
State       Outcome
=========== ===================================================================
discovered  The ONU missed its assign message: the assign message for the
ranging     same ID is sent again, and ranging goes on. A delay message the
            ONU could not take is given up by the message engine (see *ONU
            reset*) and sent again by ranging
operation   The ONU has lost its ID, for example by a restart: it is stopped
            as for loss of burst (lost, deactivate message, ``rng_onu_down``)
            without the alarm. It gets an ID again from a window after the
            sweep has freed the old one
lost        The response is dropped
disabled    The disable message for its serial number is sent again
=========== ===================================================================

For example, an ONU that misses its assign message answers the next window
with the same serial number and is sent the assign message with the ID it
was first given. So every ONU found in a window stops answering quiet windows, even
while it waits for its turn to be ranged. At most two assign messages are
handed to the message engine per frame, because its broadcast queue takes
only QUEUE_DEPTH + 1 ranging messages between two sweeps. Two frames of
assigns and one parameters message fit at QUEUE_DEPTH 4 (its reset value)
or more. A further response waits
for the next frame sync. Five responses can wait, and one that finds them all
waiting is dropped (DROPPED). Responses are handled in the order
they leave the deframer.

Activation needs Teqd of at least 1, because with Teqd 0 every response has
a round-trip time above 0 and would be discarded. A CONTROL write that sets
ENABLE while Teqd is 0 is therefore refused with PSLVERR, and while Teqd is 0
activation is frozen as if ENABLE were clear, even when ENABLE was set
before Teqd was written to 0 (CONTROL still reads back the bit). For example, at 25 Gb/s with Teqd of 1
frame (3,125,000 bits), a window at unit 1,000 of frame 100, and a response
found 52,340 bits into the sub-window that starts at unit 5,000 of frame 100
with *D* = 12,000: *A* = 4,000 x 40 + 52,340 = 212,340, *RTT* = 200,340 and
*EqD* = 2,924,660 bits.

Ranging grant
~~~~~~~~~~~~~

Once the ONU has its ONU ID and equalization delay, ranging asks for a ranging
grant. It appears in the map as a single structure with ``burst`` and
``ranging`` set, ``alloc`` holding the ONU ID, ``msg`` clear and ``size`` 0.
The ONU answers with a ranging burst at that start unit: preamble, data
delimiter and the FEC data of 8 information bytes, which are its burst header
alone (no message slot and no allocation header). The burst is 344 coded bytes
at 10 Gb/s and 345 at 25 Gb/s (one pad byte). Its descriptor has kind 2, and
its allocation records are the burst record alone. An ONU that has its ONU ID
but no equalization delay yet sends nothing on a ranging grant.

The message engine reports to ranging the first transmission of each delay
message, its acknowledgment with the frame syncs since its last
transmission, its failure and its refusal. Ranging asks for the grant
RANGE_DELAY frame syncs after the delay's first transmission. A message sent
by the sweep of frame *t* is on the line by TC frame *t* + 2, or *t* + 3 when
the message partition was full, and applies from the upstream frame after
it, while a request raised after the sync of frame *j* is placed in map
*j* + 1 at the earliest. RANGE_DELAY must therefore be at least 3 (its reset
value).

The aligner measures the ranging burst's arrival offset like any other.
Ranging then decides whether the burst came under the newest delay:

* once the delay is acknowledged, when the grant was asked for at least
  RANGE_DELAY frame syncs after the delay's last transmission;
* before that, always for the ONU's first delay, because an ONU without a
  delay sends nothing on a ranging grant;
* before that, after a correction, when the offset lies nearer zero than the
  offset that caused the correction. A burst under the older delay shows that
  offset again, and a late burst carries no header to acknowledge anything.

A burst that came under an older delay (the message was lost, or sent again
late) is ignored: after the acknowledgment the grant is asked for again
RANGE_DELAY frame syncs later, and before it the grant's time-out asks again.
When the offset's magnitude is at most DRIFT_THRESHOLD1 (a ranging register),
the ONU goes into operation. Otherwise ranging subtracts the offset from the
equalization delay, sends the new delay and asks for another grant. A ranging
grant that finds no burst within RANGE_TIMEOUT frames is also asked for again.
A delay message that fails or is refused is sent again, with the same value,
RANGE_TIMEOUT frame syncs later. Each new request and each delay sent again
counts one retry, and when one more is needed after RANGE_RETRIES of them
the ONU is sent a deactivate message and its ONU ID is freed (see *Reuse of
an ONU ID* for when it can be given out again). So every delay and every
offset is applied exactly once, whatever message or acknowledgment is lost.

Operation
~~~~~~~~~

In operation each burst's arrival offset *o* (bits, positive when late) is
filtered per ONU. The filter keeps a signed accumulator *a*, cleared when the
ONU enters operation, and computes *a* = *a* - (*a* >>> 3) + *o* and the drift
*e* = *a* >>> 3 (arithmetic shifts, 20-bit *a*). When \|*e*\| exceeds
DRIFT_THRESHOLD2, the ONU is stopped: it leaves operation at once, is sent a
deactivate message and is lost. Otherwise, when \|*e*\| exceeds
DRIFT_THRESHOLD1, ranging subtracts *e* from the ONU's equalization delay,
sends the new delay, clears *a*, and holds the ONU's offsets while the ONU
applies the new delay. The hold lasts until the delay is acknowledged and
DRIFT_HOLD frames have passed since its last transmission. The equalization
delay that ranging sent before operation is held for in the same way, so an
ONU can enter operation with its offsets held. A held offset is
not filtered, but its own drift *o* >>> 3 is still compared with
DRIFT_THRESHOLD2, and the ONU is stopped when it is exceeded, so that a step
just after a correction cannot make two bursts overlap. A delay sent by the
sweep of frame *t* reaches the ONU's bursts by frame *t* + Teqd + 3, or one
frame later when it goes out one TC frame late, so DRIFT_HOLD should be at
least Teqd + 4. Its reset value of 8 covers Teqd 3 with one frame to spare.
A correction that fails or is refused is sent again with the same value at
once, at most one such message per frame for all ONUs, and the hold goes
on. At most 16 delay messages are out at once (sent and not yet acknowledged,
failed or refused). A correction in operation that would be the sixteenth
waits, the accumulator still filtering, so that one is always left for the
ONU being ranged. A corrected delay below zero, in operation or in ranging,
is never sent: the ONU is stopped in operation and its ranging fails at once
otherwise.

Every missing burst of an ONU in operation (an empty token with status missing
and ``first`` set) adds one to its missing count, and every burst found clears
it. When the count reaches LOB_COUNT, the ONU's loss-of-burst alarm is raised,
it leaves operation, is sent a deactivate message and is lost. A lost ONU
keeps its ONU ID for between ONU_COUNT and 2 x ONU_COUNT frames, so the
reassembly sweep can close its open frames, and the ID is then freed. Its
loss-of-burst alarm falls with it.

Reuse of an ONU ID
~~~~~~~~~~~~~~~~~~

Ranging sends a deactivate message whenever it takes an ID from an ONU: when
the ONU is stopped or loses its bursts, when its ranging fails, when its
serial number answers a quiet window while it is in operation, and when it is
disabled. A free ID is given to a new ONU only once the message engine has
reported that ID's last deactivate, either at its first transmission or, for
one that ended without ever being sent, at its failure or refusal. Until
then the ONU that held the ID may still answer to it, because the deactivate
can wait for a pool slot for as long as the CPU keeps the pool full. The
state of the ID (free, as ONU_STATUS shows it) and ``rng_onu_down`` are not
affected. A response that would have been given the ID takes the lowest free
ID that has no deactivate waiting, or is dropped (DROPPED) when there is
none. The rule holds for every TIMEOUT, RETRY_LIMIT and ONU count.

For example, in the 16-ONU build ONU 3 loses its bursts while the pool has
no free slot. Its deactivate waits at the message engine, and the sweep frees
ID 3 between 16 and 32 frames later. A discovery response then gets ID 4 (if
that is free), and ID 3 can be given out again once the deactivate has been
sent.

A disable command sends the disable message and then a deactivate message
for the ONU's ID, unless the ID is a lost one whose deactivate has not been
reported yet. The disable is a broadcast, which the message engine can
refuse for its queue's depth, while the deactivate is never refused. A
disabled ONU that missed its disable therefore still forgets its ID,
answers the next quiet window and is sent the disable again (see the table
of known serial numbers above), so a later enable never leaves two ONUs with
one ID.

ONU states
~~~~~~~~~~

=========== ===================================================================
State       Meaning
=========== ===================================================================
free        The ONU ID is unused
discovered  A response was accepted and the ID assigned; waiting for ranging
ranging     Assign and delay messages sent; ranging grant outstanding
operation   Ranged; bursts are granted
lost        Stopped by drift, loss of burst or a response from its serial
            number; the ID is held, then freed
disabled    Disabled by command; the ID is held until it is enabled again
=========== ===================================================================

While activation is enabled, an ONU may be granted only in operation
(``rng_onu_active``), and the reassembly closes the open frames of lost and
disabled ONUs (``rng_onu_down``).

Message protocol
----------------

The message engine keeps a queue of downstream messages for every ONU and for
broadcast, fed by the CPU channel and by ranging. It sends at most one
unacknowledged message per ONU at a time, retires it when a burst header of
that ONU acknowledges it, and sends it again when no acknowledgment comes in
time. Upstream messages, discovery responses and the engine's own events go
to the CPU on ``m_cpu_*``. The ONU behaviour given below is what the engine
relies on; the testbench's ONU model follows it.

Queues
~~~~~~

A message for ONU *n* joins the tail of ONU *n*'s queue. It is refused when
the queue already holds QUEUE_DEPTH messages (the one in flight included) or
when the shared pool of 256 messages has no free slot it may take. A CPU
transfer may not take the last 16 free slots, which are kept for ranging's
messages. A ranging message is never refused for want of a slot: while no
slot is free the engine holds ``rng_msg_ready`` low, and the message waits
until an acknowledgment or a failure frees one. A broadcast from ranging is
refused only at QUEUE_DEPTH + 1 messages, and a delay or deactivate from
ranging is never refused, so that CPU messages cannot hold up activation. A
refused message from
the CPU produces a 0x83 event and counts in REFUSED; it never lowers
``s_cpu_tready``. A message from ranging (``rng_msg_*``) is accepted or
refused in the same way, with bit 0 of the event's status set. When a ranging
message that has a slot and a CPU transfer wait together, the ranging message
goes first, and the engine lowers ``s_cpu_tready`` while it stores it (six
pool writes and one queue operation, normally under 20 cycles). A ranging
message that arrives during a CPU transfer waits for the end of that
transfer. A ranging message that waits for a free slot does not hold the CPU
channel: ``s_cpu_tready`` stays high, and every CPU transfer taken meanwhile
is refused with a 0x83 event, because no slot it may take is free. The
ranging message takes the first slot that comes back.

A CPU transfer is checked before it is queued. It is discarded and counted in
CPU_BAD, with no event, when ``tlast`` is not on the seventh beat (the
transfer then ends at the beat with ``tlast``), when the header type is not
0x01, when message byte 1 (the message type) is 0, or when the ONU is neither
below the number of ONUs nor 0xFF with header bit 32 clear (a broadcast). The engine overwrites message bytes 0, 2
and 3 with the ONU ID, the sequence number and the flags; byte 1 and bytes 4
to 47 are sent as the CPU gave them. A ranging message is bytes 4 to 15 from
``rng_msg_payload`` and zeros from byte 16 on.

An equalization delay (0x42) or deactivate (0x43) from ranging does not wait
behind the ONU's other messages. It goes to the head of the queue, and a
message in flight is given up with a 0x84 event (status bit 3) and counted
in FAILED. A delay replaces any older one, and a late or stopped ONU may never
acknowledge the message ahead of it. The delay or deactivate then goes out at
the next sweep with ``restart`` set, because the ONU may or may not have
taken the message given up. It also releases a held ONU, again with
``restart`` set.

The engine tells ranging what became of each delay and deactivate it
accepted. A delay is reported at its first transmission and once more at its
end, acknowledged (with the frame syncs since its last transmission), failed
or refused. A deactivate is reported exactly once: at its first
transmission, or, when it ends without ever having been sent, at that end
(failed when an ID assignment gives it up, refused when its ONU ID is out of
range). Nothing more is reported about a deactivate once it has been sent,
since a lost ONU may never acknowledge it. Ranging keeps a lost ONU's ID
until this report, so the deactivate is on the line before the ID can be
given to another ONU, however long it waits for a pool slot.

Sequence numbers and flags
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ONU has its own 8-bit sequence number. It is 0 after ``rst_n``, each new
message of the ONU takes the current value, and the value then increments
modulo 256. A retransmission carries the same sequence number and flags as
the first transmission. An ONU reset does not change the number.

Byte 3 of a downstream message holds the flags. Bit 0 (``restart``) is set on
every transmission of the first message of an ONU after ``rst_n``, after an
ONU reset and after a held or superseded message, and clear on all others.
Bit 1 (``broadcast``) is set on broadcast messages only. The other bits are
0.

After ``rst_n`` every ONU has restarted too, because the downstream signal
was lost, and bursts granted before the reset are not parsed, so no
acknowledgment of the old sequence reaches the engine.

ONU behaviour
~~~~~~~~~~~~~

An ONU keeps the sequence number of the last message it accepted and a
``synced`` flag, which is clear after the ONU starts or restarts. Its burst
headers carry ``ack_valid`` equal to ``synced`` and ``ack`` equal to that
sequence number. A unicast message for the ONU with sequence number *s* is
taken as follows:

================================ ==============================================
Message                          ONU action
================================ ==============================================
``restart`` set, ONU not synced  Delivered; last := *s*; synced
``restart`` set, *s* = last      Duplicate, not delivered
``restart`` set, *s* /= last     Delivered; last := *s*
``restart`` clear, not synced    Ignored (from a sequence before the restart)
*s* = last + 1 (mod 256)         Delivered; last := *s*
*s* = last                       Duplicate, not delivered
any other *s*                    Protocol error
================================ ==============================================

Broadcast messages (flag bit 1 set) carry no sequence state. Which ONUs act
on one is given per message type in *Ranging messages*; the engine only
sends it.

Acknowledgment and retry
~~~~~~~~~~~~~~~~~~~~~~~~

Every burst header with a good HEC that the deframer reports is an
acknowledgment opportunity. If its ONU has a message in flight with sequence
number *s*, ``ack_valid`` is set and ``ack`` equals *s*, the message is
retired: its slot is freed, ACKED counts it, and a 0x85 event with the ONU
and *s* goes to the CPU. Any other header changes nothing. Because one
message at most is in flight and the ONU's number only moves forward, a
header can only acknowledge *s* or the number before it.

The engine sweeps the ONUs once per frame, starting at each frame sync. The
sweep of frame *k* sends an ONU's next message when none is in flight, and
the message goes out in one of the next TC frames that the framer builds
(normally frame *k* + 1 or *k* + 2). A message sent by the sweep of frame *k*
and still unacknowledged at the sweep of frame *k* + TIMEOUT is sent again
there. After RETRY_LIMIT retransmissions, the sweep that would send one more
instead gives up: the slot is freed, FAILED counts the message, and a 0x84
event with the ONU and the sequence number goes to the CPU. Since every later
sweep has a later frame, a message in flight ends (acknowledged, failed,
superseded or reset) at the latest in the (RETRY_LIMIT + 1) x TIMEOUT-th
sweep after the one that first sent it. A queued message has no such bound
while its ONU is held. An
acknowledgment that arrives in the frame in which the time-out expires may
come before or after the retransmission; either outcome is correct. In the
same way, an acknowledgment of a message that meets an ONU reset, an
assignment or a superseding ranging message for the same ONU ends the
message with either its 0x85 or its 0x84 event, never both.

An acknowledgment needs a burst header, and the engine asks the allocator for
no grants. Every ONU that is sent messages must therefore be granted a burst
at least every TIMEOUT - Teqd - 3 frames (by its own traffic, a message-slot
period or the allocator's poll period), or a delivered message fails for want
of an acknowledgment.

TIMEOUT should cover the round trip, that is Teqd plus three frames at
least, or messages are sent again before their acknowledgment could have
come back. The reset value, 8 frames, does. Correctness does not depend on
it: an early retransmission is a duplicate that the ONU drops.

After a failure the ONU is held: its queue keeps the remaining messages and
still accepts new ones up to QUEUE_DEPTH, but nothing more is sent to it
until the CPU resets it or ranging sends it an assignment, a delay or a
deactivate. A 0x84 event therefore means that the message may or
may not have been delivered, and that the sequence can no longer be trusted.

ONU reset
~~~~~~~~~

Writing an ONU ID to ONU_RESET restarts that ONU's sequence. A message in
flight is given up with a 0x84 event (status bit 1 set) and counted in
FAILED; queued messages stay queued. A given-up message that was already
staged for the framer still goes out in its TC frame. A held ONU is released, and its next
message goes out with ``restart`` set and the next sequence number. The CPU
writes ONU_RESET after a failure and whenever the ONU has restarted (left
operation and been activated again).

The sequence number is deliberately not set back to 0. The ONU's last number
is the number of the given-up message or the one before it, and so are all
acknowledgments still on the line, so the next number cannot be mistaken for
either. Had the number returned to 0, an ONU whose last number happened to be
0 would take the restart message for a duplicate and acknowledge it.

Ranging needs no write: when the engine accepts a ranging message of type
0x41 (assign ONU ID), it resets the ONU named in byte 12 of that message in
the same way, because an ONU that takes a new ID starts with no sequence
state. The ranging message that follows for that ONU (the equalization
delay) therefore goes out with ``restart`` set. The assignment also gives up
every message still queued for that ONU, oldest first, each with a 0x84
event (status bits 1 and 2 set, sequence number 0) counted in FAILED, because
those messages were meant for the ONU that held the ID before. Messages that
arrive after the 0x41 stay queued for the new ONU.

Broadcast messages
~~~~~~~~~~~~~~~~~~

A message for ONU 0xFF joins the broadcast queue, which has the same depth
limit. The sweep sends broadcast messages oldest first, one at each of its
broadcast steps (see *Messages per frame*). A broadcast message is sent once,
is never acknowledged or retried, produces no event, and carries sequence
number 0 and only the ``broadcast`` flag.

An ONU assignment (0x41) reaches the line ahead of the messages that follow
it for the ONU it names. From the moment the engine accepts the 0x41 until
the sweep has sent it, every ONU step for that ONU does nothing. The ONU's
next message then goes out at its first ONU step after the 0x41, in the same
TC frame as the 0x41 or a later one. A 0x41 that is refused holds nothing
back.

Messages per frame
~~~~~~~~~~~~~~~~~~

A message is staged for the framer when the sweep requests it, and a TC
frame carries every message that is staged when its header is built, at most
16. A sweep starts at each frame sync, or at the end of the previous sweep
when that one was still running at the sync. It makes 2 x ONU_COUNT steps,
which alternate between the broadcast queue and the ONUs:

   broadcast, ONU *s*, broadcast, ONU *s* + 1, ..., broadcast, ONU *s* - 1

with ONU numbers modulo ONU_COUNT. The start *s* is 0 at the first frame
sync after reset and moves on by one at every later sync, and a sweep takes
the *s* of the last sync before it starts. A broadcast step sends the oldest
broadcast message, if there is one. An ONU step sends the ONU's next message,
sends the message in flight again or gives it up (see *Acknowledgment and
retry*), or does nothing. The sweep pauses while 16 messages are staged or
being read.

For example, with 16 ONUs and *s* = 5, three broadcasts B1 to B3 queued, and
one message each for ONUs 6 and 9, the sweep requests B1, B2, ONU 6's
message, B3 and ONU 9's message, in that order. ONU 5's step and the
broadcast steps after B3 request nothing.

A sweep thus requests at most 2 x ONU_COUNT messages, and while the broadcast
queue holds a message no two unicast messages follow each other. A CPU that
keeps the broadcast queue full therefore takes at most every other message.
A unicast message that can be sent (at the head of its queue, with no
message in flight and the ONU neither held nor waiting for its assignment)
is requested at the first step of its ONU, with at most 4 x ONU_COUNT - 3
other messages requested in between. Since the framer takes 16 messages per
TC frame, it is requested within ONU_COUNT / 4 + 1 frame syncs (5 in the
16-ONU build, 33 at 128 ONUs), whatever the broadcast queue holds. A ranging
delay or deactivate can be sent from the moment it is accepted, unless its
ONU waits for its assignment.

Upstream messages and discovery responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The deframer forwards an upstream message (message slot with a nonzero type
in a correctable codeword, behind a good burst header) with the burst's ONU
ID. The engine sends it to the CPU as a 0x81 transfer carrying the 48 bytes
unchanged. A burst header is good when its HEC is good or corrected, its
codeword is correctable and it names the ONU of the grant. Only good headers
reach the engine and the allocator, as acknowledgments and pending flags,
and every other one counts in the deframer's BH_BAD. A burst sent in another
ONU's grant therefore never has its message delivered under the granted
ONU's ID.

The deframer drops every slot in an uncorrectable codeword and every slot
with a nonzero type behind a bad header, and counts each in its
MSG_DISCARDED register. Idle slots (type 0) are dropped without a count.
Dropped slots never reach the engine. The allocation headers and fragments
of such a burst are checked against their own records as usual, so a report
or frame can still be taken from a burst whose header was bad.

A discovery response reported by the deframer becomes a 0x82 transfer with
ONU 0xFF and these data bytes, multi-byte fields most significant byte first:
bytes 0 to 7 the serial number, 8 to 11 the random delay, 12 the rate, 13 zero,
14 and 15 the descriptor sequence number, 16 to 18 the position, and zeros.
Ranging receives the same response directly from the deframer.

The engine never slows the deframer. An upstream message whose first beat
finds the upstream buffer (16 messages) without room for it is taken and
discarded whole, and counted in UP_DROPPED; a discovery response that finds
the discovery buffer (4 responses) full is discarded and counted in
UP_DROPPED too. ``usd_msg_ready`` is always high once the engine is ready.

Events and order on the CPU channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Transfers to the CPU fall into three classes, each kept in the order in which
its transfers arose: events (0x83, 0x84, 0x85), discovery responses (0x82)
and upstream messages (0x81). Transfers never interleave. At the end of each
transfer the engine picks the next class with a waiting transfer in the
cycle order events, discovery responses, upstream messages, starting after
the class just sent, so no class waits for more than two transfers of the
others. The order between classes is otherwise free.

A refused broadcast carries ONU 0xFF and status bit 4, which tells it from a
refused message for ONU 255.

Events are never dropped. Every message that the engine accepts ends in
exactly one 0x85 or 0x84 event, except broadcast messages, and every refusal
is one 0x83 event. The event buffer holds 512 events, and each accepted
unicast message keeps one place in it until its event is written, so that
event always has room. ``s_cpu_tready`` falls while the buffer has no room for
one more refusal, which can only happen while the CPU holds ``m_cpu_tready``
low.

``s_cpu_tready`` is also low from the cycle after each transfer's last beat
until the engine has taken that transfer's request, which is one cycle when
the engine is idle. The request waits behind the operation in progress and
the operations that go first, at four cycles each: ONU resets, the queued
acknowledgments of burst headers (at most four) and an ID assignment. The
wait is therefore at most 28 cycles, and four more for every ONU_RESET write
or burst header that comes while it waits.

Header fields of transfers to the CPU:

====== ======================================= ============= ================
Type   Meaning                                 seq           status
====== ======================================= ============= ================
0x81   Upstream message, data beats as sent    0             0
0x82   Discovery response                      0             0
0x83   Refused, queue or pool full             0             bit 0: ranging;
                                                             bit 4: broadcast
0x84   Failed, retry limit, ONU reset or       message's, or bit 0: ranging;
       superseded                              0 if never    bit 1: ONU reset;
                                               sent          bit 2: never sent;
                                                             bit 3: superseded
0x85   Acknowledged                            message's     bit 0: ranging
====== ======================================= ============= ================

The data beats of 0x83, 0x84 and 0x85 are zero. The frame field is the low
32 bits of the number of the last frame sync before the event arose (for
0x81, before the message's first beat arrived).

Protocol model
~~~~~~~~~~~~~~

A Murphi model of this protocol (``model/msg.m``) runs under ``make model``.
It has sequence numbers modulo 4, a queue depth of 2, a retry limit of 2,
three messages offered per ONU, a line that holds two messages and two burst
headers per ONU in each direction and loses any of them, ONU restarts, ONU
resets after a failure or a restart, and a pool shared by the ONUs. A
time-out may fire at any moment while a message is in flight. It checks that
the ONU never meets a message that its state does not expect, that no message
is delivered twice or out of order, that an acknowledgment event is given
only for a delivered message, that every message ends acknowledged, failed
or refused (from every state such an end can be reached), and that no state
is stuck.

==================== ========================================================
Target               Size and result
==================== ========================================================
``model-msg``        One ONU, four losses, one restart: no error
``model-msg-late``   As above, time-outs only after the message or its
                     acknowledgment is gone: no failure without a loss or a
                     restart
``model-msg-pair``   Two ONUs, a pool of three slots, two messages each, one
                     loss, no restart: no error
``model-msg-zero``   ONU reset sets the sequence number to 0: a message is
                     acknowledged but never delivered, as expected
``model-msg-noflag`` No ``restart`` flag: messages fail with no loss, as
                     expected
==================== ========================================================

Writing the model settled three rules above. The sequence number survives an
ONU reset, because the model finds the false acknowledgment that a return to
0 gives. The ``restart`` flag exists because an ONU that has just taken its
ID has no sequence to follow. An ONU without an ID takes no message, and the
assignment follows every message sent before the reset on the line; without
that, a restarted ONU would take a retransmitted restart message a second time.

The model leaves out broadcast messages, the queued messages that an ID
assignment gives up, the delay or deactivate that supersedes a message in
flight (to the protocol it is an ONU reset followed by a message, which the
model does cover), the CPU channel and its order and backpressure, and the
frame timing of the sweep. The events to ranging add no state to the
protocol: they report the end that every message already meets in the model
(acknowledged, failed or refused), for ranging's delays, plus the first
transmission. The model has one source of messages, so it leaves out the
slots kept for ranging and the rule that a ranging delay is not refused for
the depth of its queue, and ranging's use of the events is covered by the
ranging testbench and the activation tests only. Two ONUs run only with one
loss and no restart, because the full size does not finish in five minutes.
Loss is bounded in every run, so a false acknowledgment by wrap-around needs
more consecutive failures than the runs allow. In the block, with numbers
modulo 256, it needs 255 consecutive failures of one ONU whose burst headers
still arrive, each followed by an ONU reset.

Register map
------------

``paddr[23:20]`` selects a unit and ``paddr[19:0]`` the byte address inside
it. Each unit's registers are listed in its own section below. An access to an
unused unit number or an unmapped address completes with PSLVERR, reads
returning 0.

====== ==============================
Unit   Block
====== ==============================
0      Global
1      Downstream queue manager
2      Downstream framer
3      LDPC encoder
4      Upstream burst aligner
5      LDPC decoder
6      Upstream deframer
7      Bandwidth allocator
8      Ranging
9      Message engine
10     AES keys
11     Statistics
====== ==============================

.. include:: regs/global.rst

.. include:: regs/dsq.rst

.. include:: regs/dsf.rst

.. include:: regs/enc.rst

.. include:: regs/usa.rst

.. include:: regs/dec.rst

.. include:: regs/usd.rst

.. include:: regs/bwa.rst

.. include:: regs/msg.rst

.. include:: regs/rng.rst

.. include:: regs/aes.rst

.. include:: regs/stat.rst

Shadow tables
-------------

Tables that the per-frame logic reads as a whole are double-banked: the
allocation table and the ONU burst profiles of the allocator, and, when its
SHADOW bit is set, the queue manager's port-ID and ONU tables. Software reads
and writes the shadow bank, then writes 1 to the unit's COMMIT register. The
commit stays pending (COMMIT bit 0 and STATUS bit 1 read 1) until the next
frame sync, where the unit checks the shadow bank and, if it passes, swaps
the banks for the frame after that sync.

The frame sync of a frame is the cycle in which the serializer takes the
word that holds byte 0 of its PSBd. A COMMIT write counts as of the cycle
after the first cycle of its APB access phase (cycle A + 1 in the register
unit's access timing). So a COMMIT whose access phase begins two or more
cycles before a frame sync takes effect at that sync, and one whose access
phase begins one cycle before it, in it or later waits for the next. A refused commit leaves both banks
as they were and sets the unit's refused status bit, which the next COMMIT
write clears. While a commit is pending, accesses to the shadow bank answer
PSLVERR. The allocator's check and status bits are in *Bandwidth allocator
registers*; the queue manager never refuses a commit (*Downstream queue
manager registers*). AES keys are not banked this way; they have their own
slots and switch rule (*Encryption*).

Where requests meet
-------------------

The table gives the outcome wherever two requests can reach one address or
resource in the same cycle or the same frame.

============================================ ===================================
Requests                                     Outcome
============================================ ===================================
Software write to a table entry that the     The datapath access goes first; the
datapath reads in the same cycle             APB access waits (PREADY low) and
                                             completes within 16 cycles
Software read of a counter that the datapath The read returns the value before or
updates in the same cycle                    after that update; no update is lost
                                             (the window is given in *Reading a
                                             counter*)
Shadow-bank commit against frame sync        A commit written before the frame
                                             sync cycle takes effect at that
                                             sync; one written in that cycle or
                                             later takes effect at the next
Key write against a switch                   Only the inactive, unlocked slot
                                             of an ONU without an armed switch
                                             can be written; a switch takes
                                             effect at the first TC frame the
                                             framer starts at or after the
                                             switch frame, and a write to an
                                             active, armed or locked slot
                                             answers PSLVERR (timing in
                                             *Encryption*)
DS_ENABLE write against a frame being        The change applies from the next
built                                        encapsulation header the framer
                                             builds; every fragment is
                                             encrypted as its own header's key
                                             field says
Queue report against the start of a map      A report taken before the cycle in
                                             which a map starts counts in that
                                             map, one taken in it or later in
                                             the next; of several reports for
                                             one allocation ID the last counts
Queue report against grants of the same      The grants of the maps after the
allocation published after its burst's map   report's own map, up to five maps,
                                             are taken off the report (*Queue
                                             reports*)
Message-pending flag against a published     The flag stays set, so the ONU gets
message slot of the same ONU                 a slot in a later map too
Quiet window asked by ranging and by         Ranging's request is taken first;
software at one map start                    the software request waits for the
                                             end of that window
Message for a full ONU queue                 Refused: the CPU receives a 0x83
                                             event; the channel never blocks
CPU transfer against the last 16 free pool   Refused with a 0x83 event; the
slots                                        slots stay for ranging's messages
Ranging delay or deactivate for a queue the  Accepted while a pool slot is
CPU has filled                               free, at the head of the queue
CPU transfer while a ranging message waits   Taken at once and refused with a
for a pool slot                              0x83 event; the ranging message
                                             gets the next free slot
Discovery response against a free ID whose   The ID is skipped until the
deactivate waits                             deactivate is reported; the
                                             response takes another free ID
Quiet window acknowledgment against the      Those sub-windows are measured
later sub-windows of the window before       from their own window's start
Offset of a ranging burst against the        Either order: an offset that
acknowledgment of the delay                  comes first is judged by the rule
                                             for unacknowledged delays
Delay retransmission against the ranging     The offset is used only when the
grant                                        grant was asked for RANGE_DELAY
                                             frame syncs after the last
                                             transmission; otherwise the grant
                                             is asked for again
Response of a known serial number against    The assign message is sent again
its ID's ranging                             and ranging goes on; the delay
                                             given up by the assignment is
                                             sent again
Acknowledgment against an ONU reset,         Exactly one event: 0x85 if the
assignment or superseding ranging message    acknowledgment is taken first,
of the same ONU                              otherwise 0x84; a reset written in
                                             the same cycle as the header may
                                             give either
Two frames of one port ID from the fabric    Leave the line in arrival order
Commit that moves an allocation ID to        Allowed at any commit. Lanes of
another ONU against lost lanes of its old    the old owner's grant that were
owner still being counted                    lost raise the ID's loss count
                                             before its first grant of the new
                                             owner is parsed, so a frame that
                                             lost a fragment leaves errored
============================================ ===================================
