Top-level verification
======================

The top-level testbench drives ``cw_olt`` only through its ports, as the
*Clearwater-OLT interface specification* describes them. It is a plain
class-based SystemVerilog environment (``dv/common`` and ``dv/top``) that runs
under the simulator and also builds under Verilator, which measures coverage.
Expected values come from the testbench's own models of the ONUs, the line and
the block, written from the specification and the *LDPC code* document.

Environment
-----------

=================== ===========================================================
Class               Job
=================== ===========================================================
``cw_axis_source``  Sends random frames (64 to 9,600 bytes) on chosen port IDs
                    into ``s_ds_*``, with random valid gaps
``cw_axis_sink``    Drives ``m_us_tready`` always high, random or in bursts
``cw_axis_monitor`` Rebuilds frames from the transfers on either fabric port
                    and checks TKEEP and TUSER rules
``cw_ser_model``    Serializer: 625 words in 720 cycles, regular or in bursts
                    with gaps of up to 64 cycles; records T0 and flags any
                    cycle with ready high and valid low after the first word
``cw_ds_parser``    One per ONU: finds the PSBd, checks its structures,
                    descrambles, cuts the 362 codewords, parses the TC header,
                    map and payload partition, and reassembles frames
``cw_onu``          Builds each burst that the map grants its allocation IDs:
                    burst header, allocation headers with queue reports,
                    fragments, idle filler, pad bytes, LDPC parity, scrambler,
                    preamble and delimiter, placed at its start unit
``cw_rx_model``     Receiver: queues window commands and delivers each window
                    at the line rate, with errors and soft values
``cw_apb_agent``    APB4 master with the 16-cycle PREADY bound
``cw_cpu_watch``    Checks that both message channels stay closed
``cw_scoreboard``   Transaction-level model of the block: frames per port ID
                    in both directions
``cw_map_check``    Map model: the fixed schedule that the committed table
                    must give, from the allocator's placement rules, and the
                    spacing of every burst of every map
``cw_grant_model``  Grant model: every dynamic burst of every map, from the
                    configuration written and the queue reports on the line
``cw_ds_builder``,  Line model of the OLT side, used only by the self-test
``cw_us_receiver``  (``tb_loop``) to run the agents without the design
=================== ===========================================================

The ONU's LDPC encoder (``cw_ldpc``) is written in SystemVerilog from the
*LDPC code* document and reads the base matrix from the generated table, so
bursts are encoded as they are built. Every codeword that crosses the line in
either direction is also written to a dump file for the NumPy check below.

The receiver model opens window *k* at line time
``T0 + (frame + Teqd) x 45,000 + 0.576 x start`` cycles and delivers word *k*
once its last bit has arrived, every 2.304 cycles at 25 Gb/s and every 5.76
cycles at 10 Gb/s. Bits outside every burst are random samples. An ONU places
its burst when it has parsed the map, and the model flags a burst whose map
reached the ONU later than its round trip and a response time allow.

Grant model
-----------

``cw_grant_model`` predicts the dynamic bursts of every map from the
*Bandwidth allocator* unit document and the allocator's registers alone; it
was written without the allocator's RTL or its unit testbench. It takes three
inputs:

* the APB writes that the block accepted: allocation entries and ONU profiles
  go into a shadow bank, which a COMMIT swaps in at the first frame sync at
  least two cycles after the COMMIT's access phase begins, and QUANTUM and
  AGEING count from the cycle after their access phase;
* the cycle of every frame sync, which is when the serializer takes word
  floor(*N* x 39,062.5) after T0;
* every allocation header of every burst the ONUs put on the line, with its
  report and the cycle at which the last bit of its codeword reached the
  receiver.

For each map it runs the message pass (periodic slots), the demand pass, the
charges of the assured bursts, the grant pass from ONU *m* mod ONU_COUNT with
the word limit, both rooms, the share budget, credits and the structure cap,
first-fit placement, and the updates that publication makes to demand,
credit and poll count. The map check hands it every map the line carries,
and each dynamic burst must match the prediction exactly in ONU, start unit,
message slot, and allocations and sizes in order. Sizes, start units,
credits and the budget are whole words and units, so there is no rounding to
allow for. Fixed bursts stay with the map check.

