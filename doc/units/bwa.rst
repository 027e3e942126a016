Bandwidth allocator
===================

The allocator builds one bandwidth map per frame and hands it out three ways:
as allocation structures to the framer (``bwa_map_*``), as burst descriptors
to the aligner (``bwa_desc_*``) and as allocation records to the deframer
(``bwa_rec_*``). Fixed flows get their grant in every frame, in one to eight
bursts spread evenly over the frame, at places that are worked out once, when
a table is committed. Assured, non-assured and best-effort allocations are
granted per frame from their queue-status reports, in one dynamic burst per
ONU that is fitted into the free time between the fixed bursts. Every burst
pays its ONU's overhead once. Quiet windows for discovery and ranging bursts
for ONUs being ranged are placed in the same free time. The streams are
described in the architecture document and the registers in *Bandwidth
allocator registers*.

=================== ===========================================================
Module              Job
=================== ===========================================================
``cw_bwa``          Banked lists, output FIFOs and the wiring of the units
``cw_bwa_seq``      Map sequencing, deadline, message pass, quiet and ranging
                    requests
``cw_bwa_regs``     Configuration port: registers and table windows
``cw_bwa_tables``   Double-banked allocation table and ONU profiles
``cw_bwa_gather``   Commit check, first step: fixed allocations linked per
                    ONU and their structures counted
``cw_bwa_compile``  Commit check: placement, the line-time-ordered fixed
                    schedule and its gap list
``cw_bwa_order``    Commit: the dynamic list, non-fixed allocations by ONU
``cw_bwa_reports``  Report banks, kept grants and the demand table
``cw_bwa_class``    Demand pass and grant pass over the dynamic list: ONU
                    visits, rooms, burst sizing and placement requests
``cw_bwa_demand``   Allocation pipeline of both passes: demand refresh,
                    assured grant and wanted share
``cw_bwa_grant``    Grant decision of the grant pass and the grant list
                    write
``cw_bwa_charge``   Assured-only bursts of the demand pass and their words
                    per ONU
``cw_bwa_budget``   Budget of the grant pass and each ONU's word limits
``cw_bwa_place``    Free intervals, quiet sub-windows and first-fit placement
``cw_bwa_merge``    Fixed and dynamic bursts merged in line-time order
``cw_bwa_publish``  Bursts to structures, descriptors and records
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
reads the shadow bank and compiles it into three lists: the fixed schedule
(every fixed burst of the frame in line-time order with the allocations it
carries), the gap list (the free time between the fixed bursts) and the
dynamic list (the non-fixed allocations). If the table passes, these lists
and the shadow tables become active in one step. If not, STATUS shows why and
nothing changes. The table windows answer with an error from the commit write
until the check ends, because the check reads the shadow bank.

An allocation takes part in the map when its entry is enabled, its ONU ID is
below ONU_COUNT and the ONU's profile is enabled. It is fixed when its class
is 0 and non-fixed otherwise.

Fixed placement
---------------

The placement and the two refusal rules are given in *Commit check* of the
allocator's registers in the interface specification. In short, every ONU
with fixed allocations gets a reserved region (its overhead plus its largest
possible burst), the regions are packed from unit 0 in ONU order, and burst
*j* of an ONU with *K* bursts starts floor(*j* x 78,125 / *K*) units after
its first. An allocation with *k* bursts appears in exactly *k* of the ONU's
*K* bursts, spread evenly, and always in burst 0. The start unit of a burst
is its region start plus the ONU's overhead. The check looks the offsets up
in a constant table of the 36 pairs of *K* and *j*.

Rounding each offset down from the exact share keeps the bursts of ONUs
whose counts divide one another in the order of their first ones. When *M*
is a multiple of *K*, burst *j* of an ONU with *K* bursts lies as far from
its first as burst *j* x *M* / *K* of an ONU with *M* bursts. A fixed step
of floor(78,125 / *K*) would fall one or two units short of the other ONU's
burst, so two regions packed side by side would overlap in a later burst
whatever their size, and a table of two small flows with 2 and 6 bursts
would pass or be refused depending on which ONU ID is lower.

The placement rule can refuse a table that some other arrangement would
fit. The size rule keeps room in every map for a ranging structure, a quiet
sub-window in every gap and one dynamic structure, so it refuses some tables
whose maps would only meet the cap with a quiet window or ranging burst in
them. Software must include in the overhead everything the
line needs between bursts: guard, preamble and delimiter. The overhead must
also be at least the aligner's ALLOWANCE plus the delimiter (20 units at
10 Gb/s and 18 at 25 Gb/s with the aligner's reset values), so that each
burst's delimiter falls inside its receiver window.

The gap list holds the free time between regions in line-time order: from
unit 0 to the first region, between the end of each region and the start of
the next, and from the end of the last region to unit 78,125. Empty gaps are
left out, so a table without fixed allocations has the single gap [0,
78,125).

