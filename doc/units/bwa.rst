Bandwidth allocator
===================

The allocator builds one bandwidth map per frame and hands it out three ways:
as allocation structures to the framer (``bwa_map_*``), as burst descriptors
to the aligner (``bwa_desc_*``) and as allocation records to the deframer
(``bwa_rec_*``). This part grants the fixed class only. Fixed flows get
their grant in every frame, in one to eight bursts spread evenly over the
frame, and all fixed allocations of one ONU share its bursts, so the ONU pays
its burst overhead once per burst. The streams are described in the
architecture document and the registers in *Bandwidth allocator registers*.

=================== ===========================================================
Module              Job
=================== ===========================================================
``cw_bwa``          Map sequencing, deadline, message pass, registers, output
                    FIFOs, report table
``cw_bwa_tables``   Double-banked allocation table and ONU profiles
``cw_bwa_compile``  Commit check: placement and the line-time-ordered schedule
``cw_bwa_publish``  Schedule to structures, descriptors and records
``cw_bwa_len``      Burst length in units and bytes (seven-stage pipeline)
``cw_bwa_min8``     Earliest of the eight merge heads
=================== ===========================================================

Tables and commit
-----------------

The allocation table and the ONU profiles have two banks. Software reads and
writes the shadow bank, and the map logic uses the active bank. Each table
sits in ``cw_ram_sp`` wrappers, one per register word and bank. After reset
both banks are cleared, which takes max(ALLOC_COUNT, ONU_COUNT) + 1 cycles
(1,025 by default); ``bwa_init_done`` then rises and map 0, which is empty,
is published. Configuration requests are not answered before
``bwa_init_done``, and the outputs and ``usd_rpt_ready`` stay low.

A commit is checked at the first frame sync after it is written. The check
reads the shadow bank and compiles it into a schedule, the list of every
burst of the frame in line-time order with the allocations it carries. If
the table passes, the shadow schedule and the shadow tables become active in
one step. If not, STATUS shows why and nothing changes. The table windows
answer with an error from the commit write until the check ends, because the
check reads the shadow bank.

Placement
---------

An ONU's burst count *K* is the largest *k* among its fixed allocations.
Each ONU gets a reserved region, its overhead plus the units of its largest
possible burst: the burst header, the message slot if its period is not 0,
and the header and size of every fixed allocation it has. Regions are packed
from unit 0 in ONU order, and burst *j* of the ONU starts *j* x
floor(78,125 / *K*) units after its first. An allocation with *k* bursts is
carried in burst *j* when (*j* x *k*) mod *K* is below *k*, so it appears in
exactly *k* of the ONU's *K* bursts, spread evenly, and always in burst 0.
The start unit of a burst is its region start plus the ONU's overhead.

A table is refused for placement when an ONU's first region ends past
floor(78,125 / *K*), or when two regions overlap once all bursts are sorted
by time. It is refused for size when its fixed structures (the sum of *k*)
exceed 2 x ALLOC_COUNT. This rule can refuse a table that some other
arrangement would fit. Software must include in the overhead everything the
line needs between bursts: guard, preamble and delimiter. The overhead must
also be at least the aligner's ALLOWANCE plus the delimiter (20 units at
10 Gb/s and 18 at 25 Gb/s with the aligner's reset values), so that each
burst's delimiter falls inside its receiver window.

The check links each ONU's allocations with one pass over the table (highest
ID first, so the lists come out in ascending ID order), places the ONUs one
at a time, and then merges the eight groups of ONUs with 1 to 8 bursts. Each
group yields its bursts in time order, so the earliest of the eight group
heads is always the next burst. For each burst the ONU's list is walked once
and the included allocations are written to the schedule, followed by the
burst entry with its information words in a slot kept for it. While the list
is walked, the group's next head is loaded from the placement table and the
next burst is picked, so a burst costs the ONU's list length plus two cycles.