A report counts in a map when the allocator takes it before the map starts,
two cycles after the sync of the frame before. The testbench cannot see when
the decoder and the deframer hand a report on, so we allow 0 to 8,000 cycles
after its codeword has arrived. Reports reach the allocator in line order, so
when a map starts inside that band the only open question is how many of the
reports in the band made it. The model tries each count (a report of an
allocation outside the dynamic list changes nothing, so it adds no count of
its own) and keeps every state that gives the map seen, because two counts
can give the same map (for example when the ONU gets no dynamic burst in it)
and part only in a later map. A map fails when no state kept gives it. At
most 256 states are kept, and dropping one fails the test. The results line
gives the number of maps with reports in the band and the most states kept.

The model leaves out:

* message slots asked for by a burst header's pending flag; the tests that
  run the model send no upstream messages;
* ranging bursts and ONU activity, which are not visible at the ports while
  ranging is enabled. From the first map after ENABLE is written the model
  stops comparing and prints why;
* the placement of quiet windows: a map's quiet sub-windows are taken from the
  map and cut out of the free time;
* fallback maps (MISSES must read 0 at the end of every test) and reports in
  codewords with bit errors, which make the model's check fail;
* the DEMAND registers, which are not read.

When a report counts, the model takes off it the allocation's non-fixed
grants in the maps after the map of the report's burst, each one word short
and of the five most recent maps only, as *Queue reports* in the interface
specification states. The model takes the burst's map from the ONU's record,
where the allocator works it out from the descriptor sequence number, so a
disagreement there shows up as a wrong demand.

The runs below are on seed 1 unless named, with the grants-in-flight RTL, on
``346f440``, under a load average near 40. Since then the model puts back the
random state of the thread that calls it, which changes the stimulus of
every seed. On seed 1 ``classes`` then compared 44 maps, 258 dynamic bursts
and 970 grants, ``classes_cap`` 44, 135 and 325 (367 grants deferred at the
cap) and ``mixed`` 13, 20 and 53, all equal; the other rows were not run
again. ``test-top-alloc2048-mixed`` and
``test-top-traffic`` ran with the model before it kept several states
(``27f138e``); neither had a report near a map start, so one state was all
there was.

================================ ======================================= ======
Run                              Maps compared, dynamic bursts, grants   Result
================================ ======================================= ======
``test-top-mixed-default``       14, 22, 57                              equal
``test-top-onu256-mixed``        14, 22, 57                              equal
``test-top-alloc2048-mixed``     14, 22, 57                              equal
``test-top-traffic``             12, none                                equal
``test-top-bwa``                 24, 23, 46 (Teqd 3), at each rate       equal
``test-top-classes``             32, 155, 356 (28 shares cut by the      equal
                                 budget, 4 assured grants cut, 2 bursts
                                 deferred, at most 15 states)
``test-top-classes`` seed 2      45, 240, 687 (14 cut by the budget, at  equal
                                 most 25 states)
``test-top-classes`` seed 3      39, 216, 656 (37 cut by the budget, 5   equal
                                 assured grants cut)
``test-top-classes`` seed 4      56, 301, 1,248 (66 cut by the budget,   equal
                                 11 assured grants cut, 5 bursts
                                 deferred)
``test-top-classes`` seed 5      32, 164, 420 (39 cut by the budget, at  equal
                                 most 52 states)
``test-top-classes-cap``         29, 81, 200 (305 grants deferred at     equal
                                 the cap, at most 32 states)
``test-top-classes-cap`` seed 2  44, 108, 318 (663 deferred at the cap)  equal
``test-top-classes-cap`` seed 3  38, 103, 271 (390 deferred at the cap)  equal
================================ ======================================= ======