The check links each ONU's allocations with one pass over the table (highest
ID first, so the lists come out in ascending ID order), places the ONUs one
at a time, and then merges the eight groups of ONUs with 1 to 8 bursts. Each
group yields its bursts in time order, so the earliest of the eight group
heads is always the next burst. For each burst the ONU's list is walked once
and the included allocations are written to the schedule, followed by the
burst entry with its information words in a slot kept for it. While the list
is walked, the group's next head is loaded from the placement table and the
next burst is picked, so a burst costs the ONU's list length plus two cycles.
The dynamic list is sorted from the same pass over the table while the
placement runs.

Example. ONU 3 runs at 25 Gb/s with overhead 40. It has allocation 9 (*k* =
2, size 10) and allocation 12 (*k* = 1, size 4), so *K* = 2. Its largest
burst has 1 + 6 + 11 + 5 = 23 words (184 bytes), one codeword of 520 coded
bytes, 104 units, and its region is 144 units. Placed first, its bursts start
at units 40 and 39,102. Burst 0 carries both allocations (17 words, or 23
with the message slot), burst 1 only allocation 9 (12 words: 96 + 336 = 432
coded bytes, 87 units, a 435-byte grant with 3 pad bytes). If it is the only
ONU with fixed allocations, the gaps are [144, 39,062) and [39,206, 78,125).

Burst length
------------

For *W* information words, the codewords are *n* = floor((*W* + 227) x
147,169 / 2^25), the coded bytes *C* = 8 *W* + 336 *n*, and the units
ceil(*C* / 2) at 10 Gb/s or floor((*C* + 4) x 838,861 / 2^22) at 25 Gb/s.
Both reciprocals were checked over every input below 2^18 and 2^21. The
grant *L* is the units times the bytes per unit. Because *W* is whole words,
the last codeword always has at least 344 bytes, which the bound checker
asserts for every burst together with *L* - *C* below one unit. We write
units(*W*) for the unit count below.

Each map
--------

The map of frame *N* + 1 starts at the frame sync of frame *N*. In order:

#. the commit check, if a commit was written before this sync;
#. the message pass, which reads every active ONU profile (ONU_COUNT cycles)
   and marks the ONUs that get a message slot, while the free intervals of
   the frame are worked out from the gap list and the quiet window;
#. the demand pass over the dynamic list;
#. the grant pass, ONU by ONU, which sizes and places the dynamic bursts;
#. publication, which merges the fixed schedule with the dynamic bursts and
   quiet sub-windows in line-time order, one entry per cycle while each
   output FIFO has room for 16 more entries.

ONU activity (``rng_onu_active``), the ranging request and the quiet-window
request are sampled when the map starts. An ONU that is not active gets no
fixed or dynamic burst in the map and no message slot; only a ranging burst
can be placed for it.

Reports and demand
------------------

``usd_rpt_ready`` is high from the end of initialization, and a report is
taken in every cycle. Reports for IDs at or past ALLOC_COUNT are taken and
dropped. Reports go into one of two banks. A map starts two cycles after
its frame sync, or in the cycle after the previous map's publication ends if
that is later. The extra cycle is a register on ``dsf_sync``, which arrives
late in its cycle from the serializer's handshake. Only the commit rule takes
the sync directly, so a commit still counts as *Tables and commit* says. A report taken before the cycle in which a map starts counts
in that map, and a report taken in that cycle or later counts in the next
map. Of several reports for one allocation ID in that time, the last counts.
When a map falls back before its demand pass has reached an allocation, the
reports for that allocation that count in the map are lost, and it keeps its
demand.

Each non-fixed allocation has a demand *D* (words of 8 bytes), a credit *C*,
an age *A* (maps since its last report) and a poll count *P* (maps since its
last grant), all 0 after reset. At reset and after a commit they are kept, so
an allocation that moves to another class or ONU keeps its state. The demand
pass updates them for every allocation of the dynamic list, in order:

#. If a report counts in this map, *D* = its value less the grants that
   crossed it (*Grants in flight* below) and *A* = 0. Otherwise
   *A* = min(*A* + 1, 255), and *D* = 0 when AGE_LIMIT is not 0 and *A* >=
   AGE_LIMIT.
#. *P* = min(*P* + 1, 255).
#. The assured grant is *G_a* = min(*D*, assured rate) for classes 1 and 2
   and 0 for class 3.
#. The wanted share is *S_w* = min(*D* - *G_a*, maximum rate - *G_a*) for
   classes 2 and 3, and 0 for class 1 or when the maximum rate is not above
   *G_a*.
#. When *S_w* > 0 and the ONU is active, *C* = min(*C* + weight x QUANTUM,
   maximum rate); otherwise *C* = 0.
#. The allocation is polled when *D* = 0, POLL_PERIOD is not 0 and *P* >=
   POLL_PERIOD.

The new *D*, *C*, *A* and *P* are written back in this pass. Demand falls
only when a grant is published: then *D* = *D* - *G*, *C* = *C* - *G_s* and
*P* = 0, where *G* = *G_a* + *G_s* is the allocation's grant in the map and
*G_s* its share. Grants that are deferred change nothing, so they are asked
for again in the next map. Software sizes AGE_LIMIT above the longest report
interval it expects.

