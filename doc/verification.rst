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
specification states, and it drops a report from map *M* - 7 or earlier. The
model takes the burst's map from the ONU's record,
where the allocator works it out from the descriptor sequence number, so a
disagreement there shows up as a wrong demand.

At the structure cap the model starts the grant pass at the resume point of
the allocator document's *Dynamic bursts*. For every map it also counts, per
allocation, the maps in a row in which the allocation was deferred at the
cap, and fails the test when the count passes ceil(*N* / *R*), with *R* the
smallest dynamic room of those maps (maps without room are not counted).
The results line gives the longest such run. On ``5ec7205``, whose allocator
has no resume point, with the resume point also taken out of a copy of the
model, ``classes_cap`` on seed 1 matched all 64 maps and failed 436 checks,
the first at map 15 (allocation 29 deferred in 4 maps in a row against a
bound of 3), with runs of up to 14 maps.

In the simulator the model puts back the random state of the thread that
calls it, so a test draws the same stimulus with the model as without it
(the Verilator build does not take the process class and leaves the state
alone). The runs below are on seed 1 unless named, on the RTL of
``66bbb05``. The other seeds of ``classes`` ran as ``make test-top-classes
TOP_SEED=`` *n*, and those of ``classes_cap`` in ``make
target-top-classes-cap``. Every map that the model compared was equal to
the allocator's.

================================ ======================================= ======
Run                              Maps compared, dynamic bursts, grants   Result
================================ ======================================= ======
``test-top-mixed-default``       15, 24, 61                              equal
``test-top-onu256-mixed``        15, 24, 61                              equal
``test-top-alloc2048-mixed``     15, 24, 61                              equal
``test-top-traffic``             10, none                                equal
``test-top-bwa``                 25, 24, 48 (Teqd 3), at each rate       equal
``test-top-classes``             34, 169, 555 (60 shares cut by the      equal
                                 budget, 5 assured grants cut, 4 bursts
                                 deferred, at most 24 states)
``test-top-classes`` seed 2      33, 163, 395 (50 cut by the budget, 17  equal
                                 assured grants cut, at most 20 states)
``test-top-classes`` seed 3      36, 158, 320 (30 cut by the budget, 11  equal
                                 assured grants cut, at most 40 states)
``test-top-classes`` seed 5      29, 162, 590 (13 cut by the budget, at  equal
                                 most 4 states)
``test-top-classes-cap``         19, 76, 221 (61 grants deferred at the  equal
                                 cap, at most 1 map in a row)
``test-top-classes-cap`` seed 2  19, 76, 269 (144 deferred, at most 2    equal
                                 in a row)
``test-top-classes-cap`` seed 3  19, 73, 249 (104 deferred, at most 1    equal
                                 in a row)
================================ ======================================= ======

Seed 4 of ``classes`` draws a table that the commit check must refuse, and
the allocator does (STATUS 0x0C). Its ONUs with 2 and 3 fixed bursts have
first regions that span 13,642 units, so burst 1 of the one with three
starts at 35,868 and ends 621 units past the start of burst 1 of the other
at 39,062 (*Commit check* in the interface specification). The test draws
sizes and burst counts without the placement rule, so it stops with "the
block could not be configured". The table was printed from a copy of the
testbench and checked against the rule by a script written from the
specification. Neither copy nor script is kept.

Two variants of the model were run to see that the comparison can fail:
with one more unit of weight per allocation, ``mixed`` differs from map 6 on
(on an allocator without grants in flight), and with whole grants taken off
reports instead of one word short, ``bwa_drain`` differs from map 15 on. A run of ``classes`` that kept only the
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
threshold set in the model at its first beat. These frames are counted and
reported in the results line. Where a test loses frames on purpose, the
deframer's per-port-ID counters must account for them (see ``closes`` and
``test-top-backlog`` below).

Tests
-----

``make test-top`` runs the self-test and then each test below on seed 1 (seed
``TOP_SEED``), from a random initial state, with assertions on. ``make
target-top-seeds`` runs every test of this table on seeds 2 and 3
(``TOP_MORE_SEEDS``), each run a target of its own (``test-top-s2-<test>``),
so that the runs go side by side. The default build is P = 2, 16 ONUs and 128
allocation IDs.

``make test`` runs each test of ``make test-top`` once. The tests that
``make coverage`` runs (``backpressure``, ``delimiter``, ``minburst`` and
``mapcap`` of this table, see *Coverage*) run there, on seed 3 under
Verilator from its random reset, and ``make test`` leaves them out. Note that
the two simulators draw different stimulus from one seed, so that run is not
the simulator's seed 3.

A process's random generator is seeded by its place among the module's
processes, so an ``initial`` or ``always`` block added to ``tb_top`` or to a
test file would move the stimulus of every test after it. To avoid that, the
testbench seeds its main process from the run's seed and the test's name
before it builds the environment, and every object and forked process of the
test draws from there. The make targets pass the seed as ``+SEED``, and under
Verilator its own ``+verilator+seed+`` is read. A run without either stops.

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
                  each and 246 fixed structures, with a software quiet window
                  over the whole frame asked for again as each one is taken,
                  so that every map carries a sub-window in each of the
                  table's 8 gaps; every map under the window must hold 254
                  structures and 128 bursts, its fixed bursts equal to the
                  model's and its sub-windows exactly the gaps. This is the
                  largest map the size rule allows here, because the two
                  structures it keeps for a ranging and a dynamic burst find
                  no free time while the window covers the frame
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
                  the garbage a short codeword can add (for bursts still
                  settling, see below), every frame with a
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

Bursts go on arriving while the deframer's LOSS and SKIPPED_BYTES are read,
and the deframer counts an allocation only at its end, the allocations that
a skip passes over a little later still. So the model counts a burst for sure
once 8,000 cycles have passed since its end (taken as bits / 16 cycles after
its arrival), and only as a possibility once it began to arrive before the
read ended.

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
                       the fixed structures leave 16 of the 256 for quiet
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
``test-top-usd-skip``  Design review R44 with 2,048 allocation IDs and
                       ``DEC_P`` = 8: ONU 0 at 25 Gb/s has 2,040 fixed size-0
                       allocations in one burst of nine codewords, and eight
                       25 Gb/s ONUs with 900-word grants follow it back to
                       back. In frames 2 to 4 the window of ONU 0 closes at
                       the leading edge of its codeword 1. DROPPED must be 0,
                       the decoder overflow alarm clear, and LOSS,
                       SKIPPED_BYTES and the port counters as in ``closes``;
                       the longest ``dec_out_ready`` hold is reported
``test-top-usa``       Design review R40 and R61, each in the default build
                       and in the P = 8 build at 25 Gb/s. ``usa_chain`` gives
                       ONU 5 three bursts a frame with MARGIN 1, so each
                       delimiter ends in its window's first word. In frames 2
                       and 4 the receiver stops the first two bursts inside
                       codeword 0 and starts the next window in the cycle
                       after, sending its words one a cycle, so the third
                       burst is found with three items waiting. At least two
                       items must have waited, no burst may be found crowded,
                       CUT_SHORT must read 4 and CLOSED_CW match the model,
                       and losses and ports are checked as in ``closes``. In
                       frame 6 the words of burst 0 stop right after its
                       delimiter word, so it leaves as one rest token, and
                       BURSTS, read while no burst is near the line, must
                       equal the bursts found.
                       ``usa_mismatch`` sends delimiters with 8 and 9 bit
                       errors at the reset MISMATCH of 8 in alternate frames;
                       the aligner's MISSING must read 2 and the frames of the
                       bursts with 8 errors must arrive
``test-top-usd-move``  Design review R62 with 2,048 allocation IDs and
                       ``DEC_P`` = 8: allocation 1900 moves from ONU 4 to
                       ONU 1 by a shadow-table commit in frame 5. ONU 4's
                       burst 3 of each frame (800 size-0 allocations and
                       allocation 1900 last) is cut after codeword 0, right
                       behind three uncorrectable codewords of ONU 3 that
                       hold the decoder, and ONU 1's burst opens the next
                       frame. Both owners fill allocation 1900 from one
                       queue. LOSS, SKIPPED_BYTES and the port counters must
                       match the model, with every frame once and in order
                       or errored, and the walk must hold at allocation 1900
                       in a burst of ONU 1 until the engine has written row
                       1900 at least once. Seeds 1, 2 and 3 each run in
                       ``make test``
====================== ========================================================

Two more targets of ``make test`` exist for cover points that no other run
reaches. Each binds ``cw_bwa_cover.sv`` in the simulator, whose cover module
prints the count of each of these points at the end of the run, and the
target fails when a point it names reads 0.

========================= =====================================================
Target                    Runs
========================= =====================================================
``test-top-cap_classes``  ``classes_cap`` with every dynamic allocation
                          non-assured or best-effort, half in each class and
                          swapped by the second commit, so that both classes
                          ask for grants in maps already at the cap. Every
                          dynamic burst must equal the grant model's, the wait
                          at the cap must stay within its bound, and the run
                          must reach ``non_assured_deferred_at_cap`` and
                          ``best_effort_deferred_at_cap``
``test-top-report_edge``  2,048 allocation IDs and ``DEC_P`` = 8, with two
                          25 Gb/s ONUs of eight fixed bursts each. ONU 1
                          carries 400 size-0 allocations in every burst, so
                          each of its bursts becomes a run of reports. ONU 0's
                          first region, one large flow, is sized so that ONU
                          1's last burst ends 20 units before the end of the
                          upstream frame, and five commits then end it 500
                          units earlier each, which moves the run of reports
                          across the next map start. Every map must equal the
                          model, STRUCTURES and BURSTS must match the
                          committed table, MAP_CYCLES must stay within 36,000,
                          MISSES and STALE_REPORTS must read 0, and the run
                          must reach ``report_before_map_start``. It runs
                          in ``make target-top-report-edge``, outside ``make
                          test``
========================= =====================================================

Allocator tests on the release build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of ``dv/top/tests/cw_ver2_tests.svh`` run in the release build
(``DEC_P`` = 2, 64 KiB buffers, 128 ONUs, 1,024 allocation IDs, 10 Gb/s),
each on seed 1 and each in ``make test``. Every ONU is idle, at 10 Gb/s with
an overhead of 60 units. The first table is committed right after
configuration. The block opens APB only when it is ready, in frame 0, so the
commit is checked at the sync of frame 1 and its first map is map 2. The
map check places burst *j* of an ONU of *K* fixed bursts floor(*j* x 78,125
/ *K*) units after its first (``cw_map_check::burst_offset``), and the grant
model takes its fixed regions from the same function.

========================== ====================================================
Target                     Stimulus and checks
========================== ====================================================
``test-top-bwa-spread``    Four fixed tables are committed in turn, each with
                           one flow on each of two ONUs: 2 and 6 bursts, then
                           3 and 6 bursts of 10 words (ONUs 35 and 74), 4 and
                           8 bursts of 782 words, and 3 and 6 bursts of 1,057
                           words (ONUs 20 and 60). Each must be accepted, with
                           BURSTS and STRUCTURES equal to the sum of its burst
                           counts (8 for the first), and every map must equal
                           the map check's model. In every map burst *j* of an
                           ONU must start floor(*j* x 78,125 / *K*) units after
                           its burst 0, and each ONU's first burst must follow
                           the region of the ONU before it, packed from unit 0