Two variants of the model were run to see that the comparison can fail:
with one more unit of weight per allocation, ``mixed`` differs from map 6 on
(on the allocator before the grants-in-flight change), and with whole grants taken off reports instead of one word short,
``bwa_drain`` differs from map 15 on. A run of ``classes`` that kept only the
first report count that gave each map failed from map 12 of seed 1: a report
left out of map 11, where its ONU got no dynamic burst either way, was
missing from the credit of map 12. That is why the model keeps every state.
All 17 runs of ``make test-top`` passed with the model attached as well.
Their tables are fixed only, so the model expects and finds no dynamic burst
in them, and ``closes_ranged`` runs without a map check.

Invariants
----------

Every top-level test checks all three.

================================== ============================================
Invariant                          How it is checked
================================== ============================================
Every codeword satisfies the       ``dv/top/check_codewords.py`` runs the NumPy
parity check                       model's H.c = 0 over the dump after each run.
                                   A missing, short or unparsable dump fails.
No two bursts overlap at the       The receiver model keeps the bursts it places
receiver after equalization and    in line-time order and fails a burst that
guard time                         comes closer than the guard time to its
                                   neighbours; it also fails window commands
                                   that overlap, come out of order, come less
                                   than 2,000 cycles ahead, exceed 64
                                   outstanding, or differ from the windows
                                   that the placed bursts call for (MARGIN,
                                   delimiter, coded length and ALLOWANCE,
                                   clipped behind the previous window).
                                   The map model also checks every map the
                                   line carries: each burst, with its ONU's
                                   overhead before the start unit, must end
                                   before the next burst's overhead begins,
                                   also across the frame boundary, stay out of
                                   quiet windows and end inside the frame.
Every Ethernet frame leaves once   The scoreboard keeps a queue per port ID in
and in order per port ID, or is    each direction. A frame must match the head
counted as errored                 of its queue. A frame that the model marked
                                   at risk may be missing or carry the errored
                                   flag; any other frame must arrive intact,
                                   once, in order and without the flag.
================================== ============================================

A frame is at risk upstream when one of its fragments sits in an allocation
that touches a lost codeword (a forced uncorrectable codeword, or more than 3%
bit errors in it), or in a burst that is missing, late or has a delimiter past
the tolerance. Downstream, a frame is at risk when its queue is over the
threshold set in the model at its first beat. These frames are counted, and
the counters will be compared with the block's statistics registers once they
are specified.

Tests
-----

``make test-top`` runs the self-test and then each test below on seed 1 (seed
``TOP_SEED``), from a random initial state, with assertions on. The default build is P = 2, 16 ONUs
and 128 allocation IDs.

================= =============================================================
Test              Stimulus and checks
================= =============================================================
``loop``          Self-test without the design: the line model builds six
                  downstream frames, one ONU answers two grants per frame, and
                  a missing burst, a delimiter with six errors and an
                  uncorrectable codeword are injected
``smoke``         Reset, initialization time, closed ports and PSLVERR until
                  ready, ID and CONTROL, three idle downstream frames, a
                  message offered to the closed CPU channel
``traffic``       One 10 Gb/s ONU with two fixed grants per frame, random
                  frames both ways on four downstream and two upstream port IDs
``backpressure``  As ``traffic``, with bursty serializer ready, bursty then
                  30% random ``m_us_tready``, 40% source gaps and a hard
                  input BER of 1e-3 on the bursts
``delimiter``     One burst with 6 delimiter errors (must be found) and one with
                  20 (lost, its frames at risk)
``missing``       One burst missing between two good ones
``minburst``      Adds a 25 Gb/s ONU whose fixed grant has size 0: one
                  352-byte codeword rounded up to 355 bytes with 3 pad bytes.
                  The ONU's guard is 64 units
``guard``         As ``minburst`` with a 32-unit guard, so the second burst's
                  nominal window starts before the first one ends and its
                  command must be clipped behind it; the burst must still be
                  found
``uncorrectable`` One codeword at 20% bit errors in the first burst of three
                  frames, under frames of up to 9,600 bytes fragmented across
                  grants; every frame with bytes in such a codeword must come
                  out errored or not at all, and at least one must come out
``threshold``     One port ID with a 20,000-byte threshold gets 40 back-to-back
                  1,500-byte frames; DROPS must equal the frames that never
                  arrive, and at least one must be refused
