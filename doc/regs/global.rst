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
0x028   ALARM_STATUS  RO   The alarm inputs as they were in the previous cycle,
                           one bit each (table below)
======= ============= ==== ======================================================

Alarm bits of ALARM, ALARM_MASK and ALARM_STATUS:

==== =================== ======================================================
Bit  Alarm               Input high while
==== =================== ======================================================
0    Loss of signal      The statistics unit declares loss of signal (a level,
                         see *Statistics registers*)
1    Loss of burst       Ranging reports loss of burst for any ONU (a level,
                         ``rng_lob_alarm``)
2    Map deadline missed The allocator publishes a fallback map (a pulse)
3    Queue drop          The queue manager refuses a frame of legal length at
                         its first beat (a pulse per frame)
4    Reassembly overflow The deframer drops a frame because its cell buffer is
                         full (a pulse per frame)
5    Decoder overflow    A dropped item leaves the decoder (a pulse per
                         item)
6    Unit timeout        A unit access ends in a timeout (a pulse)
7    Statistics lost     The statistics unit drops an event (a pulse)
==== =================== ======================================================

An alarm input that is high in a cycle sets its bit at the end of that cycle.
Writing 1 to a bit clears it, but an alarm raised in the cycle of that write
stays set. ``irq`` is the OR of the bits set in both ALARM and ALARM_MASK.
ALARM_STATUS shows each input one cycle late. A pulse alarm shows there for
one cycle only, so software reads those from ALARM.

CONTROL drives ``cfg_teqd`` and ``cfg_hard``. Its other bits read as 0.
With Teqd 0 ranging refuses ENABLE and freezes activation (ranging CONTROL). A
write to ID, STATUS, FRAME, CFG_TIMEOUTS or ALARM_STATUS, an unmapped offset,
a unit number without a unit in the build or a write whose PSTRB is not
all ones answers PSLVERR and changes nothing. Reads that answer PSLVERR return
0, and so does PRDATA of every write.