``test-top-bwa-no-room``   ONUs 2 and 3 have single-burst fixed flows that
                           leave 360 to 640 units free at the end of the frame.
                           ONUs 5, 6 and 7 have one idle allocation each, of
                           classes 1, 2 and 3, polled in every map, and only
                           one or two polls of 236 units fit. DYNAMIC is read
                           40,000 cycles after each of five syncs. Bits 15:0
                           must equal the dynamic bursts of that map and bits
                           31:16 the three polls due less the polls in the map,
                           and at least four maps must be compared
``test-top-bwa-cap-fixed`` ONUs 0 to 15 have 32 fixed flows each, of four
                           bursts of 0 or 1 word (2,048 fixed structures), and
                           512 idle allocations of classes 1 to 3 on ONUs 16 to
                           127 are polled in every map, with QUANTUM 100. Once
                           the commit's STATUS is read, a software quiet window
                           of 500 to 3,000 units is asked for, starting in free
                           time. If the table is refused, STATUS must give
                           the size rule (bit 4) and the next four maps must
                           grant nothing. If it is taken, each of them must
                           hold a dynamic structure, one must hold a quiet
                           structure, and QUIET must read bits 31 and 30 clear
                           at the end. A taken table needs more than 2 x
                           ALLOC_COUNT structures a map, so the grant model is
                           left out and the map check allows the map
                           partition's 4,096
========================== ====================================================

All three passed on seed 1 on ``66bbb05``, where ``test-top-bwa-cap-fixed``
sees its table refused for size (STATUS 0x14). Each
outcome of ``test-top-bwa-cap-fixed`` was also run once on a copy of the test
with 31 flows an ONU (taken, with dynamic polls and the quiet window in the
maps) and with 33 (refused for size), and both passed.

Port reset tests
~~~~~~~~~~~~~~~~

``make test-top-ports`` runs the tests of ``dv/top/tests/cw_port_reset_tests.svh``
in the default build, each on seed 1 and each also in ``make test``. A
``port_reset`` test resets the block twice, first with the rest of the block
quiet and then in mid-traffic, and lets ``rst_n`` fall right after a cycle in
which its own port has a transfer open. From the falling edge to the first
ready cycle ``s_ds_tready``, ``s_cpu_tready``, ``m_us_tvalid``,
``m_cpu_tvalid``, ``ser_valid`` and ``win_valid`` must stay low, and PREADY
too while ``rst_n`` is low. A fabric frame and a CPU transfer wait at the
closed ports through the reset. We take the cycle in which ``s_ds_tready``
rises as the first ready cycle, because the specification opens every port
in it, and in that same cycle an APB read of ID begins. The read must answer
the ID without PSLVERR, ``s_cpu_tready`` must be high as well, both waiting
transfers must be taken in that cycle, and it must come at most 8,320 cycles
after the release. The CPU transfer cut by a reset must never reach the ONU,
and the one taken in the first ready cycle must arrive as the first message
of a restarted sequence (sequence number 0, ``restart`` set).

====================== ========================================================
Test                   Stimulus and checks
====================== ========================================================
``port_reset_ds``      A 9,600-byte frame is ten beats in; its remaining beats
                       are taken as a frame of their own from the first ready
                       cycle and must reach the line
``port_reset_us``      ``m_us_tready`` held low with a frame offered; no frame
                       from before the reset may leave
``port_reset_cpu_in``  Three beats of a transfer for the ONU already taken
``port_reset_cpu_out`` ``m_cpu_tready`` held low with a 0x83 event offered (five
                       messages for an ONU ID nobody holds). After the reset no
                       transfer for that ID may come until five new messages
                       give exactly one new 0x83 event
``port_reset_apb``     A write of ALARM_MASK whose access phase begins as
                       ``rst_n`` falls must complete with PSLVERR after the
                       release, and ALARM_MASK must then read its reset value
``port_reset_rx``      Four words into a burst; the receiver model finishes the
                       window while the block is in reset, and the aligner's
                       FOUND, LATE, MISSING, CUT_SHORT and TIMED_OUT must read 0
                       once it is ready
``port_reset_ser``     Bursty serializer ready, reset inside a gap; the first word
                       taken afterwards must start frame 0
``pad_bytes``          Four 25 Gb/s ONUs with one allocation of 196, 199, 197 and
                       198 words, so that their one-codeword bursts of 1,920,
                       1,945, 1,930 and 1,940 bytes carry 0, 1, 2 and 4 pad bytes;
                       each ONU's frames must arrive
``last_lane``          Back-to-back 64-byte frames on one port ID with two map
                       structures per frame, until a TC frame ends with an idle
                       header of length 0 right after the last fragment of a
                       frame (within 16 frames); every frame must arrive
``lob_disable``        One ONU is ranged (as in ``closes_ranged``) and goes dark.
                       Loss of burst and loss of signal must set ALARM bits 1
                       and 0 and ALARM_STATUS, keep ``irq`` low while masked,
                       raise it when unmasked, and survive a clear while
                       raised. The lost ONU is disabled (ONU_STATUS state 5,
                       disable message for its serial number), then enabled
                       (state 0, enable message), after which ALARM_STATUS
                       bit 1 is low and its clear holds. Loss of signal stays,
                       because no window is due once the ONU is lost
====================== ========================================================

At 10 Gb/s a unit is 2 bytes and every coded length is even, so no grant
leaves a pad byte there, and the 10 Gb/s pad points stay waived for that
reason. The framer sends an idle header of length 0 in the last 8 bytes as
its end fill, whatever came before it, so ``idle_of_no_payload`` looks for an
end fill right after a whole item, which is the case that ``last_lane``
builds.

All ten passed on seeds 1, 2 and 3 (``TOP_SEED``) on the RTL of ``5ec7205``,
in 18 to 64 s each under ``make -j2 test-top-ports`` on the shared machine.
In ``make check``, ``port_reset_ds``, ``port_reset_us``,
``port_reset_cpu_out``, ``port_reset_apb``, ``pad_bytes``, ``last_lane`` and
``lob_disable`` run in ``make coverage`` and the other three in ``make
test``.

The ``traffic`` runs of the default build run the test ``enc_counters``
(``TOP_TEST_traffic``), which is ``traffic`` with reads of the encoder's
CODEWORDS and SHORTENED after its last check, so the default build has no
run of ``traffic`` alone. On seed 1 both tests drew the same 120
downstream and 20 upstream frames and passed the same checks, three more in
``enc_counters``. The two counters must lead
the codewords and TC frames that the line parser found by at most four
codewords and one frame, which is what the encoder's output register, the
PSBd stage and the gearbox hold, and a write to CODEWORDS must answer
PSLVERR.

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

In the runs recorded up to ``e1d8689``, ``make test-top`` passed on seeds 1,
2 and 3 (``TOP_SEED``), every test ending with no failed check and every
dumped codeword passing the NumPy parity check, in 2 min 17 s pinned to two
cores. That tree had no itercap, mapcap or timeout test. The traffic test
also passed in the Verilator build (``make top-verilator``), and ``make
target-top-noise`` passed on seed 1 for both channels.

The runs below, recorded in ``910e108``, were made on seed 1 only (itercap,
mapcap, timeout and backlog also on seed 2), on a machine shared with other
simulations (load average 20 to 60 on 8 cores), so their times are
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

Cover points
------------

The cover points are cover properties in bound modules
(``dv/checkers/cw_*_cover.sv``) and one covergroup of the ONU model
(``burst_cover`` in ``cw_onu``, on the bursts the model puts on the line). Port points
are bound to ``cw_olt`` and see its ports only; the others are bound to the unit
that holds the signals. ``make coverage`` lists every point with its count and
the runs that hit it in ``build/coverage/covers.txt``, and fails on a point that
no run hits unless ``dv/coverage/cover_waivers.txt`` gives the reason. The table
below comes from the ``make coverage`` run of this release, on seed 3 at the
top level (``test-`` names are the top-level tests, named by their ``make
test`` targets, the others unit testbench runs, named as in
``mk/coverage.mk``). It hit 148 of the 154 points. The six left are waived:
the four 10 Gb/s pad points, which the burst format rules out,
``report_before_map_start``, which only the 2,048-ID build reaches (``make
target-top-report-edge`` hits it in the simulator), and
``pending_at_slot_sent``, which no test reaches yet (see the README's Known
issues).

======================================= ======================= ============================================================
Cover point                             Coded in                Hit by
======================================= ======================= ============================================================
``key_write_while_armed``               ``cw_aes_cover.sv``     test-ctl-crypt
``key_write_while_locked``              ``cw_aes_cover.sv``     test-ctl-crypt
``assured_cut_in_quiet_map``            ``cw_bwa_cover.sv``     bwa bwa_small
``assured_deferred_at_cap``             ``cw_bwa_cover.sv``     bwa bwa_small
``assured_granted``                     ``cw_bwa_cover.sv``     bwa bwa_small
``best_effort_deferred_at_cap``         ``cw_bwa_cover.sv``     test-top-cap_classes
``best_effort_granted``                 ``cw_bwa_cover.sv``     bwa bwa_small test-top-cap_classes
``burst_deferred_whole``                ``cw_bwa_cover.sv``     bwa bwa_small
``non_assured_deferred_at_cap``         ``cw_bwa_cover.sv``     test-top-cap_classes
``non_assured_granted``                 ``cw_bwa_cover.sv``     bwa bwa_small test-top-cap_classes
``pending_after_slot_sent``             ``cw_bwa_cover.sv``     bwa bwa_small
``pending_at_slot_sent``                ``cw_bwa_cover.sv``     not hit: No test sends a burst header with the pending flag
                                                                in the cycle that a slot of the same ONU is published.
``quiet_requests_meet``                 ``cw_bwa_cover.sv``     test-ctl-quiet_meet
``report_at_map_start``                 ``cw_bwa_cover.sv``     bwa bwa_small
``report_before_map_start``             ``cw_bwa_cover.sv``     not hit: Reached only in the 2,048-ID build at P = 8, which
                                                                make coverage does not build; make target-top-report-edge
                                                                hits it in the simulator and fails if it does not.
``report_less_later_grants``            ``cw_bwa_cover.sv``     bwa bwa_small test-top-cap_classes
``cap_consecutive``                     ``cw_dec_cover.sv``     dec_p8_short test-ctl-alarm_bits
``cap_consecutive_across_bursts``       ``cw_dec_cover.sv``     dec_p8_short test-ctl-alarm_bits
``cap_reached``                         ``cw_dec_cover.sv``     dec_p8_cap dec_p8_short dec_p8_stall test-ctl-alarm_bits and
                                                                2 more
``dropped_item``                        ``cw_dec_cover.sv``     dec_p8_overflow dec_p8_runs dec_p8_stall test-ctl-alarm_bits
                                                                and 1 more
``empty_token``                         ``cw_dec_cover.sv``     dec_p8_overflow dec_p8_reset dec_p8_rest dec_p8_runs and 10
                                                                more
``forced_ok``                           ``cw_dec_cover.sv``     dec_p8_cap
``forced_stop``                         ``cw_dec_cover.sv``     dec_p8_cap dec_p8_stall
``psbd_at_gear_byte_20``                ``cw_dsf_checker.sv``   dsf_phy_short_frames
``end_fill_header``                     ``cw_dsf_cover.sv``     dsf_build_end_fill test-ctl-alarms test-ctl-quiet_meet
                                                                test-top-cap_classes and 10 more