``hold``          As ``threshold``, with the scheduler held (HOLD) for one
                  frame; the line must keep sending words with idle filler
``reset``         ``rst_n`` in mid-traffic; during reset the fabric, the CPU
                  channel and APB all offer a transfer, so each is used in the
                  first cycle after ready
``itercap``       Two ONUs whose bursts of four full codewords and a minimum
                  tail codeword (one information word) follow each other at
                  the guard spacing; in two frames the last two codewords of
                  the first burst and the first two of the second are random
                  bits, so four codewords in a row run to the iteration cap.
                  UNCORRECTABLE must equal the eight corrupted codewords,
                  nothing may be dropped, and every later frame must arrive
``mapcap``        Design review S4: Teqd of three frames, 16 ONUs with 8 bursts
                  each and 256 structures per map (both caps of the build);
                  every map must equal the model's
``timeout``       The receiver's words stop inside the third codeword of one
                  burst; TIMED_OUT must read 1, CUT_SHORT 0, WINDOW_TIMEOUT its
                  reset value of 64, CLOSED_CW the two codewords that never
                  started, and the deframer's LOSS and SKIPPED_BYTES of the
                  allocation must be nonzero, with every later frame intact
``closes``        Seven windows of a five-codeword burst close early, one a
                  frame: inside a codeword, at a codeword edge, inside the
                  last codeword, in a codeword's last word slot, before the
                  delimiter, right after it, and once cut by the next
                  window's ``rx_start``. The receiver model stops each window
                  in the aligner's word grid, so it knows which codewords
                  decode, which one is short and how many a rest token
                  stands for. TIMED_OUT, CUT_SHORT and CLOSED_CW must match
                  it, LOSS per allocation exactly and SKIPPED_BYTES within
                  the garbage a short codeword can add, every frame with a
                  byte in a short or lost codeword (or skipped after lost
                  lanes) must leave errored or not at all and every other
                  frame good, FRAGS_DISCARDED per port ID must fall in the
                  model's band, and only the burst never found may count as
                  missing in the statistics
``closes_ranged`` One ONU is activated through discovery and ranging, then
                  six of its windows in a row close early after its burst was
                  found. Its ranging entry, read after each close, must stay
                  in operation with a missing count of 0, and neither loss of
                  burst nor LOSS_OF_BURST may rise
``overflow``      16 ONUs with four-codeword bursts, and ``dec_out_ready``
                  forced low for 60,000 cycles (a stall the deframer cannot
                  make at these rates), so the order queue fills and arrivals
                  merge. A monitor checks every decoder output item against
                  the aligner's arrivals (order, rest-token words, the run and
                  count of each dropped item) and marks the codewords of each
                  run lost; DROPPED, LOSS, the frames and the ports are then
                  checked as in ``closes``, and the decoder overflow alarm
                  must be set
================= =============================================================

Every test but ``overflow`` also reads the decoder's counters: CODEWORDS must
match the codewords of the bursts found, UNCORRECTABLE the codewords the
receiver model forced past correction or a close cut short (with a band for
codewords the channel made doubtful), DROPPED must be 0 and LOST no larger
than the codewords that could fail.

Other builds run in ``make test`` as well:

====================== ========================================================
Target                 Runs
====================== ========================================================
``test-top-p8``        ``DEC_P`` = 8 with the first ONU at 25 Gb/s: smoke,
                       traffic, uncorrectable, reset, itercap, closes,
                       overflow (every ONU at 25 Gb/s)
``test-top-p4``        ``DEC_P`` = 4 at 10 Gb/s: smoke, traffic, itercap
``test-top-builds``    traffic with 256 ONUs, and with 2,048 allocation IDs
``test-top-mixed``     ``mixed`` in the default build and with 256 ONUs and
                       2,048 allocation IDs: a fixed, an assured, a
                       non-assured and a best-effort allocation on each of two
                       ONUs (10 and 25 Gb/s, the second at the highest ONU and
                       allocation IDs), one commit, QUANTUM 100 and polls every
                       second map. Every frame queued must be granted and
                       arrive, the fixed part of each map must equal the
                       model's, each ONU's dynamic burst must keep out of the
                       fixed regions, and every dynamic burst must equal the
                       grant model's