Fixed allocations have no demand. Their reports are taken and dropped.

Grants in flight
----------------

A report gives the backlog that the ONU saw in its burst of map *F*, and by
the time it counts in map *M* the maps *F* + 1 to *M* - 1 have already gone
out. *Queue reports* in the interface specification gives the rule: the
non-fixed grants of those maps, up to the five most recent and each one word
short, are taken off the report, and *D* = max(0, report - *T*).

The deframer sends each report with the sequence number *s* of its burst's
descriptor (``usd_rpt_seq``), which it takes from the codeword's tag. The
allocator cannot see frame numbers on the report path, so it tells the map
from *s*. For each of the five kept maps it holds the sequence number of its
first descriptor, that is the descriptor count when its publication started
(a map without descriptors gets the count that its first descriptor would
have had). A kept map counts as after the report when its first number minus
*s*, modulo 2^16, is from 1 to 32,767. *T* is the sum of the allocation's kept
grants in the maps that count. A report from the map just before the five
kept ones therefore has all five taken off, and a report of the newest map
none.

The first number of the map that last left the five slots is kept as well,
as a sixth. When that map also counts as after the report, the report's
burst is from map *M* - 7 or earlier, and the grants of the maps between are
no longer all kept. Such a report is stale. The demand pass drops it, as if
it had not been sent, and STALE_REPORTS counts it. Only reports of non-fixed
allocations are read by the demand pass, so only those are counted. The
allocation keeps its demand and is granted again from its next report, which
its polls bring.

The map is worked out in the cycle after the report is taken, against the
maps published so far and the sixth, and stored with the words in the report
bank as the report's map number modulo 8. By the demand pass at most one
more map has been published, so the count of later maps is the difference of
the two map numbers. It never exceeds 7, and a count of 6 or 7 marks a stale
report.

Publication writes the ``size`` less one (0 for a poll) of every non-fixed
allocation structure it sends into one of five RAMs of ALLOC_COUNT x 17 bits,
used in turn one per map, and sets the allocation's flag of that RAM.
All flags of a RAM are cleared when the publication of a map that reuses it
starts. A grant without its flag reads as 0, so an allocation that a map did
not grant, and every allocation of a fallback map, counts nothing for that
map. Reset clears the flags and marks the five slots unused, and an unused
slot never counts as after a report.

The demand pass reads the five RAMs with the report bank. The grants of the
later maps are selected as the RAMs answer, summed in pairs in the next cycle,
and added up and taken off the report in the cycle after that, with the
difference saturating at 0. The allocation pipeline holds the other reads for
those two extra cycles, which the grant pass goes through as well, so every
ONU of the grant pass costs two cycles for them.

For example, the maps 21 to 25 started with descriptors 300, 340, 392, 392 and
455 (map 23 has none). A report with *s* = 350 that counts in map 26 came from
map 22. Maps 23, 24 and 25 count as after it, so the allocation's grants in
those three maps are taken off. With *s* = 290 all five maps count, and the
report came from map 20 if that map started at 290 or earlier. Had map 20
started at 295, the report would come from map 19 or earlier and be dropped
as stale.

Classes and credits
-------------------

Within each map the classes are served in order. Fixed grants are in the
fixed schedule and cannot be deferred. Assured grants are reserved next.
For every active ONU with non-fixed allocations, the demand pass counts the
words of the burst it would get without shares: *W_a* = 1 + 6 (with a
message slot, see below) + the sum of 1 + *G_a* over its allocations with
*G_a* > 0 or a poll, plus 1 if it has a slot and no such allocation. When
that burst has any allocation, its region (overhead + units(*W_a*)) is
charged. The share budget *B* is the free units of the frame (the total length
of its free intervals) less these charges and less the region of a ranging
burst when one is tried (see *Ranging bursts*), or 0 if the charges are
larger. The grant pass then hands out shares for non-assured and
best-effort allocations from *B*, charging each share word at 5 units at
10 Gb/s and 2 units at 25 Gb/s (10 bytes per word, which covers a word and
its parity). For each allocation, in the order of the grant pass:

*G_s* = min(*S_w*, *C*, floor(*B* / charge), share limit), and
*B* = *B* - *G_s* x charge.

The share limit comes from the ONU's share room, which keeps the burst within
the longest free interval left (see *Dynamic bursts*).

Credits make the sharing follow the weights without a divide. Every map, an
allocation with wanted share gains weight x QUANTUM words of credit, up to its
maximum rate, and spends what it is granted. An allocation that the budget
passes over keeps its credit and is served first in a later map, because the
grant pass starts one ONU later every map. Software sets QUANTUM to about the
spare words per map divided by the sum of the weights of the allocations it
expects to be busy.

For example, take QUANTUM = 10 and two best-effort allocations at 10 Gb/s
with weights 1 and 3, maximum rate 1,000 and demand 5,000 each. After the
first demand pass their credits are 10 and 30; with a budget of 1,000 units
they are granted 10 and 30 words (200 units), and credits return to 0. With a
budget of 100 units in a map where the weight-3 allocation comes first, it is
granted 20 words and the other none; its credit of 10 is kept and it gains
10 more in the next map.