``fragment_across_enable_change``       ``cw_dsf_cover.sv``     test-ctl-ds_enable
``fragment_across_key_switch``          ``cw_dsf_cover.sv``     test-ctl-crypt
``fragment_at_frame_end``               ``cw_dsf_cover.sv``     dsf_build_clear dsf_build_crypt dsf_build_end_cut1
                                                                dsf_build_end_cut2 and 11 more
``fragment_continued``                  ``cw_dsf_cover.sv``     dsf_build_clear dsf_build_crypt dsf_build_end_cut1
                                                                dsf_build_end_cut2 and 11 more
``idle_of_no_payload``                  ``cw_dsf_cover.sv``     dsf_build_end_fill test-top-last_lane
``table_read_waits``                    ``cw_dsq_cover.sv``     dsq_random
``table_write_meets_lookup``            ``cw_dsq_cover.sv``     dsq_remap
``cpu_refused_at_kept_slots``           ``cw_msg_cover.sv``     msg_1 msg_2 msg_3
``cpu_taken_while_ranging_waits``       ``cw_msg_cover.sv``     msg_1 msg_2 msg_3
``urgent_into_full_queue``              ``cw_msg_cover.sv``     msg_1 msg_2 msg_3
``acknowledged_event``                  ``cw_olt_cover.sv``     test-top-lob_disable test-top-port_reset_apb
                                                                test-top-port_reset_cpu_out test-top-port_reset_ds and 1
                                                                more
``apb_first_cycle``                     ``cw_olt_cover.sv``     test-top-port_reset_apb test-top-port_reset_cpu_out
                                                                test-top-port_reset_ds test-top-port_reset_us
``apb_wait``                            ``cw_olt_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``cpu_first_cycle``                     ``cw_olt_cover.sv``     test-top-port_reset_apb test-top-port_reset_cpu_out
                                                                test-top-port_reset_ds test-top-port_reset_us
``ds_first_cycle``                      ``cw_olt_cover.sv``     test-top-port_reset_apb test-top-port_reset_cpu_out
                                                                test-top-port_reset_ds test-top-port_reset_us
``failed_event``                        ``cw_olt_cover.sv``     test-top-lob_disable
``m_cpu_held``                          ``cw_olt_cover.sv``     test-top-port_reset_cpu_out
``m_us_held``                           ``cw_olt_cover.sv``     test-ctl-alarms test-top-backpressure test-top-port_reset_us
``port_frames_in_a_row``                ``cw_olt_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 16 more
``queue_full_event``                    ``cw_olt_cover.sv``     test-top-port_reset_cpu_out
``reset_before_ready``                  ``cw_olt_cover.sv``     test-top-port_reset_apb test-top-port_reset_cpu_out
                                                                test-top-port_reset_ds test-top-port_reset_us
``reset_in_apb_transfer``               ``cw_olt_cover.sv``     test-top-port_reset_apb
``reset_in_burst``                      ``cw_olt_cover.sv``     test-top-port_reset_ds test-top-port_reset_us
``reset_in_cpu_event``                  ``cw_olt_cover.sv``     test-top-port_reset_cpu_out
``reset_in_cpu_transfer``               ``cw_olt_cover.sv``     test-top-port_reset_cpu_out
``reset_in_ds_traffic``                 ``cw_olt_cover.sv``     test-top-port_reset_ds
``reset_in_line_traffic``               ``cw_olt_cover.sv``     test-top-port_reset_apb test-top-port_reset_cpu_out
                                                                test-top-port_reset_ds test-top-port_reset_us
``reset_in_us_traffic``                 ``cw_olt_cover.sv``     test-top-port_reset_us
``s_cpu_held``                          ``cw_olt_cover.sv``     test-top-port_reset_apb test-top-port_reset_cpu_out
                                                                test-top-port_reset_ds test-top-port_reset_us
``s_ds_held``                           ``cw_olt_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 16 more
``ser_gap_1``                           ``cw_olt_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``ser_gap_32``                          ``cw_olt_cover.sv``     test-top-backpressure
``ser_gap_64``                          ``cw_olt_cover.sv``     test-top-backpressure
``ser_held``                            ``cw_olt_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``windows_1``                           ``cw_olt_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``windows_32``                          ``cw_olt_cover.sv``     test-top-cap_classes test-top-mapcap test-top-overflow
``windows_64``                          ``cw_olt_cover.sv``     test-top-cap_classes test-top-mapcap
``delimiter.clean``                     ``cw_onu`` (covergroup) test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``delimiter.few``                       ``cw_onu`` (covergroup) test-top-delimiter
``delimiter.limit``                     ``cw_onu`` (covergroup) test-top-usa_mismatch
``delimiter.over``                      ``cw_onu`` (covergroup) test-top-delimiter test-top-usa_mismatch
``line_rate.auto_0``                    ``cw_onu`` (covergroup) test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``line_rate.auto_1``                    ``cw_onu`` (covergroup) test-top-cap_classes test-top-minburst test-top-pad_bytes
``pad.bytes[0]``                        ``cw_onu`` (covergroup) test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``pad.bytes[1]``                        ``cw_onu`` (covergroup) test-top-cap_classes test-top-pad_bytes
``pad.bytes[2]``                        ``cw_onu`` (covergroup) test-top-cap_classes test-top-pad_bytes
``pad.bytes[3]``                        ``cw_onu`` (covergroup) test-top-cap_classes test-top-minburst
``pad.bytes[4]``                        ``cw_onu`` (covergroup) test-top-cap_classes test-top-pad_bytes
``pad_by_rate.bytes[0]_x_auto_0``       ``cw_onu`` (covergroup) test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``pad_by_rate.bytes[0]_x_auto_1``       ``cw_onu`` (covergroup) test-top-cap_classes test-top-pad_bytes
``pad_by_rate.bytes[1]_x_auto_0``       ``cw_onu`` (covergroup) not hit: At 10 Gb/s a unit is 2 bytes and every coded length
                                                                (information bytes in 8-byte steps plus 336 per codeword) is
                                                                even, so the burst format rules out any pad byte.
``pad_by_rate.bytes[1]_x_auto_1``       ``cw_onu`` (covergroup) test-top-cap_classes test-top-pad_bytes
``pad_by_rate.bytes[2]_x_auto_0``       ``cw_onu`` (covergroup) not hit: At 10 Gb/s a unit is 2 bytes and every coded length
                                                                (information bytes in 8-byte steps plus 336 per codeword) is
                                                                even, so the burst format rules out any pad byte.
``pad_by_rate.bytes[2]_x_auto_1``       ``cw_onu`` (covergroup) test-top-cap_classes test-top-pad_bytes
``pad_by_rate.bytes[3]_x_auto_0``       ``cw_onu`` (covergroup) not hit: At 10 Gb/s a unit is 2 bytes and every coded length
                                                                (information bytes in 8-byte steps plus 336 per codeword) is
                                                                even, so the burst format rules out any pad byte.
``pad_by_rate.bytes[3]_x_auto_1``       ``cw_onu`` (covergroup) test-top-cap_classes test-top-minburst
``pad_by_rate.bytes[4]_x_auto_0``       ``cw_onu`` (covergroup) not hit: At 10 Gb/s a unit is 2 bytes and every coded length
                                                                (information bytes in 8-byte steps plus 336 per codeword) is
                                                                even, so the burst format rules out any pad byte.
``pad_by_rate.bytes[4]_x_auto_1``       ``cw_onu`` (covergroup) test-top-cap_classes test-top-pad_bytes
``cleared_0``                           ``cw_reg_cover.sv``     reg test-ctl-alarms
``cleared_1``                           ``cw_reg_cover.sv``     reg test-top-lob_disable
``cleared_2``                           ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``cleared_3``                           ``cw_reg_cover.sv``     test-ctl-alarms
``cleared_4``                           ``cw_reg_cover.sv``     test-ctl-alarms
``cleared_5``                           ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``cleared_6``                           ``cw_reg_cover.sv``     test-ctl-alarm_bits
``cleared_7``                           ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``held_masked_0``                       ``cw_reg_cover.sv``     reg test-top-lob_disable
``held_masked_1``                       ``cw_reg_cover.sv``     reg test-top-lob_disable
``held_masked_2``                       ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``held_masked_3``                       ``cw_reg_cover.sv``     reg test-ctl-alarms
``held_masked_4``                       ``cw_reg_cover.sv``     reg test-ctl-alarms
``held_masked_5``                       ``cw_reg_cover.sv``     reg test-ctl-alarm_bits test-top-overflow
``held_masked_6``                       ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``held_masked_7``                       ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``held_unmasked_0``                     ``cw_reg_cover.sv``     reg test-ctl-alarms test-top-lob_disable
``held_unmasked_1``                     ``cw_reg_cover.sv``     test-top-lob_disable
``held_unmasked_2``                     ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``held_unmasked_3``                     ``cw_reg_cover.sv``     test-ctl-alarms
``held_unmasked_4``                     ``cw_reg_cover.sv``     test-ctl-alarms
``held_unmasked_5``                     ``cw_reg_cover.sv``     test-ctl-alarm_bits
``held_unmasked_6``                     ``cw_reg_cover.sv``     test-ctl-alarm_bits
``held_unmasked_7``                     ``cw_reg_cover.sv``     test-ctl-alarm_bits
``raised_0``                            ``cw_reg_cover.sv``     reg test-ctl-alarms test-top-lob_disable
``raised_1``                            ``cw_reg_cover.sv``     reg test-top-lob_disable
``raised_2``                            ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``raised_3``                            ``cw_reg_cover.sv``     reg test-ctl-alarms
``raised_4``                            ``cw_reg_cover.sv``     reg test-ctl-alarms
``raised_5``                            ``cw_reg_cover.sv``     reg test-ctl-alarm_bits test-top-overflow
``raised_6``                            ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``raised_7``                            ``cw_reg_cover.sv``     reg test-ctl-alarm_bits
``write_at_sync``                       ``cw_reg_cover.sv``     test-ctl-shadow
``disabled_entered``                    ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``disabled_to_free``                    ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``discovered_entered``                  ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``discovered_to_disabled``              ``cw_rng_cover.sv``     rng_4
``discovered_to_ranging``               ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``drift_corrected``                     ``cw_rng_cover.sv``     rng_2 rng_4
``drift_stopped``                       ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``free_entered``                        ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``free_to_discovered``                  ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``loss_of_burst``                       ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``lost_entered``                        ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``lost_to_disabled``                    ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``lost_to_free``                        ``cw_rng_cover.sv``     rng_2 rng_4
``operation_entered``                   ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``operation_to_disabled``               ``cw_rng_cover.sv``     rng_2 rng_4
``operation_to_lost``                   ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``ranging_entered``                     ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``ranging_to_disabled``                 ``cw_rng_cover.sv``     rng_2 rng_4
``ranging_to_free``                     ``cw_rng_cover.sv``     rng_2 rng_4
``ranging_to_operation``                ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``known_serial_while_ranging``          ``cw_rng_cover.sv``     rng_2 rng_4
``offset_before_delay_ack``             ``cw_rng_cover.sv``     rng_2 rng_4 test-top-lob_disable
``response_with_held_free_id``          ``cw_rng_cover.sv``     rng_2 rng_4
``event_lost``                          ``cw_stat_cover.sv``    stat test-ctl-alarm_bits
``read_meets_update_s1``                ``cw_stat_cover.sv``    stat test-ctl-alarm_bits
``read_meets_update_s2``                ``cw_stat_cover.sv``    stat test-ctl-alarm_bits
``read_meets_update_s3``                ``cw_stat_cover.sv``    stat test-ctl-alarm_bits
``burst_off_its_time``                  ``cw_usa_cover.sv``     usa_1 usa_2 usa_3 usa_4
``discovery_response``                  ``cw_usa_cover.sv``     test-top-lob_disable usa_1 usa_2 usa_3 and 1 more
``good_after_late``                     ``cw_usa_cover.sv``     usa_1 usa_2 usa_3 usa_4
``good_after_missing``                  ``cw_usa_cover.sv``     test-ctl-alarms test-top-closes test-top-delimiter
                                                                test-top-missing and 5 more