``test-top-classes``   ``classes`` in the default build: six ONUs at random rates
                       and preambles with three to six allocations each; every
                       other ONU has a fixed flow of 200 to 1,500 words in one
                       to three bursts, so the fixed regions split the frame,
                       and the other allocations get random classes, rates and
                       weights of 2 to 8, QUANTUM 100 to 300, polls every one
                       to three maps and, in half the runs, an AGE_LIMIT of 4
                       to 8. ONUs without a fixed flow may have a message
                       period. Backlog of up to 16 frames arrives at random in
                       each of ten frames, two software quiet windows of
                       40,000 to 156,250 units take their share, and in the
                       sixth frame a second commit rewrites the table with
                       new classes and rates. The deframer's AGE_LIMIT is 0,
                       because a crowded map may pass over an allocation for
                       longer than 8 frames. Every dynamic burst must equal
                       the grant model's, and every frame must arrive.
                       ``test-top-classes-cap`` runs ``classes_cap``, in
                       which each fixed ONU has a flow of 50 to 300 words
                       and nine or ten size-0 flows, all in eight bursts, so
                       the fixed structures leave 8 of the 256 for quiet
                       sub-windows and dynamic grants, and backlogs stay
                       at 1 to 3 frames. At least one dynamic grant must be
                       deferred at the cap
``test-top-backlog``   Design review S5 with a 1,024-cell reassembly buffer:
                       128 allocation IDs each hold a frame of up to 9,600
                       bytes open across many bursts, AGE_LIMIT is 2. Every
                       frame is at risk, and per port ID FRAMES_GOOD,
                       FRAMES_ERRORED and FRAMES_DROPPED must equal the frames
                       that arrived good, arrived errored and never arrived;
                       at least one frame must be dropped
====================== ========================================================

``make target-top-ds`` runs the downstream targets in the default build (128
ONUs, 1,024 allocation IDs, ``DEC_P`` = 8) with a realistic map: 128 ONUs at
25 Gb/s, each with four fixed allocations of 6 words in 1, 1, 2 and 4 bursts,
so every map holds 1,024 structures in 512 bursts, and every map must equal
the model's. The CPU offers about 30 downstream messages a frame (QUEUE_DEPTH
15), to each ONU in turn and broadcast, so every measured frame but the
first (whose header may be built before the first message arrives) must
carry the full message partition of 16 messages. The source is throttled so that the model's view of the queue buffer stays under
three quarters full, which keeps every frame clear of the admission limits.

``ds_random`` offers random 64- to 9,600-byte frames whose port IDs come round
in a shuffled order, so all 4,096 port IDs carry frames within the run. It
fails on any idle filler while a frame accepted more than two frames earlier
is still queued, and on any idle byte in the downstream frames between the
first and the last one that the source kept busy. ``ds_rate`` offers
1,500-byte frames and requires at least 40 Gb/s of Ethernet bytes in each of
those frames.

========================= ========================================= =========
Target                    Result (seed 1, default build)            Required
========================= ========================================= =========
``ds_random``             4,096 port IDs used, the 30 measured      no idle
                          frames carry no idle byte (41.54 Gb/s of
                          Ethernet) beside 1,024 structures and 16
                          messages each; every map equal to the
                          model's
``ds_rate``               41.31 Gb/s of Ethernet in each of the six  40 Gb/s
                          measured frames beside 1,024 structures
                          and 16 messages, no idle byte
========================= ========================================= =========

``make target-top-us`` runs the upstream target in the default build: 64 ONUs
at 25 Gb/s, each with one fixed allocation of 615 words, so every ONU's burst
of three codewords follows the previous one at the guard spacing and a
codeword arrives every 234 cycles (design review R13). The receiver model
flips bits at a hard-decision BER of 1e-2 and CONTROL's hard-decision bit is
set. The run lasts until the ONUs have put 2,000 codewords on the line. The
decoder must report no forced stop, no codeword lost to overflow and none
dropped, and the deframer must drop no frame. Because a codeword at this
error rate can fail on its own, every frame may come out errored, but per
port ID the deframer's counters must account for every frame sent. After the
run, ``dv/top/check_decoder.py`` decodes the same codewords with the same
flips in the NumPy layered min-sum, and the block's UNCORRECTABLE count must
be at most 1.5 times the NumPy failures plus two.