An allocation with no demand gets nothing beyond its fixed share, except the
poll: a size-0 grant (its allocation header alone, which carries a report)
every POLL_PERIOD maps.

Dynamic bursts
--------------

The grant pass visits the ONUs starting at ONU *m* mod ONU_COUNT for map *m*
(or at the resume point below) and wrapping round, and skips the ONUs that
are not active or have no non-fixed allocations. For each ONU it walks the
ONU's allocations in ascending ID order and gives each its grant
*G* = *G_a* + *G_s*. An allocation gets a structure in the burst when *G* > 0
or it is polled, and only while the map stays within 2 x ALLOC_COUNT
structures. Past that cap, its grant is deferred and its share goes back to
*B*.

Every structure of a map counts against the cap in the order that
*Structure cap* in the interface specification gives: fixed, ranging, quiet
sub-windows, dynamic. The room kept for a ranging burst that is not placed
returns to the dynamic structures. The grant pass still stops sub-windows and
the ranging burst at the cap, but the commit check's size rule leaves room
for them in every map, so no accepted table reaches those limits.

The rotating start alone does not keep an allocation from waiting for ever at
the cap. When the ONUs ahead of it in the pass ask for more structures than
the map has left, it gets one only in the maps whose pass starts at or just
before its own ONU, and none at all when its own ONU's lower IDs use up the
room. So the first allocation that a normal map defers at the cap becomes
the resume point, ONU *o* and allocation *a*. The grant pass of the next
normal map starts at ONU *o*, and in that first visit it leaves out the
allocations of *o* below *a*, which get no structure in that map (their grant
or poll waits, as a deferred one does). The pass then goes on round the ONUs
as usual. A map that defers nothing at the cap leaves no resume point, and
the map after it starts at ONU *m* mod ONU_COUNT again. A fallback map keeps
the resume point as it was, a commit keeps it, and reset clears it.

In this way the grant pass works round the dynamic list like a round robin
whenever the cap is met. Take *N* as the number of non-fixed allocations of
the active ONUs and *R* as the room a map leaves for dynamic structures, that
is 2 x ALLOC_COUNT less the fixed structures, the ranging structure and the
sub-windows. Every map that meets the cap hands out *R* structures from the
resume point on, so an allocation that asks for a grant or a poll in every
map is deferred at the cap in at most ceil(*N* / *R*) maps in a row. Only
maps with *R* of at least 1 count, and *R* is the smallest of them. The bound
holds while the table and ONU activity stay as they are and no burst is
deferred whole by placement. An allocation left out of a resumed ONU can wait
one map more.

For example, 22 non-fixed allocations on six ONUs that are polled in every
map, with 246 fixed structures at 128 IDs in eight gaps and no ranging burst
or quiet window in the map, leave *R* = 10 and a bound of 3 maps.

Before an ONU's allocations are walked, its burst gets a word limit from the
longest free interval *L* left at the cursor (counting the rest of the
current one): *X* = floor((*L* - overhead - 169) / 5) at 10 Gb/s and
floor((*L* - overhead - 69) / 2) at 25 Gb/s, or 0 if negative. A burst of at
most *X* words always fits *L*. Two rooms follow from it:

* the assured room *R_a*, *X* - 1 - 6 (with a message slot) or *X* - 1;
* the share room *R_s*, *X* - *W_a* or 0.

The allocations are walked in ID order. An allocation with *G_a* > 0 keeps
min(*G_a*, *R_a* - 1) of it when *R_a* is 2 or more, and *R_a* falls by that
plus 1 (its header). With *R_a* of 1 or less it keeps no assured grant and
*R_a* stays as it is, because an assured grant cut to 0 is no grant. A polled
allocation takes 1 word of *R_a* when *R_a* is 1 or more, and is not polled
in this map otherwise. An allocation that keeps an assured grant or its poll
has its header in *R_a*, so its share limit is *R_s* and *R_s* falls by its
share. For every other allocation the share limit is *R_s* - 1 (or 0), and a
share above 0 takes its words plus 1 for the header from *R_s*.

When the demand pass's *W_a* fits *X*, no assured grant is cut.

An ONU without fixed allocations carries its message slot in its dynamic
burst. If it is marked for a slot and none of its allocations got a
structure, the first of them gets a size-0 grant so that the burst exists,
if the structure cap allows it. That grant is published like a poll: its
demand and credit are written back unchanged and *P* = 0.
The burst has *W* = 1 + 6 (with the slot) + the sum of 1 + *G* over its
structures words, and its region is the ONU's overhead plus units(*W*).

