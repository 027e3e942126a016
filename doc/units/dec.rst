LDPC decoder
============

The decoder takes codewords from the aligner, decodes them with layered
normalized min-sum over the code of the *LDPC code* document, and hands the
information bytes to the deframer in arrival order. It holds up to four
codewords in an input buffer, two in the engine and four in the output
buffer. ``cw_dec`` contains seven modules:

============== ================================================================
Module         Job
============== ================================================================
cw_dec_in      Input slots, packing of samples into 384-sample block columns,
               banked input RAMs, arrival order entries, forced-stop and drop
               decisions
cw_dec_core    Engine slots, layer issue and spacing, posterior banks, codeword
               load and LLR conversion, stop rule and forced stop
cw_dec_layer   Read and write phases of a layer: forwarding, rotation, min-sum
               fold, normalization, Q fifo, new posteriors
cw_dec_out     Output entries by bank, corrected-bit count, arrival order queue
               and the output stream
cw_dec_check   Syndrome check of a forced codeword's output entry
cw_dec_ram     A RAM of any width built from RAM wrappers of 256 or 128 bits
cw_dec         Load control, counters and the register port
============== ================================================================

The parallelism ``DEC_P`` (2, 4 or 8 circulants per cycle) is the only
parameter. What is seen at the ports is in the interface specification, and
the registers are in its *LDPC decoder registers* section.

Banks
-----

Every storage of the decoder that holds block columns is split into
``DEC_P`` banks, one per lane of the engine. The 45 block columns are spread
over the banks so that every row of the base matrix has exactly 32 / ``DEC_P``
circulants in each bank, and the read order of a layer gives every lane one
circulant of its own bank per cycle. A lane therefore reads and writes only
its own bank, and no storage is ever selected across lanes. A bank has 48 /
``DEC_P`` places (6, 12 or 24), and the columns of a bank take its places in
ascending order, so information columns come first. At ``DEC_P`` = 8, for
example, bank 3 holds columns 0, 2, 10, 37, 38 and 41, and in row 0 lane 3
reads column 2 in the first cycle, then 10, 37 and 38.

The assignment and the read order are a generated table
(``cw_dec_banks.vh``, written by ``gen_ldpc_table.py`` and checked by ``make
ldpc-table``). The generator partitions the columns at ``DEC_P`` = 8 by an
exact search over column types, and builds the banks of ``DEC_P`` = 4 and 2 as
unions of two and four of them. It then orders each bank's circulants within
each row so that the write-back of every column reaches the next layer's read
in time (see Engine). The frozen matrix admits such an order at all three
parallelisms.

============ ====== ======= ===========================================
``DEC_P``    Banks  Places  Columns per bank
============ ====== ======= ===========================================
8            8      6       6, 6, 6, 6, 6, 5, 5, 5
4            4      12      12, 11, 11, 11
2            2      24      23, 22
============ ====== ======= ===========================================

Input buffer
------------

Every codeword that arrives with a free input slot takes the next slot of a
ring of four. Its samples are packed into 384-sample block columns in a
1,536-bit register, and each full column is written to its bank at the place
of its column and slot. Information samples fill columns 0 upward. At the end
of the information part a partly filled column is written with what it has,
and the parity samples start again at column 38. The columns between are never
written: the slot records where the information ended (column and position),
and everything behind that point in columns 0 to 37 is a known zero. When a
word finishes one column and flushes the next, the second write waits one
cycle in a holding register, because both can fall in one bank. The cycle
after never has a column write of its own.

An empty token takes no slot. It only enters the arrival order queue, like
every codeword, so it leaves between the codewords it arrived between. A rest
token also takes a single entry, which keeps its count, and is expanded only
at the output.

Short codewords
~~~~~~~~~~~~~~~

When the receiver cuts a window short inside a codeword, the aligner ends
that codeword with a closing word (eop, zero data) and the codeword carries
fewer than 8 x ``info_len`` + 2,688 samples. We take a codeword as short when
its eop word does not bring the packing to the end of column 44. The closing
word's samples are ignored whatever its count, the partial column held so far
is written, and the slot records where the received samples stopped (column
and position). The information end is then taken from ``info_len`` instead of
the packing, with the column found as ``info_len`` x 2,731 / 2^17 (exact for
every length below 2,048 bytes).