================================ =================================== ==========
Figure (seed 1, at ``7f857ab``)  Result                              Required
================================ =================================== ==========
Codewords decoded                2,504 (192 per frame, 234.4 cycles  2,000
                                 apart)
Forced, lost to overflow,        0, 0, 0                             0 lost
dropped
Mean iterations                  4.843 (ITERATIONS / CODEWORDS)      reported
Decoder failures                 2, NumPy 0                          at most 2
Frames                           750 sent, 748 delivered good, 2     reported
                                 errored
================================ =================================== ==========

An earlier run on the RTL before rest tokens and dropped runs, with the
testbench of that time, decoded 2,505 codewords with no failure. The two
failures of this run sit exactly at the bound, so the margin of this target
is small. Both were traced: a rerun that logged every decoder input and
output showed the inputs equal to the dump with its flips bit for bit, and
every output equal to the decoder's fixed-point model (``dv/dec/dec_fixed.py``)
in iterations, corrected bits, ``ok`` and bytes. The model fails on exactly
the same two codewords (224 and 189 flips, the first the most of the run),
which it would decode in 13 and 14 iterations, while the NumPy decoder needs
10 and 11. On 8,000 further codewords at the same rate both had no failure.
The mean of 4.843 is read from ITERATIONS and CODEWORDS one at a time while
codewords still leave; the mean over the 2,504 codewords is 4.8415.

``make target-top-noise`` runs the ``traffic`` set-up with channel errors on
every burst: ``hard_noise`` at a hard-decision BER of 1e-2 with CONTROL's
hard-decision bit set, and ``soft_noise`` with soft values at 2.1e-2. At
these rates no codeword comes near 3% flipped bits, so every frame must
arrive intact.
The decoder's failure rate against the NumPy reference is measured by the
decoder's own target, not here.

Results
-------

``make test-top`` passed on seeds 1, 2 and 3 (``TOP_SEED``) before the
itercap, mapcap and timeout tests were added, every test ending with no
failed check and every dumped codeword passing the NumPy parity check. It
took 2 min 17 s pinned to two cores then. The traffic test also passed in the
Verilator build (``make top-verilator``). ``make target-top-noise`` passed on
seed 1 for both channels.

The later runs were made on seed 1 only (itercap, mapcap, timeout and backlog
also on seed 2), on the working tree of 16:15, on a machine shared with
other simulations (load average 20 to 60 on 8 cores), so their times are
upper bounds. Each run prints its own time, and ``make -j`` runs them side
by side since every run has its own log and dump. All 29 runs below passed
in 17 min 52 s with ``make -j2``.

========================= ============================================ ========
Target                    Runs and wall time each                      Sum
========================= ============================================ ========
``test-top``              14 runs, 32 to 59 s                          600 s
``test-top-p8``           smoke 41 s, traffic 116 s, uncorrectable     571 s
                          96 s, reset 108 s, itercap 210 s
``test-top-p4``           smoke 57 s, traffic 110 s, itercap 121 s     288 s
``test-top-builds``       onu256 traffic 66 s, alloc2048 traffic 75 s  141 s
``test-top-mixed``        93 s, 95 s and 88 s                          276 s
``test-top-backlog``      80 s                                         80 s
``target-top-ds``         ds_rate 110 s, ds_random 279 s
``target-top-us``         185 s, then 38 s for the NumPy decoder
========================= ============================================ ========

On a quiet machine the same runs took about a third of these times (traffic
18 s, P = 8 traffic 32 s, itercap 14 s).

Cover points to add
-------------------