Placement is first fit forward in the free intervals of the frame, which are
the gaps with the quiet window's part in this frame cut out. A cursor starts
at unit 0. A burst is placed at the first position at or after the cursor
where its whole region fits inside one free interval; its start unit is that
position plus the overhead, and the cursor moves to the region's end. Free
time that is skipped stays empty. A burst whose region is longer than every
free interval left (counting the rest of the current one) is deferred whole:
its allocations get no grant, the budget and structure count go back to
their values before the ONU, and the cursor does not move. A map therefore
never holds two bursts whose regions overlap. With the word limit above, a
burst is deferred only when its headers and message slot alone, or a forced
size-0 grant, do not fit.

Example. Frame with the single gap [144, 39,062) and [39,206, 78,125), ONU 5
at 10 Gb/s with overhead 30 and a burst of 500 units. The cursor is at 144, so
the burst's region is [144, 674) and its start unit 174. A later burst of
38,500 units no longer fits before 39,062 and takes [39,206, 77,706).

Message slots
-------------

The message pass marks ONU *o* for a message slot when its message period is
not 0 and its count is 0, or when a burst header from *o* had ``pending`` set
(``usd_bh_valid`` with ``usd_bh_pending``) since the last map that gave *o* a
slot. The pass then reloads the count with period - 1 when it is 0, counts
it down otherwise, and sets it to 0 when the period is 0. A mark from the
pending flag does not reload the count. The pass reads every profile of the
active bank, enabled or not, so the counts of disabled ONUs run as well, and
they are kept across a commit, also when the period changes. Counts are 0
after reset and advance only with a map that is not a fallback map. The pending flag is
cleared when a burst with the slot is published for *o*; a flag set in the
same cycle stays set.

The slot rides on the ONU's first fixed burst when it has fixed allocations
and on its dynamic burst otherwise. Its descriptor and burst record have
``msg`` set, its first map structure has ``msg`` set, and 48 bytes are added
to its length. An ONU that is marked but gets no burst keeps its pending flag.

Ranging bursts
--------------

While ``rng_range_req`` is high at a map's start, the grant pass places a
ranging burst for ONU ``rng_range_onu`` before any dynamic burst, at the rate
that ``rng_range_rate`` gives (both sampled at the map's start). It has 1
information word (the burst header), so it is 344 coded bytes: 172 units at
10 Gb/s and 69 units at 25 Gb/s (345 bytes), with RANGE_OVERHEAD units in
front of it. The ONU's profile is not used, because software cannot know an
ONU ID's rate before ranging has assigned it. ``bwa_range_ack`` pulses
when the grant pass ends with the burst placed. The burst is one structure
with ``alloc`` holding the ONU ID, ``burst`` and ``ranging`` set and ``size``
0, a descriptor of kind 2 and a burst record of size 1 with ``last`` set and
no allocation record. Its region is taken off *B* when the map has room for
its structure, whether or not it is then placed.

A request that finds no room, or the map at its structure cap, waits for the
next map. After eight maps in a row without a burst (fallback maps do not
count), ``bwa_range_ack`` pulses at the end of the eighth map's grant pass
although no ranging burst is in the map, and STATUS bit 6 is set until the
next COMMIT write. Ranging then sees no burst and handles the grant as one
that timed out.

Quiet windows
-------------

A quiet window is asked for by ranging (``rng_quiet_req`` with
``rng_quiet_units``) or by software (QUIET), ranging first when both wait. A
request is taken at the start of a map when no window is in progress.
Lengths above 156,250 units are taken as 156,250, and a length of 0 gives no
window. The window is acknowledged when the grant pass ends in the first map
that holds one of its sub-windows: ``bwa_quiet_ack`` pulses with
``bwa_quiet_frame`` that map's frame number and ``bwa_quiet_start`` that
sub-window's first unit, which is where the ONUs take the window to start.
A window that ends without a sub-window (for example one that lies wholly
under fixed bursts, or whose maps fall back) is not acknowledged, so a
request that ranging still holds is taken again as a new window at the next
map start. While ranging holds a request of length 0, it is taken again at
every map start in the same way and a software request waits behind it. For
a software window the sequencer sets QUIET bit 29 when the publication of
the window's last map ends, because software's request was retired when the
window was taken and would otherwise read as done. The bit is cleared when a
later software window is acknowledged.

A window of *U* units covers [QUIET_START, min(78,125, QUIET_START + *U*))
in the map that takes it and, while units remain, [0, min(78,125,
remaining)) in the following maps, so a 250 us window touches up to three
maps. Fixed bursts keep their places. Nothing else is placed inside the
window. Each gap's part inside the window, [max(gap start, window start),
min(gap end, window end)), is sent as a quiet sub-window when it is not
empty. A sub-window therefore ends where a kept fixed burst's region starts,
its overhead and guard before the burst, and starts again at that region's
end.

A sub-window is one structure with ``alloc`` 0xFFF, ``burst`` and ``quiet``
set, ``start`` its first unit, ``size`` its length in units and ``rate`` the
window's rate, and one descriptor of kind 1 with ONU 0xFF, ``msg`` 0, the
length in units and the window's rate. It has no allocation records. A
window's rate is ``rng_quiet_rate`` for a window asked for by ranging and
QUIET_START bit 24 for one asked for by software, both taken with the
request and kept for all maps of the window. The window's part
in a fallback map is lost, and its units still count as used.

