Clearwater-OLT architecture
===========================

Clearwater-OLT is the channel termination behind one 50G TDM-PON port. Going
down, it queues Ethernet frames from the switch fabric, schedules them, builds
125 us frames, encrypts, LDPC-encodes and scrambles them, and hands 160-bit
words to the serializer. Going up, it finds bursts in the receiver's samples,
descrambles and decodes them, parses and decrypts them, reassembles the frames
and returns them to the fabric. The bandwidth allocator, ranging, the message
engine and the register and statistics logic sit between the two directions.

Everything runs on ``clk`` at 360 MHz, so a frame is exactly 45,000 cycles and
there is no clock crossing inside the block. The formats on the ports and the
line are in the *Clearwater-OLT interface specification*; this document covers
how the block is built.

Block diagram
-------------

::

   fabric AXIS 256 -> dsq -> dsf build -> aes (ds) -> enc -> dsf phy -> serializer 160
                               ^ map        ^ messages
                              bwa <------- rng <------------+
                               | descriptors, records       | offsets, serial numbers
   receiver 160x4 -> usa -----+--> dec -> usd (parse, aes us, reassembly) -> fabric AXIS 256
                     ^ window commands          | reports, messages
   CPU AXIS 64 <--------------------------------- msg
   APB4 -> reg (decode, counters, alarms, shadow banks) -> every unit's config port

Units
-----

======================== ========= =============================================
Unit                     Prefix    Job
======================== ========= =============================================
Downstream queue manager cw_dsq    Port-ID queues in a shared cell buffer,
                                   tail drop, hierarchical scheduler
Downstream framer        cw_dsf    TC frame build; after the encoder, PSBd,
                                   scrambler and 256-to-160 gearbox
LDPC encoder             cw_enc    Systematic QC-LDPC encoding
Upstream burst aligner   cw_usa    Windows, delimiter search, descrambling,
                                   codeword cutting, late and missing bursts
LDPC decoder             cw_dec    Layered normalized min-sum
Upstream deframer        cw_usd    Headers, reports, reassembly
Bandwidth allocator      cw_bwa    One map per frame
Ranging and activation   cw_rng    Discovery, round trip, equalization, drift
Message engine           cw_msg    Downstream queues with retry, upstream capture
AES-CTR                  cw_aes    Two pipelines down, one up, key slots
Registers and statistics cw_reg    APB4, counters, alarms, shadow commit
======================== ========= =============================================

The top is ``cw_olt``. Shared modules live in ``rtl/common``: the RAM wrappers
``cw_ram_sp`` (one port) and ``cw_ram_1r1w``, the FIFOs ``cw_fifo`` (flops)
and ``cw_fifo_ram``, the register slice ``cw_pipe``, ``cw_rst_sync`` and the
HEC modules ``cw_hec_gen`` and ``cw_hec_check``. Numbers live in
``rtl/include/cw_params.vh``, structure fields in ``cw_formats.vh``, and the
code tables in the generated ``cw_ldpc_table.vh``.

Parameters
----------

============= ========= ================================================
Parameter     Default   Builds
============= ========= ================================================
ONU_COUNT     128       16, 256
ALLOC_COUNT   1024      128, 2048
PORT_COUNT    4096
DEC_P         8         2 and 4 (10 Gb/s upstream, load below)
DSQ_CELLS     8192      1024 (64 KiB, layout build)
USR_CELLS     65536     1024 (64 KiB, layout build)
============= ========= ================================================