Example. ONU 3 runs at 25 Gb/s with overhead 40 and message period 2. It has
allocation 9 (*k* = 2, size 10) and allocation 12 (*k* = 1, size 4), so
*K* = 2. Its largest burst has 1 + 11 + 5 + 6 = 23 words (184 bytes), one
codeword of 520 coded bytes, 104 units, and its region is 144 units. Placed
first, its bursts start at units 40 and 39,102. Burst 0 carries both
allocations (17 words, or 23 with the message slot), burst 1 only
allocation 9 (12 words: 96 + 336 = 432 coded bytes, 87 units, a 435-byte
grant with 3 pad bytes).

Burst length
------------

For *W* information words, the codewords are *n* = floor((*W* + 227) x
147,169 / 2^25), the coded bytes *C* = 8 *W* + 336 *n*, and the units
ceil(*C* / 2) at 10 Gb/s or floor((*C* + 4) x 838,861 / 2^22) at 25 Gb/s.
Both reciprocals were checked over every input below 2^18 and 2^21. The
grant *L* is the units times the bytes per unit. Because *W* is whole words,
the last codeword always has at least 344 bytes, which the bound checker
asserts for every burst together with *L* - *C* below one unit.

Each map
--------

The map of frame *N* + 1 starts at the frame sync of frame *N*. In order:

#. the commit check, if a commit was written before this sync;
#. the message pass, which reads every active ONU profile (ONU_COUNT cycles)
   and marks the ONUs whose message-slot count is 0, then reloads the count
   with period - 1 or counts it down;
#. publication, one schedule entry per cycle while each output FIFO has
   room for 16 more entries.

The first burst of an ONU in the frame carries the message slot when the ONU
is marked. Its descriptor and burst record have ``msg`` set, its first map
structure has ``msg`` set, and 48 bytes are added to its length.

An allocation entry is the last of its burst when a burst entry or the end
of the schedule follows it, so publication holds each entry until the next
one is read. Publication turns a burst entry into a descriptor (``seq`` + 1 per
descriptor from 0 after reset, ``frame`` the map's frame number, ``kind``
data) and a burst record, and an allocation entry into a map structure and an
allocation record. The first structure of a burst has ``burst`` set and the
start unit, later ones start 0. Records follow the architecture document,
with ``msg`` 0 in allocation records. An empty schedule gives one map beat
with ``last`` and ``empty``. Maps are numbered locally, 0 after
initialization and one more per sync, so they match the framer's frame
numbers as long as its syncs start with frame 0.

Deadline and fallback
---------------------

A map whose check or message pass is still running 36,000 cycles after its
sync, or when the next sync arrives, is published at once as a fallback map.
A fallback map is the active schedule without message slots. The check is
abandoned (the commit stays pending and is checked at the next map), the
message-slot counts stay as they were, ``bwa_deadline_alarm`` pulses for one
cycle, MISSES counts one and STATUS bit 5 is set until the next normal map.
Publication itself always runs to the end. A sync that arrives while a map
is being published waits, and the next map starts when publication ends (up
to three syncs are held).

Reports
-------

``usd_rpt_ready`` is high from the end of initialization. Each report
overwrites the entry of its allocation ID in a ``cw_ram_1r1w`` table, which
software reads through REPORT. Reports for IDs at or past ALLOC_COUNT are
taken and dropped.

Output FIFOs
------------

================ ======= ========================================================
FIFO             Width   Depth
================ ======= ========================================================
Map              66      256 (the framer keeps two maps itself)
Descriptors      81      5 x 8 x ONU_COUNT + 64 (5,184 by default)
Records          56      5 x (2 x ALLOC_COUNT + 8 x ONU_COUNT) + 64 (15,424)
================ ======= ========================================================

A map has at most 8 bursts per ONU and 2 x ALLOC_COUNT structures, so each
FIFO holds five maximum maps plus slack.

Verification
------------