* Fragment split at every TC frame end, and at an allocation end upstream.
* Idle encapsulation of 0 bytes (8 bytes left in a partition).
* Burst with 0 to 4 pad bytes, at both rates.
* Delimiter errors from 0 to the tolerance, and one past it.
* Missing, late and uncorrectable bursts, each followed by a good burst of the
  same allocation ID.
* Reset during each phase: initialization, frame build, burst reception.
* Serializer gaps of 1, 32 and 64 cycles.
* Window commands queued: 1, 32 and 64.

Configuration and registers
---------------------------

Every test resets the block, polls STATUS and ID until ready, then writes
CONTROL (Teqd of 1 frame), the framer's PON_ID and PROFILE, the queue
manager's PORT_MAP for the test's port IDs, and the allocator's ONU profiles
and fixed allocation entries, each read back before the commit. After the
drain it reads the framer's STATUS and FRAMES, the queue manager's DROPS and
LENGTH_ERRORS of every port ID used (which must equal the frames the model saw
go missing and the out-of-range frames sent), the allocator's MAP_CYCLES,
MISSES and REPORT entries (which must match a report the ONU sent in a burst
that has arrived), and the aligner's FOUND, MISSING, LATE and SHORT_LEAD
(which must match the bursts placed, with a band for bursts still arriving).

Control-plane tests
-------------------

``make test-ctl`` runs the control-plane tests on seed 1 (``CTL_SEED``), and
each one is also a target of its own (``test-ctl-<name>``). They use three
more pieces of the environment.

* ``cw_cpu_agent`` sends seven-beat transfers on ``s_cpu_*`` with random valid
  gaps, takes transfers from ``m_cpu_*`` at its own ready rate, and checks
  every header against the table in *Message protocol*.
* The ONU model follows the ONU behaviour of *Message protocol* (last sequence
  number, synced flag, acknowledgment in every burst header), loses messages
  or acknowledgments when a test asks, and sends upstream messages in the
  slots it is granted. An activated ONU starts without an ID at its own round
  trip and drift, takes the ranging messages, answers quiet windows of its
  own rate and ranging grants once it has its delay, and lands its bursts at
  its round trip plus its delay minus Teqd frames. Its discovery response
  lands at the round trip of its frame, drift included, so the delay that
  ranging computes from it is the specification's for that round trip.
* ``cw_aes`` is AES-128 written from FIPS 197. The ONUs encrypt upstream and
  decrypt downstream payload with it, and every keystream block goes to a
  dump. ``dv/top/check_keystream.py`` recomputes each block with the
  cryptography package and fails a counter block that serves two places on
  the line under one key.

================== ============================================================
Test               Stimulus and checks
================== ============================================================
``counters``       One 10 Gb/s ONU with fixed grants, a hard-decision channel
                   at 1e-3 and one missing burst. Port-ID counters against the
                   fabric port and the line, ONU counters against the bursts
                   placed (with a band for bursts still arriving), corrected
                   bits against the information bits the channel flipped.
                   Ten US_FRAMES reads are aimed from 6 cycles before to 3
                   cycles after the counter request, each followed by a second
                   read. COUNTER_HIGH and refused accesses
``alarms``         Queue drop (bit 3), reassembly overflow (bit 4, 64 KiB
                   buffer, fabric stopped for 6 frames) and loss of signal
                   (bit 0, ONU dark for 5 frames): sticky bit, mask, ``irq``,
                   a clear while the alarm is raised, ALARM_STATUS
``shadow``         An unchanged table committed with its access phase 2 and 1
                   cycles before, in, and 1 cycle after a frame sync, which is
                   predicted from the serializer's ready pattern and checked on
                   the line
``crypt``          Every port ID of the ONU encrypted both ways, a key switch
                   with a fragment across the switch frame in each direction,
                   a flow of two bursts per frame under one key (review S2),
                   and PSLVERR for writes to the active, armed and locked
                   slots, a second arm and SWITCH_FRAME while armed (review
                   R12); the write after the lock must pass
``messages``       Three messages acknowledged in order, a lost message, lost
                   acknowledgments, the failure event at the retry limit, a
                   full queue, a malformed transfer, ONU_RESET, and three
                   upstream messages with ``m_cpu_tready`` at 15%
