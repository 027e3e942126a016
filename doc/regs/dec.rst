LDPC decoder registers (unit 5)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============== ==== ====================================================
Offset  Name           Type Description
======= ============== ==== ====================================================
0x000   ID             RO   Bits 31:16 0xDEC0, bits 15:8 the parallelism P
0x004   STATUS         RO   Bits 1:0 one bit per engine slot, set while it
                            holds a codeword (3 with both busy), bits 10:8
                            codewords in the input buffer, bits 14:12 output
                            entries in use
0x008   CONTROL        WO   Bit 0: write 1 to clear every counter below; reads
                            return 0
0x010   CODEWORDS      RO   Codewords sent on the output, without empty tokens
                            and dropped items
0x014   CORRECTED      RO   Sum of ``corrected`` over those codewords
0x018   UNCORRECTABLE  RO   Codewords sent with ``ok`` clear
0x01C   FORCED         RO   Codewords ended by a forced stop. Arrivals
                            denser than the build sustains cause them
                            (*Clearwater-OLT architecture*, *Parameters*)
0x020   LOST           RO   Forced stops with ``ok`` clear (lost to overflow)
0x024   DROPPED        RO   Arrivals dropped, for want of an input slot or of
                            room in the order queue. Every arrival of a run
                            counts 1, whatever it stands for, so a merged rest
                            token counts 1 and not *r*
0x028   ITERATIONS     RO   Sum of ``iterations`` over the codewords sent
0x02C   BUSY           RO   Cycles in which the engine held a codeword
0x030   STALLS         RO   Cycles in which the engine issued nothing while a
                            codeword waited for its layer spacing or for the
                            stop decision of its last iteration
======= ============== ==== ====================================================

DROPPED counts in the second cycle after the arrival's first word. The other
counters count at the first output word of each item. All wrap at 2^32 and
are cleared by reset and by CONTROL bit 0. The clear takes effect in the cycle
after the write is acknowledged, and wins over a count in that cycle. A write to any register other than CONTROL, and any access to an
unmapped offset, answers with an error. ``cfg_hard`` (the global CONTROL
register's hard-decision bit) passes one register and is then sampled when a
codeword starts to load into the engine, so a change applies to the codewords
whose load starts from the second cycle after it.

The decoder keeps no table in RAM that needs clearing, so ``dec_init_done``
rises in the first cycle after reset.
