Global registers (unit 0)
~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============= ==== ======================================================
Offset  Name          Type Description
======= ============= ==== ======================================================
0x000   ID            RO   0x4357_0100
0x004   STATUS        RO   Bit 0 ready. Readable during initialization
0x008   CONTROL       RW   Bits 1:0 Teqd in frames (0 to 3); bit 8 hard-decision
                           receiver (decoder ignores reliability bits)
0x00C   FRAME         RO   Downstream frame counter, low 32 bits, taken from
                           ``dsf_sync_frame`` at each frame sync; 0 before the
                           first
0x010   CFG_TIMEOUTS  RO   Unit accesses ended because the unit did not
                           acknowledge within 12 cycles, wrapping at 2^32
0x020   ALARM         W1C  Sticky alarms, one bit each (table below)
0x024   ALARM_MASK    RW   1 enables the alarm into ``irq``; reset 0
======= ============= ==== ======================================================

Alarm bits of ALARM and ALARM_MASK:

==== =================== ======================================================
Bit  Alarm               Set by
==== =================== ======================================================
0    Loss of signal      The aligner (``usa_los_alarm``)
1    Loss of burst       Ranging, for any ONU (``rng_lob_alarm``)
2    Map deadline missed The allocator published a fallback map
                         (``bwa_deadline_alarm``)
3    Queue overflow      The queue manager (``dsq_overflow_alarm``)
4    Reassembly overflow The deframer (``usd_overflow_alarm``)
5    Decoder overflow    The decoder (``dec_overflow_alarm``)
6    Unit timeout        A unit access ended in a timeout
==== =================== ======================================================

An alarm input that is high in a cycle sets its bit at the end of that cycle.
Writing 1 to a bit clears it, but an alarm raised in the cycle of that write
stays set. ``irq`` is the OR of the bits set in both ALARM and ALARM_MASK.

CONTROL drives ``cfg_teqd`` and ``cfg_hard``. Its other bits read as 0. A
write to ID, STATUS, FRAME or CFG_TIMEOUTS, an unmapped offset, a unit number
without a unit (8 to 15 in the present build) or a write whose PSTRB is not
all ones answers PSLVERR and changes nothing. Reads that answer PSLVERR return
0, and so does PRDATA of every write.
