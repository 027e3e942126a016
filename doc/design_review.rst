Design review
=============

The architecture was reviewed before design work by readers who had no part in
it, working concrete cases through it. A second reading of the plan added the
cases S1 to S5. Each row gives the failing case, its severity, the fix now in
the design (or the reason for none) and the test or run that covers it. A row
whose covering test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A burst is missing, a quiet window has no response or two, or the
       decoder drops a codeword. The deframer takes the next ONU's allocation
       records for these bytes, and every later burst is parsed against the
       wrong ONU.
     - serious
     - Every codeword carries a tag with the descriptor sequence number
       through the decoder. A missing or late burst sends an empty token and a
       dropped codeword becomes a tagged placeholder. The deframer matches
       records by tag.
     - ``make test-top`` (missing: a burst missing between two good
       ones, later bursts checked); ``make test-usd`` (missing-burst
       tokens, dropped-codeword placeholders, cut bursts); ``make
       test-usa`` (missing and late tokens)
   * - R2
     - An ONU must acknowledge a message, but its grant has no room for 48
       message bytes, so the message either shifts allocation boundaries or
       overruns the next burst.
     - serious
     - Acknowledgment rides in every burst header. A message slot is a map
       flag that adds 48 bytes to the burst's information length and travels
       in the descriptor and the records.
     - not yet covered (message engine not built; the message slot is
       parsed and its bytes discarded)
   * - R3
     - The last fragment of a frame sits in an uncorrectable codeword, and the
       next frame's single fragment is appended to it and leaves as one good
       frame.
     - serious
     - First-fragment flag in the encapsulation header; a per-allocation-ID
       loss count taken at the first fragment and compared at the last; a new
       first fragment on an open frame closes it as errored.
     - ``make test-top`` (uncorrectable: codewords at 20% errors
       inside fragmented frames); ``make test-usd`` (lost middle and
       last fragments, new first fragment on an open frame)
   * - R4
     - 128 ONUs each leave one random frame open, about 410 KB, which
       overflows a 256 KiB reassembly buffer in ordinary traffic.
     - serious
     - Larger reassembly buffer (see S5 for its size); at most one open frame
       per allocation ID; overflow drops counted per port ID.
     - ``make test-usd`` (buffer full with per-port-ID counts); the
       128-ONU random upstream run is not built yet
   * - R5
     - A 250 us quiet window contains an ONU's fixed bursts; the aligner takes
       their delimiters for discovery responses and declares the fixed bursts
       missing.
     - serious
     - The window is sent as sub-windows around the kept fixed bursts, each
       with its own descriptor and receiver command; discovery responses use
       their own delimiter.
     - not yet covered (quiet windows not built)
   * - R6
     - A quiet window that starts in mid-frame touches three maps; a map that
       ignores it places bursts where late responses land.
     - minor
     - The allocator carries the window reservation into up to three maps.
     - not yet covered (quiet windows not built)
   * - R7
     - Reset in mid-traffic leaves RAM-held queue, free-list and counter
       state, so the first frame after release links behind a stale tail.
     - serious
     - Every unit clears its RAM-held state after release; ports stay closed
       and APB answers PSLVERR (status excepted) until all units are ready,
       within 8,320 cycles.
     - ``make test-top`` (reset: rst_n in mid-traffic, then a transfer
       on the fabric, CPU and APB ports in the first cycle after
       ready); reset runs in ``make test-dsq``, ``test-dsf``, ``test-usa``, ``test-dec``, ``test-usd``, ``test-bwa`` and ``test-reg``
   * - R8
     - 2,048 allocation IDs at 35 cycles each take more than a frame; fixed
       flows with several bursts overflow the map; a late map stalls the
       builder and starves the serializer.
     - serious
     - At most 17 cycles per allocation ID; a map holds at most twice the
       allocation IDs, with non-fixed grants deferred at the cap; a
       fixed-grants-only map is published at the deadline.
     - ``make test-bwa`` (map build time at 1,024 and 2,048 allocation
       IDs with eight bursts per ONU; fallback map forced by an early
       sync, alarm and MISSES checked)
   * - R9
     - The builder waits for frame sync, so the pipeline drains and the
       serializer sees valid low for tens of cycles each frame.
     - serious
     - Frame sync is the PSBd leaving the PHY stage. The builder starts a
       frame as soon as its map is complete, throttled by its output, and the
       first valid waits for enough words to cover a 64-cycle ready gap.
     - ``make test-top`` (serializer model fails any cycle with ready
       high and valid low, regular and bursty ready; hold: scheduler
       held with frames queued); ``make test-dsf`` (bound assertion
       under regular and bursty ready)
   * - R10
     - At P = 2 and 10 Gb/s a minimum tail codeword takes the last input slot
       while the forced stop still runs for up to 247 cycles, so the next
       codeword finds no slot.
     - serious
     - The forced stop ends the older engine codeword at the next layer
       boundary; the bound is stated for P = 2, 4 and 8 (see also S1).
     - ``make test-dec`` (iteration-cap codewords with back-to-back
       minimum tail codewords at P = 8, 25 Gb/s and P = 2, 10 Gb/s, no
       drop allowed)
   * - R11
     - Fixed flows with two and three bursts per frame that use 40% of the
       frame cannot be evenly spaced without overlap, so the map overlaps
       bursts.
     - serious
     - Fixed placement is checked when the shadow bank is committed and an
       unplaceable table is refused; an assertion checks guard spacing in
       every map.
     - ``make test-bwa`` (an overlapping table refused with the old
       bank kept; guard-spacing assertion on every map)
   * - R12
     - After a key switch, software rewrites the now inactive slot while
       upstream bursts of earlier frames still use it, so frames decrypt to
       garbage without the errored flag.
     - serious
     - A slot stays locked for Teqd plus two frames after it becomes
       inactive; writes to a locked or active slot answer PSLVERR.
     - not yet covered (AES not built)
   * - R13
     - 64 ONUs back to back at 25 Gb/s send three codewords per burst, one
       every 234 cycles rather than 249, so the iteration budget at P = 8 is
       smaller than planned.
     - minor
     - The budget uses 234 cycles; the 64-ONU target run reports cycles per
       codeword and mean iterations.
     - ``make target-dec`` (64-ONU burst pattern at P = 8: 29.1 cycles
       per iteration while both slots decode, 4.70 mean iterations, no
       forced stop)
   * - R14
     - A burst's length in units includes pad bytes, and an aligner cutting
       "whatever remains" takes them as codeword bytes.
     - minor
     - Pad bytes belong to the last codeword's information part and
       descriptors carry the exact coded length.
     - ``make test-top`` (minburst: a one-codeword 25 Gb/s burst of
       355 bytes with 3 pad bytes); ``make test-usa`` (344-byte bursts
       with pad)
   * - R15
     - The decoder's output buffer fills with younger finished codewords
       while the oldest still iterates, so in-order release deadlocks.
     - serious
     - The output buffer always keeps room for both engine codewords.
     - ``make test-dec`` (output stalled to 15% ready with iteration-
       cap codewords; cycle watchdog)
   * - S1
     - At P = 8 with continuous 25 Gb/s data, stopping the older codeword as
       soon as two input slots are free ends it after about 9 iterations
       (5.5 at P = 2), so correctable codewords are lost while half the
       buffer is empty.
     - serious
     - The forced stop starts only when a codeword begins to fill the last
       free slot. The next layer boundary is then at most one layer away,
       well inside the 40 or 99 cycles of a minimum tail codeword.
     - ``make test-dec`` (iteration-cap codewords with minimum tails;
       forced stops only when the last free slot starts to fill)
   * - S2
     - Two bursts of one ONU in one upstream frame under one key use the same
       counter blocks, so their keystreams repeat.
     - serious
     - The upstream counter block holds the burst's start unit beside the
       frame number and the block index within the burst.
     - not yet covered (AES not built; rule in the interface
       specification, Encryption)
   * - S3
     - An ONU sends the first part of a frame and then goes silent; the
       partial frame holds its cells for ever, and about 116 such port IDs
       fill the reassembly buffer.
     - serious
     - A background sweep closes partial frames past an age limit or of a lost
       or disabled ONU, sends them marked errored and frees their cells.
     - ``make test-usd`` (the age sweep closes an abandoned partial
       frame, sent errored)
   * - S4
     - With Teqd of three frames and every map at its cap, about 4.6 maps are
       live at once, more than the four-map descriptor and record FIFOs hold.
     - serious
     - Both FIFOs hold five maximum maps plus the records held during decoder
       latency.
     - sizes checked by the bound FIFO room assertions in ``make test-bwa``; a top-level run with Teqd of three frames and every map
       at its cap is not built yet
   * - S5
     - 1,024 backlogged allocation IDs each keep one average frame open, about
       3.3 MB, far over a 1 MiB reassembly buffer, so frames drop on an
       error-free line.
     - serious
     - The default reassembly buffer is 4 MiB (65,536 cells), enough for one
       average open frame per allocation ID plus egress. Guaranteeing no loss
       with every allocation ID holding a maximum frame would need about
       9.8 MB; those drops are counted.
     - not yet covered (rule and size in the architecture document; no
       run with 1,024 backlogged allocation IDs yet)