At load every sample from the recorded end onward, except the known zeros, is
an erasure: its channel LLR is 0 and its channel hard decision is 0. The
codeword is decoded normally and stops on the usual rule, so its bytes are the
decoder's best guess, but it always leaves with ``ok`` clear and is counted as
uncorrectable. We never set ``ok`` on a short codeword because a codeword cut
early in its parity part has too few checks left, and the engine could then
settle on a wrong codeword with a zero syndrome. For example, a 1,824-byte
codeword cut after 40 words has samples 0 to 6,399 and 11,200 erasures (all
the rest of its information and all 2,688 parity samples).

The codeword stream gives the closing word count 0. The decoder also takes a
closing word with the count of the word it replaces in any other slot, but in
the slot of the codeword's last word such a word would make the codeword look
complete, and its samples would be decoded as value 0 (hard decision 0, least
reliable).

Engine
------

The engine holds two codewords in two slots and alternates layers between
them. A layer is 32 circulants, read ``DEC_P`` per cycle in the order of the
bank table, so a layer takes L = 32 / ``DEC_P`` cycles (a *group* per cycle)
and an iteration 7L cycles of the engine. Each lane has one posterior bank per
engine slot, a RAM of one 3,840-bit word per place. The slot that reads is
selected behind the two banks of a lane, so each lane carries a 2-to-1 select.

A group goes through these stages:

===== =========================================================================
Stage Work
===== =========================================================================
I     Bank, sign and (group 0) message RAM reads
R1    Slot select or forward from W3, rotation into check order
R2    Old message taken off, Q written to the Q fifo
R3    min1, min2, index and parities over the group's lanes, folded into the
      row accumulator
R5    After the last group: normalization, row message stored, write phase
      starts
W1    New message on Q, new posterior, hard-decision change, new row parity,
      rotation back to column order
W3    Posterior, message sign and decision write-back
===== =========================================================================

A group read at cycle *g* of a layer is written back at cycle L + 5 + *g*.
The same codeword reads its next layer from cycle 2L on. If a column is in
group *g* of one layer and group *h* of the next, the bank returns the new
value when *h* - *g* >= 6 - L, and when *h* - *g* = 4 - L the value is being
written in the read's R1 cycle and is taken from W3. The bank table avoids
*h* - *g* = 5 - L (the write falls in the read cycle, and the bank would
return the old word) and anything below 4 - L. At ``DEC_P`` = 8 that means a
column never moves to an earlier group from one layer to the next, and never
moves one group later.

These gaps hold only if a codeword starts its next layer exactly 2L cycles
after its last one, or at least 2L + 2 cycles after. A slot is not offered to
the issue stage in the cycle 2L + 1 after its last start. A codeword that is
off this cadence (a new one, or one that missed its cycle) starts only when
the other codeword is L cycles into its spacing, or when there is no other
codeword decoding. With both slots decoding, the two therefore alternate and
each starts its layers exactly 2L apart, so the engine issues a group every
cycle. A codeword that runs alone starts a layer every 2L cycles, and the
engine is idle half the time.

The compressed message of a check row is min1, min2 (5 bits each, already
normalized), the index of min1 (5 bits) and one sign per circulant. The first
three are stored per row and slot at R5 and read once per layer. The signs are
stored per group at W3, one 384-bit word per lane, and read with the group. In
the first iteration the old message is taken as zero, so neither RAM needs
clearing.

Fixed point
~~~~~~~~~~~

One unit is half an LLR unit of the reference decoder. Posteriors are 10 bits
signed and never saturate: a bit's channel value is at most 16 and at most six
messages of at most 31 are added, and known zeros start at 256, which stays
positive (256 - 6 x 31 > 0) and out of reach of normal bits.

============================= ===============================================
Quantity                      Value
============================= ===============================================
Channel LLR, soft samples     2 x (reliability + 1), that is 2 to 16
Channel LLR, hard mode        8 (``cfg_hard`` set, reliability ignored)
Known zero                    +256
Input magnitude to the fold   \|Q\| clamped at 41
Normalization                 (3 x m + 1) / 4, rounded down, giving 0 to 31
============================= ===============================================

Stop rule
~~~~~~~~~

Each layer reports two flags at W3: a check row read with odd hard-decision
parity (from the sign parity folded at R3), and a hard decision changed by
the write-back (from W1). A per-slot counter counts layers in a row with
neither flag, up to 7. At the end of layer 6 a count of 7 means the whole
iteration was clean, which is the reference decoder's rule at its check point,
so the codeword stops with ``ok`` set. After layer 6 of iteration 12 it stops
without ``ok``.