At 10 Gb/s a full codeword arrives every 622 cycles (72 per frame), and the
P = 2 and P = 4 builds decode such codewords back to back at 1e-2 hard and
2.1e-2 soft without a forced stop (``make dec-p2-hard-2000``,
``dec-p2-soft-2000``, ``dec-load-p4-hard-10`` and ``dec-load-p4-soft-10``).
That is also the densest pace measured without a forced stop at P = 2, while
P = 4 takes full codewords as close as 327 cycles apart (137 per frame,
``dec-load-p4-hard-19``). The spacing must hold over every few consecutive
codewords, not only over a frame, because the decoder buffers only four. An
iteration costs the engine as much for a shortened codeword as for a full
one, so denser arrivals, such as back-to-back bursts of shortened codewords,
end codewords by forced stops (over half of them at 566 cycles and P = 2,
``dec-load-p2-hard-11``). Those left with a nonzero syndrome are lost and
counted in LOST. For example, 64 one-codeword bursts of about 1,700 coded
bytes packed into three quarters of a frame arrive about 520 cycles apart,
faster than P = 2 decodes them (a steady stream 518 cycles apart forced
1,816 of 2,000 codewords, ``dec-load-p2-hard-12``). The allocator does not
limit this, so software that builds the allocation table for a P = 2 or
P = 4 build must keep the spacing. Mixed lengths back to back at 10 Gb/s and
P = 2 also dropped one codeword in 2,000 (``dec-load-p2-mixed``). The *LDPC
decoder* document gives all the runs.

Cells are 64 bytes. ``DSQ_CELLS`` of 8,192 is the 512 KiB queue buffer.
``USR_CELLS`` of 65,536 is a 4 MiB reassembly buffer: it holds one open frame
of the average random mix (about 3.2 KB) on each of 1,024 allocation IDs
plus egress. It does not guarantee that no frame is dropped when every
allocation ID leaves a maximum frame open; those drops are counted.

Downstream path
---------------

The queue manager stores fabric frames in 64-byte cells of a one-port
512-bit RAM. Even cycles are write slots and odd cycles read slots, so each
direction gets 92 Gb/s. A frame is accepted or dropped at its first beat: its
port ID's byte count must be under its threshold and the free cells above a
reserve of one maximum frame. The scheduler serves backlogged ONUs by deficit
weighted round robin, the highest backlogged class of that ONU by strict
priority, and that class's port IDs by deficit round robin. Each level keeps a
ring of backlogged members, so no decision searches a table.

The framer builds TC frame *N* as soon as frame *N-1* is built and map *N* is
complete. It runs ahead of the line by the depth of the buffers behind it, so
the serializer never waits for a frame boundary. The encoder appends parity to
every 57 (or, for the last codeword, 35) words, and the PHY stage inserts the
PSBd, scrambles and packs bytes into 160-bit words. Frame sync is the cycle in
which the PSBd of a frame leaves, and every time base in the block counts from
the first one.

Upstream path
-------------

The allocator's descriptors tell the aligner every expected burst in
line-time order. The aligner opens a receiver window a preamble margin ahead
of each, finds the delimiter, descrambles and cuts the coded bytes into
codewords. A missing or late burst still produces a token with its sequence
number, so the decoder and deframer stay in step with the map. The decoder
buffers four codewords ahead of an engine that holds two and returns results
in arrival order. The deframer matches every codeword's tag to the allocation
records, parses headers, sends queue reports to the allocator and reassembles
frames per port ID in a shared cell buffer.

Flow control and errors
-----------------------

=============================== ============== ================================
Interface                       Flow control   Overload or error
=============================== ============== ================================
Fabric to queue manager         TREADY         Frame dropped at its first beat
                                               by threshold, counted
Framer to serializer            ready/valid    Never underruns once started
Receiver to decoder input       none           Forced stop frees a slot; a
                                               codeword with no slot becomes a
                                               dropped item, counted
Decoder to deframer to fabric   ready/valid    The decoder engine pauses when
                                               its output buffer is full
Reassembly to fabric            TREADY         Buffer full drops the arriving
                                               frame, counted per port ID
CPU to message engine           TREADY         A full queue refuses with an
                                               event
=============================== ============== ================================

Frames leave once and in order per port ID, or leave marked errored, or are
counted. Codewords leave the decoder in arrival order with their tags. Every
drop has a counter.

Reset and initialization
------------------------

``rst_n`` is synchronized inside the block and resets everything,
configuration included. There is one clock domain, so there is no partial
reset. After release each unit clears the state it keeps in RAM and then
raises its ``init_done``. Tables with a free list use a watermark (cells above
it have never been used), so the largest table that must be written entry by
entry is the 4,096-entry port-ID state, and the block is ready within 8,320
cycles. Until every unit is ready the top holds ``s_ds_tready``,
``s_cpu_tready``, ``ser_valid``, ``m_us_tvalid``, ``m_cpu_tvalid`` and
``win_valid`` low and ignores ``rx_valid``, and APB answers PSLVERR except for
a read of the status register.

