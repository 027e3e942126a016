Downstream framer
=================

The framer has two halves that sit on either side of the AES unit and the LDPC
encoder. ``cw_dsf_build`` turns the frame stream, the map and the downstream
messages into the TC frame, 20,612 words of 32 bytes. ``cw_dsf_phy`` takes the
coded stream back from the encoder, puts the PSBd in front of each frame,
scrambles and packs everything into 160-bit serializer words.
``cw_dsf_regs`` holds the unit's registers (see *Downstream framer registers*
in the interface specification). The top connects the three.

The formats are those of *Downstream line format* in the *Clearwater-OLT
interface specification*, and the streams are those of *Internal interfaces*
in the architecture document. This page gives how the unit is built and the
rules it follows where those documents leave a choice.

Builder
-------

Everything in a TC frame is 8-byte aligned, so we work in 8-byte lanes. The
frame has 82,448 of them. The issue stage walks through a frame item by item
and sends one *chunk* per cycle, which is at most four lanes taken from one
place:

================== ============================================================
Chunk              Contents
================== ============================================================
TC header          One lane; the HEC is added in the next stage
Map                Up to four structures, read from the map buffer
Message            Four lanes (bytes 0 to 31) or two lanes (bytes 32 to 47)
Encapsulation      One lane, or a whole idle item of up to four lanes
Payload            The lanes of one ``dsq_ds`` beat that belong to the item,
                   starting at any lane of the beat
================== ============================================================

The format stage adds HECs, puts 8-byte structures into line order (first byte
in bus byte 0), rotates a beat that resumes at lane 1 to 3 down to lane 0,
zeroes the padding of a frame's last lane and clears unused lanes. The lane
packer (``cw_dsf_pack``) then keeps up to three left-over lanes and writes a
32-byte word whenever it has four. The TC frame is a whole number of words, so the packer
is empty at every frame end, and the checker asserts this.

The issue stage only sends a chunk when the output FIFO (four words) has room
for every chunk in flight, since each chunk makes at most one word. Nothing
after the issue stage can stall, so the map buffer read needs no skid buffer.
A 64-byte frame costs three cycles (header and two beats) for 72 bytes, and
the encoder needs only about 14.7 TC bytes per cycle, so the builder is
throttled by ``dsf_tc_ready`` and not by its own rate.

A frame starts when the previous one has been issued and its map is complete
in the map buffer. The header then samples ``msg_ds_count`` and
``aes_key_slot``, and the builder takes exactly that many messages afterwards.

Map buffer
~~~~~~~~~~

The buffer holds two maps of up to ``2 x ALLOC_COUNT`` structures. It has one
1R1W RAM per lane, ``ALLOC_COUNT`` deep: structure *i* of a map goes to bank
*i* mod 4, so a word of four structures is read in one cycle. The allocator
fills one half while the builder reads the other. A half is freed when its
last word has been read, or at the header of a frame whose map is empty.
Structures are forwarded exactly as received, with their HEC.

Payload partition
~~~~~~~~~~~~~~~~~

At every item boundary the builder looks at the lanes left in the TC frame
and picks the first rule that applies:

#. One lane left (fewer than 16 bytes, and everything is 8-byte aligned): an
   idle header with length 0. This happens whatever the backlog.
#. A frame was cut at the end of the previous TC frame: its continuation, with
   ``first`` clear.
#. ``dsq_ds_valid`` is high: the offered frame, with ``first`` set.
#. ``dsq_backlog`` is low: an idle item of four lanes (header and 24 filler
   bytes), or of all the lanes left if there are fewer than four.
#. Otherwise the builder waits for the queue manager.

So idle is inserted only at an item boundary, in a cycle where no frame is
offered and ``dsq_backlog`` is low, plus the single lane at the very end.
While ``dsq_backlog`` is high the builder waits, even if the encoder runs dry.

A frame that does not fit with at least two lanes left is cut to fill the
partition exactly: the first fragment carries ``8 x (lanes left - 1)`` bytes
and ``last`` clear. For example, with 40 lanes left a 1,500-byte frame sends
312 bytes now and 1,188 bytes as the first item of the next payload partition.
A payload partition always holds a whole maximum frame, so a frame is cut at
most once. The cut falls on a lane, not a beat, so the builder keeps the
beat on the frame stream (``dsq_ds_ready`` low) and resumes at the next lane.