A codeword whose layers 0 to 5 were all clean will most likely stop after
layer 6, so it does not start its next iteration until the decision is made
(about five cycles after its regular start). The layer that would have been
issued meanwhile, thrown away, and waited for before the slot could end, is
saved. If the rule does not fire after all, the codeword continues one layer
late. Because the next layer of the same codeword may still be in the pipeline
when the rule fires in other cases, a stopped slot's later write-backs are
suppressed.

A codeword halted by a forced stop has no such rule behind it, so its ``ok``
is decided at the output from the syndrome of the hard decisions it leaves
with (see Output).

Codeword load
-------------

A codeword moves from the input buffer to the engine when an engine slot is
free, the oldest input slot holds a complete codeword and an output entry is
free. The load then reads one place of every input bank per cycle, 48 /
``DEC_P`` cycles in all, and each lane converts its column to channel LLRs
(known zeros and erasures included) and writes them to its posterior bank of
the loading slot in the next cycle. Only that slot's banks are written, so the
load never meets the write-back of the other slot, which goes on decoding.
The channel hard decisions of the information columns go to the output entry
in the same cycles. The input slot is free once its last place has been read.

Forced stop and drops
~~~~~~~~~~~~~~~~~~~~~

The receiver cannot be stalled. When a codeword starts to arrive and takes the
last free input slot while both engine codewords are still decoding, the older
one is halted: it issues no new layer, finishes the layer it is in, and leaves.
Its slot takes the oldest input codeword, which frees an input slot. If an
engine slot is empty, being loaded, or holds a codeword that has already
stopped, nothing is halted, because that slot takes the next load at least as
early as a halted one would. Counting from the cycle of the
first word of the arriving codeword, the slot is free again after at most
2L + 48 / ``DEC_P`` + 8 cycles: 2L + 5 to write back a layer that has just
started (of a halted or a stopped codeword), 3 to end the codeword and start
the load, and one cycle per place.

===== ============== ============================== ========================
P     Bound, cycles  Minimum tail codeword (344 B)  Longest seen in test-dec
===== ============== ============================== ========================
2     64             99 cycles at 10 Gb/s           61 (p2_cap)
4     36             99 cycles at 10 Gb/s           not run
8     22             40 cycles at 25 Gb/s           20 (p8_cap)
===== ============== ============================== ========================

So with the output draining, no codeword finds the input buffer full. This
holds only while an output entry is free when the halted codeword leaves: with
the output stalled, the engine finishes its two codewords and then waits, the
input buffer fills, and later codewords are dropped. A codeword dropped this
way is counted and leaves as a dropped item that stands for itself alone (see
Output).

A halted codeword reports ``forced`` and the iterations of its last finished
layer. It leaves with ``ok`` set when its hard decisions satisfy every parity
check, and is otherwise counted as lost to overflow.

Output
------

Every codeword owns one of four output entries from its load until it has
left, so the two engine codewords always have their entries and a finished
younger codeword never blocks the older one. An entry holds the hard
decisions and channel hard decisions of all 45 columns, in one RAM of each
per lane at the places of the bank table. The write-back of a lane writes the
hard decisions of its column to its own RAM. A flag per entry and place
records whether the column has been written since the load, and a column that
has not been written reads as its channel decisions, so an entry is complete
even if the codeword is stopped before its first layer.

The emitter follows the arrival order queue. For a codeword it waits until its
entry is finished, checks the syndrome of a forced codeword (below), counts
the corrected bits over the columns that hold information (one column per
cycle), then sends the information bytes in
32-byte words, the last word with the remaining bytes. Three words take two
columns, read one per cycle from the lane that holds each, and the rest of a
column waits in a 384-bit register for the next word. Byte *j* carries code
bits 8j to 8j + 7, the first in its top bit. Output words pass a four-word
fifo, and with ``dec_out_ready`` low the emitter stops reading, so nothing is
lost.

============ ==================================================================
Item         Output
============ ==================================================================
Codeword     ceil(info_len / 32) words, ``dropped`` 0, ``iterations``,
             ``corrected``, ``ok`` and ``forced`` as decoded