``make test-bwa`` runs, under the simulator, ``tb_bwa`` (128 ONUs, 1,024
IDs) twice, from reset with seed 1 and from a random two-state start of
``cw_bwa`` with seed 2, then ``tb_bwa_small`` (16 ONUs, 128 IDs) with the same
tests, and ``tb_bwa_2048`` (128 ONUs) and ``tb_bwa_256`` (256 ONUs) at 2,048
IDs with the build-time tables only. The reference model in
``bwa_tb_pkg`` computes the schedule, lengths, message slots, HECs and
records from this document, and a monitor compares every map beat,
descriptor and record in order, with random backpressure on all three
outputs. ``tb_bwa`` writes eight random tables (1 to 24 ONUs, *k* from 1 to
4, mixed rates, plus disabled, non-fixed, orphaned and disabled-ONU entries
that must stay out of the map), reads entries back, and follows each for
four frames. It also commits a table whose bursts overlap (refused, old bank
kept, table accesses refused while pending) and one with more than 2 x
ALLOC_COUNT structures (refused for size), writes a commit in the sync cycle
(taken at the next sync), checks reports, unmapped accesses and STATUS, and
forces the deadline twice by sending a second sync ONU_COUNT / 2 cycles after
the first, which is before the message pass (ONU_COUNT cycles) can end: once
plainly and once with a commit pending, which is then checked at the
following map. It resets the unit while a map is being published and
checks that the outputs stay low through reset and initialization, that an
access in the first cycle of ``bwa_init_done`` is answered, and that map 0 and
later tables come out as before. The bound checkers assert guard spacing between consecutive
bursts (each burst's region starts after the previous burst ends), the
bursts' fit in the frame, the last-codeword size, the grant rounding, the
output streams' handshakes, FIFO room, the alarm pulse and that the bank
changes only when a check passes.

================================== ========================================
Run                                Result
================================== ========================================
``tb_bwa``, seed 1                 40,047 passed, 0 failed
``tb_bwa``, random start, seed 2   41,066 passed, 0 failed
``tb_bwa_small``, seed 1           17,005 passed, 0 failed
``tb_bwa_2048``, seed 1            32,178 passed, 0 failed
``tb_bwa_256``, seed 1             33,714 passed, 0 failed
================================== ========================================

Map build time, from the sync to the last output entry, with the outputs
ready 80% of the time, for two tables with every allocation ID fixed. The
first spreads them over all ONUs at 25 Gb/s, half of them with two bursts.
The second puts them on up to 64 ONUs with eight bursts each, one allocation in
every burst and the rest in the first, which is the slowest case for the
check because it walks each ONU's whole list once per burst.

================ ====== ====== ====== ============== ======== ======== ======
Run              ONUs   IDs    Bursts With the check Check    Without  Per ID
================ ====== ====== ====== ============== ======== ======== ======
``tb_bwa_small`` 16     128    24     874            674      199      6.8
``tb_bwa_small`` 16     128    128    2,113          1,713    399      16.5
``tb_bwa``       128    1,024  192    6,754          5,266    1,487    6.6
``tb_bwa``       128    1,024  512    14,113         11,985   2,127    13.8
``tb_bwa_2048``  128    2,048  192    11,433         8,850    2,626    5.6
``tb_bwa_2048``  128    2,048  512    25,487         22,225   3,306    12.4
``tb_bwa_256``   256    2,048  384    13,474         10,514   2,959    6.6
``tb_bwa_256``   256    2,048  512    25,799         22,353   3,442    12.6
================ ====== ====== ====== ============== ======== ======== ======

Times are in cycles, all from ``make test-bwa``. The eight-burst table uses at
most 64 ONUs, so its burst count stops at 512.
All are inside the requirement of 36,000 cycles per map and the budget of 17
cycles per allocation ID, counted on the map that includes the check.

Not yet built
-------------

Assured, non-assured and best-effort grants, grants from reports, message
slots requested by the burst header's pending flag, quiet windows and
ranging grants come with the later parts. The deadline by the 36,000-cycle
timer is only reached through the next sync in the testbench, since no
table makes the check that slow.
