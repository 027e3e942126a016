Global registers (unit 0)
~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============= ==== ======================================================
Offset  Name          Type Description
======= ============= ==== ======================================================
0x000   ID            RO   0x4357_0100
0x004   STATUS        RO   Bit 0 ready. Readable during initialization
0x008   CONTROL       RW   Bits 1:0 Teqd in frames (0 to 3); bit 8 hard-decision
                           receiver (decoder ignores reliability bits)
0x00C   FRAME         RO   Downstream frame counter, low 32 bits
0x020   ALARM         W1C  Sticky alarms, one bit each (see Statistics)
0x024   ALARM_MASK    RW   1 enables the alarm into ``irq``; reset 0
======= ============= ==== ======================================================