Burst token  One word, 0 bytes, its tag, result all zero
Rest token   *r* words of 0 bytes, result all zero. The first *r* - 1 carry the
             input tag with ``info_len`` 1,824 and ``last`` clear, the last
             carries the input tag unchanged
Dropped item One word, 0 bytes, result with ``dropped`` set and ``corrected``
             the codewords of the newest burst in the run. The tag is the
             newest arrival's with ``offset`` replaced by the sequence number
             of the oldest arrival
============ ==================================================================

``corrected`` counts information bits (pad included) whose decoded value
differs from the received hard decision. Tag and result are constant over the
words of a codeword.

A rest token's entry holds *r* - 1, and a word counter in the emitter sends
one word per cycle until it reaches that value, so a rest token of 180 leaves
in 180 cycles with ``dec_out_ready`` high. The words go through the same
four-word fifo as codeword data.

Syndrome check
~~~~~~~~~~~~~~

A forced codeword is halted at any layer, and layers after a row's last check
may have flipped decisions in that row's columns, so the engine cannot tell
whether its decisions form a codeword. We check that in the output entry,
which holds exactly the decisions that leave. When a forced codeword that is
not short reaches the head of the queue, ``cw_dec_check`` reads the entry row
by row in the read order of the bank table, one place of every lane per cycle.
Each column is rotated into the row's check order and folded into the row's
384 parities, and ``ok`` is set when all seven rows fold to zero. The reads
take 7L cycles and the decision two more, so a forced codeword spends 7L + 3
more cycles in the emitter (31 at ``DEC_P`` = 8, 59 at 4, 115 at 2), while no
other item leaves. A short codeword is not checked, because it never has
``ok``.

For example, a noiseless codeword halted after five layers of its first
iteration never had rows 5 and 6 checked, but its channel decisions are a
codeword, so it leaves with ``ok`` set and is not counted as lost.

Dropped items
~~~~~~~~~~~~~

A dropped item stands for a run of arrivals that were not decoded. There are
two ways to get one:

* A codeword that finds the input buffer full (see Forced stop and drops) is a
  run of one. Its item carries its own tag with ``offset`` set to its own
  sequence number, and ``corrected`` is 1 (0 for a discovery response).
* Arrivals that find the arrival order queue full merge into one overflow
  placeholder, described below, which becomes a single dropped item.

The item's ``corrected`` counts the codewords of the newest arrival's burst
that are in the run. A codeword counts 1, a rest token its *r* and a burst
token 1. A discovery response counts 0, because a quiet window has no records
for the deframer to skip. The count starts again whenever an arrival with a
new sequence number merges, and it saturates at 32,767.

The item's ``iterations`` field counts the burst tokens (empty tokens with
``first`` set, a missing or late burst) of the whole run, saturating at 15,
so the status of a missing burst survives the merge. The placeholder keeps
this count beside its codeword count, and every order queue entry carries
it, 0 for everything but a dropped item.

For example, with the queue full, a burst token of burst 25, the first two
codewords of burst 26 and then a rest token of burst 26 with *r* = 5 make one
item. It carries the rest token's tag with ``offset`` 25, ``corrected`` 7
and ``iterations`` 1. The deframer then drops the records of burst 25 and
seven codewords of burst 26 (all of it, since the rest token has ``last``
set), and counts burst 25 in BURSTS and BH_BAD.

Order queue overflow
~~~~~~~~~~~~~~~~~~~~

The arrival order queue holds 32 items (codewords, empty tokens and dropped
items) between arrival and output. Codewords in the unit are bounded by the
four input slots and four output entries, but empty tokens and dropped items
are not, so a long enough ``dec_out_ready`` stall fills the queue. An arrival
is taken only while the queue has room for it, counting the entry already on
its way. Otherwise the arrival, codeword or empty token, starts the overflow
placeholder and a codeword's samples are not stored. The placeholder keeps the
newest tag with the oldest sequence number in its ``offset`` field and the
codeword count above. Later arrivals merge into it. Once the queue has room,
the placeholder enters it as a dropped item, and the arrival after that can be
taken again, or starts a new run if the queue is full once more. Items
therefore still leave in arrival order, and each arrival of a run is counted
in DROPPED as it arrives.

Storage
-------

Every array over 4,096 bits is a RAM built by ``cw_dec_ram`` from one-read,
one-write RAM wrappers of 256 bits (128 bits for the output entries) with a
shared address, so a compiler builds each slice. The shapes below are depth
by width of one slice.

