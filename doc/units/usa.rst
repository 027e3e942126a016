Upstream burst aligner
======================

The aligner turns the allocator's burst descriptors into receiver window
commands, finds each burst's delimiter in the receiver's samples, and hands
the decoder the burst's codewords, descrambled and cut. A burst that comes too
late or not at all still leaves one empty token on the codeword stream, so the
decoder and the deframer stay in step with the map.

The line formats are those of *Upstream line format* and *Receiver windows* in
the *Clearwater-OLT interface specification*. The streams are *Burst
descriptors* and *Codeword stream* in the architecture document. The
registers are in *Upstream burst aligner registers*.

================ ===============================================================
Module           Job
================ ===============================================================
``cw_usa``       Top, initialization flag
``cw_usa_cmd``   Time base, descriptor pipeline, window commands, pending windows
``cw_usa_corr``  Window word tracking and the delimiter correlator (s0 to s2)
``cw_usa_track`` First hit, offset, codeword count and the per-window
                 decision (s3 to s5)
``cw_usa_cut``   Realignment, descrambling, codeword cutting, rest tokens and
                 the stream queue
``cw_usa_regs``  Registers and counters
================ ===============================================================

Nothing is kept in RAM across a reset, so ``usa_init_done`` rises in the
first cycle after reset is released.

Window commands
---------------

Descriptors go down a nine-stage pipeline, one per cycle, and leave as a
window command and an entry in the pending window FIFO (64 entries). The FIFO
count is the number of commands whose first word has not arrived yet. While
it is 64 the pipeline holds, which also holds ``bwa_desc_ready`` low.

For a data or ranging burst with start unit *s* and coded length *L* at *b*
bits per unit (16 or 40), the window is:

============= =================================================================
Field         Value
============= =================================================================
start         *s* - MARGIN - *d*, where *d* = ceil(64 / *b*) is 4 units at
              10 Gb/s and 2 at 25 Gb/s
length        MARGIN + *d* + ceil(*L* / bytes per unit) + ALLOWANCE
frame         The descriptor's frame, less one if the start fell below unit 0
              (the start then has 78,125 added)
============= =================================================================

The unit counts use constant reciprocals, split over two stages, in place of
a divider. For example, a 25 Gb/s burst at unit 10 of frame 5 with *L* = 345 and the
reset values opens at unit 78,101 of frame 4 and lasts 32 + 2 + 69 + 16 = 119
units. A quiet sub-window's command is the sub-window itself. These are the
nominal windows, which the next section may clip.

Windows at the guard spacing
----------------------------

The allocator leaves one ONU overhead (guard, preamble and delimiter) between
bursts, and that is usually less than ALLOWANCE + MARGIN + *d*. Nominal windows
of neighbouring bursts then overlap, but the receiver can only serve one
window at a time. So we keep the end of the last window we commanded, in line
time, and never open a window before it:

* A window whose nominal start is earlier than that end opens at that end
  instead, and its length shrinks by the same number of units, so its own end
  stays put. The command carries the frame of the clipped start, which may be
  the frame after the nominal one.