``late_burst``                          ``cw_usa_cover.sv``     usa_1 usa_2 usa_3 usa_4
``missing_burst``                       ``cw_usa_cover.sv``     test-ctl-alarms test-top-closes test-top-delimiter
                                                                test-top-lob_disable and 6 more
``one_codeword_burst_at_minimum``       ``cw_usa_cover.sv``     test-top-cap_classes test-top-lob_disable test-top-minburst
                                                                usa_1 and 3 more
``allocation_cut``                      ``cw_usd_cover.sv``     test-top-closes test-top-overflow usd_1 usd_2 and 1 more
``fragment_across_key_switch_upstream`` ``cw_usd_cover.sv``     test-ctl-crypt
``fragment_continued_upstream``         ``cw_usd_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
``fragment_split_upstream``             ``cw_usd_cover.sv``     test-ctl-alarm_bits test-ctl-alarms test-ctl-crypt
                                                                test-ctl-ds_enable and 18 more
======================================= ======================= ============================================================

Points of the plan that are not coded, and why:

* The rows of *Where requests meet* in the interface specification that have
  no cover point in the table below. Their outcomes are checked at the ports
  where a test names one, but nothing shows the two requests meeting.
* The allocation class ``fixed``: its structures come from the committed fixed
  schedule, not the class engine, and the map model compares them with every
  map of every top-level test.

Each row of *Where requests meet* is listed below with its cover points.

============================================ ==================================
Requests                                     Cover points
============================================ ==================================
Software write to a table entry that the     ``table_write_meets_lookup`` and
datapath reads in the same cycle             ``table_read_waits`` (queue
                                             manager tables only)
Software read of a counter that the datapath ``read_meets_update_s1`` to
updates in the same cycle                    ``read_meets_update_s3``
Shadow-bank commit against frame sync        ``write_at_sync``
Key write against a switch                   ``key_write_while_armed``,
                                             ``key_write_while_locked``
DS_ENABLE write against a frame being built  ``fragment_across_enable_change``
Queue report against the start of a map      ``report_at_map_start``,
                                             ``report_before_map_start``
Queue report against grants of the same      ``report_less_later_grants``
allocation published after its burst's map
Message-pending flag against a published     ``pending_at_slot_sent``,
message slot of the same ONU                 ``pending_after_slot_sent``
Quiet window asked by ranging and by         ``quiet_requests_meet``
software at one map start
Message for a full ONU queue                 ``queue_full_event``
CPU transfer against the last 16 free pool   ``cpu_refused_at_kept_slots``
slots
Ranging delay or deactivate for a queue the  ``urgent_into_full_queue``
CPU has filled
CPU transfer while a ranging message waits   ``cpu_taken_while_ranging_waits``
for a pool slot
Discovery response against a free ID whose   ``response_with_held_free_id``
deactivate waits
Quiet window acknowledgment against the      none
later sub-windows of the window before
Offset of a ranging burst against the        ``offset_before_delay_ack``
acknowledgment of the delay
Delay retransmission against the ranging     none
grant
Response of a known serial number against    ``known_serial_while_ranging``
its ID's ranging
Acknowledgment against an ONU reset,         none (``acknowledged_event`` and
assignment or superseding ranging message    ``failed_event`` see the events
of the same ONU                              only)
Two frames of one port ID from the fabric    ``port_frames_in_a_row``
============================================ ==================================

Only the queue manager's tables have a table point. Their writes never wait,
because only the configuration port writes them, so what a datapath read of
the same entry returns in that cycle is left to the RAM. We have not checked
that against the row, which says the datapath access goes first. Their
register reads wait for a cycle without a datapath read of the same RAM, which
is the wait that the row describes. The DS_ENABLE point is hit, but
``ds_enable`` checks the timing of the change only to within two line frames,
because the framer's lead over the line is not visible at the ports.

``ds_enable`` passed on seeds 1, 2 and 3 (``make test-ctl-ds_enable``,
``test-ctl-s2-ds_enable`` and ``test-ctl-s3-ds_enable``), and so did
``quiet_meet``. On seed 1, ``ds_enable`` made 1,686
writes and 5 of the 11 frames cut at a frame end had their fragments under
different DS_ENABLE values, and ``quiet_meet``
saw 4 ranging windows, each in the map after a software window and followed
by the next one. Both also passed on the RTL of ``5ec7205``, so neither shows
a fault of that tree. A copy of the allocator that takes software's quiet
window ahead of ranging's failed ``quiet_meet`` (no ranging window reached the
line), and the copy is not kept. A framer that kept a frame's first DS_ENABLE
value for its later fragments was not tried, but we expect it to pass
``ds_enable``, because its headers and payload would still agree and its last
continued fragment lies within the two frames that the test allows.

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
``make target-ctl-seeds`` on seeds 2 and 3 (``CTL_MORE_SEEDS``). Each run is
also a target of its own (``test-ctl-<name>`` and ``test-ctl-s2-<name>``). As
for the tests above, ``shadow``, ``crypt``, ``alarm_bits`` and ``alarms``, and
of the tests run once ``quiet_meet`` and ``ds_enable``, run in ``make
coverage`` in place of ``make test``.
They use three more pieces of the environment.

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
``alarm_bits``     Alarm bits 5, 6 and 7, each set, held while masked, into
                   ``irq`` when unmasked and gone after its clear, and four
                   counters read above 2^32 (see below)
``ds_enable``      DS_ENABLE written about every 200 cycles for eight frames
                   under a backlog of 1,500- to 9,600-byte frames on encrypted
                   port IDs, so that some writes fall between two fragments of
                   one frame. Every frame must arrive intact, which holds only
                   if each fragment is encrypted as its own header says, and no
                   line frame from two after the last write (which clears the
                   bit) may carry an encrypted fragment
``quiet_meet``     Ranging asks for 10 Gb/s quiet windows of 20,000 units every
                   8 frames, while software asks for a 25 Gb/s window of
                   100,000 units again as soon as QUIET shows its last request
                   taken, for 30 frames. At the map start after a software
                   window both requests wait. In every such map ranging's
                   window must come alone and the software window must follow
                   in the next map, no map may hold windows of both rates, and
                   at least one such meeting must happen. With ranging enabled
                   the test's ONU, which is not ranged, gets no grants, so the
                   map check stops after the first three frames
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

Results on seed 1 as recorded in ``2be2947`` (the act25 and act_mixed rows
in ``8908125``), on the shared machine (load from other simulations, so the
times are upper bounds):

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
``test-ctl-act25``              passed, RANGED 4 after 36 frames of   130 s
                                72, 4 responses at 25 Gb/s
``test-ctl-act_mixed``          passed, RANGED 4 after 30 frames of   115 s
                                80, 2 responses at each rate
``target-ctl-activation``       passed, RANGED 16 after 162 frames    197 s
                                of 240, 10 ranging retries, 29
                                corrections
=============================== ===================================== =========

The ``alarm_bits`` test reaches the alarms that no port stimulus of the test
build raises, each through one force that stands for the condition the ports
cannot make:

* bit 6, unit timeout: the decoder's configuration acknowledgment is held low
  for one read, which must end in PSLVERR and count one in CFG_TIMEOUTS;
* bit 7, statistics events lost: an ONU burst holds one data allocation and 60
  empty ones, its first codeword is damaged at a BER of 5% in four frames so
  that its header checks fail or correct, and software reads the header bank
  all the while. Those reads alone lost no event (24,544 reads against about
  250 header checks on seed 1). We take this to be because the ports give a
  bank at most one event every other cycle, which its queue of four absorbs
  under back-to-back reads (an argument, not a proof), so the bank's queue is
  also held full for two cycles at eight of the header checks. EVENTS_LOST of that bank must be nonzero and at most
  three per hold, and no other bank may lose an event;
* bit 5, decoder overflow: once upstream traffic is over, the decoded stream
  is held for twelve frames, as in ``overflow``, and DROPPED must be nonzero.

Counter values above 2^32 cannot be reached in simulation, so the same test
writes four counters (US_FRAMES, US_BYTES, DS_FRAMES and DS_BYTES of one port
ID each way) through the RAM behind them before traffic starts, with values
from 128 below a carry into the high word to several words above it. After
the run each must read, low word first, as its load plus what the fabric
monitor and the ONU model counted, with a nonzero high word, and
COUNTER_HIGH and the high word of another counter must return the latched
word. No table of the test builds makes a map outlast its frame, so the
same test pulses the allocator's deadline alarm by a force and checks alarm
bit 2 set, masked, unmasked while held and cleared. The allocator's own
testbench reaches the deadline itself with early syncs. The ONU model answers only
quiet windows of its own rate, so no test puts a response of the wrong rate
into a window. Two rules are not checked at the ports: that ranging hands over at most two assign messages per
frame, and that one ONU is ranged at a time.


Activation tests
----------------

The tests of ``dv/top/tests/cw_act_tests.svh`` (``make test-act-<name>``)
reuse the activation test's ONUs, bound and checks, give each ONU the
profile of its own rate once it has its ID, and check ONU_EQD against
Teqd x 78,125 x *b* minus the round trip at the ONU's own *b*. The first
five run in ``make test``, the last two in ``make target-ctl``.

================== ============================================================
Test               Stimulus and checks
================== ============================================================
``reassign``       One ONU loses its first assign message and answers the next
                   window: it is sent the same ID, RESPONSES is 1, KNOWN at
                   least 1 and RANGE_FAILED 0
``lost_delay``     The ONU's round trip grows by 100 bits after its response,
                   so the first ranging burst is corrected, and the
                   correction is lost. Every delay the ONU takes after the
                   first must be within 24 bits of Teqd x 78,125 x 16 minus
                   its round trip, so a burst under the old delay must not
                   correct the new one again
``refused``        Two ONUs answer one window while the CPU fills the
                   broadcast queue, so one assign is refused (a 0x83 event
                   with the ranging bit). The ONU answers again and is given
                   the same ID: RESPONSES 2, RANGE_FAILED 0
``teqd``           Teqd 3: CONTROL.ENABLE refused at Teqd 0, DRIFT_HOLD reads 8
                   after reset, and a 40-bit step is corrected without an
                   overshoot, to within 16 bits after 60 frames
``rate25``         Two 25 Gb/s ONUs with QUIET_RATE 1, then traffic both ways
``mixed``          Two 10 Gb/s and two 25 Gb/s ONUs with QUIET_RATE 2, so the
                   windows alternate in rate and each ONU answers its own
