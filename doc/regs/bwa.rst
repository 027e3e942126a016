Bandwidth allocator registers (unit 7)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============== ==== ====================================================
Offset  Name           Type Description
======= ============== ==== ====================================================
0x000   COMMIT         RW   Write 1 to bit 0 to commit the shadow tables. Reads
                            bit 0 as 1 while a commit is pending
0x004   STATUS         RO   Bit 0 active bank; bit 1 commit pending; bit 2 the
                            last commit was refused; bit 3 refused because its
                            fixed bursts cannot be placed (placement rule in
                            *Commit check*); bit 4 refused because its fixed
                            structures leave a map too little room (size rule
                            in *Commit check*); bit 5 the last map was a
                            fallback map; bit 6 a ranging request was answered
                            without a burst
0x008   MAP_CYCLES     RO   Cycles from the frame sync to the last output entry
                            of the most recent map
0x00C   MISSES         RO   Maps published as fallback maps, wrapping at 2^32
0x010   STRUCTURES     RO   Allocation structures per map in the active
                            schedule
0x014   BURSTS         RO   Bursts per map in the active schedule
0x018   CHECK_CYCLES   RO   Cycles taken by the most recent commit check
0x020   QUANTUM        RW   Bits 15:0: credit words per unit of weight per map
0x024   AGEING         RW   Bits 7:0 AGE_LIMIT, maps without a report after
                            which demand is dropped (0: never); bits 15:8
                            POLL_PERIOD, maps between polls of an idle
                            allocation (0: no polls)
0x028   QUIET          RW   Write with bit 31 set to ask for a quiet window of
                            bits 17:0 units. Lengths above 156,250 (250 us)
                            act as 156,250, and 0 gives no window and leaves
                            bit 29 as it was. Reads bit 31 as 1 while the
                            request waits, bit 30 while a window is in
                            progress, bit 29 when the last software window
                            that ended got no sub-window, and bits 17:0 as the
                            length last written
0x02C   QUIET_START    RW   Bits 16:0: first unit of a quiet window in its
                            first map (below 78,125); bit 24: rate of the
                            quiet windows asked for by software, 0 for
                            10 Gb/s, 1 for 25 Gb/s
0x030   DYNAMIC        RO   Bits 15:0 dynamic bursts placed, bits 31:16
                            dynamic bursts that found no room, in the most
                            recent map that was not a fallback map
0x034   RANGE_OVERHEAD RW   Bits 11:0: units of guard, preamble and delimiter
                            in front of a ranging burst, reset 64
0x038   STALE_REPORTS  RO   Reports of non-fixed allocations dropped because
                            their burst's map is older than the kept maps,
                            wrapping at 2^32
0x10000 ALLOC[n]       RW   Allocation table, shadow bank, 16 bytes per
                            allocation ID *n* (words below)
0x30000 ONU[n]         RW   ONU burst profile, shadow bank, 4 bytes per ONU *n*
0x40000 DEMAND[n]      RO   Demand of allocation ID *n* after the most recent
                            map, 4 bytes per allocation ID, in 8-byte words
                            (bits 23:0)
======= ============== ==== ====================================================

Allocation entry, at 0x10000 + 16 *n*:

====== ======= ================================================================
Word   Bits    Field
====== ======= ================================================================
+0x0   31      Enable
+0x0   29:28   Class: 0 fixed, 1 assured, 2 non-assured, 3 best effort
+0x0   26:24   Bursts per frame minus one (fixed class, 1 to 8 bursts)
+0x0   7:0     ONU ID
+0x4   16:0    Fixed size in 8-byte words, granted in every burst of the flow
+0x8   15:0    Assured rate in 8-byte words per frame
+0x8   31:16   Maximum rate in 8-byte words per frame
+0xC   7:0     Weight
====== ======= ================================================================

ONU profile, at 0x30000 + 4 *n*:

====== ================================================================
Bits   Field
====== ================================================================
31     Enable
24     Upstream rate: 0 for 10 Gb/s, 1 for 25 Gb/s
23:16  Message-slot period in frames; 0 gives no periodic message slot
11:0   Overhead in units: guard, preamble and delimiter before the start unit,
       at least the aligner's ALLOWANCE plus the delimiter so that the
       delimiter falls inside its receiver window (*Bandwidth
       allocator*, *Fixed placement*)
====== ================================================================

Unused bits read as 0 and writes to them are ignored. Every table word
resets to 0. Reads and writes of ALLOC and ONU reach the shadow bank. While a
commit is pending they answer with an error and change nothing, and so does
an ALLOC or ONU index past the table, any write to a read-only register or to
DEMAND, and any unmapped address. A second commit written while one is
pending changes nothing. Writing COMMIT clears STATUS bits 2 to 4 and 6.

A COMMIT write counts in the cycle its request reaches the allocator, as
*Shadow tables* states: one whose APB access phase begins two or more cycles
before a frame sync is checked right after that sync, and a table that
passes becomes active for the map built after that sync. One whose access
phase begins one cycle before the sync, in it or later waits for the next
sync. After a swap the
shadow bank holds the table that was active before, so software rewrites the
entries it changes before the next commit. A refused table leaves the active
bank, and the shadow bank's contents, as they were.