Idle filler bytes and the padding after a frame's last byte are zero. Bytes of
a frame's last beat past ``dsq_ds_length`` are ignored. Framing follows
``dsq_ds_length``; the checker asserts that ``dsq_ds_last`` agrees with it.

Encryption marking
~~~~~~~~~~~~~~~~~~

With ``dsf_crypt_enable`` low every key field is 00 and nothing is marked.
With it high, a frame whose ``dsq_ds_crypt`` is set gets the key field
``1s``, where *s* is bit *onu* of the ``aes_key_slot`` vector sampled at this
TC frame's header. A continuation fragment therefore uses the slot of the TC
frame that carries it. ``dsf_tc_crypt`` marks every payload lane of such a
frame, the partly filled last lane included, and never a header lane. For each
16-byte block, ``dsf_tc_onu`` and ``dsf_tc_key`` give the ONU and slot of the
marked lanes in it, and are 0 where the block has no marked lane.
``dsf_crypt_enable`` is read when a header is built, and the fragment's
payload lanes are marked from that same value, so a change applies from the
next header and never splits a fragment.

Messages
~~~~~~~~

The message stream ``msg_ds_*`` carries one 48-byte message in two beats of
the 256-bit bus: bytes 0 to 31, then bytes 32 to 47 in bus bytes 0 to 15.
``msg_ds_count`` (8 bits) is the number of whole messages ready, and it is
read when the TC header is built. The top adds the message that waits in
its skid buffer in front of the framer, so the count is at most 16.

PHY stage
---------

The PHY stage has three steps: scramble, gearbox and output FIFO.