``pool``           128-ONU build: the CPU keeps the pool full with messages
                   for IDs 32 to 48, which nobody holds. Its transfers are
                   refused at the 16 kept slots and no ranging message is
                   refused while two ONUs are activated
================== ============================================================

Each window has one rate (*Discovery* in the interface specification), so
10 and 25 Gb/s ONUs can never answer one window together; ``mixed`` puts
both on one PON with windows of both rates instead.

Results on seed 1, on the shared machine, each run taking 3 to 5 minutes
under the load of other simulations:

======================== ======================================================
Target                   Result
======================== ======================================================
``test-act-reassign``    passed, RANGED 1 after 28 frames of 38, two responses,
                         RESPONSES 1, one retry
``test-act-lost_delay``  passed, RANGED 1 after 22 frames of 30, one message
                         lost, two retries, every delay after the first within
                         24 bits
``test-act-refused``     passed, RANGED 2 after 22 frames of 52, three
                         responses, RESPONSES 2
``test-act-teqd``        passed, RANGED 1 after 17 frames of 36, the step
                         corrected without an overshoot
``test-act-rate25``      passed, RANGED 2 after 19 frames of 44
``test-act-mixed``       passed, RANGED 4 after 32 frames of 72
``test-act-pool``        passed, RANGED 2 after 20 frames of 44, 29,765 CPU
                         transfers refused, 16 slots free at the end
======================== ======================================================

On ``84c0135``, whose ranging unit looks up no serial number and takes no
delay events and whose message engine keeps no pool slots for ranging (run
with that commit's ONU model), ``reassign`` gives the ONU a second ID
(RESPONSES 2, ranging of the first ID never ends), ``lost_delay`` ends with a
delay 100 bits off (the correction applied twice), and ``pool`` refuses 9
ranging messages and ranges neither ONU. Every activation test checks
DRIFT_HOLD's reset value of 8, which read 6 in those runs and in a run of
``rate25``; ``refused``, ``teqd`` and ``mixed`` were not run on that RTL.

Review cases at the top level
-----------------------------

The tests of ``dv/top/tests/cw_fix_ctl_tests.svh`` drive the review cases
R50, R56, R57 and R58, a broadcast flood and a delay sent one TC frame late
through the whole block. They were written from the specification alone. All
their ONUs share one downstream parser, which hands every map and message to
each of them and logs every message on the line, so 17 ONUs cost little more
than one. A cut feeder is an ONU that neither hears the line nor sends.
``disable_full`` and ``bcast_full`` run in ``make test``. The other four run
in ``make target-ctl``: three first activate five or 16 ONUs (about 50 and 120
frames), and ``delay_late`` waits up to 100 frames for a 48-bit step to be
taken off at Teqd 3.

========================= =====================================================
Target                    Stimulus and checks
========================= =====================================================
``test-act-lost_pool``    16 ONUs in operation. The CPU fills every unicast
                          queue to 15 messages, which the ONUs lose, so every
                          queue is held and the CPU keeps 240 slots. With
                          TIMEOUT 12, ID 0's ONU drifts 30 bits and never
                          acknowledges its correction while the other 15 are
                          cut, and their deactivates take the rest of the kept
                          slots (FREE_SLOTS 0). ID 0 is cut next, so its
                          deactivate waits for a slot. ID 0 reads free after
                          one or two sweep passes, and a new ONU then answers
                          software windows. If it is given ID 0, its response
                          must have arisen no earlier than three TC frames
                          before ID 0's deactivate reached the line. An assign
                          that gives an ID to a new serial number must follow,
                          on the line, a deactivate for that ID or a disable of
                          its holder, and no two ONUs that hear the line hold
                          one ID
``test-ctl-cpu_wait``     The same pool and all 16 ONUs cut, so 16
                          deactivates take the kept slots, then a disable of a
                          lost ID that waits for a slot. Four CPU transfers
                          must be taken within two frames, no beat waiting
                          over 32 cycles, each refused with a 0x83 event
                          without the ranging bit, while FREE_SLOTS stays 0 and
                          no disable reaches the line
``test-act-disable_full`` Two ONUs in operation. The CPU keeps broadcasts
                          coming at QUEUE_DEPTH 4, and once one is refused both
                          ONUs are disabled, one right after the other. The
                          second is enabled and a third ONU joins through a
                          ranging window. No two ONUs may hold one ID (the ONU
                          models, and overlapping bursts at the receiver),
                          every ID handed to a new serial number on the line
                          follows a deactivate or disable, and the disabled ONU
                          holds no ID
``test-ctl-bcast_full``   One ONU, QUEUE_DEPTH 15 and the CPU refilling the
                          broadcast queue for about 30 frames, while it sends
                          six messages to the ONU and the ONU's round trip
                          grows by 24 bits. Each message must reach the line
                          within ONU_COUNT / 4 + 1 frame syncs plus three TC
                          frames of the later of its transfer and the end of
                          the ONU's message before it, in order. A correction
                          must reach the ONU within the same bound of the
                          offset that trips it, CORRECTIONS must equal the
                          delays the ONU took, the ONU must land within 16
                          bits, and no two unicast messages may follow each
                          other in a TC frame during the flood
``test-act-quiet_behind`` Teqd 2 and five ONUs with a fixed flow of eight
                          bursts a frame (about 48 descriptors a frame).
                          Ranging's window of 156,250 units from unit 60,000,
                          and a software window of 30,000 units asked for while
                          it is in progress. One new ONU aims its response at a
                          gap in the last frame of ranging's window, the other
                          answers the software window. RANGE_ERROR and DROPPED
                          stay 0, and each ONU's first delay is within 24 bits
                          of Teqd x 78,125 x 16 minus its round trip
``test-act-delay_late``   Teqd 3, DRIFT_HOLD at its reset value and one 48-bit
                          step in the ONU's round trip, taken off in about
                          five corrections. The CPU keeps the broadcast queue
                          full (QUEUE_DEPTH 15) until a delay for the ONU has
                          reached the line right after a TC frame with 16
                          messages, at most 40 frames. The ONU must then land
                          within 8 bits for 12 frames in a row within 100
                          frames of the step, never 8 bits early, STOPPED
                          stays 0, and CORRECTIONS equals the delays the ONU
                          took
========================= =====================================================

Results on seed 1, each run taking 1.5 to 5 minutes on the shared machine,
as recorded in ``144545a``. The first column is the RTL of ``5ec7205``,
without the changes to the ranging unit and the message engine for these
cases, the second the same tree with both merged.

========================= ================================== ==================================
Target                    ``5ec7205``                        With both changes
========================= ================================== ==================================
``test-act-lost_pool``    failed: the new ONU's response of  passed: the response of frame
                          frame 164 was given ID 0 while     164 was given ID 1, and ID 0's
                          ID 0's deactivate waited until TC  deactivate reached the line in
                          frame 177                          TC frame 177
``test-ctl-cpu_wait``     failed: no CPU transfer taken in   passed: four transfers in 40
                          90,000 cycles, no 0x83 event       cycles, each refused with 0x83
``test-act-disable_full`` failed: the second disable         passed: the second disable still
                          refused, two ONUs on ID 1, their   refused, but its ONU forgot its
                          bursts overlapping                 ID; the new ONU on ID 2
``test-ctl-bcast_full``   failed: none of six messages and   passed: all six in time and in
                          no correction on the line during   order, two corrections, the ONU
                          the flood                          5 bits off
``test-act-quiet_behind`` failed: the response in the        passed: RANGE_ERROR and DROPPED
                          window's last frame dropped        0, both first delays within 24
                          (DROPPED 1), no delay              bits
``test-act-delay_late``   failed: the flood kept every       passed: the first correction in
                          correction off the line for 40     the TC frame after a full one,
                          frames (as in ``bcast_full``);     four corrections, the ONU 6 bits
                          the step was still taken off       off and never early
========================= ================================== ==================================

Messages, burst headers and the age limit
-----------------------------------------

Three short tests of the default build drive rules of the interface
specification at the top level: the message count of a TC frame, the
message slot of a bad burst header and the age limit. Each takes the fewest
frames that reach its case, and each runs in ``make test``.

========================= =====================================================
Target                    Stimulus and checks
========================= =====================================================
``test-top-msg_frame``    Early in one line frame (5,000 cycles after its
                          sync) the CPU sends four broadcasts and one unicast
                          message to each of the 16 ONUs, none of which has a
                          grant, at QUEUE_DEPTH 4. All must be taken in that
                          frame, so the next sweep stages the 20 together. No
                          TC frame may carry more than 16 messages, and the 20
                          must appear once each, whole (bytes 0, 2 and 3 as
                          the engine writes them, the rest as sent), in the
                          sweep's order from that sync's *s*: the first 16 in
                          the first TC frame that holds any, which must be
                          the sweep frame plus one or two, and the last four
                          in the one after
``test-top-bad_header``   Two ONUs with one fixed burst a frame, no traffic,
                          a message-slot period of 1 and three upstream
                          messages each. In their second granted frame ONU 3's
                          burst header has two bit errors that its HEC cannot
                          correct, and ONU 7's names ONU 3 under a good HEC.
                          The codewords stay clean. Those two slots must not
                          reach the CPU, and the other four must, each once
                          and as a 0x81 transfer of its own ONU. BH_BAD and
                          MSG_DISCARDED must read 2, MSG_SENT and UP_SENT 4
``test-top-age_sweep``    AGE_LIMIT 1 and one 10 Gb/s ONU with a fixed flow of
                          eight 40-word bursts a frame. Frame A (500 bytes)
                          starts in the last burst of one frame and ends in
                          the seventh burst of the next (units 68,399 and
                          58,634), so it is open for 0.875 frames across one
                          sync. Frame B (500 bytes) is open for exactly three
                          frames, and short frames follow each on the same
                          port ID. A and both short frames must arrive whole,
                          and B errored once, with FRAMES_GOOD 3,
                          FRAMES_ERRORED 1, FRAMES_DROPPED 0 and
                          FRAGS_DISCARDED 1 (the rest of B)
========================= =====================================================

Two knobs of the ONU model serve these tests, as fields of a burst fault. A
bad header flips bits of the burst header after its HEC is computed, trying
bit pairs until the receiver's check rejects the header, because some pairs
are miscorrected into a third single-bit error. Another ONU's ID can also be
written into the header with a good HEC. A held burst fills its allocations
with idle encapsulation and keeps the ONU's frames queued, which places a
frame's cut in the burst the test chooses. The ONU set-up also carries the
message-slot period into the ONU profile and the map model.

Some rules leave room, and the tests read them as follows. The first TC frame
must take 16 messages, which assumes that its header is built after the sweep
has staged them. The specification does not say when in the line frame the
header is built. The header counts in BH_BAD and its slot, which carries a
message, in MSG_DISCARDED. A frame open longer than the limit may be closed at any later visit of the
sweep, since no bound is given. Frame B's rest therefore comes 0.875 frames
after the third sync it crosses.

On the RTL of ``c256ce5``, without ``f0ba5b2`` (a staged message counts
until the framer takes it), ``93dd075`` (the message slot of a bad burst
header is dropped) and ``aee3dab`` (a frame is closed for its age only past
the limit), each failed as follows on seed 1, and each passed with them.

========================= =====================================================
Target                    Failure seen
========================= =====================================================
``test-top-msg_frame``    TC frame 3 carries 17 messages, and the 17th message
                          of the sweep is there instead of in TC frame 4
``test-top-bad_header``   both slots of the bad headers reach the CPU,
                          MSG_SENT and UP_SENT read 6 and MSG_DISCARDED 0
``test-top-age_sweep``    frame A leaves errored and its rest is discarded:
                          FRAMES_GOOD 2, FRAMES_ERRORED 2, FRAGS_DISCARDED 2
========================= =====================================================

Design review cases
-------------------

The tests of ``dv/top/tests/cw_review_tests.svh`` (``make test-review-<name>``)
drive design review cases that need the whole block. ``key_timing`` and
``report_distance`` run in ``make test``, and ``disable`` in ``make
target-review``.

===================== =========================================================
Test                  Stimulus and checks
===================== =========================================================
``key_timing``        Review R35 in two rounds, each with one switch frame *S*
                      for four ONU IDs that carry no traffic. Two are armed
                      early, and a KEY_WRITE to their old slot is placed at the
                      frame sync of *S* + Teqd + 2, one in each round with its
                      access phase one cycle before that sync (so it counts in
                      the sync cycle and must be refused) and one in that sync
                      cycle (accepted). The other two are armed around the
                      frame sync of *S* - 1, and a KEY_WRITE to their old slot
                      in frame *S* + Teqd + 2 tells a switch at *S* from one at
                      *S* + 1. An arm that counts before that sync must switch
                      at *S*. Every access phase is read off the APB signals,
                      and the frame syncs are predicted as in ``shadow``
``report_distance``   Review R54: the drain of ``bwa_drain`` at Teqd 3 with
                      four frames of backlog on each allocation and a fixed
                      allocation of 16,200 words, whose region reaches about
                      unit 77,000. The dynamic burst then ends the frame, and
                      the report in its first codeword reaches the allocator
                      after map *F* + Teqd + 2 has started. The grant model must
                      see a report counted Teqd + 3 maps after its burst's map,
                      and every map must equal the model's
``disable``           Review R28: two ONUs are activated, then the first is
                      disabled and enabled by ONU_COMMAND. It must forget its
                      ID on the disable message, read as disabled in
                      ONU_STATUS, and be found and ranged again after the
                      enable, within the activation bound and with an ID that
                      the other ONU does not hold
===================== =========================================================

On seed 1, ``key_timing`` placed the KEY_WRITEs at -1, 5, 0 and 6 cycles
from the sync that ends the lock and the arms at -2, 4, -1 and 5 cycles from
the sync of *S* - 1, and every arm took effect at *S*. ``report_distance``
compared 20 maps, 14 of them with reports near their start, and counted
reports up to 6 maps on, in 90 s. ``disable`` ranged both ONUs in 20
frames and the enabled ONU again 13 frames after its enable, as ONU ID 0.

The grant model also checks the rule of *Queue reports* that a report counts
by map *F* + Teqd + 3 at the latest, *F* being its burst's map, with Teqd
taken as the largest written in the test. It makes such a report count in
every state it keeps and prints the longest distance it saw.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the rules that random simulation reaches
least often: a word or cell lost or handed out twice, items out of order, a
queue pushed past its places and an access left without an answer. Each proof
has a harness in ``formal/`` that instantiates the RTL at a small size, drives
its inputs freely within the rules of its neighbours, and keeps ghost state
(shadow counts, a watched word, serial numbers) for the properties. Yosys reads
the harness with ``read_slang``, which takes a clocked ``assert property`` of
one expression only, so every formal property is written that way. Reset may
come in any cycle after the first. The same rules are written as concurrent
assertions in the bound checkers of ``dv/checkers``, which the unit
testbenches of ``make test`` load: ``words_in_order``, ``ready_when_room``,
``prefetch_takes`` and ``offered`` in ``cw_fifo_checker`` and
``cw_fifo_ram_checker``, ``pready_bounded``, ``pready_once`` and
``request_in_access`` in ``cw_reg_checker``, ``queue_room`` in
``cw_usa_checker``, ``entry_names_arrivals`` and ``arrivals_named`` in
``cw_dec_in_checker``, ``taken_once``, ``free_accounted`` and
``free_cell_ready`` and ``drained_all_free`` in ``cw_dsq_checker``,
``frame_left_once`` and ``frame_none_lost`` in ``cw_usd_rsm_checker``,
``slot_linked_from_ingress``, ``slot_freed_by_holder``, ``slot_head_held``,
``slot_tail_held``, ``kept_slots`` and ``flight_bounded`` in
``cw_msg_checker``, ``follows_order``, ``codeword_framed``,
``codeword_entry``, ``token_words`` and ``entry_in_step`` in
``cw_dec_out_checker``, and ``pick_before_read`` in
``cw_bwa_compile_checker``. The checker's ``follows_order`` compares the
whole tag of each word, so it also holds the proof's ``pushed_first`` and
``rest_marked``.

Most proofs close with ABC's PDR engine (``abc pdr``), which finds its own
inductive invariant and so proves the property for every reachable state with
no depth bound. The two decoder proofs are k-inductions with Yices through
``smtbmc``, strengthened by helper assertions. ``dec_order`` runs at k = 6,
with helpers that tie the ghost state to the RTL's overflow placeholder
(``ovf_valid``, ``ovf_tag``, ``ovf_codewords``). ``dec_out`` runs at k = 1,
and its helpers are described below. The reassembly check is bounded: PDR did
not finish, and a k-induction would need invariants over the packed port-ID
state in the RAM, the three write-back registers and the working register,
which we have not written. It runs 25 cycles from reset with ABC's
``bmc3`` on a build of two cells. That depth takes a frame that fills both
cells of the build, 16 lanes of eight bytes, from its first fragment to the
egress queue. The task ``frame`` finds such a clean 128-byte frame leaving at
step 24, the earliest step under that task's steering. The same depth
covers the clearing of the state RAM, fragments of one port ID back to back
inside the three-event forwarding window and a sweep visit that closes a
frame. It does not cover longer histories, such as two frames of that size
back to back or two sweep visits of one port ID. The cover task must reach a
frame leaving at its last lane, one closed by a new first fragment and one
closed by a sweep. A planted fault
that drops the errored close of an open frame by a new first fragment fails
``none_lost`` at step 12, on this build and on a build of four cells.

================= ======================= ======================================
Proof             RTL and size            Properties
================= ======================= ======================================
``fifo_flop``     ``cw_fifo``, 4-bit      The count equals pushes less pops and
                  words, depth 3          stays within the depth, ready and
                                          valid follow it, and a word picked
                                          freely at its push leaves with the
                                          same data after exactly the words
                                          ahead of it
``fifo_ram``      ``cw_fifo_ram``, 4-bit  As above with the three-word prefetch,
                  words, depth 4          and a held word is offered within
                                          three cycles
``reg_apb``       ``cw_reg`` with the     Under the APB4 master rules, PREADY
                  top's units (unit 3     comes only in an access phase, once
                  absent),                per access and at most 16 cycles after
                  acknowledgments free    it begins. At most one unit request is
                                          open, and only during an access. An
                                          error response reads zero