======================== ======= ============ ============ ============
RAM                      Slices  P = 8        P = 4        P = 2
                         per
                         bank
======================== ======= ============ ============ ============
Input bank, per lane     6       32 x 256     64 x 256     128 x 256
Posterior, per lane and  15      8 x 256      16 x 256     32 x 256
slot
Decisions and channel    3       32 x 128     64 x 128     128 x 128
decisions, per lane
Signs (all lanes)        1.5 P   64 x 256     128 x 256    256 x 256
Q fifo (all lanes)       16.5 P  16 x 256     32 x 256     64 x 256
Row messages             23      16 x 256     16 x 256     16 x 256
======================== ======= ============ ============ ============

The posterior slices are of small depth because an engine slot holds only
48 / ``DEC_P`` columns per lane. The RAM bits of each parallelism are in the
synthesis results.

Results
-------

Figures from ``make target-dec`` and ``make target-dec-load``, all measured on
the decoder RTL of commit ``c256ce5``. The 2,000-codeword runs send full
codewords back to back at the line rate given, or, in the burst run, two full
codewords and one of random length per burst (one codeword every 215 cycles on
average), with the output always ready. Decoder failures are codewords whose
information bytes differ from those sent. The limit is the specification's
1.5 x NumPy failures + 2, and NumPy is the floating-point reference decoder on
the same samples.

=============== = ==== ======= ========= ======== ======== ============= =========
Run             P Rate Channel Codewords Decoder  NumPy    Mean          Cycles
                  Gb/s                   failures failures iterations    per
                                                           (dec./NumPy)  iteration
=============== = ==== ======= ========= ======== ======== ============= =========
p8_hard_2000    8 25   hard    2,000     0        0        5.23 / 5.20   30.1
p8_soft_2000    8 25   soft    2,000     0        0        5.13 / 5.11   30.2
p8_burst_2000   8 25   hard    2,000     0        0        4.70 / 4.67   29.1
p2_hard_2000    2 10   hard    2,000     0        0        5.25 / 5.22   113.1
p2_soft_2000    2 10   soft    2,000     0        0        5.14 / 5.13   113.3
p4_hard_200     4 10   hard    200,      0        0        4.37 / 4.29   58.1
                               mixed
=============== = ==== ======= ========= ======== ======== ============= =========

Hard runs use a binary symmetric channel at 1e-2 and soft runs the receiver
quantizer at 2.1e-2. None of these runs had a forced stop, a lost or a dropped
codeword, and none had an undetected error (``ok`` set on wrong bytes).
Cycles per iteration is taken over the cycles in which both engine slots hold
a codeword that is still decoding, as cycles x (224 / P) / groups issued,
against 224 / P without waits. Idle cycles in which a codeword holds for its
stop decision are left out and counted apart (1,842 in ``p8_soft_2000``, 1,988
in ``p2_hard_2000``). The stall cycles that remain (6,904 of 93,652 cycles in
``p8_soft_2000``, 10,918 of 1,128,251 in ``p2_hard_2000``) come from the first
layer of a new codeword waiting for the other codeword's halfway point, and
from a codeword that misses its cadence after a hold that did not end in a
stop. The target of 28 (P = 8) and 112 (P = 2) is therefore met only while
the two codewords alternate undisturbed, as in the iteration-cap runs of
``make test-dec`` (``p8_cap`` 28.0 and ``p2_cap`` 112.0, no stall), and missed
by 8% and 1% over whole runs. At 25 Gb/s and ``DEC_P`` = 8 both slots decode
together only a fifth of the time, because a codeword usually finishes before
the next one arrives, so the changes weigh more there.

The short-codeword run (``dec-p2-short``, 40 codewords of which 7 cut short)
passed with no forced stop or drop, and every short codeword matched the
fixed-point model.

The runs past the specified error rates are paced at 10 Gb/s, so that every
codeword gets its twelve iterations. Both stay inside the limit, with no
undetected error, forced stop or drop.

================= ======= ========= ======== ======== ===== ===============
Run               Channel Codewords Decoder  NumPy    Limit Mean iterations
                                    failures failures       (dec. / NumPy)
================= ======= ========= ======== ======== ===== ===============
p8_hard_edge      hard    300       50       44       68    9.08 / 8.96
                  1.3e-2
p8_soft_edge      soft    300       108      88       134   10.25 / 10.03
                  2.6e-2
