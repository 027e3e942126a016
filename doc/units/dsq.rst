Downstream queue manager
========================

The queue manager keeps one queue per port ID in a shared buffer of 64-byte
cells and hands whole frames to the framer in scheduler order. ``cw_dsq``
contains five parts:

================= =============================================================
Module            Job
================= =============================================================
cw_dsq_ingress    Takes fabric beats, decides admission, packs cells, links
                  them, and reports finished frames and drops
cw_dsq_freelist   Watermark for never-used cells, RAM FIFO of returned cells,
                  four ready cells for ingress
cw_dsq_engine     Queue, frame-record, ring and deficit tables, one link and
                  one decision per four cycles
cw_dsq_reader     Follows each chosen frame's cells, frees them and sends beats;
                  frees the cells of over-long frames
cw_dsq_cfg        Register decode, configuration tables in two banks each
                  (direct or shadow writes, swap at frame sync) and the two
                  counter RAMs (``cw_dsq_counter``)
================= =============================================================

Everything visible at the ports and registers is in *Downstream queue manager
registers* in the interface specification. This page explains how it is built.

Cells and slots
---------------

The cell RAM is one ``cw_ram_sp`` of ``DSQ_CELLS`` x 512 bits. Even cycles are
write slots and odd cycles read slots, so both directions get one cell per two
cycles (92 Gb/s). Ingress pairs two beats into a cell and queues it in a
three-entry write queue that drains in write slots. A frame always starts in a
new cell, and its last cell is padded with zeros. Each cell's successor goes
into the link RAM when the next cell is allocated, so a frame is a chain from
its first cell.

Free cells come from a watermark until every cell has been used once, then
from a RAM FIFO of returned cells. Nothing has to be written at reset. A
four-entry buffer in front keeps cells ready, and ingress only takes a beat
that may need a cell while two are ready.