``usa_queue``     ``cw_usa_track`` and    The cutter's stream never holds more
                  ``cw_usa_cut``          than four waiting items beside the
                                          one leaving (``usa_total`` at most 5),
                                          for any receiver timing (task
                                          ``bound``). While the receiver keeps
                                          the close rule, no burst is found
                                          with four items in view, so every
                                          burst found is cut (task ``rule``)
``dec_order``     ``cw_dec_in``, P = 2    Every arrival is named by exactly one
                                          order queue entry, in arrival order. A
                                          codeword or token entry names one
                                          arrival and keeps its kind. A dropped
                                          item names the oldest sequence number
                                          of its run and the codewords of its
                                          newest burst, and a rest token's entry
                                          holds *r* - 1. The order queue never
                                          overflows, and with room in it no
                                          arrival waits three cycles
``dsq_cells``     ``cw_dsq_freelist``, 4  No cell is handed out while it is
                  cells                   held, the free count plus the cells
                                          held is always 4, and while a cell is
                                          free the ready buffer is empty for at
                                          most four cycles
``dsq_queues``    ``cw_dsq``, 2 port IDs, No cell is handed out while a frame,
                  2 ONUs, 8 cells,        queue, the reader or the chain walker
                  reserve 1               holds it, none is given back that is
                                          not held, and once every accepted
                                          frame has left and nothing is in
                                          ingress or the walker, all 8 cells
                                          are free
``usd_order``     ``cw_usd_rsm``, 2 port  Every frame of a port ID that took a
                  IDs, 2 cells            cell leaves the egress queue once,
                                          never a frame that did not start, and
                                          a new frame of the port ID closes the
                                          one before it within two cycles
``msg_queue``     ``cw_msg_ingress`` and  A pool slot leaves the free list only
                  ``cw_msg_queue``, 1     while free and comes back once, is
                  ONU, 4 slots, 1 kept    linked only from the ingress, freed
                  slot                    only by the queue that holds it and
                                          met at a head or tail only by that
                                          queue (task ``own``). A CPU transfer
                                          never takes a kept slot (``kept``).
                                          A message in flight ends by the
                                          (RETRY_LIMIT + 1) x TIMEOUT-th sweep
                                          step of its ONU after its first
                                          transmission (``bound``)
``dec_out``       ``cw_dec_out``, P = 2   Every output word belongs to the
                                          oldest order entry not yet sent, so
                                          items leave in order and never
                                          interleave. A codeword item has
                                          sop on its first word, eop on its
                                          last and the byte count of its
                                          length, and the *k*-th codeword item
                                          carries the result of the *k*-th
                                          loaded entry. Tokens leave as
                                          one-word items, a rest token as its
                                          count of them with the last one
                                          marked, and a dropped item with its
                                          flag
``bwa_pick``      ``cw_bwa_compile``, 128 ``pick_any`` is read (in CMP_WAIT or
                  ONUs, 1,024             CMP_ENTRY with the head advance
                  allocation IDs          ready) only after the head advance
                                          has passed ADV_PICK since the last
                                          reset. This is the argument for
                                          mutant 31 and is run by ``make
                                          mutants-equiv``, not ``make formal``
================= ======================= ======================================

The harnesses abstract the neighbours as follows.

* ``usa_queue`` replaces the correlator by its window rules: an
  ``rx_start`` opens the next commanded window and closes the open one, a
  window ends at any word or with a time-out in a cycle without a word, and
  hits, word positions and window contexts are free. The receiver may send a
  word in every cycle. The ``rule`` task also assumes the close rule of
  *Receiver windows*: windows closed early, less the cycles with neither a
  word nor a close, never above two.
* ``dec_order`` numbers the arrivals in their ``onu`` field and carries the
  running codeword count of each burst in ``info_len``, fields that the order
  logic passes through. Sequence numbers rise by 0 or 1 per arrival, a token
  is one word and never a discovery response, a burst has at most 181
  codewords (*Missing codewords*) and a run has fewer than 128 arrivals. The
  order queue count starts at any value up to 32 after reset, so that short
  traces reach a full queue. The engine loads only an offered slot.