================= ======= ========= ======== ======== ===== ===============

Load
~~~~

At ``DEC_P`` = 2 and 10 Gb/s the engine is busy nearly all the time. In
``p2_hard_2000`` a full codeword arrives every 622 cycles and takes 5.25
iterations of 113.1 cycles on average, which is 594 cycles of the engine. The
load runs pace full codewords faster than the line rate, or send codewords of
mixed lengths back to back at 10 Gb/s (half of them full, 15% of 8 bytes and
the rest of random length, 451 cycles apart on average and 99 at the least).
The output is always ready. Spacing is the mean number of cycles between
codeword arrivals, and per frame is 45,000 cycles divided by the spacing.
Mean iterations count a forced codeword's iterations up to its last finished
layer.

====================== = ===== ======= ===== ======= ========= ====== ==== ======= ==========
Target                 P Pace  Spacing Per   Channel Codewords Forced Lost Dropped Mean
                         Gb/s  cycles  frame                                       iterations
====================== = ===== ======= ===== ======= ========= ====== ==== ======= ==========
dec-p2-hard-2000       2 10    622     72.3  hard    2,000     0      0    0       5.25
dec-load-p2-hard-10-s2 2 10    622     72.3  hard    2,000     0      0    0       5.23
dec-p2-soft-2000       2 10    622     72.3  soft    2,000     0      0    0       5.14
dec-load-p2-soft-10-s2 2 10    622     72.3  soft    2,000     0      0    0       5.15
dec-load-p2-hard-11    2 11    566     79.6  hard    2,000     1,225  39   0       5.00
dec-load-p2-soft-11    2 11    566     79.6  soft    2,000     1,030  14   0       4.99
dec-load-p2-hard-12    2 12    518     86.8  hard    2,000     1,816  156  0       4.95
dec-load-p2-mixed      2 10,   451     99.7  hard    2,000     477    192  1       3.98
                         mixed
dec-load-p2-mixed-s2   2 10,   451     99.8  hard    2,000     475    205  1       3.98
                         mixed
dec-load-p4-hard-10    4 10    622     72.3  hard    2,000     0      0    0       5.22
dec-load-p4-soft-10    4 10    622     72.3  soft    2,000     0      0    0       5.13
dec-load-p4-hard-19    4 19    327     137.4 hard    2,000     0      0    0       5.20
dec-load-p4-hard-19-s2 4 19    327     137.4 hard    2,000     0      0    0       5.21
dec-load-p4-hard-20    4 20    311     144.7 hard    2,000     11     0    0       5.22
dec-load-p4-hard-20-s2 4 20    311     144.7 hard    2,000     0      0    0       5.20
dec-load-p4-hard-22    4 22    283     159.1 hard    2,000     1,752  55   0       4.98
dec-load-p4-hard-25    4 25    249     180.8 hard    2,000     1,886  351  0       4.95
dec-load-p4-soft-20    4 20    311     144.7 soft    2,000     0      0    0       5.15
dec-load-p4-soft-20-s2 4 20    311     144.7 soft    2,000     0      0    0       5.15
dec-load-p4-soft-21    4 21    296     151.9 soft    2,000     254    17   0       5.03
dec-load-p4-soft-22    4 22    283     159.1 soft    2,000     1,638  37   0       4.97
dec-load-p4-mixed      4 10,   461     97.7  hard    2,000     1      0    0       4.30
                         mixed
====================== = ===== ======= ===== ======= ========= ====== ==== ======= ==========

Full codewords at 10 Gb/s had no forced stop at either parallelism, with hard
decisions or soft values (two seeds each at ``DEC_P`` = 2, one at ``DEC_P`` =
4, which also stays clean at far denser paces). The densest pace of full
codewords without a forced stop is one every 622 cycles at ``DEC_P`` = 2 (72
per frame) and one every 327 cycles at ``DEC_P`` = 4 (137 per frame, two
seeds with hard decisions, and soft values stay clean down to 311). The next
pace that the testbench offers at ``DEC_P`` = 2, 566 cycles, is already
shorter than the 594 cycles that a codeword needs, so most codewords are
forced there. At ``DEC_P`` = 4 forced stops start at 311 cycles with hard
decisions (11 on one of two seeds, none lost) and at 296 with soft values.
No load run had an undetected error.

