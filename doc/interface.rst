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
* In every 256-bit or 64-bit data bus, byte *k* of the bus is bits
  ``[8k+7:8k]`` (byte 0 in the least significant lane), as in AXI4-Stream.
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
* a new first fragment arrived for its port ID while it was open (the open
  frame leaves errored, and the new one starts);
* a fragment would take it past 9,600 bytes (the open frame leaves errored and
  the fragment is discarded);
* the background sweep closed it, because it stayed open longer than the
  age limit (a deframer register, in frames, 0 turning the check off) or its
  ONU was marked lost or disabled.

An allocation's loss count rises at the end of any allocation that lost or
skipped payload, or touched an uncorrectable codeword, and for every
allocation of a missing or late burst or of a dropped codeword. An
encapsulation header is bad when its HEC cannot be corrected, its length is
over 9,600, its padded fragment does not fit the rest of the allocation, or
a fragment without ``last`` has a length that is not a multiple of 8. A bad
header costs the rest of its allocation, counted as skipped bytes of that
allocation ID.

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
codeword early with a word of zero samples and sends no more of the burst,
and one cut at a codeword boundary ends with an empty token marked last and
missing.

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
39:32 status  Reserved, 0
31:0  frame   Block to CPU: downstream frame counter, low 32 bits
===== ======= =================================================================

Reset and initialization
------------------------

``rst_n`` resets the whole block, configuration included; there is a single
clock domain, so there is no partial reset. After the release of ``rst_n``
every unit clears the tables it keeps in RAM. The block is ready at most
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
13      reserved     0
12:0    hec
======= ============ ==========================================================

Message partition. A downstream message is 48 bytes: byte 0 ONU ID (0xFF for
all ONUs), byte 1 type, byte 2 sequence number, byte 3 flags, bytes 4 to 47
payload. Type 0 is an idle message, which is never sent downstream.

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
zeros. It uses the discovery delimiter and is scrambled with the quiet
window's start unit.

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

.. include:: regs/usa.rst

.. include:: regs/dec.rst

.. include:: regs/usd.rst

.. include:: regs/bwa.rst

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
Shadow-bank commit against frame sync        A commit written before the frame
                                             sync cycle takes effect at that
                                             sync; one written in that cycle or
                                             later takes effect at the next
Key write against a switch                   Only the inactive, unlocked slot
                                             can be written; the switch frame
                                             number arms when written, and a
                                             write to an active or locked slot
                                             answers PSLVERR
Message for a full ONU queue                 Refused: the CPU receives a 0x83
                                             event; the channel never blocks
Two frames of one port ID from the fabric    Leave the line in arrival order
============================================ ===================================
