Register unit
=============

``cw_reg`` is the APB4 slave of the block. It answers the global registers
itself and passes every other access to the unit that PADDR[23:20] selects,
over that unit's configuration port (*Configuration port* in the architecture
document). It also holds the sticky alarms and drives ``irq``. The register
map is in *Register map* and *Global registers* of the *Clearwater-OLT
interface specification*.

The parameter ``UNITS_PRESENT`` has one bit per unit number. Bit 0 is
ignored because the global registers are always there. The default,
0x00FE, has units 1 to 7. An access to a unit without its bit set answers
PSLVERR, and that unit's ``init_done`` is not waited for. The top level sets
0x0FFE, so every unit from 1 to 11 has its own port, the statistics unit
``cw_stat`` described below included. The encoder has no initialization and
its ``init_done`` is tied high.

Access timing
-------------

An APB transfer has its setup phase in one cycle and its access phase from
the next. Call the first access-phase cycle A. The unit samples the transfer
in cycle A and answers as follows.

============================================= ================================
Access                                        PREADY high in
============================================= ================================
Global register, or refused by the register   A + 1
unit (not ready, partial PSTRB, no such unit)
Unit that acknowledges *d* cycles after its   A + 2 + *d* (*d* = 0 to 12)
request rises
Unit that does not acknowledge by *d* = 12    A + 14, with PSLVERR
============================================= ================================

So PREADY is never later than 14 cycles into the access phase. In the block,
a register at the top delays each request by a cycle, so the unit sees it in
A + 2, and the top sets the parameter ACK_LIMIT to 13 in place of 12. PREADY
then comes in A + 3 + *d*, or in A + 15 with PSLVERR, within the 16 cycles of
the specification. The request to
the unit rises in cycle A + 1, with the address (PADDR[19:2] and two zero
bits), the write flag and the write data held until the acknowledgment. Only
one request is outstanding at a time. On a timeout the request is withdrawn,
CFG_TIMEOUTS counts one, and alarm bit 6 is set.

A unit must not acknowledge after its request has fallen. We ignore an
acknowledgment while no request is pending, but a late one that arrives
during a later request to the same unit would be taken for that request.

Ready and reset
---------------

STATUS.ready is set one cycle after the last present unit raises
``init_done``, and from that cycle every access behaves normally. Before it,
every access except a read of STATUS answers PSLVERR with PRDATA 0, and no
unit sees a request. ``rst_n`` clears every register, drops a pending unit
request and abandons the APB transfer in progress, so the master starts over
after reset.

Alarms
------

Each alarm input sets its sticky bit in ALARM, which software clears by
writing ones, and ALARM_STATUS shows the inputs one cycle late. Loss of
signal, statistics events lost and the decoder overflow come from
``cw_stat``. Queue drops are the queue manager's ``dsq_drop_valid`` and the
reassembly overflow is the deframer's ``usd_overflow``, a pulse for each
frame that found no free cell. Loss of burst is ranging's OR of its per-ONU
alarms; its per-ONU status lives in the ranging registers.

Statistics unit
---------------

``cw_stat`` keeps the counters of *Statistics registers* in six banks, one
per event source, so events that come in the same cycle never share a RAM
port:

====== ============== ======= ===== ============== ============================
Bank   Counters       Depth   Width Source         Event
====== ============== ======= ===== ============== ============================
0      US_FRAMES,     4,096   192   ``m_us_*``     Last beat taken, bytes
       US_BYTES,                                   summed from TKEEP over the
       US_ERRORED                                  frame
1      DS_FRAMES,     4,096   128   ``dsq_ds_*``   Last beat taken, with
       DS_BYTES                                    ``dsq_ds_length``
2      DS_DROPS       4,096   64    ``dsq_drop_*`` Queue manager refusal
3      BURSTS,        ONUs    192   ``usa_cw_*``   First word with ``first``
       MISSING,                                    set, or a rest token of a
       LATE                                        whole burst
4      CODEWORDS,     ONUs    192   ``dec_out_*``  First word taken, not an
       CORRECTED,                                  empty token
       UNCORRECTABLE
5      HEC counts     ONUs    128   ``usd_hec_*``  Header check of the walker
====== ============== ======= ===== ============== ============================

Each event is registered once at the tap and enters its bank's queue of
four. A bank keeps one ``cw_ram_1r1w`` of 64-bit words per counter (4,096 x
64 for the port-ID banks), all at the port ID's or ONU's address, and one
pipeline of four stages for all of them: s0 reads the RAM, s1 takes the word, s2 adds the
event's amounts and s3 writes it back. An event in s1 cannot see the three
writes ahead of it, so it takes the newest of them from the pipeline instead
of the RAM word. The two older ones are finished values and are picked in s1
along with the RAM word. The one directly ahead is still being summed in s2,
so the event takes that op's base and adds both amounts, which keeps the
forwarding select off the adder. Amounts are at most 16 bits, so s2 adds
only the low 17 bits and keeps the carry, and s3 adds the carry into the
high 47 bits from registers, just before the RAM write. For example, three
MISSING tokens of ONU 4 in consecutive cycles read the RAM in cycles 0, 1
and 2. The second finds the first in s2 and adds its own 1 to the first's
base and amount. The third finds the second in s2 and the first in s3, and
takes the first's finished sum (one) plus both amounts, giving three.