A layer reads all 32 circulants of its row whatever the codeword's length,
known zeros included, and the load reads every place of every bank, so an
iteration of a shortened codeword costs as much as one of a full codeword.
Shortening therefore raises the load for the same bits on the line. Shortened
codewords settle in somewhat fewer iterations (4.30 on average in
``dec-load-p4-mixed`` against 5.22 for full codewords in
``dec-load-p4-hard-10``), which does not make up for it, because mixed lengths
back to back at 10 Gb/s bring about 100 codewords per frame against 72 full
ones. ``DEC_P`` = 4 took them with one forced stop. At ``DEC_P`` = 2 about a
quarter were forced and about 200 lost in each run, and each run also dropped
one codeword (see Limits), so both of these targets fail their no-drop check.

Limits
------

* Full codewords must arrive at least 622 cycles apart at ``DEC_P`` = 2 and
  327 cycles apart at ``DEC_P`` = 4, over every few consecutive codewords
  and not only as a frame average, because the input buffer holds four.
  Closer arrivals end codewords by forced stops, and a forced codeword with a
  nonzero syndrome is lost (see Load).
* The syndrome check holds the emitter for 7L + 3 cycles per forced
  codeword. Forced stops close together can therefore keep the output entries
  longer, and a load that waits for a free entry can stretch the time to a
  free input slot past the bound above, so that an arriving codeword is
  dropped. Mixed lengths back to back at 10 Gb/s and ``DEC_P`` = 2 dropped
  one codeword in each of ``dec-load-p2-mixed`` and ``dec-load-p2-mixed-s2``
  this way. In both, codewords of 8 bytes came in a row, the halted
  codeword's slot was free within 25 cycles but its load waited for an
  output entry behind forced codewords in the syndrome check, and the next
  codeword arrived 99 cycles after the forced stop and found the input
  buffer still full.
* A codeword that runs alone uses half of the engine, and a new codeword may
  wait up to 2L cycles for its first layer so that the other keeps its
  cadence.
* A short codeword never has ``ok`` set, even when its erasures are all
  recovered.
* A short codeword with many erasures rarely settles and usually runs to the
  iteration cap. A codeword cut after a few words also arrives in a few
  cycles, shorter than the minimum tail codeword that the forced-stop bound
  assumes. Several cut codewords close together can therefore cause forced
  stops and drops, which are counted.
* A dropped item keeps only the newest tag, the oldest sequence number and
  the count of burst tokens. The other tags of the run are lost, and a run
  of more than 15 burst tokens reports 15.

Verification
------------