DYNAMIC counts only the ONUs that the grant pass visits, which are enabled,
active and have non-fixed allocations. An ONU is due a dynamic burst in a map
when one of its allocations has an assured grant or a poll due in that map, or
when it has no fixed allocations and is marked for a message slot. Allocations
that the resume point leaves out are not due. A due ONU that ends the pass
without a burst in the map counts once in bits 31:16, whether its word limit
left none of its grants a structure, the map was at its structure cap or
placement deferred the burst whole. A burst that is placed counts in bits
15:0, also when some of its grants were cut or some of its polls left out.

For example, two fixed flows leave 469 units free at the end of the frame,
and three ONUs at 10 Gb/s with overhead 60 are each due a poll. The first ONU
visited gets a word limit of 48 words and its burst of 2 words (236 units)
is placed. The 233 units left give the other two a word limit of 0, so
DYNAMIC reads 0x00020001.

The assured rate and maximum rate are in words per map, and the assured rate
is ignored for best effort. An assured allocation (class 1) is granted up to
its assured rate only, so its maximum rate and weight are not used, and in
the other classes a maximum rate not above the assured grant gives no share.
Shares are paid from credit, which QUANTUM 0 (its reset value) or a weight
of 0 never raises. Only enabled entries of enabled ONUs below
ONU_COUNT get grants. QUANTUM, AGEING, QUIET_START, the quiet rate and
RANGE_OVERHEAD are read at the start of every map and are not banked. They
reset to 0, except RANGE_OVERHEAD. A QUIET write
while a request waits changes nothing. DEMAND reads are answered from a read
slot that the demand and grant passes leave free every other cycle, so they
do not wait for a map.

A software window is done when QUIET reads bits 31 and 30 as 0. Bit 29 then
tells whether it was placed. It is set when the last map of a software window
ends and the window has had no sub-window (it lay wholly under fixed regions,
or its maps fell back), and cleared when a later software window gets its
first sub-window. It resets to 0. Software asks again with another
QUIET_START or length if it still needs the window. A ranging window that
gets no sub-window is not marked, because ranging holds its request until it
is acknowledged.

Commit check
^^^^^^^^^^^^

The check places every fixed burst of the frame once per commit, and the
maps repeat those places. Every ONU with fixed allocations gets a reserved
region: its overhead plus the units of its largest fixed burst, counted with
the burst header, the message slot and the header and size of each of its
fixed allocations. The regions are packed from unit 0 in ascending ONU order.
The ONU's burst count *K* is the largest burst count among its fixed
allocations, and burst *j* (0 to *K* - 1) starts floor(*j* x 78,125 / *K*)
units after the start of its region. An allocation with *k* bursts is carried
in burst *j* when (*j* x *k*) mod *K* is below *k*. The gaps of the table are
the free intervals between the regions of all bursts in line-time order:
from unit 0 to the first region, between regions, and from the last region
to unit 78,125, leaving out empty ones.

STATUS bit 3 refuses a table when an ONU's first region ends past
floor(78,125 / *K*), or when two regions overlap once every burst is sorted
by time. A region may start in the unit where the one before it ends.
Because the first regions of all ONUs are packed side by side, single-burst
flows included, they must all end before the second burst of every ONU with
more than one burst. Where one ONU's burst count divides another's, their
later bursts then keep the order of their first ones, and ONUs with other
counts must not meet later in the frame. For example, ONU 35 with one
allocation of two bursts and ONU 74 with one of six, each of 10 words at
10 Gb/s with overhead 60, have regions of 300 units at [0, 300) and [300,
600). Burst 3 of ONU 74 starts its region at 300 + 39,062 = 39,362, where the
region of burst 1 of ONU 35 ends, and the table passes with BURSTS 8.

STATUS bit 4 refuses a table when *S* + *G* + 2 exceeds 2 x ALLOC_COUNT,
where *S* is its fixed structures (the sum of *k* over the fixed allocations
that take part) and *G* its gaps. Every map then has room for a ranging
structure, a quiet sub-window in every gap and at least one dynamic
structure. Tables with *S* above 2 x ALLOC_COUNT are refused before
placement, with bit 3 clear. For example, at 1,024 IDs 16 ONUs at 10 Gb/s
with overhead 30, each with 32 fixed flows of four bursts and 0 or 1 word,
give *S* = 2,048 and are refused. With two of those flows left out, *S* is
2,040, the regions form four gaps, and the table passes.

Structure cap
^^^^^^^^^^^^^

A map holds at most 2 x ALLOC_COUNT allocation structures. They count in
this order: the fixed structures of the active schedule, the ranging
structure when a ranging burst is asked for, the quiet sub-windows in
line-time order, and then the dynamic allocation structures in the order of
the grant pass. The size rule above leaves room for all but the last, so
only dynamic structures meet the cap. A dynamic allocation that finds the
map at the cap gets no structure, and its grant or poll waits for a later
map. The first allocation deferred this way is where the grant pass of the
next map starts, and an allocation that asks in every map is deferred in at
most ceil(*N* / *R*) maps in a row, where *N* is the number of non-fixed
allocations of active ONUs and *R* the smallest room for dynamic structures
among those maps. An allocation of that first ONU with a lower ID than the
resumed one can wait one map more. The bound holds while the table and ONU
activity stay as they are and no burst is deferred whole for want of time in
the frame.