Example. QUIET_START = 60,000 and *U* = 156,250 give [60,000, 78,125) in map
*m*, the whole of map *m* + 1 and [0, 60,000) in map *m* + 2. With ONU 3's
regions at [0, 144) and [39,062, 39,206) only, map *m* + 1 has the
sub-windows [144, 39,062) and [39,206, 78,125), and map *m* + 2 has [144,
39,062) and [39,206, 60,000). A length of 169,011 from QUIET_START = 39,668
is taken as 156,250 and ends at unit 39,668 of map *m* + 2.

Publication
-----------

Publication takes the fixed bursts and the dynamic list of bursts and
sub-windows, each in line-time order, and always sends the one with the
earlier start unit next. Fixed bursts of ONUs that are not active are left
out. A data burst becomes a descriptor (``seq`` + 1 per descriptor from 0
after reset, ``frame`` the map's frame number, ``kind`` data) and a burst
record, and each of its allocations a map structure and an allocation
record. The first structure of a burst has ``burst`` set and the start unit,
later ones start 0. Records follow the architecture document, with ``msg`` 0
in allocation records. An empty map gives one map beat with ``last`` and
``empty``. Maps are numbered locally, 0 after initialization and one more per
sync, so they match the framer's frame numbers as long as its syncs start
with frame 0.

Deadline and fallback
---------------------

A map whose check, message pass, demand pass or grant pass is still running
36,000 cycles after the map starts, or one cycle after the next sync
arrives, is published at once as a fallback map. Because the sync is
registered, a grant pass that ends in the cycle of the next sync still gives
a normal map. A fallback map is the active fixed schedule without
message slots, dynamic bursts, ranging bursts or quiet sub-windows. The check
is abandoned (the commit stays pending and is checked at the next map), the
message-slot counts stay as they were, ``bwa_deadline_alarm`` pulses for one
cycle, MISSES counts one and STATUS bit 5 is set until the next normal map.
Demand-pass updates already written stay. Publication itself always runs to
the end. A sync that arrives while a map is being published waits, and the
next map starts when publication ends (up to three syncs are held).

Output FIFOs
------------

================ ======= ========================================================
FIFO             Width   Depth
================ ======= ========================================================
Map              66      256 (the framer keeps two maps itself)
Descriptors      81      5 x (17 x ONU_COUNT + 2) + 64 (10,954 by default)
Records          56      5 x (2 x ALLOC_COUNT + 9 x ONU_COUNT + 1) + 64 (16,069)
================ ======= ========================================================

A map has at most 8 fixed bursts and one dynamic burst per ONU, one ranging
burst, one sub-window per gap (at most 8 x ONU_COUNT + 1) and 2 x ALLOC_COUNT
allocation structures, so each FIFO holds five maximum maps plus slack.

Verification
------------

``make test-bwa`` runs, under the simulator, ``tb_bwa`` (128 ONUs, 1,024
IDs) twice, from reset with seed 1 and from a random two-state start of
``cw_bwa`` with seed 2, then ``tb_bwa_small`` (16 ONUs, 128 IDs) with the same
tests, and ``tb_bwa_2048`` (128 ONUs) and ``tb_bwa_256`` (256 ONUs) at 2,048
IDs with the build-time tables only. The reference model in ``bwa_tb_pkg`` is
written from this document: it compiles each table into its fixed schedule,
gaps and dynamic list, runs the demand pass, the grant pass and first-fit
placement, and computes every structure, descriptor and record with its HEC.
It keeps the non-fixed grants of its last five maps and takes them off each
report by the report's burst number, as *Grants in flight* states.
A monitor compares every map beat, descriptor and record in order, with
random backpressure on all three outputs, checks the words granted in each
class against the model's after every map, and demand is read back through
DEMAND after the maps.

The full tests are:

* eight random fixed tables (1 to 24 ONUs, *k* from 1 to 4, mixed rates, with
  disabled, orphaned and disabled-ONU entries that must stay out of the map),
  each followed for four frames;
* eight random tables of all four classes, with random QUANTUM, AGEING and
  reports for most non-fixed allocations before every map, pending flags from
  burst headers and reports for IDs past the table. Half of the reports name
  the allocation's last burst seen on the record stream, the others a
  descriptor up to 300 numbers back, so that grants of zero to five maps are
  taken off;
* a backlog that is granted away: four allocations (assured, non-assured and
  two best-effort ones with weights 3 and 1) report 5,000, 3,000, 4,000 and
  4,000 words once, the grants on the record stream add up to exactly the
  reports, the demand ends at 0, and in the first three maps the two
  best-effort allocations get 3,600 and 1,200 words;
* ageing with AGE_LIMIT 3 and polls every second map;
* grants in flight: a best-effort allocation with a maximum rate of 1,000
  words reports 3,000 and gets three grants of 1,000, then a report of 2,000
  from the burst of the first grant leaves a demand of 2,000 - 2 x 999 = 2, a
  report of 4,000 from the map just before the five kept ones has the grants
  of all five taken off, and a report from ten maps back is dropped: the
  next map grants only the demand left, and STALE_REPORTS counts one, as
  the model does. The expected values come from the grants counted on the
  record stream;
* a credit cleared by polls: an allocation granted 1,275 words keeps 77
  words of credit, is polled in the next two maps, and after a new report is
  granted its assured 62 plus one map's credit gain of 6 x 215 words;
* descriptor numbers across the wrap at 2^16 (1,024 IDs only): maps of 512
  fixed bursts bring them within 700 of it, then tables of all four classes
  take reports from bursts on both sides of it;
* message slots asked for by burst headers, and ONUs taken out of operation;
* a software quiet window of 156,250 units from unit 60,000, which touches
  three maps, and a ranging request for 40,000 units from unit 1,000;
* the same software window with its first map forced to fall back by an
  early sync: that map acknowledges nothing, and the window is acknowledged
  with the frame and first unit of the next map's first sub-window;
* a ranging burst;
* crowded maps, in which every ONU may ask for up to 30,000 words while a
  100,000-unit window and a ranging burst take their share, so that assured
  grants and shares are cut to the longest interval left;
* fixed structures at the most that the size rule allows with eight gaps
  (2 x ALLOC_COUNT - 10) and two fewer, with dynamic grants asked for (the
  model follows the resume point of the cap), then a quiet window over whole
  frames and a ranging request, which both get their structures;
* eight fixed bursts of one ONU that leave no gap long enough for a 10 Gb/s
  ranging burst, so that a ranging request is answered without a burst
  after eight maps and STATUS bit 6 is set;
* a refused table, a table with too many structures, a commit in the sync
  cycle, forced deadlines in the message pass and in the grant pass, and a
  reset while a map is published, followed by fixed tables and by a table of
  all four classes, against a model that keeps no grants from before the
  reset.

The bound checkers assert guard spacing between consecutive bursts and
sub-windows (each region starts after the previous one ends), the bursts' fit
in the frame, the last-codeword size, the grant rounding, that a dynamic
grant stays within its demand and credit and never overdraws the budget, the
output streams' handshakes, FIFO room, the alarm pulse, that the bank
changes only when a check passes, and that every grant pass finds room for
its ranging structure and all its sub-windows with a structure to spare. For the report banks they assert that a
report is only ever lowered, that a report of the newest kept map loses
nothing, and that no grant is kept in the cycle in which a map takes its
slot.

The background reports of the build-time runs name descriptors from the
newest one seen back to 3,000 numbers earlier, so the take-off runs on every
report there too.

``make test-top-bwa`` drains a backlog on the whole block at Teqd 3, where
every report crosses up to five maps of grants, once with a 10 Gb/s ONU and
once with a 25 Gb/s one. The ONU has a non-assured allocation (maximum rate
400 words) and a best-effort one (600 words), both polled in every map
without demand. After four frames, 24 frames
of up to 1,500 bytes are queued on each at once, and the backlog is the ONU
model's own count. The words granted in the maps after that, counted from the
maps that the ONU model parses, must cover the backlog and exceed it by no
more than one map's grant at the maximum rate, every frame must arrive, and
the fixed part of every map must match the map model. With seed 1 the two
allocations were granted 2,501 and 2,424 words for backlogs of 2,491 and
2,416, at either rate. With the take-off removed from a copy of the RTL, the
10 Gb/s run granted 4,097 and 4,820 words and failed.

Map build time is counted from the sync to the last output entry, with the
outputs ready 80% of the time. There are two fixed-only tables: every
allocation ID fixed over all ONUs at 25 Gb/s, half with two bursts, and up to
64 ONUs with eight bursts each, which is the slowest case for the check. The
all-classes table puts eight allocations on every ONU (per 8 IDs: a fixed flow
with four bursts, or two on 256 ONUs, a fixed flow with one burst, two
assured, two non-assured and two best-effort flows) while a report arrives in
every cycle, sweeping all allocation IDs.

================================== ========================================
Run                                Result
================================== ========================================
``tb_bwa``, seed 1                 630,322 passed, 0 failed
``tb_bwa``, random start, seed 2   640,948 passed, 0 failed
``tb_bwa_small``, seed 1           59,349 passed, 0 failed
``tb_bwa_2048``, seed 1            67,318 passed, 0 failed
``tb_bwa_256``, seed 1             64,504 passed, 0 failed
``test-bwa-spacing``               642 passed, 0 failed
``test-bwa-room``, room group      21,903 passed, 0 failed
``test-bwa-room``, quiet group     112 passed, 0 failed
``test-bwa-no-room``               2,422 passed, 0 failed
================================== ========================================

Two shorter targets run single groups of ``tb_bwa`` (128 ONUs, 1,024 IDs,
seed 1) against the same model and monitor:

* ``make test-bwa-spacing`` commits four fixed tables of two ONUs at
  10 Gb/s with overhead 60 whose burst counts divide one another: ONU 35
  with 2 and with 3 bursts beside ONU 74 with 6, of 10 words each, ONU 20
  with 4 beside ONU 60 with 8, of 782 words, and ONU 20 with 3 beside ONU 60
  with 6, of 1,057 words. Each must pass the check with BURSTS equal to the
  sum of the counts (8 for the first) and give the model's maps. With a
  fixed step of floor(78,125 / *K*) the tables are refused (STATUS 0x0C)
  and the run fails;
* ``make test-bwa-room`` commits 16 ONUs of 32 fixed flows with four bursts
  of 0 or 1 word and 512 dynamic allocations on the other 112 ONUs, with
  POLL_PERIOD 1, QUANTUM 100 and a software window of 500 to 3,000 units
  asked for. That table (2,048 fixed structures) and one of 2,043 must be
  refused with STATUS bit 4, and one of 2,042 (four gaps) accepted, after
  which three maps must each place polls (DYNAMIC above 0) and the window
  must get its sub-window. A second run (``+BWA_TEST=quiet``) places a
  window wholly under a fixed region and another whose only map falls back,
  and QUIET bit 29 must follow the model, with a placed window between them
  clearing it. Without the size rule the 2,048-structure table would be
  accepted, and without bit 29 QUIET would read 0 there after both missed
  windows;
* ``make test-bwa-no-room`` (16 ONUs, 128 IDs) leaves 469, 637 and 229 units
  free after two fixed flows and gives three ONUs at 10 Gb/s with overhead 60
  a poll in every map, then fills the structure cap with 48 polled
  allocations on 12 ONUs against 24 free structures. DYNAMIC must count each
  due ONU once, placed or without room, as the model does, and the polls
  that fit are also worked out in the test from the word limit alone. A
  count that left out the ONUs without a structure would read 0 in bits
  31:16 in the first two cases.

``make bwa-verilator`` builds ``tb_bwa_small`` with Verilator, for line and
branch coverage later. It gives 65,369 passed, 0 failed (the count differs
from the simulator's because the random draws differ).

Map build time in cycles, all from ``make test-bwa``. "Check" is the map
that includes the commit check, "without" the slowest of the maps after it
(for the fixed-only tables, the one map after it). Output readiness comes
from a generator that restarts before each of these runs, so the figures do
not move with the other tests.

================ ====== ====== ============= ======= ====== ======= ======
Run              ONUs   IDs    Table         Check   Of it, Without Per ID
                                                     check
================ ====== ====== ============= ======= ====== ======= ======
``tb_bwa_small`` 16     128    all classes   1,871   656    1,214   14.6
``tb_bwa_small`` 16     128    eight bursts  2,158   1,713  444     16.9
``tb_bwa``       128    1,024  all classes   13,891  5,136  9,243   13.6
``tb_bwa``       128    1,024  full fixed    7,023   5,266  1,756   6.9
``tb_bwa``       128    1,024  eight bursts  14,382  11,985 2,396   14.0
``tb_bwa_2048``  128    2,048  all classes   17,204  6,929  12,151  8.4
``tb_bwa_2048``  128    2,048  eight bursts  25,745  22,225 3,620   12.6
``tb_bwa_256``   256    2,048  all classes   19,763  7,696  14,992  9.6
``tb_bwa_256``   256    2,048  eight bursts  26,281  22,353 3,954   12.8
================ ====== ====== ============= ======= ====== ======= ======

All are inside the requirement of 36,000 cycles per map and the budget of 17
cycles per allocation ID, counted on the map that includes the check. In the
all-classes runs every ONU asks for more than the frame holds, so some ONUs
get no dynamic burst in a map (9 of 128 in the last map at 1,024 IDs, 71 at
2,048), and the rotating start serves them in the next maps.

Limits
------

The deadline by the 36,000-cycle timer is only reached through the next sync
in the testbench, since no table makes a map that slow. Reports arrive while
maps are built only in the all-classes runs; the other tests send them
between maps. Quiet windows, ranging bursts and message slots are checked
here against the model only, not at the top level with the aligner and the
deframer.

Grants in flight are checked at the top level for one ONU at 10 and at
25 Gb/s at a fixed Teqd of 3, across a change of Teqd from 1 to 3 and across
a reset (``make test-top-bwa-fix``), each on one seed. For the Teqd change
the ONU's table is taken out for a few maps, so no burst is on the line when
the windows move. A stale report is made in the unit testbench only, and at
the top level STALE_REPORTS is only checked to stay at 0. The descriptor
numbers wrap at 2^16 only in the 1,024-ID unit runs. The unit model of the
rule was written by the allocator's designer.

The wait bound at the structure cap is checked on every map by the
top-level grant model, which stops at the first ranging burst and leaves out
the waits of allocations left out of a resumed ONU. It is reached in
``make test-top-classes-cap`` only, whose table keeps within the size rule.
On the RTL of ``66bbb05`` the most maps in a row that an allocation was
deferred at the cap were 1, 2 and 1 on seeds 1 to 3 (seeds 2 and 3 in
``make target-top-classes-cap``), over 19 maps each.