Internal interfaces
-------------------

Every stream below uses ready/valid unless it says otherwise. Multi-bit
sideband fields are valid with ``valid``. Field packings are in
``cw_formats.vh``.

Frame stream, queue manager to framer (``dsq_ds_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Whole frames, one after another. The framer may hold ``ready`` low at any
point, including inside a frame, which is how it fragments a frame across TC
frames.

============== ===== ==========================================================
Signal         Width Meaning
============== ===== ==========================================================
dsq_ds_valid   1
dsq_ds_ready   1
dsq_ds_data    256   Frame bytes, byte 0 of the frame in byte 0 of its first beat
dsq_ds_last    1     Last beat of the frame
dsq_ds_port    12    Port ID, constant over the frame
dsq_ds_length  14    Frame length in bytes, constant over the frame
dsq_ds_onu     8     ONU of the port ID
dsq_ds_crypt   1     The port ID is marked for encryption
dsq_backlog    1     Level, not qualified by valid: some queue holds a frame
                     that has not been fully sent on this stream, and the
                     scheduler is not held
============== ===== ==========================================================

TC stream, framer to AES to encoder (``tc_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TC frame, 20,612 words per frame, in order. The encoder cuts a codeword
after 57 words or at ``tc_last`` and needs at least 9 words per codeword; the
real sizes are 57 and 35.

================ ===== ========================================================
Signal           Width Meaning
================ ===== ========================================================
\*_tc_valid      1
\*_tc_ready      1
\*_tc_data       256   TC frame bytes
\*_tc_first      1     First word of a TC frame
\*_tc_last       1     Last word of a TC frame
\*_tc_frame      51    Frame counter of this TC frame
\*_tc_crypt      4     Per 8-byte lane: the lane holds encrypted payload
\*_tc_onu        16    Per 16-byte block (bits 7:0 block 0): ONU of the payload
\*_tc_key        2     Per 16-byte block: key slot of the payload
================ ===== ========================================================

The framer drives ``dsf_tc_*``; the AES unit drives ``aes_tc_*`` to the
encoder with the same rules but without the crypt, ONU and key sideband,
which the encoder does not use. The framer also reports the frame counter of
the next TC frame it will start (``dsf_build_frame``, 51 bits), so that the
AES unit switches key slots exactly at a frame boundary.

Coded stream, encoder to framer PHY (``enc_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each codeword is its information words unchanged followed by 336 parity bytes
(10 full words and one with 16 bytes): 68 words for a full codeword, 46 for
the shortened one.

================ ===== ========================================================
Signal           Width Meaning
================ ===== ========================================================
enc_valid        1
enc_ready        1
enc_data         256
enc_bytes        6     Valid bytes, from byte 0: 32, or 16 on a codeword's
                       last word
enc_cw_last      1     Last word of a codeword
enc_frame_first  1     First word of a frame
enc_frame_last   1     Last word of a frame
enc_frame        51    Frame counter
================ ===== ========================================================

Map stream, allocator to framer (``bwa_map_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Maps in frame order, one per frame, starting with map 0 after
initialization. The allocator builds map *N+1* after the frame sync of frame
*N*. The framer keeps two maps: it accepts a new map while it is still reading
the previous one, and starts TC frame *N* only when map *N* is complete.

============= ===== ===========================================================
Signal        Width Meaning
============= ===== ===========================================================
bwa_map_valid 1
bwa_map_ready 1
bwa_map_data  64    One allocation structure, HEC included
bwa_map_last  1     Last beat of the map
bwa_map_empty 1     With last: the map is empty and this beat carries nothing
============= ===== ===========================================================

Messages, message engine to framer (``msg_ds_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A 48-byte message is two beats: bytes 0 to 31, then bytes 32 to 47 in bus
bytes 0 to 15. ``msg_ds_count`` is sampled when the TC header is built, and
exactly that many messages are taken into that frame.

Frame sync (``dsf_sync``)
~~~~~~~~~~~~~~~~~~~~~~~~~

``dsf_sync`` is a one-cycle pulse in the cycle in which the first PSBd byte of
a frame is handed to the serializer, with ``dsf_sync_frame`` (51 bits) the
number of that frame. Every time base in the block derives from it.

Burst descriptors, allocator to aligner (``bwa_desc_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One descriptor per expected burst or quiet sub-window, in line-time order,
``CW_DESC_W`` bits packed as ``{seq, frame, start, length, onu, rate, msg,
kind}``.

========== ===== ==============================================================
Field      Width Meaning
========== ===== ==============================================================
seq        16    Sequence number, +1 per descriptor
frame      16    Upstream frame number
start      17    Data or ranging burst: unit of the first FEC data bit; quiet
                 sub-window: first unit
length     20    Burst: coded length L in bytes; quiet sub-window: units
onu        8     ONU ID (0xFF for a quiet sub-window)
rate       1     0 for 10 Gb/s, 1 for 25 Gb/s
msg        1     The burst has a message slot
kind       2     0 data burst, 1 quiet sub-window, 2 ranging burst
========== ===== ==============================================================

Allocation records, allocator to deframer (``bwa_rec_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every data or ranging descriptor, one burst record followed by one record
per allocation, ``CW_REC_W`` bits packed as ``{seq, size, alloc, onu, msg,
last, kind}``. Quiet sub-windows have no records.

========== ===== ==============================================================
Field      Width Meaning
========== ===== ==============================================================
seq        16    Sequence number of the descriptor
size       17    Burst record: information bytes / 8 without pad; allocation
                 record: payload words of 8 bytes
alloc      12    Allocation ID (allocation record)
onu        8     ONU ID
msg        1     Burst record: the burst has a message slot
last       1     Last record of the burst
kind       1     0 burst record, 1 allocation record
========== ===== ==============================================================

Both FIFOs hold five maximum maps plus slack, because with Teqd of three
frames and maps at their cap about 4.6 maps can be live at once. A map has at
most eight fixed bursts and one dynamic burst per ONU, one ranging burst, one
quiet sub-window per gap between fixed bursts and 2 x ALLOC_COUNT allocation
structures, so the descriptor FIFO holds 5 x (17 x ONU_COUNT + 2) + 64
entries and the record FIFO 5 x (2 x ALLOC_COUNT + 9 x ONU_COUNT + 1) + 64.

Codeword stream, aligner to decoder (``usa_cw_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Valid only: the decoder must take a word in every cycle it is offered.

============== ===== ==========================================================
Signal         Width Meaning
============== ===== ==========================================================
usa_cw_valid   1
usa_cw_data    640   160 descrambled samples, sample 0 earliest
usa_cw_count   8     Valid samples in this word, 1 to 160; 0 in the closing
                     word (``eop`` without ``sop``) that ends a codeword cut
                     by an early close; in an empty token 0 or the codewords
                     it stands for (see below)
usa_cw_sop     1     First word of a codeword
usa_cw_eop     1     Last word of a codeword
usa_cw_tag     56    Tag, valid with sop
============== ===== ==========================================================

Samples arrive in line order: the present information bits, the pad bits,
then the 2,688 parity bits. A full codeword is exactly 108 words. An empty
token is a single word with sop, eop and the tag's ``empty`` bit set. There are
two kinds:

* A burst token (missing or late burst, count 0) stands for the whole burst.
  Its tag has ``first`` and ``last`` set.
* A rest token (count *r*, 1 to 255) follows a window closed early and stands
  for the *r* codewords of the burst that never started. Its tag is the
  burst's, with ``first`` clear, ``last`` set, status missing, ``offset`` 0
  and ``info_len`` that of the burst's last codeword.

Tag fields (``CW_TAG_*``): ``seq`` (16), ``onu`` (8), ``first`` and ``last``
codeword of the burst, ``empty``, ``info_len`` (11, information bytes of this
codeword including pad, 8 to 1,824), ``status`` (2: normal, late, missing,
discovery) and ``offset`` (16, signed arrival offset in bits).

Decoded stream, decoder to deframer (``dec_out_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Codewords and empty tokens in arrival order, information bytes only.

================ ===== ========================================================
Signal           Width Meaning
================ ===== ========================================================
dec_out_valid    1
dec_out_ready    1
dec_out_data     256   Information bytes, byte 0 first
dec_out_bytes    6     Valid bytes in this word (0 in an empty token)
dec_out_sop      1
dec_out_eop      1
dec_out_tag      56    The input tag
dec_out_result   22    ``iterations`` (4), ``corrected`` (15), ``ok``,
                       ``forced``, ``dropped``
================ ===== ========================================================

The tag and result are constant over all words of a codeword. ``corrected``
counts the information bits, pad included, whose decoded value differs from
the received hard decision. Three other items leave as one word with 0 bytes:

============== ================================================================
Item           Tag and result
============== ================================================================
Burst token    The input tag, result zero
Rest token     One word per codeword it stands for, in order: the input tag
               with ``info_len`` 1,824 and ``last`` clear, and the input tag
               unchanged on the last word; result zero
Dropped item   Stands for a run of arrivals that were not decoded (at most
               one codeword at a full input buffer, any number at a full
               order queue). Tag: the newest arrival's, with ``offset``
               holding the sequence number of the oldest arrival of the run.
               Result: ``dropped`` set, and ``corrected`` the number of
               codewords of the newest arrival's burst in the run (a codeword
               counts 1, a rest token *r*, a burst token 1, a discovery
               response 0), and ``iterations`` the number of burst tokens in
               the whole run, saturating at 15
============== ================================================================

The decoder's arrival order queue holds 32 items, a rest token being one.
Where a run starts depends on when items leave the decoder, so a test checks
a dropped item against the arrivals it names and does not predict the run.
The deframer takes every item with ``dropped`` set as a dropped item, whatever
its status. The burst-token count keeps the status of missing and late bursts
that merge into a run: the deframer counts each of them in BURSTS and BH_BAD,
as it would count the token itself. For example, a run of the burst tokens
of bursts 33, 34 and 35 and the two codewords of burst 36 leaves as one item
with *F* = 33, *S* = 36, ``corrected`` 2 and ``iterations`` 3.

The deframer skips a dropped item's records from the oldest sequence number
*F* to the newest *S*, compared modulo 2^16. Every burst record from *F* up
to but not including *S* that has not been used yet loses its remaining
lanes: the rest of the burst being walked, or the whole burst. Burst *S* then
loses ``corrected`` x 228 lanes from its current lane (0 if it has not
started), because every codeword of a burst but the last is full, and the
next codeword of *S* goes on from there. If the tag has ``last`` set, burst
*S* loses its remaining lanes instead, and if *S* has no records (a quiet
sub-window) nothing more is skipped. Every allocation that loses lanes this
way counts as lost, and the frames it touched leave errored. A run spans far
fewer than 2^15 sequence numbers, because the records of at most five maps
are outstanding.

For example, with burst 7 of three codewords being walked, codeword 2 of 7
dropped at a full input buffer leaves as an item with *F* = *S* = 7,
``corrected`` 1 and ``last`` clear: burst 7 loses lanes 228 to 455 and
codeword 3 is decoded into lanes 456 on. A run from the burst token of burst
10 to the first codeword of burst 11 loses all of burst 10 and the first 228
lanes of burst 11.

Reports, deframer to allocator (``usd_rpt_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``usd_rpt_valid``, ``usd_rpt_ready``, ``usd_rpt_alloc`` (12),
``usd_rpt_words`` (24) and ``usd_rpt_seq`` (16), the sequence number of the
descriptor of the burst that carried the report, from the codeword's tag.
Reports from uncorrectable codewords are not sent.

Control-plane interfaces
~~~~~~~~~~~~~~~~~~~~~~~~

Ranging, the message engine, the allocator and the deframer meet on the
signals below. A request held until its acknowledgment is a level that may
only fall in the cycle after the acknowledgment pulse.

========================= ===== ===============================================
Signal                    Width Meaning
========================= ===== ===============================================
rng_quiet_req             1     Ranging asks for a quiet window, held until
                                ``bwa_quiet_ack``
rng_quiet_units           18    Window length in units, limited by the
                                allocator (*Quiet windows* in the *Bandwidth
                                allocator* unit document)
rng_quiet_rate            1     Rate of the window's sub-windows (1 for
                                25 Gb/s), stable while the request is up
bwa_quiet_ack             1     Pulse: the window's first sub-window is
                                placed, in the map being built; for every
                                window, ranging's or software's
bwa_quiet_frame           16    With ack: upstream frame of that sub-window
bwa_quiet_start           17    With ack: that sub-window's first unit, the
                                window's first unit
rng_range_req             1     Ranging asks for a ranging burst, held until
                                ``bwa_range_ack``
rng_range_onu             8     ONU of the ranging burst
rng_range_rate            1     Rate of the ranging burst, from the ONU's
                                discovery response (1 for 25 Gb/s)
bwa_range_ack             1     Pulse: the ranging burst is placed, or eight
                                maps had no room for it
rng_onu_active            ONUs  Level per ONU: the ONU is in operation and may
                                be granted
rng_onu_down              ONUs  Level per ONU: lost or disabled, so reassembly
                                closes its open frames
usd_disc_valid            1     Pulse, no ready: a discovery response decoded
                                without error
usd_disc_seq              16    Descriptor sequence number of its quiet
                                sub-window
usd_disc_position         24    Bits from the sub-window's nominal first unit
                                to the delimiter's first bit
usd_disc_serial           64    Serial number (response bytes 0 to 7)
usd_disc_delay            32    Random delay in bits (response bytes 8 to 11)
usd_disc_rate             1     Rate (response byte 12)
rng_msg_valid             1     Ranging message to the message engine
rng_msg_ready             1
rng_msg_onu               8     Destination ONU; 0xFF with types 0x40, 0x41
                                and 0x44 for every ONU
rng_msg_type              8     Message type (byte 1)
rng_msg_payload           96    Message bytes 4 to 15, byte 4 in bits 7:0; the
                                rest of the payload is zero
msg_rng_valid             1     Pulse, no ready: an event about one of
                                ranging's delay (0x42) or deactivate (0x43)
                                messages
msg_rng_kind              1     0 a delay, 1 a deactivate, which gets one
                                event only: 0 at its first transmission, or 2
                                or 3 when it ends unsent
msg_rng_onu               8     The message's ONU
msg_rng_event             2     0 first transmission, 1 acknowledged, 2
                                failed (retry limit, ONU reset, assignment or
                                superseded), 3 refused
msg_rng_age               4     Acknowledged: frame syncs from the sweep of the
                                last transmission to the acknowledgment,
                                saturating at 15; otherwise 0
usd_bh_*                        Burst-header events (see the deframer): the
                                message engine takes ``ack``, the allocator
                                ``pending``
usd_msg_*                       Upstream message beats to the message engine
========================= ===== ===============================================

Multi-byte fields of the discovery response are taken most significant byte
first. Ranging learns where each quiet sub-window lies by watching the
descriptors that the aligner accepts (``bwa_desc_valid`` and
``bwa_desc_ready``), so the deframer only passes the sequence number on.

Statistics events
~~~~~~~~~~~~~~~~~

Per-port-ID and per-ONU counters are fed by event ports, each a valid pulse
with a counter index (port ID or ONU ID), a counter select and an amount.
The statistics unit defines the ports and the counter map in its registers.
Events that are visible on an existing internal stream (the decoder's output,
the aligner's tags, the upstream fabric port) are taken there by the
statistics unit rather than from a new port. The event ports are:

================ ===== ========================================================
Signal           Width Meaning
================ ===== ========================================================
dsq_drop_valid   1     Pulse: a frame of legal length was refused at its first
                       beat (counted at its last beat)
dsq_drop_port    12    With the pulse: its port ID
usd_hec_valid    1     Pulse: a header of the burst being walked had its HEC
                       corrected or failed
usd_hec_onu      8     With the pulse: the ONU of the burst's allocation record
usd_hec_fixed    1     With the pulse: the HEC corrected one bit
usd_hec_failed   1     With the pulse: the HEC could not be corrected
usd_overflow     1     Pulse: reassembly dropped a frame for want of a cell
================ ===== ========================================================

Configuration port (``<unit>_cfg_*``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register unit reaches each unit through one request at a time.

============== ===== ==========================================================
Signal         Width Meaning
============== ===== ==========================================================
cfg_req        1     Held high until ack
cfg_write      1
cfg_addr       20    Byte address inside the unit
cfg_wdata      32
cfg_ack        1     One-cycle pulse, at most 12 cycles after req rises
cfg_rdata      32    With ack
cfg_error      1     With ack: unmapped address or refused write
============== ===== ==========================================================

Each unit also drives ``<unit>_init_done``, high from the end of its
initialization until the next reset.

Registers between units
-----------------------

Every signal that goes from one unit to another leaves a register before the
other unit reads it. Each unit is synthesized alone against port budgets that
give the sending unit and the receiving unit 70% of the cycle each, so a path
that ran through logic in both could take 140% of the cycle. The top adds
these registers where the sending unit drives the signal from logic:

* The streams ``dsq_ds_*``, ``bwa_map_*``, ``msg_ds_*``, the TC stream between
  the framer, the AES unit and the encoder, ``enc_*``, ``bwa_desc_*``,
  ``bwa_rec_*``, ``dec_out_*``, ``usd_rpt_*``, ``usd_msg_*`` and ``rng_msg_*``
  pass a skid buffer (``cw_skid``). Its valid, data and ready all come from
  registers, and it keeps full throughput. A word takes one more cycle.
* ``dsf_sync``, the configuration requests (``<unit>_cfg_req``, ``_write``,
  ``_addr``, ``_wdata``), ``dsq_backlog``, ``rng_range_req``, the
  decryption-point events ``usd_dcr_*``, ``stat_init_done``, the event
  ports ``dsq_drop_*`` and ``usd_hec_*`` and the message engine's events to
  ranging (``msg_rng_*``) get one register. Ranging counts frames on its own
  copy of the frame sync, so an event that leaves the engine in the last
  cycle of a frame is taken by ranging in the first cycle of the next one.
  The frame age that the event carries was counted by the engine, so it does
  not change.
* The statistics unit watches ``dsq_ds_*``, ``dec_out_*``, the upstream fabric
  port and the receiver windows through a registered copy of their
  handshakes. Ranging and the AES unit watch the descriptors that the aligner
  takes one cycle after it takes them.

The AES unit drives ``aes_dcr_*`` from an output register of its own, so that
reassembly's hold still stops the event in the next cycle. Signals that a unit
already drives from a register pass straight, such as ``dsf_sync_frame``,
``cfg_teqd``, the acknowledgments and read data of the configuration ports,
``usa_cw_*`` and ``rng_onu_active``. Each unit gets its own copy of the frame
sync register and of the configuration request registers, because both reach
many registers inside the units.

The added cycles keep every rule between the units:

* Every unit sees ``dsf_sync`` one cycle after the serializer takes the word
  that holds byte 0 of the PSBd. The configuration requests reach the units
  one cycle later too, in A + 2 of the register unit's access timing, so a
  COMMIT, KEY_WRITE, SWITCH_ARM or SWITCH_FRAME write meets the frame sync in
  the same order as it would without the registers, and the rules in the
  *Clearwater-OLT interface specification* (*Shadow tables*, *Encryption*)
  hold as written.
* The aligner's time base starts at T0 all the same. The top sets the
  aligner's SYNC_LAG to 1, so its cycle count starts at 2 in the cycle after
  the late ``dsf_sync``.
* A configuration request falls in the cycle after the acknowledgment,
  because its register clears on the acknowledgment. The register unit
  allows 13 cycles for an acknowledgment at the top (ACK_LIMIT), one more
  than a unit may take, so PREADY still comes within 16 cycles of the
  access phase. ``rng_range_req`` is cleared on ``bwa_range_ack`` the same
  way.
* The framer takes exactly ``msg_ds_count`` messages. The count that it sees
  adds the whole messages in the skid buffer to the engine's count, and takes
  a message off in the cycle that it leaves the engine, so the count never
  names a message that is not there. The engine keeps counting a message
  against its 16 until the framer has taken it, through ``msg_ds_taken``,
  which the top registers from the framer's handshake of the second beat.
  The skid buffer's message is thus one of the 16, and a TC frame never
  carries more.
* The AES unit counts upstream events at its input for ``aes_dcr_hold``. The
  register before it adds one event in flight, and the unit's FIFO keeps four
  entries spare over the hold level.
* The ports open when the register unit's STATUS ready bit rises, in the same
  cycle, because both follow the same ``init_done`` signals.