* A window that would lie wholly inside the previous one (in practice only a
  short quiet sub-window inside a burst's allowance) is sent as one unit at
  the previous end, and the stored end moves on by that unit.

The rule is the same for data, ranging and quiet windows and for any mix of
rates, because both rates count the same units.

Clipping only takes the front of a window away. The expected delimiter
position, the offset and the late decision are still measured from the
nominal start, so a burst found in a clipped window reports the same offset
as it would have in the full one. What the window loses is its early margin:
a delimiter that begins before the clipped start is not searched, and the
burst is missing. Response positions in a clipped quiet sub-window also count
from its nominal start, and a response that begins before the clipped start
is not found. The window that caused the clip keeps its length, so the late
threshold and the fit rule apply to its own burst exactly as they would
with no window after it.

For example, take a 25 Gb/s burst whose coded data ends at unit *e*, and the
next burst at start unit *s* = *e* + 37, with the reset values. The first
window ends at *e* + 16. The second would open at *s* - 34 = *e* + 3, so it
opens 13 units later, at *e* + 16, and is 13 units shorter. Its delimiter is
expected 21 x 40 - 64 = 776 bits into the window, so a burst up to 776 bits
early is still found. At 10 Gb/s the same spacing clips 15 units and leaves
21 x 16 - 64 = 272 bits of early margin.

In general a burst placed *g* units after the previous window's burst keeps
(*g* - ALLOWANCE) x *b* - 64 bits of early margin. The allocator must leave *g*
of at least ALLOWANCE + *d* units, or even an on-time delimiter falls before
the clipped window.

In the pipeline, d3 wraps the nominal end into its frame, dc compares the
window with the stored end and updates it, de works out the clipped length
and the clip in bits, and df subtracts the clip in bits from the expected
delimiter position. That position is a signed 24-bit field of the window
context, so the search subtracts it in the same way for a clipped window
as for a full one. A quiet window's expected position is minus its clip,
which turns the position in the window into the position from the nominal
start. Frame numbers are compared in 24 bits. The
stored end is dropped once the line is 8 frames past it, so that after a long
idle spell two frame numbers that far apart are never compared.

Commands are issued as soon as they are ready and the count allows, and
``win_valid`` follows three cycles after issue. By then the command's entry is
visible at the output of the pending window FIFO, so a receiver can start the
window in the cycle after ``win_valid``. This matters only for a late map
whose window has already opened, which the receiver then starts at once. The
time base starts at the first ``dsf_sync`` after reset (T0) and from there
counts 45,000 cycles per frame on its own, so later syncs do not move it.
The parameter SYNC_LAG (1 in the block, 0 alone) is the number of cycles by
which ``dsf_sync`` reaches the unit after the serializer's handshake; the
count starts that many cycles on, so T0 stays the serializer's cycle. At
issue we compare the opening time, (frame + Teqd) x 45,000 + 0.576 x start
cycles after T0, with the cycle of ``win_valid``, in units of 1/125 cycle. A
command with less than 2,000 cycles of lead still goes out and is counted in
SHORT_LEAD. The
allocator's maps are complete 9,000 cycles ahead, so this only happens when
maps are late or windows are packed tighter than about 31 cycles each. Before
the first ``dsf_sync`` nothing is counted.

The scrambler seed needs 24 bits of the upstream frame number, and the
descriptor carries 16. We take the 24-bit number closest to the time base's
frame less Teqd that has the descriptor's low 16 bits. The time base's frame
and the 16-bit difference are sampled in the same cycle, because a descriptor
can wait in the pipeline across a frame tick while 64 commands are
outstanding. The time base starts at ``dsf_sync_frame`` (low 24 bits), so
upstream frames past 65,535 get their full number in the seed.

Delimiter search
----------------

The correlator keeps the previous word of the window and looks at the 160
positions whose delimiter would end in the new word. Position *i* of word *c*
puts the delimiter's first bit at window bit 160 *c* - 63 + *i*, so positions
before the window (in word 0) are not searched. Each position XORs 64 hard
decisions with the delimiter (discovery pattern in a quiet window, data
pattern otherwise) and counts the mismatches as four 16-bit partial counts in
s1 and their sum in s2. A position is a hit when the count is at most
MISMATCH, so a delimiter with exactly MISMATCH errors is found at its place
and one with one error more is not (the rule for the positions around it is
under *Upstream burst aligner registers*). In s3 a two-level priority encoder (ten groups of 16) picks the
first hit of the word, and s4 adds its position to the word's base.

The offset of a data burst is the delimiter's first bit minus its expected
place, (MARGIN + *d*) x *b* - 64 bits after the window's nominal start, so a
positive offset is late. It saturates to 16 bits in the tag and on the drift port.

Decisions
---------

=========================== ====================================================
Event                       Outcome
=========================== ====================================================
First hit of a data or      On time when the offset is at most LATE_THRESHOLD
ranging window              and the burst fits (below); its codewords follow
                            with status normal. Otherwise a late token with the
                            offset. Either way a drift report, and the search
                            of the window stops
No hit by the window's last Missing token, offset 0
word
Hit in a quiet window       A discovery response, when it fits; the search goes
                            on after it. A response that does not fit ends the
                            search
End of a quiet window       Nothing, whatever the number of responses
=========================== ====================================================

A burst found in word *c* fits when the window has more than 160 x
ceil(8 *L* / 160) bits after the start of word *c*. Every codeword word is
built from two receiver words and leaves with the second, so the window must
reach one word past the burst. With the reset values this holds for every
offset up to LATE_THRESHOLD at both rates, because ALLOWANCE x *b* -
LATE_THRESHOLD is at least 144 bits.

A discovery response is one 368-byte codeword (19 words). After a response
found at position *i* of word *c*, the search skips to word *c* + 19 and, in
that word, to positions from *i* - 32 on. This keeps a delimiter-like pattern
inside the response's own bits from being taken as a second response, and it
keeps two responses' codeword words from meeting in one cycle. Positions
skipped in this way start inside the previous response, except when its
delimiter ended at a word position below 32, where the skip reaches up to 31
bits past its end (see *Limits*).

The discovery tag has no ONU to name, and its position in a long window needs
more than 16 bits. We put the position of the delimiter's first bit, counted
from the window's nominal first unit, in the tag as 24 bits: bits 15:0 in ``offset``
and bits 23:16 in ``onu``. Its status is discovery and ``info_len`` is 32.

A late or missing burst leaves a burst token: one word with ``sop``, ``eop``,
count 0, zero data and ``first``, ``last`` and ``empty`` set, with
``info_len`` 0.

Codeword cutting
----------------

From the word after the one where the delimiter ends, each receiver word
*c* + 1 + *j* gives codeword word *j*: the pair of words *c* + *j* and
*c* + 1 + *j* shifted by 1 to 160 samples (16-sample steps in the first cycle,
0 to 15 samples in the second). Since a full codeword is exactly 108 words,
codeword boundaries fall on word boundaries, and the stream has at most one
word per receiver word.

Hard decisions are XORed with the upstream scrambler, seeded with
``{frame[23:0], start, 17'h1ffff}`` at the first FEC bit. A discovery response
uses frame 0 and start 0, because its ONU cannot know in which sub-window it
will land. We generate 160 scrambler bits per word from
the 58-bit state. Reliability bits pass unchanged.

While more than 2,160 bytes remain, a full codeword (``info_len`` 1,824) is
cut, and then the rest, whose ``info_len`` is the rest less 336 and includes
the pad. Every word but a codeword's last carries 160 samples.

A window closed early needs the number of codewords that never started, so we
work out the burst's codeword count *n* = ceil(*L* / 2,160) and the
``info_len`` of its last codeword in s3 to s5, on every word of the window,
so that they are ready even for a burst found in its first word. We multiply
floor((*L* + 2,159) / 16) by 31,069 / 2^22, which gives the division by 135
exactly for every 20-bit *L*, and the last ``info_len`` is *L* + 1,824 -
2,160 *n*, of which 11 bits are kept. The cutter loads *n* when the burst is
found and counts it down as each codeword starts.

Receiver and reset
------------------

Receiver words count only inside a commanded window: an ``rx_start`` with no
pending command, and the words after it, are ignored. A window ends after
ceil(length x *b* / 160) words. A reset forgets every pending command, so the
receiver model drops its queue at the same reset.

A receiver should deliver exactly that many words. When an ``rx_start``
arrives before a window has had all its words, we close that window in the
slot of the ``rx_start``, count it in CUT_SHORT, and then open the next window
as usual (or ignore the words, when no command is pending). What the closed
window leaves on the codeword stream depends on how far it got:

================================ ==============================================
State of the closed window       Codeword stream
================================ ==============================================
Data window still searching      Burst token with status missing, counted in
                                 MISSING
Burst decided late or missing    Nothing more, since its token has gone out
Burst cut inside a codeword      A closing word, then a rest token for the *r*
that is not its last             codewords after the cut one
Burst cut inside its last        A closing word only
codeword
Burst cut at a codeword edge,    A rest token for the *r* codewords left (all
or found in the last word        *n* when it was found in the last word)
Quiet window                     A closing word if a response is being cut,
                                 otherwise nothing
================================ ==============================================

The closing word has ``eop``, count 0 and zero samples (hard decision 0,
reliability 0). The codeword it ends is shorter than its ``info_len`` says,
and its tag (sent with ``sop``) may not have ``last`` set. A rest token is one
word with ``sop``, ``eop``, zero data and count *r*. Its tag is the burst's,
with ``first`` clear, ``last`` and ``empty`` set, status missing, ``offset`` 0
and the ``info_len`` of the burst's last codeword. ``first`` stays clear even
when the rest token stands for the whole burst. CLOSED_CW adds *r* for every
rest token. A quiet window sends none, because a response is a single
codeword, and one found in the window's last word has nothing on the stream.

For example, a 25 Gb/s burst with *L* = 7,312 bytes has four codewords, the
last of 832 bytes (``info_len`` 496). If its window closes while codeword 2 is
being cut, codeword 2 ends with the closing word, a rest token with count 2
and ``info_len`` 496 follows, and CLOSED_CW grows by 2. Had the window closed
right after codeword 2, only the rest token would have gone out.

A burst never spans more than one upstream frame, so *n*, and *r* with it, is
at most 181 at 25 Gb/s (390,625 bytes) and 73 at 10 Gb/s. The count is 8
bits wide, and for a longer *L*, which is outside the specification, it wraps
modulo 256.

Words can also just stop. The correlator counts the cycles without a word
since the open window's last one, and when the count reaches WINDOW_TIMEOUT
in a cycle without ``rx_valid``, it closes the window in that slot exactly as
an ``rx_start`` would, with the outcomes of the table above. The close
carries its own flag down to s4, so that it is counted in TIMED_OUT and not
in CUT_SHORT. A word and the time-out never share a slot, so the close meets
no new window there. With the reset value of 64 cycles a window delivered at
line pace (a word every 2.3 or 5.8 cycles) is never closed early.

A clipped data window can be shorter than 18 words, down to the single word
of a window that lay inside the previous one. Its first word can then decide
its burst missing in the slot where it closes a window still searching, and
MISSING counts both bursts.

Stream order after a close
--------------------------

The stream to the decoder carries one item a cycle and cannot be stalled,
but a close can make three items in one slot: the close item (burst token,
closing word or rest token), the rest token after a closing word, and an item
of the next window's first word. That first word can decide a late or missing
burst when the margin is below 6 units, or make a crowded find (below). Items
leave in the order they were made. The cutter's output register takes the
oldest item each cycle and the others wait in a queue of four places, so a
rest token follows its closing word directly, and the next window's items
follow the rest token.

Any other slot makes at most one item, and the words of a window make none
until its burst is decided, nor does the word where it is found. The queue therefore grows only at a close, by at
most two, and shrinks by one in every slot without a new item. It stays
filled only while the next window's burst was found in its first word and
the receiver sends each later word in the cycle after the one before. At line
pace at most two items wait.

Over a chain of such windows, each closed early by the next one's
``rx_start``, the queue grows by one per window, so the receiver must keep to
the close rule of *Receiver windows* in the interface specification. We
count one for every window closed early, by an ``rx_start`` or the time-out,
and take one off for every cycle with neither a receiver word nor such a
close, never going below zero, and the count must stay at two or less. For
example, two windows in a row closed early by the next ``rx_start``, with
their words in consecutive cycles, bring the count to two. The third
window's burst, found in its first word, then meets one waiting item and the
two close items of its own slot. The queue has room for them, so that burst
is cut as usual, and it waits behind them. The ``usa_queue`` proof shows that
under the rule no burst is ever found with four items in view, and that for
any receiver at most four items wait.

A receiver that breaks the rule could still overflow the queue, so we keep a
last resort. A burst that is found while the items waiting after the previous
slot plus the close items of its own slot come to four or more is not cut.
Its *n* codewords go as one rest token in its find slot, as if its window had
closed right after the delimiter word, and they count in CLOSED_CW. FOUND and
the drift report are as for any burst found on time. A discovery response
found in that state is dropped, because a quiet window sends no rest token,
and DISCOVERY still counts it. The bound checker asserts in every test that
no item is lost, and that no burst is found crowded while the rule has held
since reset.

Limits
------

* A discovery response that starts less than 32 bits after the end of the
  previous one can be missed. On the line, responses are at least a guard
  time apart, and each has its preamble.
* With less than ALLOWANCE + *d* units between two bursts, the second one's
  delimiter can fall before its clipped window, and the burst is missing.
* A burst found while the stream is crowded (see *Stream order after a
  close*) goes as a rest token although it arrived on time, and a discovery
  response found then is lost. This only happens when the receiver breaks the
  close rule, for example with three windows in a row closed early by the
  next ``rx_start``, their words in consecutive cycles, and then a burst
  found in the first word of the fourth.

Verification
------------

``make test-usa`` runs the unit's testbench (``dv/usa``) on four seeds, seeds
2 and 4 from a random two-state start of ``cw_usa``, and ``make target-usa``
runs seeds 1 to 40. The testbench holds the allocator, the ONUs and the
receiver. It schedules bursts in line time, builds each window's line bits
(random bits, preamble 0xAA, delimiter, FEC data from random bytes scrambled
by its own bit-serial scrambler), adds hard-decision errors at 1e-2 including
the delimiter, and random reliabilities. The receiver sends words at line pace
or, for a third of the random windows, one per cycle, and it ends one random
data window in twenty early. About one random burst in seven follows the
previous burst or quiet window by only 20 to 60 units, so its window is
clipped. The receiver can also start a window in the cycle after the
previous window's last word, or in the first slot after that window's
time-out close, because the block measures offsets from word counts alone.
The model predicts every window command and its lead, status, offset, drift
report, tag and sample, the count of every empty token, and every counter,
CLOSED_CW included. The bound checker (``dv/checkers/cw_usa_checker.sv``)
asserts the descriptor handshake, window order without overlap (frame
numbers compared modulo 2^16), at most 64 outstanding commands, the codeword
stream framing (sop and eop pairing, 160 samples on every word but the last,
and exactly the words of the coded length in every codeword except one ended
by a closing word), burst tokens of count 0, and rest tokens with their tag
bits and a count from 1 to the burst's own codeword count, which is at most
181 at 25 Gb/s and 73 at 10 Gb/s. It also asserts that no item is lost at
the stream queue, and that no burst is found crowded while the receiver has
kept the close rule.

``make test-usa-rest`` runs the testbench's ``full_rest`` case alone. Four
25 Gb/s bursts of 181 and 161 codewords (the first fills upstream frame 1)
have their windows closed right after the delimiter word, two by the
time-out and two by the next ``rx_start``, so each rest token stands for the
whole burst. The test checks the four tokens against the model, 684
codewords in CLOSED_CW and every counter.

Directed cases:

* multi-codeword bursts at both rates, and two full codewords without pad;
* one-codeword bursts of 345 bytes with a pad byte at 25 Gb/s and of 344
  bytes at 10 Gb/s;
* delimiters with MISMATCH errors (found) and with one more (missing), at
  both rates;
* a missing burst between two good ones;
* late and early bursts, and one 40,000 bits late (offset saturates);
* quiet windows with two responses, close together, with no gap (the second
  found or missed by the rule above), and with the discovery pattern planted
  in the first response's data; every response is scrambled from frame 0 and
  start 0 while its sub-window lies elsewhere, so a seed taken from the
  sub-window fails these cases;
* a data burst in a quiet window and a discovery response in a data window,
  both ignored;
* a delimiter starting one bit before its window;
* six bursts back to back with no gap between windows, and a ranging burst;
* a window opening in the previous frame;
* 80 random bursts, reaching 64 outstanding commands;
* other register values with Teqd of 1, bursts on either side of the window
  end rule, a margin of 900 units with a burst 34,000 bits early (offset
  saturates), commands with 1,950 and 2,100 cycles of lead, and one whose
  window opened 50 cycles before its descriptor came, started by the
  receiver in the cycle after the command;
* reset in the middle of a burst, with the receiver finishing that window
  through the reset, and a descriptor, a frame sync and a register read
  waiting in the first cycle after initialization;
* the delimiter's last bit at each of the 160 word positions, at both rates
  (at 25 Gb/s the last 16 are late), one burst of 344 or 345 bytes per
  window, back to back;
* offsets exactly at LATE_THRESHOLD and one bit past it, at both rates;
* single codewords of exactly 2,160 bytes at both rates, three at 10 Gb/s,
  and 344-byte bursts back to back;
* 72 descriptors whose windows all open after the next frame tick, so that
  the last ones wait in the pipeline across the tick;
* windows cut short by the next window: before the delimiter, inside a
  codeword, in the last word of a codeword, at a codeword edge, with the
  delimiter in the last word delivered, in a one-codeword burst, and inside
  a discovery response; the same with an ``rx_start`` that no command
  explains; and, with a margin of 0, a late token in the next window's first
  word meeting the close;
* a burst of four codewords (the last of 832 bytes) whose window ends before
  the delimiter, with the delimiter in the last word, inside each of the four
  codewords, in the last word of the first and at the edge after the second,
  at both rates, eight windows closed by the time-out and eight by the next
  window's ``rx_start`` with the time-out off, and a quiet window closed by
  the time-out with a response found in its last word;
* a window ended before its delimiter and closed by a one-unit window inside
  it whose only word decides a missing burst, so that two missing tokens come
  from one slot;
* with a margin of 0, a window started in the first slot after a time-out
  close, once deciding a late burst and once finding one on time in its
  first word;
* with a margin of 0, windows started in the cycle after the previous one's
  last word: a burst found in its first word behind the previous window's
  rest token, itself cut by a window whose first word decides a late burst
  (three items wait), a close at a codeword edge meeting a late burst, a
  chain in which the third burst is found while three items wait and is cut,
  and is itself cut so that the fourth is found crowded and goes out as one
  rest token, two cut windows followed by a quiet window whose response,
  found in its first word, is kept, and the same with a third cut window,
  where the response is dropped;
* bursts one 37-unit overhead apart, so that each window is clipped: a pair
  at each combination of rates, ten in a row from one at the late threshold to
  one bit past it, with one early by the whole clipped margin, and delimiters
  one bit before the clipped window at both rates (missing);
* a quiet sub-window clipped behind a burst, with one response in the lost
  front and one found at its nominal position, a burst clipped behind a quiet
  sub-window, and a quiet sub-window wholly inside a burst's allowance;
* a clipped pair whose second window would open in the frame before its
  burst, also across the 16-bit frame wrap;
* a second reset with an uncommanded ``rx_start`` in every cycle around the
  release, then a time base started at frame 65,535 with windows across the
  16-bit wrap, one of them opening in the frame before its burst.

The receiver model decides, for every window it ends early, whether the next
word comes within WINDOW_TIMEOUT + 1 cycles of the last one (a cut short
window) or not (a timed-out window), and the counters are checked against
that. Early ends happen with the reset time-out of 64 cycles; the clipped
bursts that meet a late token run with the time-out off so that their window
is still open when the next one starts, and the settings phase runs windows
at line pace with a time-out of 20 cycles. The testbench also counts, inside
the cutter, each way of closing a window early and fails if one of them was
never reached, and fails if no window was closed by the time-out. It fails
too unless it saw at least ten rest tokens, three items waiting at once, a
codeword word that waited in the queue, and exactly one crowded find (the
chain that breaks the close rule).

``make verilate-usa`` builds the same testbench with Verilator (``--timing
--assert``) and runs seed 1. ``make test-top-usa`` runs the chain of two
early closes and the delimiters with MISMATCH and MISMATCH + 1 errors on the
whole block, at both rates.