* ``dsq_cells`` lets the rest of the queue manager take a ready cell in any
  cycle and give back cells in any order and at any time, which covers every
  order of enqueue, dequeue, tail drop, over-length discard and table commit.
  It follows one cell, picked freely, which may come back only while held,
  and counts the others. It does not model the queues themselves.
* ``dsq_queues`` drives the whole queue manager. Fabric beats follow the
  rules of ``cw_dsq_checker`` (valid and beat held while stalled, full beats
  before the last, one port ID per frame) with any length, so runts,
  over-long frames, admission drops at the reserve and ordinary frames all
  occur. The framer's ready, frame sync and register accesses (held until
  their acknowledgment, so thresholds, quanta, the shadow bank and its
  commit all change freely) are free. Beat data is zero and no property reads
  cell data. One cell, picked freely, is followed as in ``dsq_cells``.
* ``usd_order`` drives parser events as the parser makes them: a header,
  then one lane per 8 bytes with ``fin`` on the last (or a header with
  ``fin`` for an empty fragment), lost lanes ending a fragment with a cut,
  and nothing while ``ev_hold`` is high. Free cells, ages, ONU-down flags
  and register reads are free. Frames are told apart by port ID only, so the
  check does not follow cell contents. The unit only compares a fragment's
  loss count and allocation ID with the ones stored for its port ID, so the
  harness drives one bit of each, which still gives both outcomes, and ONU
  IDs 0 to 3, in and out of the build's two ONUs.
* ``dec_out`` numbers the order entries in their ``onu`` field and puts the
  kind in the status field. A rest token carries its word count less one (at
  most 3) in the offset field and has its last flag set. A codeword's
  length is 1 to 64 bytes, one or two words, which keeps the items short
  but still crosses a word boundary. The engine loads an entry only for a codeword
  whose order entry is in, and reports each loaded entry done once, in any
  order, with its load number as the iteration count. The decision and
  channel RAMs are replaced by a model whose reads return free data
  (``formal/cw_dec_ram_free.sv``), so the data words and the corrected bit
  count are not checked. No property reads them, and the emitter's control
  never depends on them. The engine marks each result forced or not freely,
  so a forced codeword goes through the syndrome check before it is counted
  and sent. The check reads the same free data, so its outcome is free too,
  and only the order around it is proved. The order queue keeps its full 32
  places. The cover task alone is steered: the output is always ready, the
  engine loads an entry as soon as one is free and reports a result in every
  cycle in which an entry waits for one, and no result is forced.
* ``bwa_pick`` cuts the compiler's gather, its length pipeline and its
  placement RAM to free outputs, so the allocation tables, lengths and
  placement words are free in every cycle. That allows more behaviour than
  the unit has, so the proof holds for the unit too. Start and abort are
  free.
* ``reg_apb`` assumes an APB4 master: a setup cycle before every access
  phase, address and data held until PREADY, and no access phase in the cycle
  after PREADY.
* ``msg_queue`` leaves out the egress, the pool RAM and the CPU output. The
  CPU and ranging keep valid and their fields until ready, register resets
  name a real ONU, burst headers never meet a full acknowledgment buffer,
  and the frame number moves on by one at each sync. Only the message fields
  that the queues read are free (ONUs 0, 1 and 0xFF, the header type and
  bit 32, message byte 1, the ranging type and the assigned ONU), and the
  event buffer's fill is free. TIMEOUT is 1 or 2, RETRY_LIMIT 0 or 1 and
  QUEUE_DEPTH 1 to 3, fixed from reset. A freed slot waits 2 cycles before
  reuse instead of 20, since that delay only guards the egress's read. The
  ownership properties follow one slot, picked freely, and the bound one
  ONU.

Each proof was also run once on a copy of the RTL with a planted fault, and
each made the target fail: a FIFO that takes a word while full whenever its
output is ready (``fifo_flop``), an acknowledgment limit of 15 cycles
(``reg_apb``, at cycle 19), USA_CROWDED of 5 (``usa_queue_bound``, at step
15), USA_CROWDED of 3 and a close rule that allows three (``usa_queue_rule``,
at steps 11 and 12), a placeholder that
keeps its old codeword count, one that takes the newest sequence number as its
oldest and an order room test one entry too generous (``dec_order``), a
watermark that also moves when a returned cell is used (``dsq_cells``) and a
new first fragment that closes an open frame without sending it
(``usd_order``). The last fault, and a FIFO that reads at its write pointer,
also fail the bound checkers in ``make test-usd`` and ``make test-common``, and
a placeholder with the wrong oldest sequence number fails ``cw_dec_in_checker``
in the decoder's ``p8_runs`` run. These copies are not kept.

A proof that hits the time limit of its ``.sby`` file, or ends undecided,
fails the target. ``dsq_cells`` follows one cell, because a form that
followed every cell at once took 97 s to over 420 s with PDR from run to
run. The results below are from ``make formal`` on 2026-12-20 with three
proofs side by side (``FORMAL_JOBS=3``, where the target's default is four),
each with a time limit of 240 s, on the shared machine at a load of about 15
to 20 on 8 cores, so the times are upper bounds.

=============== ======================== ============== ========
Proof           Depth                    Engine         Time
=============== ======================== ============== ========
``fifo_flop``   unbounded (PDR)          abc pdr        2 s
``fifo_ram``    unbounded (PDR)          abc pdr        28 s
``reg_apb``     unbounded (PDR)          abc pdr        7 s
``usa_queue``   unbounded (PDR)          abc pdr        4 s
(rule task)     unbounded (PDR)          abc pdr        8 s
``dec_order``   k-induction, k = 6       smtbmc yices   40 s
``dsq_cells``   unbounded (PDR)          abc pdr        44 s
``usd_order``   bounded, depth 18        smtbmc yices   46 s
(cover task)    all three covers reached smtbmc yices   22 s
``msg_queue``   three tasks
(``own``)       bounded, depth 32        abc bmc3       114 s
(``kept``)      unbounded (PDR)          abc pdr        9 s
(``bound``)     bounded, depth 44        abc bmc3       38 s
=============== ======================== ============== ========

The whole target took 74 s in that run, which had no ``msg_queue``. The two
``usa_queue`` rows were measured on their own with ``formal/run.py``, on the
aligner's four-place queue, and the three ``msg_queue`` tasks on their own as
well (three side by side, 114 s in all), where ``own`` took up to 406 s on
the loaded machine.

A run of ``make formal`` on 2026-12-21 with ``dec_out`` and ``dsq_queues``,
four proofs side by side at a load of about 40 on 8 cores, failed on time:
``dsq_cells``, the ``usd_order`` check and the ``dec_out`` cover task reached
their limits of 240 s. A second run at a load of about 20 passed, with
``dec_out_prove`` (a PDR proof in that form) as its one known failure, in
306 s:

================ ======================== ============== ========
Proof            Depth                    Engine         Time
================ ======================== ============== ========
``fifo_flop``    unbounded (PDR)          abc pdr        4 s
``fifo_ram``     unbounded (PDR)          abc pdr        63 s
``reg_apb``      unbounded (PDR)          abc pdr        5 s
``usa_queue``    unbounded (PDR)          abc pdr        8 s
``dec_order``    k-induction, k = 6       smtbmc yices   51 s
``dsq_cells``    unbounded (PDR)          abc pdr        111 s
``dsq_queues``   bounded, depth 24        abc bmc3       103 s
(cover task)     reached at step 23       smtbmc yices   52 s
``usd_order``    bounded, depth 18        smtbmc yices   140 s
(cover task)     all three covers reached smtbmc yices   48 s
``dec_out``      unbounded (PDR),         abc pdr        243 s
                 undecided                               (limit)
(cover task)     both covers reached,     smtbmc yices   83 s
                 depth 24
================ ======================== ============== ========

Every proof that closes has a time limit of 600 s, so that a loaded CI
machine does not fail it on time, and the reassembly tasks have 900 s. A copy
of the reader that never frees the last cell of
a frame fails its ``none_lost`` at step 23, and the same copy fails
``drained_all_free`` in the ``order`` test of ``make test-dsq``.

The queue manager's queues are chains in the link and frame-record RAMs.
The admission reserve is the parameter ``DSQ_RESERVE`` (150 cells in the
product), so that ``dsq_queues`` can build the unit with 8 cells and a
reserve of one. Its check is bounded at 24 cycles with ABC's ``bmc3``. Its
cover task shows why that depth means something: the shortest frame is
accepted, linked, chosen, read and sent, and its cell is free again, at step
23. The check therefore holds for every order of enqueue, dequeue, tail drop
and table commit within the life of one short frame, but not for longer
histories such as a full buffer or a queue of several frames. PDR ran for
six minutes on the same harness and was still at its fifteenth frame, and the
bounded search took 5 minutes to reach step 25 on the loaded machine.

The message engine's proof ``msg_queue`` is bounded in two of its three
tasks. The kept slots close with PDR. PDR did not close the ownership rules
in the three minutes it was given once, and no k-induction was written,
since its invariants would run through the queue lists in the link RAM. The
ownership and in-flight rules are therefore checked by ABC's ``bmc3`` from
reset: ``own`` to depth 32 and ``bound`` to depth 44. With one ONU a sweep is two operations
of four cycles, so depth 44 reaches a message sent, a second sweep that
retransmits or gives it up, and a third visit. Depth 32 reaches a slot
taken, freed by a bad or refused transfer or by an ID assignment's flush,
returned and taken again, but not a queue of two messages popped after its
first was sent. A planted fault that loads the head from the tail at a pop
is therefore not found by ``own`` (it fails the checker's ``slot_head_held``
in ``make test-msg``), while one that frees the head slot instead of the
slot of a bad transfer fails ``own`` at cycle 13, and one that lets the CPU
take the last kept slot fails ``kept`` at cycle 26. These copies are not
kept. Each sweep step carries its frame down the pipeline, so that a step
decided after its sweep has ended still stamps its message with that sweep's
frame. On an RTL whose late step took the next sweep's frame, the ``bound``
task failed at cycle 35: the message waited one sweep too many.
ABC's counterexamples from this harness cannot be turned into a Yosys
witness (``yosys-witness`` stops with an assertion error), so ``sby``
reports them as ERROR rather than FAIL. Either way the target fails. The
traces were read by replaying ABC's inputs and initial values in the
simulator. The Murphi models of ``make model`` cover the protocol.

The reassembly check stays bounded and does not cover frame data. At four
cells a whole frame needs a header and 32 lane events after the two cycles of
clearing, and neither PDR (19 minutes, still at its fourteenth frame) nor a
bounded check at depth 40 (7 minutes to reach step 20) came near it. The build
of the proof therefore has two cells, the smallest the unit's cell numbering
allows, and the check goes to depth 25, past the step at which the frame task
sees a frame that fills both cells leave. An unbounded proof needs helper
invariants that tie the packed port-ID state to the write-back and working
registers, and those have not been written.

``dec_out`` is proved by k-induction at k = 1. The helper assertions describe
every state the emitter can be in, so that the induction needs no longer
history:

* The order queue's count, pointers and push number agree, and every held
  entry is as the harness pushed it. Its number is its slot and the lap it
  was written in, which keeps adders out of the 32 per-slot terms. With the
  number written as the head's number plus the slot's distance, Yices gave
  no answer within 400 s.
* The output FIFO holds at most three words beside the word being
  assembled, and its pointers agree with its count.
* The words in flight, the output FIFO's oldest first and then the word being
  assembled, continue the output from the word expected next. Each has the
  next position (entry number and word index), the kind and framing of its
  entry and, for a codeword, the next codeword result in load order. They end
  where the emitter stands in the head entry: its next word of a codeword
  being sent or of a rest token, or word 0.
* While the emitter checks, counts or sends, it holds the head's tag and
  word count and a finished entry. A rest token's word count is within its
  entry.
* The syndrome check runs only in the emitter's check state. There it is
  still reading, or its last group is in exactly one of the three stages that
  end in ``check_done``. In every other state all its stages are empty.
* The loaded entries run from the emitter's entry for ``out_used`` places,
  each either waiting for its result or finished with its own load number,
  and the word being assembled reads the entry the emitter has just left or
  still holds.

The proof is an induction because PDR did not close an earlier form of
this harness in the three to six minutes it was given. The induction proves
the rules and helpers as one assertion. In the one run with an assertion each, on a word-level model,
Yices took 401 s, against 125 to 205 s in seven runs of the single
assertion. Two planted faults, on copies of ``cw_dec_out.v`` that are not
kept, fail the proof: an emitter that gives a
codeword item the result of the next entry, and one that ends a rest token a
word early. Each fails the induction within seconds, and a bounded check from
reset finds it at step 10 and step 3. The rules also run as
``cw_dec_out_checker`` in the decoder testbench, where a copy that emits the
result of the next entry failed ``codeword_entry`` in ``p2_hard``. The
checker's ``entry_in_step`` runs with the rest of the checker in every run of
the decoder testbench.

The check's helper above ties the syndrome check to the emitter. Without it
the induction can start from an entry marked forced with the check idle, and
the emitter then enters its check state, which no other helper allows. The
script leaves the harness's start flop, its one flop with an initial value,
a word-level cell. Mapped to a gate-level flop with the rest of the design,
it becomes a Boolean in the SMT model, which the witness writer of
``smtbmc`` reads as a bit vector, and writing a counterexample's witness file
stops with a solver error (an extract applied to a Boolean). With the check
in the unit, the first planted fault was applied again to a copy: the
induction fails, and a bounded check from reset fails at step 10, first on
the helper for the word being assembled, which already carries the wrong
result. Its counterexample and witness were written without error. The
rest-token fault was not run again on that RTL. A check takes more than 112
cycles at P = 2, so the cover task does not reach the check state, and only
the induction speaks for it.

The decoder output proof and the reassembly check were run on their own
with ``formal/run.py`` on 2026-12-21, at most two side by side, on the shared
machine at a load of 30 to 45 on 8 cores. The times below are from the last
run of each task, with the range over the runs of the same form where there
were several. The last column gives the same tasks in the form of the tree
before them (PDR for ``dec_out``, four cells and depth 18 for
``usd_order``), run at the same load, so that the two columns compare:

==================== ================== ============== ========== ===========
Task                 Depth              Engine         Time       Other form
==================== ================== ============== ========== ===========
``dec_out_prove``    k-induction,       smtbmc yices   164 s      281 s, PDR
                     k = 1                             (125 to    undecided
                                                       205 s)     at its 240
                                                                  s limit
``dec_out_cover``    both covers        smtbmc yices   53 s       107 s
                     reached, depth 24
``usd_order_check``  bounded, depth 25  abc bmc3       409 s      73 s (depth
                                                       (243 to    18, 4
                                                       409 s)     cells,
                                                                  Yices)
``usd_order_cover``  three covers       smtbmc yices   16 s       34 s (depth
                     reached, depth 13                            18)
``usd_order_frame``  reached at step    smtbmc yices   30 s       (none)
                     24, depth 25                      (25 to
                                                       189 s)
==================== ================== ============== ========== ===========

These five tasks took 506 to 672 s, against 495 s in the other form,
because the deeper reassembly check costs more than the decoder output proof
saves. ``bwa_pick`` (11 s) runs in ``make mutants-equiv`` and is not part of
the sum. The reassembly harness narrows the loss, allocation and ONU inputs
(see above), because at full width the check took 430 s at depth 25 and
Yices reached only step 20 of it in 5 minutes. PDR on the narrowed two-cell
harness was still at its eleventh frame when its 420 s ran out. The frame
task searches only for the whole frame, with the parser sending whole
fragments of the watched port ID and no register reads, frame ticks or ONUs
down. As a cover of the full harness it took 217
s. Cover tasks write their traces as witness files only, because writing the
VCD of the frame trace once took 74 s. The ``dec_out`` cover task is
steered, because unsteered it took 71 s. ``make formal`` as a whole was not
run with these measurements; the README gives its time in the CI run on
this tree.

With the syndrome check in the unit and its helper in the harness,
``dec_out_prove`` took 183 s beside its cover task (65 s) and 133 s alone,
with ``formal/run.py`` at a load of about 28 on 8 cores.

Coverage
--------

``make coverage`` builds the testbenches of ``make test`` again under
Verilator with line, branch and user coverage (``--coverage-line`` and
``--coverage-user``), runs tests in them, merges the data with
``verilator_coverage`` and sums it per unit with ``dv/coverage/report.py``.
It is part of ``make check``. The testbenches are the same as in the
simulator, with the cover modules of ``dv/checkers`` bound in. Only files
under ``rtl/`` count, and a unit is the directory below it. Every unit, and
the RTL as a whole, must reach 90% of its lines and 90% of its branches. A
branch is each arm of an ``if``, a ``case`` item and each side of a ``?:``, as
Verilator counts them. A line counts once however many instances it has,
and a branch once for each set of parameters its module is built with. The
merged data, the lcov file, the annotated sources and the unit table
(``summary.txt``, and ``summary.rst`` for the README) stay in
``build/coverage``.

Each testbench is built once for each set of parameters it runs with, and its
runs pick their test at run time (``+TEST`` at the top level, plusargs and
vector files in the unit testbenches), so a run costs its simulation and not a
build. The C++ is compiled in parallel (``-j``, ``COV_CXX_JOBS``, by default
one job a core) from 12 output groups, and the Verilator run-time files go
through ccache in ``build/coverage/ccache``, so that they are compiled once
for all builds. The top level compiles its run-once code without
optimization, because the function that registers its coverage points (about
40,000 lines) alone took minutes to compile at the default. Every run starts
from Verilator's random reset (``--x-initial unique`` and
``+verilator+rand+reset+2``) with the run's seed, as the simulator's runs start
from their two-state random state. Every build and every run is timed in
wall and CPU seconds, and ``build/coverage/times.txt`` lists them with the
sums of the builds and of the runs.

