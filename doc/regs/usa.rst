Upstream burst aligner registers (unit 4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============== ==== ====================================================
Offset  Name           Type Description
======= ============== ==== ====================================================
0x000   MISMATCH       RW   Bits 6:0: most delimiter bits that may differ for a
                            position to count as the delimiter; reset 8
0x004   LATE_THRESHOLD RW   Bits 15:0: largest arrival offset in bits, counted
                            from the expected delimiter position, at which a
                            data burst is still on time; reset 64
0x008   MARGIN         RW   Bits 9:0: units a data window opens before the
                            expected delimiter; reset 32
0x00C   ALLOWANCE      RW   Bits 9:0: units a data window stays open after the
                            expected end of the burst; reset 16
0x010   FOUND          RO   Data and ranging bursts found on time
0x014   LATE           RO   Data and ranging bursts found late
0x018   MISSING        RO   Data and ranging bursts not found in their window
0x01C   DISCOVERY      RO   Discovery responses found in quiet windows
0x020   SHORT_LEAD     RO   Window commands issued less than 2,000 cycles
                            before their window opened
0x024   CUT_SHORT      RO   Windows closed by an ``rx_start`` before all their
                            words arrived
0x028   WINDOW_TIMEOUT RW   Bits 9:0: cycles without a word after which an open
                            window is closed; 0 turns the time-out off. Reset
                            64
0x02C   TIMED_OUT      RO   Windows closed by the time-out
0x030   CLOSED_CW      RO   Codewords that never started in windows closed
                            early, sent as rest tokens (the sum of their
                            counts)
======= ============== ==== ====================================================

A delimiter hit by errors is found when at most MISMATCH of its 64 bits are
wrong. With the reset value, a burst whose delimiter has 8 bit errors is
found and one with 9 is not found at its own position, at either rate. With
at least 8 bytes of preamble in front, every earlier position differs from the data
delimiter in at least 26 bits and from the discovery delimiter in at least
24, so a delimiter with *e* errors is never taken at an earlier position
while MISMATCH + *e* is below that. Later positions overlap the scrambled FEC
data, which matches within 8 bits with a probability of about 3e-10 per
position, so a burst with MISMATCH + 1 errors is reported missing unless
such a chance match falls in its window.

Unused bits read as 0. The counters wrap at 2^32 and are cleared only by
reset. A write to a counter answers with an error and changes nothing.

MARGIN and ALLOWANCE are taken when a descriptor enters the command pipeline,
so a write changes the windows of descriptors accepted after it. MISMATCH and
LATE_THRESHOLD act on the receiver words that reach the search after the write.
Software changes all four only while no window is outstanding. A window that
would open before the previous one ends is clipped, so windows never overlap
(see *Windows at the guard spacing* in *Upstream burst aligner*). The
allocator must leave at least ALLOWANCE units plus the delimiter between the
coded end of one burst and the start unit of the next, or the next burst's
delimiter falls before its clipped window. ALLOWANCE x bits per unit must exceed LATE_THRESHOLD by at least 144
bits, or bursts at the late threshold can no longer be cut within their window
and are reported late.
