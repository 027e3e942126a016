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
     - ``make model`` (``model-msg`` and ``model-msg-pair``: acknowledgment
       in the burst header with lost messages and headers, retry, failure,
       ONU reset); ``make test-msg`` (acknowledgment, retry, failure and
       loss in the unit testbench). The top-level round trip through a
       granted message slot has not been run here.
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
     - ``make test-bwa`` (quiet windows over a table with four-burst fixed
       flows: every sub-window, kept fixed burst and dynamic burst checked
       against the model, and a bound assertion that no sub-window overlaps
       a burst). Not yet run at the top level with the aligner
   * - R6
     - A quiet window that starts in mid-frame touches three maps; a map that
       ignores it places bursts where late responses land.
     - minor
     - The allocator carries the window reservation into up to three maps.
     - ``make test-bwa`` (a 156,250-unit window from unit 60,000, checked
       over the three maps it touches)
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
       drop allowed); ``make test-top``, ``test-top-p4`` and
       ``test-top-p8`` (itercap: four cap codewords in a row across two
       back-to-back bursts with a minimum tail, at P = 2, 4 and 8)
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
     - ``make test-aes`` (KEY_WRITE refused during the lock after a
       switch and accepted once it runs out; lock counts read back
       against a model over 400 random operations). Not yet run at the
       top level
   * - R13
     - 64 ONUs back to back at 25 Gb/s send three codewords per burst, one
       every 234 cycles rather than 249, so the iteration budget at P = 8 is
       smaller than planned.
     - minor
     - The budget uses 234 cycles; the 64-ONU target run reports cycles per
       codeword and mean iterations.
     - ``make target-dec`` (64-ONU burst pattern at P = 8: 29.1 cycles
       per iteration while both slots decode, 4.70 mean iterations, no
       forced stop); ``make
       target-top-us`` (64 ONUs through the whole block at a hard BER of
       1e-2: 2,505 codewords 234.4 cycles apart, 4.84 mean iterations,
       none forced, lost or dropped)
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
     - ``make test-aes`` (two bursts of one ONU in one frame in about
       90 cases a run; every counter block and key that enters a
       pipeline is recorded and a repeat fails)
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
     - sizes checked by the bound FIFO room assertions in ``make
       test-bwa``; ``make test-top`` (mapcap: Teqd of three frames, 8
       bursts per ONU and 2 x ALLOC_COUNT structures in every map of the
       16-ONU, 128-ID build, nothing lost)
   * - S5
     - 1,024 backlogged allocation IDs each keep one average frame open, about
       3.3 MB, far over a 1 MiB reassembly buffer, so frames drop on an
       error-free line.
     - serious
     - The default reassembly buffer is 4 MiB (65,536 cells), enough for one
       average open frame per allocation ID plus egress. Guaranteeing no loss
       with every allocation ID holding a maximum frame would need about
       9.8 MB; those drops are counted.
     - ``make test-top-backlog`` (128 backlogged allocation IDs on a
       1,024-cell buffer; every drop counted per port ID). No run with
       1,024 allocation IDs on the 65,536-cell buffer
   * - R16
     - A map at the structure cap (2,048 fixed structures) carries quiet
       sub-windows or a ranging structure on top, so it overflows the
       framer's map half and the TC header's map_count range.
     - serious
     - Every structure counts against 2 x ALLOC_COUNT: fixed first, then the
       ranging structure, then sub-windows in line-time order, then dynamic
       structures; sub-windows past the cap are left out and a ranging
       request at the cap waits.
     - ``make test-bwa`` (fixed structures two short of the cap and at the
       cap, with a whole-frame quiet window and a ranging request)
   * - R17
     - A best-effort allocation whose burst is longer than every free
       interval is deferred whole in every map while most of the frame stays
       empty, so it starves.
     - serious
     - Each dynamic burst gets a word limit from the longest free interval
       left; assured grants and shares are cut to it, so a burst is deferred
       only when its headers alone do not fit.
     - ``make test-bwa`` (crowded maps with rates up to 30,000 words)
   * - R18
     - A ranging burst that fits no free interval is never acknowledged, so
       ranging waits on that ONU for ever.
     - serious
     - After eight maps without room the request is acknowledged without a
       burst and STATUS bit 6 is set; ranging times the grant out.
     - ``make test-bwa`` (ranging request at the structure cap)