The top level runs a chosen list of tests, on seed 3 (``COV_SEED``), named by
their ``make test`` targets in ``mk/coverage.mk``: ``COV_TOP_TESTS_top`` for
the default test build and ``COV_TOP_TESTS_top_usr64k`` for the build with
the 64 KiB reassembly buffer (``-GUSR_CELLS=1024``). ``make test`` leaves
these targets out, so ``make check`` runs each test once. A run under
Verilator costs about five to ten times its run in the simulator, so the list
holds the tests that reach lines, branches or cover points that no unit
testbench and no other listed test reaches. A test joins the list with one
line, for example::

   COV_TOP_TESTS_top += test-top-usa_mismatch

and a run whose target is in ``dv/known_failures.txt`` may fail, leaving no
data. The decoder's P = 8 runs take their settings from ``mk/dec.mk`` and
also run here in place of ``make test``.

================================== ===========================================
Build                              Runs
================================== ===========================================
``tb_top``, default test build     ``backpressure``, ``delimiter``,
                                   ``minburst``, ``mapcap``, the port tests
                                   ``port_reset_ds``, ``port_reset_us``,
                                   ``port_reset_cpu_out``, ``port_reset_apb``,
                                   ``pad_bytes``, ``last_lane`` and
                                   ``lob_disable``, ``cap_classes``,
                                   ``usa_mismatch``, ``missing``, ``closes``
                                   and ``overflow``, and the control tests
                                   ``shadow``, ``crypt``, ``alarm_bits``,
                                   ``quiet_meet`` and ``ds_enable``
``tb_top``, 64 KiB reassembly      ``alarms``
``tb_bwa``, ``tb_bwa_small``       one run each
``tb_dec`` at P = 8                the eight P = 8 runs of ``make test-dec``
``tb_dsf_build``, ``tb_dsf_phy``   the default-size runs of ``make test-dsf``
``tb_dsq``                         the 13 tests at the default size
``tb_enc``                         the full frame and the short frames
``tb_msg``, ``tb_usd``             seeds 1 to 3
``tb_reg``, ``tb_stat``            one run each
``tb_rng`` (128 ONUs)              seeds 2 and 4
``tb_usa``                         seeds 1 to 4
``tb_common``                      the HEC vectors
``tb_ram``                         the wrapper shapes of ``make test-ram``
================================== ===========================================

Left out are the other top-level tests, the top-level builds at P = 8 and
P = 4 and with 256 ONUs or 2,048 allocation IDs (the decoder at P = 8 is
measured by its own testbench), the unit runs at other sizes, ``tb_aes``,
``tb_reg_all``, ``tb_dsq_shadow`` and ``tb_dec`` at P = 2, ``tb_smoke`` and
the environment's self-test, which has no RTL. In the last run that had
them, the control tests ``messages`` and ``reset``, the port tests
``port_reset_cpu_in``, ``port_reset_rx`` and ``port_reset_ser`` and the four
unit builds reached no line, branch or cover point that the runs above miss,
so they stay in ``make test`` only.

Exclusions stand in ``dv/coverage/exclusions.txt``, one a line with the file,
the lines (``all``, ``functions``, one line or a range) and the reason, and
the check fails on an entry that matches no point. A file excluded whole is
left out of the builds, and its statements count as excluded lines. There are
three entries. The AES S-box is a constant table of 256 case items placed
about 1,200 times, whose points alone made the top-level build 224 MB of C++
instead of 20 MB. The functions of the two RAM wrappers pick the macro shape
and are called only from ``localparam`` declarations, so they never run in
simulation, yet Verilator gives them points for every RAM size. Counted,
they held ``common`` at 69% of its lines and 51% of its branches in a run on
the last release.

A unit that stays below 90% after its tests were written can be listed in
``dv/coverage/known_misses.txt`` with its figure and the reason. The check
then reports the miss and fails only if the unit falls below that figure. No
unit is listed.

``missing``, ``closes`` and ``overflow`` are on the list because only they
reach the walk's recovery paths (bursts that never came, closed early or
overflowing). In a run of ``make coverage`` without them the deframer's
branches stood at 89.6%, and at 91.6% with them run on the same binaries.
The control test ``reset`` and the port tests ``port_reset_cpu_in``,
``port_reset_rx`` and ``port_reset_ser`` were tried the same way and changed
no figure. The README gives the figures per unit from the CI run on this
tree. ``make coverage`` writes both tables afresh
(``build/coverage/summary.rst`` and ``build/coverage/covers.rst``). The
uncovered lines and branches can be read in ``build/coverage/annotated``.

Not yet covered
---------------

Soft-decision channels and late bursts are modelled in part. ``make check``
runs each test of the default build and each control test on one seed, the
tests of the coverage list under Verilator and the others in the simulator.
``make target-top-seeds`` and ``make target-ctl-seeds`` run them on two more.
