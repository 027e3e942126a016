LDPC encoder registers (unit 3)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ========== ==== ========================================================
Offset  Name       Type Description
======= ========== ==== ========================================================
0x000   CODEWORDS  RO   Codewords encoded, bits 31:0 of a 64-bit counter
0x004              RO   High word of the counter last read at a low word
0x008   SHORTENED  RO   Codewords with fewer than 57 information words, bits
                        31:0 of a 64-bit counter
0x00C              RO   High word of the counter last read at a low word
======= ========== ==== ========================================================

A codeword counts in the cycle after its last parity word enters the
encoder's output register, which is when that word can first be offered on
``enc_*``, and well ahead of the line, since the PSBd stage and the gearbox
hold further words.
A full TC frame gives one shortened codeword (35 information words), so in
steady traffic SHORTENED rises by one per frame and CODEWORDS by 362.

The counters read atomically as in *Reading a counter* of the statistics
registers. A read of a low word returns bits 31:0 and, in the same step,
keeps bits 63:32 of that counter, which the next read of either high word
returns. Both counters clear on reset. Writes and accesses to any other
offset answer PSLVERR and change nothing.
