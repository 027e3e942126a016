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
================= =============================================================

``make target-top-ds`` runs the downstream targets with no upstream grants, so
every map is empty (0 allocation structures, the TC header alone). The
source is throttled so that the model's view of the queue buffer stays under
three quarters full, which keeps every frame clear of the admission limits.

``ds_random`` offers random 64- to 9,600-byte frames whose port IDs come round
in a shuffled order, so all 4,096 port IDs carry frames within the run. It
fails on any idle filler while a frame accepted more than two frames earlier
is still queued, and on any idle byte in the downstream frames between the
first and the last one that the source kept busy. ``ds_rate`` offers
1,500-byte frames and requires at least 40 Gb/s of Ethernet bytes in each of
those frames.

========================= ========================================= =========
Target                    Result (seed 1, 16 ONUs, P = 2)           Required
========================= ========================================= =========
``ds_random``             4,096 port IDs used, frames 1 to 30 carry no
                          idle byte (about 42.1 Gb/s of Ethernet)    no idle
``ds_rate``               41.88 Gb/s of Ethernet in frames 1 to 6   40 Gb/s
========================= ========================================= =========

``make target-top-noise`` runs the ``traffic`` set-up with channel errors on
every burst: ``hard_noise`` at a hard-decision BER of 1e-2 with CONTROL's
hard-decision bit set, and ``soft_noise`` with soft values at 2.1e-2. At
these rates no codeword comes near 3% flipped bits, so every frame must
arrive intact.
The decoder's failure rate against the NumPy reference is measured by the
decoder's own target, not here.

Results
-------

``make test-top`` passed on seeds 1, 2 and 3 (``TOP_SEED``), every test ending
with no failed check and every dumped codeword passing the NumPy parity check.
It took 2 min 17 s pinned to two cores. The traffic test also passed in the
Verilator build (``make top-verilator``). ``make target-top-noise`` passed on
seed 1 for both channels.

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

Not yet covered
---------------

Soft-decision channels, drift, late bursts, discovery, messages, encryption
and the statistics unit are modelled in part or not at all. Each test runs on
one seed.