``dv/dec`` holds the testbench. ``dec_vectors.py`` encodes random information
with the NumPy model, sends it through a binary symmetric channel or the soft
receiver quantizer, and writes receiver words. Codewords come in bursts of one
to three that share a sequence number, with ``first`` and ``last`` set as the
aligner sets them, and a burst may be led by a burst token or ended by a rest
token. ``tb_dec`` streams them at the pace of a line rate (``+rate``, any
whole number of Gb/s, so that a run can go past 10 or 25 Gb/s to force
stops), takes the output under random
backpressure, checks order, framing and the counters against its own tally,
and writes the decoded bytes. Its scoreboard is a model of the decoded stream
rules of the architecture document. It expands rest tokens word by word, and
for a dropped item it walks the arrivals from the oldest one named by
``offset`` and checks that the run ends on the arrival whose tag the item
carries, with exactly ``corrected`` codewords of that burst and ``iterations``
equal to the run's burst tokens. Two discovery responses of one quiet window
both count 0, so the run's end is found by the tag, whose ONU field holds the
response's position. The scorer compares every codeword with what was sent and
with the NumPy floating-point decoder on the same samples, checks
``corrected`` of every good codeword against the channel, and applies the
failure limit. ``dec_fixed.py`` is a NumPy model of the fixed-point format and
stop rule above, and every codeword that was not forced must match it exactly
in bytes, iterations and ``ok``. For a forced codeword the testbench writes
the layers it finished, and the model is run for exactly those layers with no
stop rule. The codeword must match it in bytes and iterations, and ``ok`` must
be set exactly when the model's hard decisions give a zero syndrome (H.c
computed by NumPy). The scorer also counts the forced codewords with a zero
syndrome that per-row flags would have rejected (a flag set by its row's own
layer when all its checks hold and cleared by a later flip in its columns).
Every forced codeword of these runs with a nonzero syndrome has it in two rows
or more, so ``tb_dec_check`` tests ``cw_dec_check`` alone at all three
parallelisms. It serves output entries from a file as the output RAMs would:
the all-zero word, codewords, a codeword with one check of each row in turn
left unsatisfied (parity bits found by the encoder's back-substitution),
single flips and channel noise, each with ``ok`` from the NumPy syndrome, and
the result must come 7L + 3 cycles after the start. ``cw_dec_checker`` is
bound in every run. It checks the output handshake, arrival order (rest tokens
expanded and dropped items matched to their runs, as in the scoreboard),
result zero on empty tokens, no silent drop at a full input buffer, an
overflow placeholder for every arrival that finds the order queue full, an
order queue that never overflows, codewords that never run past their last
parity column, at most one held column write in the input buffer, the Q fifo
bounds, loads into idle slots only and no write-back into the slot being
loaded, and that the syndrome check runs alone on the output RAMs for exactly
7L reads. Short codewords are compared with the fixed-point model given the
same erasures, in bytes and iterations, and must leave with ``ok`` clear.

=========== ====== ===========================================================
Run         P      Stimulus
=========== ====== ===========================================================
p2_hard     2      60 codewords, hard 1e-2, mixed lengths down to 8 bytes,
                   empty tokens, gaps, 70 % output ready, 10 Gb/s
p8_soft     8      120 codewords, soft 2.1e-2, mixed lengths, empty tokens,
                   80 % ready, 25 Gb/s, from a random initial state
p8_cap      8      Full codewords at BER 5e-2 (iteration cap) alternating with
                   minimum tail codewords, 25 Gb/s, no drop allowed
p2_cap      2      The same at 10 Gb/s
p8_reset    8      Reset in the middle of a codeword, a register read in the
                   first cycle after it, then traffic again
p8_overflow 8      Output stalled until every item is sent: 40 codewords and
                   21 empty tokens, so the order queue fills and arrivals
                   merge into a placeholder (at least one merge required)
p8_short    8      40 codewords, soft 2.1e-2, 40 % cut short at a random word
                   with a closing word of count 0 or the full count, gaps of
                   up to 400 cycles, 80 % ready
p8_stall    8      Heavy noise, empty tokens, output ready 15 %: order and
                   progress only (drops allowed)
p8_rest     8      36 codewords, hard 1e-2, half of the bursts ended by a rest
                   token with *r* of 1, 4, 180, 2 and 7 in turn, 70 % ready.
                   No idle cycle with ready high inside a rest token
p8_runs     8      Output held, then released one item at a time: a codeword
                   dropped at a full input buffer, then runs across three
                   bursts ending on a rest token, within one burst, ending
                   on a last codeword, a burst token and a whole burst, a
                   codeword with a rest token of 180, a last codeword
                   with a discovery response, three burst tokens and a whole
                   burst, a run that ends on the second of two discovery
                   responses of one quiet window, and one that ends on the
                   first, the second starting a run of its own. Every
                   dropped item (newest and oldest sequence number,
                   codewords, burst tokens) must equal the list that the
                   generator wrote from the rules
p2_forced   2      40 full codewords, hard 5e-3, paced at 25 Gb/s, past the
                   rating of P = 2, so that most are forced before or after
                   they converge. At least one forced codeword must have a
                   zero syndrome with a stale row flag, and one a nonzero
                   syndrome
check       2, 4,  ``tb_dec_check``: 15 output entries, 7 of them with a
            8      single unsatisfied check (one in each row)
=========== ====== ===========================================================

``make dec-verilator`` builds the same testbench under Verilator with
assertions (P = 2, reset in mid-traffic) for the coverage runs.

Every run reports the engine's cycles per iteration while both slots decode,
the stall cycles that remain, the cycles held for a stop decision and the
longest time from a forced stop to a free input slot. That time is counted
from every forced-stop decision, also one taken in the cycle in which a load
frees an input slot. Nothing is halted then, and the time runs until the
next load, after an engine codeword has finished, so the overloaded load runs
report several hundred cycles there.

Every run ends with register reads against the testbench's own tally, the
read-only and unmapped checks and the counter clear. ``DEC_P`` = 4 runs only
in ``target-dec`` and ``target-dec-load``. ``target-dec`` also runs short
codewords at ``DEC_P`` = 2 with the hard-decision receiver (``dec-p2-short``,
drops allowed). A reset with the output stalled is not run.