Frames longer than 9,600 bytes are kept up to their 150th cell and are then
known to be errors. The reader's chain walker frees those cells in write slots
(it has the link RAM's read port there), one cell per two cycles. A runt
never takes a cell, because a frame of one or two beats writes its only cell
at its last beat, when its length is known.

A frame is admitted only while more cells are free than the reserve
``DSQ_RESERVE``, 150 cells by default, which is one maximum frame (9,600 bytes
in 64-byte cells). A frame admitted at the last moment can therefore always
finish. The parameter exists so that the proofs can build the unit with a few
cells and a reserve of one; the product keeps the default.

The first beat never completes a cell, so the admission result only has to
reach a register, and later beats read that register. The over-length check
compares each beat's byte count with the room left in the frame, which is
kept in a register, so it does not wait for the length sum.

Queues and rounds
-----------------

A queue is a list of frames, not of cells. The queue table holds, per port ID,
the first cell and length of the head frame, the first cell of the tail frame
and the byte count. The frame-record RAM, indexed by a frame's first cell,
holds the first cell and length of the next frame in the queue. Sending a
frame therefore needs one read to find the next head, however long the frame
is. A copy of the byte counts serves the admission lookup.

The engine works in rounds of four cycles. In phase 2 it reads the queue
entry and class ring of the next finished frame, in phase 3 it registers
them, and in phase 0 it links the frame (append, or join the rings when the
queue was empty). A decision runs in the same round:

===== ========================================================================
Phase Decision step
===== ========================================================================
0     Head ONU and its first backlogged class from flops; read the class ring,
      the ONU deficit and quantum
1     Head port ID of the ring; read its queue entry, ring link, deficit and
      quantum
2     Subtract the frame length from both deficits and compare them with the
      floor; read the head frame's record
3     Add the quanta at a turn end; write the new head, byte count, deficits
      and rings; push the frame to the reader
===== ========================================================================

A decision's writes land in phase 3, so the next decision reads them in phase
0 without any stall or bypass, even on the same ONU and port ID. Only the link
step overlaps a decision, and two bypasses cover it. The link step reads in
phase 2, before the decision writes, so in phase 3 it takes the decision's
queue and ring words instead of the RAM words where they are for the same
entry. The decision reads its class ring in phase 0 while the link step
writes it, so phase 1 takes the link step's ring write instead. The link
step's other writes land before the decision reads them. The outcome is that
a decision always goes before a link in the same round. ``make test-dsq``
counts both bypasses in its collide test.

Every table word is registered before the logic that computes its new value.
The only paths from a RAM output to a RAM input are the read addresses that
come straight from another table (the head port ID and the head frame's
first cell).

The ONU ring, the ONU next pointers and the per-ONU class masks are flops. The
class rings (``ONU_COUNT`` x 4 entries), port ring links and deficits are RAMs.
Nothing searches a table: the class is a priority encoder over four mask bits.

A turn-end deficit is clamped at -9,600 before the quantum is added, so it
fits in 22 bits for any quantum up to 2^20 - 1. Phase 2 forms the charged
deficit and its comparison with the floor, and phase 3 adds the quantum to
the charged deficit or to the floor.

Reader
------

The reader takes chosen frames from a four-entry command queue. In each read
slot it reads one cell and that cell's link, frees the cell, and uses the link
in the next cycle. Cells go into a four-entry FIFO that the output splits into
beats, so the framer may stall at any beat. A one-cell frame costs one read
slot, so 64-byte frames leave at one decision per four cycles.

Initialization
--------------

After reset one counter writes the reset value of every port-ID entry in the
queue table, the byte counts, the configuration tables and both counter RAMs,
one entry per cycle. ``dsq_init_done`` rises 4,097 cycles after the release
of ``rst_n``. The ring, deficit, link and frame-record RAMs are written before
they are read, so they are not cleared.

Register reads wait for a cycle in which the datapath does not read the same
RAM. The datapath reads the port tables at most every other cycle, since a
one-beat frame costs ingress an extra cycle, and the engine's tables in fixed
phases.

The drop and length-error counters are read-modify-write pipelines in RAM:
read in s0, add one in s1 and write in s2. A one-beat runt straight after the
last beat of another frame of the same port ID counts twice in consecutive
cycles, and back-to-back runts count every other cycle, so a read can miss
the writes of the two increments before it. The counter compares the entry
with both in s0, and s1 takes the newer hit in place of the RAM word.

Measured results
----------------

``make test-dsq`` reports these figures from its rate and share tests
(360 MHz, 32-byte beats):

==================================== ==========================================
Measurement                          Result
==================================== ==========================================
Ingress, 64-byte frames              0.502 beats per cycle, 46.27 Gb/s
Ingress, 65-byte frames              0.751 beats per cycle, 46.84 Gb/s
Ingress, 64- and 65-byte frames      0.626 beats per cycle, 46.63 Gb/s
Ingress, 9,600-byte frames           1.000 beats per cycle, 92.16 Gb/s
Ingress, random 64 to 9,600 bytes    0.996 beats per cycle, 91.38 Gb/s
Egress, 64-byte frames               one decision per 4 cycles in steady
                                     state (0.249 per cycle over the whole
                                     drain), 46.08 Gb/s
Egress, 1,500-byte frames            0.978 beats per cycle, 90.00 Gb/s
Egress, random 64 to 9,600 bytes     0.995 beats per cycle, 91.34 Gb/s
ONU shares, quanta 1:2:3:4           0.0992, 0.1990, 0.2998, 0.4020
==================================== ==========================================

The share test keeps every queue backlogged and checks each ONU's share within
5 % and each port ID's share within its ONU within a quantum and a maximum
frame at each end of the window.

Ingress is bounded by the link step, one frame per round, so 64-byte frames
arrive at 16 bytes per cycle (46.08 Gb/s) and every other legal length gets
more.

``make synth-unit UNIT=dsq`` synthesizes both builds at the slow corner
against the 2,778 ps clock, with the RAM wrappers kept as boxes:

========= ======= ====================== ==========================
Build     Cells   Worst slack, estimate  Worst slack, ideal clock
========= ======= ====================== ==========================
8,192     28,239  97 ps                  620 ps
1,024     27,804  99 ps                  504 ps
========= ======= ====================== ==========================

Synthesis spends spare time on area, so the estimate's worst path always
ends close to zero. The layout estimate times RAM boxes as if their outputs came at 40 % of
the period and their inputs were due at 60 %, while the constraints use the
macro's 218 ps and 50 ps, so paths that touch a RAM pin look tighter there.

The testbench
-------------

``dv/dsq`` holds a class-based testbench: a fabric source with random gaps, a
frame-stream sink with random ready, a config agent, a scoreboard that matches
every frame's bytes, port ID, ONU and crypt flag in order per port ID and
counts the missing ones as drops, and a reference scheduler model written from
the rules in the interface specification. The order tests load frames with
HOLD set, release it and compare every frame with the model. The bound
checker ``cw_dsq_checker`` asserts the rules of both streams (including the
full beats and constant port ID that ingress relies on), the slot use, the
free cells (no cell allocated twice, the count in range and accounted for),
the 12-cycle register answer and the 8,320-cycle initialization. Further
checkers assert that no queue in ingress, the reader's cell FIFO or the FIFO
of returned cells is pushed while full, that the head of the ONU ring always
has a backlogged class and no class is backlogged while the ring is empty,
and that every decision finds a frame of legal length in its queue.

The remap test rewrites PORT_MAP and the quanta between held loads, checks
the order and ONU of every frame against the model, and then rewrites them
under traffic, where each frame must leave once, in order and with an ONU
that its port ID was mapped to. The edges test checks thresholds one byte
either side of a queue's byte count and quanta of 0, 1 and 2^20 - 1 against
the model.

``make test-dsq-hold`` sends 9,600-byte frames to three port IDs back to back
and toggles HOLD every 200 to 400 cycles while they leave. Frames already
chosen go on leaving while HOLD is set, so the test requires beats in that
state, ``dsq_backlog`` low throughout it, and every frame whole and in order.
The checker's ``out_backlog`` therefore requires ``dsq_backlog`` with every
beat only while HOLD is clear, and ``hold_backlog_low`` requires it low while
HOLD is set. The specification gives no cycle in which a HOLD write takes
effect, so the checker allows two cycles after the acknowledgment of each
HOLD write, and it counts HOLD as set from the request of the write that
sets it.