``reset``          ``rst_n`` in mid-traffic with a CPU transfer waiting, which
                   must be taken in the first cycles after ready; counters and
                   sequence numbers start again
================== ============================================================

``make target-ctl`` runs five longer activation tests, and ``make
target-ctl-activation`` runs 16 ONUs at round trips of 2,000 to 57,500 bits.
``activation_small`` has 4 ONUs, ``act25`` 4 ONUs at 25 Gb/s with QUIET_RATE
1, ``act_mixed`` two ONUs of each rate on the line at once with QUIET_RATE 2,
so that every window is open to ONUs of both rates, ``collide`` 2 ONUs whose
first responses overlap, and ``drift`` 2 ONUs in operation, one of which gets a 40-bit step on
bursts whose maps it already holds (followed for 30 frames, never
overshooting). The other then goes silent until loss of burst, and last the
first gets a 440-bit step that must stop it. The step comes last, with
discovery off, because its bursts already mapped arrive late whatever the
block does, and must overlap no other ONU's burst.

In ``act25`` and ``act_mixed`` the round trips are the distances of
``activation_small`` in bits at each ONU's rate, each ONU ID's profile takes
the rate of the ONU that holds it (written after activation in
``act_mixed``), ONU_STATUS must show that rate, and every discovery event on
the CPU channel must carry the rate of the ONU whose serial number it names.

Each activation test waits until RANGED counts every ONU, and fails if that
takes longer than a bound worked out from the specification's figures. The
first window's map comes at most six frame syncs after ranging is enabled and
its responses are taken Teqd + 1 frames later. The ONUs are then ranged one
at a time in RANGE_DELAY + Teqd + 3 frames each, and we allow twice that per
ONU for a correction, plus one quiet period (two with a collision or with
alternating rates, since an ONU may then wait a period for a window of its
own rate). With Teqd 1 this gives 72 frames for 4 ONUs (80 with alternating
rates) and 240 for 16. The tests also check
the reset values of RANGE_DELAY and DRIFT_HOLD, that every quiet window is
preceded on the line by a ranging parameters message sent after the window
before it, and each ONU's ONU_EQD against Teqd x 78,125 x 16 minus its
present round trip, within 24 bits (DRIFT_THRESHOLD1 plus the filter's lag
and the hold).

Results on the working tree at about 17:20, seed 1, on the shared machine
(load from other simulations, so the times are upper bounds):

=============================== ===================================== =========
Target                          Result                                Wall time
=============================== ===================================== =========
``test-ctl`` (``-j2``)          passed, all six tests                 74 s
``test-ctl-crypt``              passed, 137,112 keystream blocks      in above
                                checked against AES
``test-ctl-collide``            passed, RANGED 2 after 26 frames of   50 s
                                52
``test-ctl-drift``              failed: the bursts after the 440-bit  48 s
                                step are counted LATE and the ONU is
                                not stopped (STOPPED 0)
``test-ctl-activation_small``   passed, RANGED 4 after 30 frames of   34 s
                                72
``test-ctl-act25`` (later tree) passed, RANGED 4 after 36 frames of   130 s
                                72, 4 responses at 25 Gb/s
``test-ctl-act_mixed`` (later   passed, RANGED 4 after 30 frames of   115 s
tree)                           80, 2 responses at each rate
``target-ctl-activation``       passed, RANGED 16 after 162 frames    197 s
                                of 240, 10 ranging retries, 29
                                corrections
=============================== ===================================== =========

Alarm bits 2, 5, 6 and 7 are not raised by any control-plane test, because no
port stimulus reaches them in the default test build. Counter values above
2^32 cannot be reached in simulation, so the 64-bit read is checked with high
words of 0 only. The ONU model answers only quiet windows of its own rate, so
no test puts a response of the wrong rate into a window. Two rules are not
checked at the ports: that ranging hands over at most two assign messages per
frame, and that one ONU is ranged at a time.

Not yet covered
---------------

Soft-decision channels and late bursts are modelled in part. Each test runs on
one seed.