Each coded word is scrambled as it is taken. The LFSR advances by 256 or 128
bits in one step (a full word or a codeword's 16-byte last word), and it is
loaded with ``{frame, 7'h7f}`` on a frame's first word. The keystream for a
whole word is an XOR network over the 58 register bits. The same step also
builds the 34-byte PSBd from ``enc_frame`` and the PON_ID and PROFILE
registers.

The gearbox holds up to 52 bytes. In each cycle it writes a 20-byte word to
the FIFO if it has one and the FIFO has room, and it takes a new piece at the
byte after its contents if at most 20 bytes remain after that write. The pieces
are, in order: the PSBd as 32 and 2 bytes ahead of a frame's first coded word,
then the coded words of 32 or 16 bytes. Frames are 781,250 bytes, an odd
multiple of 10, so they start at byte 0 and byte 10 of a word in turn without
any special handling. A marker follows the PSBd's first byte through the
gearbox and sets a flag on its word, and ``dsf_sync`` pulses when that word
is taken by the serializer. ``dsf_sync_frame`` is valid in that cycle.

The output FIFO has 256 words of 161 bits in a 1R1W RAM. ``ser_valid`` stays
low after reset until the FIFO holds ``START_WORDS`` (128) words. From then on
it is high whenever the FIFO has a word, and a cycle with ``ser_ready`` high
and no word sets the sticky underrun flag. An encoder at one codeword per
124 cycles delivers a frame in 44,888 cycles against the line's 45,000, in
bursts, and the serializer may stop for up to 64 cycles and then take a
word on every cycle for a long run. Both are covered by starting half full.
As a one-off run on modified copies, outside make, a threshold of 64 words
still passed the paced-source, bursty-ready test and 32 did not.

``enc_cw_last`` and ``enc_frame_last`` are not used, because ``enc_bytes`` and
``enc_frame_first`` already mark the word boundaries.

Reset
-----

``rst_n`` clears the whole unit. The frame counter starts again at 0, both map
buffer halves are empty, so the allocator must start again with map 0, and
PON_ID and PROFILE return to 0. ``ser_valid`` stays low until the FIFO is
filled again.

Parameters
----------

============ ======= ===========================================================
Parameter    Default Meaning
============ ======= ===========================================================
ONU_COUNT    128     Width of ``aes_key_slot``
ALLOC_COUNT  1024    Map capacity is twice this, at most 4,096 structures
FIFO_DEPTH   256     PHY output FIFO words
START_WORDS  128     PHY output FIFO level before the first ``ser_valid``
============ ======= ===========================================================

Verification
------------

``make test-dsf`` runs two testbenches under the simulator and once more under
Verilator. ``target-dsf`` runs the same with 8 to 12 frames each.

``tb_dsf_build`` offers random frames (64 to 9,600 bytes, random port IDs,
ONUs and encryption flags) in bursts with valid gaps, sometimes followed by a
quiet spell with ``dsq_backlog`` low. It also sends random maps of 0 to
``2 x ALLOC_COUNT`` structures and random messages, and holds ``dsf_tc_ready``
low a quarter of the time. Its scoreboard rebuilds each TC frame from what was
offered and checks the header, map, messages, every encapsulation header
and HEC, payload and padding, fragments across frames, the end filler, the
encryption sideband and the idle rule above. An idle item is accepted only
if the source had a cycle with neither a frame offered nor backlog between the
previous frame and the next one. Random traffic almost never leaves exactly
one lane at the end of a frame, so one directed run (``+end_fill``) uses empty
maps, no messages and a constant backlog, and sizes the last frame of each TC
frame to leave one lane, which must become the idle end filler. Two more runs
of the same kind (``+end_lanes=2`` and ``+end_lanes=3``) leave two and three
lanes, so the next frame must be cut after one or two payload lanes (8 or 16
bytes) in every TC frame and resume in the next one. Maps of exactly
``2 x ALLOC_COUNT`` structures are also rare in random traffic, so two runs
(``+full_maps``, at the default and the smallest build) send only maps of
that size.

``tb_dsf_phy`` sends coded frames with random bytes, either with random gaps or
paced at one codeword per 124 cycles, against a regular 625-in-720 ready
pattern or a bursty one with gaps of 1 to 64 cycles. It checks the PSBd fields
and HECs, descrambles with its own byte-wise scrambler, compares every byte,
and checks frame lengths, the byte 0 and byte 10 starts, ``dsf_sync`` and the
registers. It also checks that ``ser_valid`` never drops while ``ser_ready``
is high.

Full-length frames only ever start at byte 0 or byte 10 of a word, so one
directed run (``+short_frames``) sends frames of one to three codewords of one
to eight words each. The PHY stage frames by ``enc_frame_first`` alone, so it
handles them like any other frame, and their starts fall at every even byte of
a word (odd ones cannot occur, since every piece has an even length). The
serializer takes a word every other cycle in this run, which keeps the output
FIFO full and often leaves the gearbox holding exactly 20 bytes when a PSBd
arrives. Its marker then has to wait for one word before it reaches the word
that is flagged. The run fails unless every even start byte and a PSBd at
gearbox byte 20 were seen. ``dsf_sync_frame`` is not checked in this run,
because a short frame leaves the line after the next one has already entered
the gearbox. One run of each testbench resets the unit in mid-traffic and starts
again in the first cycle after the reset. The PHY testbench finally starves
the unit on purpose, with the valid assertion switched off, to see the
underrun flag set and clear.

The builder testbench also changes ``aes_key_slot`` in two ways. It changes
it in the middle of every TC frame, which must only show in the next frame,
and before some frames it holds back the map's last beat until the previous
frame is out and changes it then, which also makes the builder wait for a
late map.

Not covered yet: a change of ``dsf_crypt_enable`` during a run (each run holds
it constant, and the AES unit's register test does not drive the builder) and maps over the capacity, which are only asserted against. The
scoreboard checks that ``msg_count`` does not exceed the messages offered, but
not that it equals ``msg_ds_count`` in the cycle the header was built.

The bound checker ``cw_dsf_checker.sv`` asserts the stream rules on
``dsf_tc``, ``enc`` and ``ser``, ``ser_valid`` whenever ``ser_ready`` is high
after the first word, map length, the ``dsq_ds_last`` rule, TC frame length,
an empty lane packer at frame end, the gearbox bound and that a PSBd never
enters the gearbox while the previous one is still marked there.