A software read uses the same pipeline with amounts of zero, so it sees
every event that entered the bank before it. Queued events go first, and a
read that has waited four cycles takes the next slot, which bounds the
unit's answer to 9 cycles after the request. The low-word read latches the
high word in COUNTER_HIGH for the high-word read that follows.

A rest token stands for a whole burst when its sequence number differs from
that of the previous aligner item, so the tap keeps the sequence number of
every item that passes. Such a token counts one in BURSTS and marks the
period as having found a burst, because the aligner found that burst and
only the close took its codewords.

After reset each bank writes zeros to all its words, one per cycle, and
``stat_init_done`` rises when the last bank (4,096 words) is done. Loss of
signal is judged by ``cw_stat_los`` at every frame sync from flags that the
period has collected.

Verification
------------

The testbench ``tb_reg`` has an APB master class, a
responder model behind each of the eleven configuration ports with random
acknowledgment delays (0 to 12), errors and timeouts, and a register model
that predicts PSLVERR, PRDATA, the PREADY cycle, the control outputs and
``irq`` for each transfer. It covers accesses during initialization, in the
last cycle before ready and in the first cycle of ready, every global
register, an alarm raised in the cycle of its clear, partial strobes, absent
units, every present unit answering after a random delay and once with a
timeout, 300 back-to-back transfers, 800 random transfers (delays drawn
uniformly from 0 to 12, 10% errors, 5% timeouts), and a reset while a unit
request is pending followed by an access in the first cycle of ready. The
bound checker ``cw_reg_checker`` asserts the PREADY bound, one request at a
time, stable requests, no request before ready, zero read data with PSLVERR
and the ``irq`` equation. The same target also compiles the register header
``sw/cw_olt_regs.h`` as C99 with warnings as errors.

``tb_stat`` drives every event stream of ``cw_stat`` with random traffic
(hot port IDs and ONUs, out-of-range ONUs, discovery tags, empty tokens,
rest tokens behind an item of their own burst or of another, and dropped
items with codeword counts) and keeps, for each counter, the running totals and the
cycle of each event, written from the register map. A 64-bit read (low word,
then high word) must return one of the totals between the cycle in which its
request rose and its acknowledgment, and must be exact once traffic stops.
Directed parts cover clearing and a read in the first cycle of ready, every
register and address error, back-to-back updates of one counter (three
aligner tokens, four two-beat frames, twenty decoder codewords in
consecutive cycles), a cut burst's first codeword, word and rest token and
then a rest token of the next burst (BURSTS must rise by exactly two and
MISSING not at all), a read whose request rises from three cycles before to
four cycles after an update of the same counter, counters preloaded through
the RAM model near 2^33 and 2^64 to check the carry, the wrap and the high
word latched by the low-word read, loss of signal over 40 frame periods at
each Teqd from 0 to 3 against a model of the rule (start of traffic with
commands Teqd + 1 frames ahead, a quiet receiver, missing and found bursts,
periods whose only burst found is a rest token of a whole burst, periods
with missing bursts and cut bursts' rest tokens only, random periods), an overload of 300 back-to-back events on two ONU banks
under reads (counted plus EVENTS_LOST must equal sent, with one alarm pulse
per lost event), the decoder overflow pulses, and a reset in mid-traffic. The bound checker ``cw_stat_checker`` asserts the configuration
handshake, one bank read at a time, the read latency, the four-cycle bound
on a waiting read and the lost-event report. Each forwarding path was
removed in turn, on a copy, to see that the test fails (it did, in 104 to
202 checks).

``tb_dsq_shadow`` runs the queue manager's configuration block
(``cw_dsq_cfg``) alone against a model of its two table banks: writes and
reads in direct and shadow mode, commits, table accesses refused while a
commit is pending, datapath lookups of the active bank checked every other
cycle, a commit whose request arrives from three cycles before to two cycles
after a frame sync, and 600 random accesses, commits and syncs. Taking the
sync-cycle rule out of the RTL, writing both banks in shadow mode or reading
the lookups from the shadow bank each made it fail, on a copy.

``make test-reg`` runs ``tb_reg`` (units 1 to 7 present) from reset with seed
1 and with every register of ``cw_reg`` starting from a random value (seed
2), then ``tb_reg_all`` with units 1 to 11 present, and ``make test-stat``
(part of it) runs ``tb_stat`` with 128 ONUs, with 16 ONUs and with a random
start state of ``cw_stat``, and ``make test-dsq-shadow`` runs
``tb_dsq_shadow``.

================================== ========================================
Run                                Result
================================== ========================================
``tb_reg``, seed 1                 21,077 passed, 0 failed
``tb_reg``, random start, seed 2   20,994 passed, 0 failed
``tb_reg_all``, seed 1             23,299 passed, 0 failed
``tb_stat``, seed 1                3,970 passed, 0 failed
``tb_stat_16``, seed 3             3,970 passed, 0 failed
``tb_stat``, random start, seed 2  3,970 passed, 0 failed
``tb_dsq_shadow``, seed 1          1,578 passed, 0 failed
================================== ========================================

``make synth-unit UNIT=reg`` gives the timing of ``cw_reg`` and ``cw_stat``;
the figures are in the unit synthesis document.
