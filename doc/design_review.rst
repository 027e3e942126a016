Design review
=============

The architecture was reviewed before design work by readers who had no part in
it, working concrete cases through it. A second reading of the plan added the
cases S1 to S5. Each row gives the failing case, its severity, the fix now in
the design (or the reason for none) and the test or run that covers it. A row
whose covering test does not exist yet says so. A later review of the
control-plane units (allocator classes, ranging, messages, encryption and
statistics), done the same way from the documents alone, added the cases R16
to R36. The rules for codewords lost on the upstream path (rest tokens after
a window closed early, and runs of arrivals in one dropped decoder item) were
read the same way and added R37 onward. The rows from R49 on come from a
reading of four later changes to the specification (grants in flight taken
off queue reports, the deframer's one-step skip with its record table, the
message engine's delay events and kept pool slots in ranging, and the
registers between units), again from the documents alone. R56 is an older
rule that one of these cases ran into. R59 and R60 are allocator cases found
later, one by tracing a failing top-level test and one by reading the report
rule against a deframer that holds a report long. R61 was found while the
tests of the corner case of a delimiter hit by errors were written. R62 and R63 are later cases of
the deframer's record table and of the decoder's dropped items. R64 was found
by tracing a failing top-level test.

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
       last fragments, new first fragment on an open frame); ``make formal``
       (``formal-usd_order_check``, bounded at 18 cycles: the open frame
       leaves when a new first fragment comes)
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
       test-bwa``; ``make test-top-mapcap`` (Teqd of three frames and, in
       the 16-ONU, 128-ID build, every map at 8 bursts per ONU and 254
       structures, 246 fixed ones and a quiet sub-window in each of the 8
       gaps, which is the most the size rule leaves a map under a quiet
       window over the whole frame, nothing lost)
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
     - A table with exactly 2 x ALLOC_COUNT fixed structures passes the
       check. A quiet window or a ranging burst then adds structures that
       the cap does not count, so the map is longer than the framer's map
       buffer half of 2 x ALLOC_COUNT.
     - serious
     - Every structure counts against the cap, in the order fixed
       structures, ranging structure, quiet sub-windows in line-time order,
       dynamic structures. The commit check refuses a table whose fixed
       structures leave no room for a ranging structure, a sub-window in
       every gap and one dynamic structure (STATUS bit 4).
     - ``make test-bwa`` (fixed structures at the most that rule allows and
       two fewer, with a whole-frame quiet window and a ranging request);
       ``make test-bwa-room`` (a table at the cap and one a structure over
       the rule refused)
   * - R17
     - One fixed ONU splits the frame into two 38,918-unit gaps. A
       best-effort allocation with a maximum rate of 10,000 words at
       10 Gb/s is sized from the whole budget, and its 47,430-unit region
       fits neither gap. It is deferred whole in every map and never
       granted.
     - serious
     - Each dynamic burst gets a word limit from the longest free interval
       left, which caps its assured grants and shares, so a burst is
       deferred only when its headers and slot alone do not fit.
     - ``make test-bwa`` (crowded maps, every ONU asking for up to 30,000
       words)
   * - R18
     - Fixed bursts leave no free interval longer than 172 units. A 10 Gb/s
       ranging burst never fits, the request can only fall after an
       acknowledgment, and ranging waits for ever with no count or alarm.
     - serious
     - After eight maps in a row without room, the request is acknowledged
       with no ranging burst in the map and allocator STATUS bit 6 is set.
       Ranging handles it as a grant that timed out.
     - ``make test-bwa`` (ranging request with no gap long enough, answered
       after eight maps, STATUS bit 6 read back)
   * - R19
     - The ranging burst takes its rate and overhead from the ONU profile.
       Software does not learn the assigned ID in time. At the reset profile
       (overhead 0) the ranging burst's preamble overlaps the previous
       burst, and a 25 Gb/s ONU on a 10 Gb/s profile is never found.
     - serious
     - The ranging request carries the rate from the response
       (``rng_range_rate``), and the allocator places the ranging burst at
       that rate behind RANGE_OVERHEAD units (a register, reset 64), not
       behind the profile's overhead. Software learns the new ID and its
       rate from the ranging snapshot, and no event is added.
     - ``make test-rng`` (rate checked with every request); the
       allocator side is not yet covered
   * - R20
     - A ranging burst measured under the old delay (its delay message
       held behind an unacknowledged one, lost, or sent one TC frame late)
       is corrected from the new delay. The ONU enters operation with a
       delay that is off by the offset, or keeps failing.
     - serious
     - The message engine reports each delay's first transmission,
       acknowledgment (with the frames since its last transmission), failure
       and refusal to ranging. RANGE_DELAY counts from the first
       transmission. A ranging burst counts only when its grant followed the
       last transmission by RANGE_DELAY frames once the delay is
       acknowledged, and, before that, when its offset lies nearer zero than
       the last correction's. A lost or refused delay is sent again. In
       operation the hold lasts until the acknowledgment and DRIFT_HOLD
       (reset 8) frames after the last transmission.
     - ``make test-rng`` (delay events) and ``make test-act-lost_delay``
   * - R21
     - A lost assign message makes ranging fail and free the ID with a
       deactivate still queued for it. The next ONU given that ID is sent
       the stale deactivate right after its assign, and the ID stays
       unusable for every later ONU.
     - serious
     - Accepting an assign also gives up every message still queued for
       that ONU, each with a 0x84 event (status bits 1 and 2). The event
       buffer keeps one place per accepted unicast message (512 events).
     - ``make test-msg`` (a ranging deactivate and a CPU message queued for
       ID 5 when an assignment of ID 5 is accepted: both end unsent in 0x84
       events with status bits 1 and 2, and the new ONU's delay and the
       message queued after the assignment are acknowledged)
   * - R22
     - Responses to a software quiet window are ranged against ranging's
       own window. A window one frame later gives a delay short by one
       frame, and the ranging bursts land on other ONUs' bursts.
     - serious
     - The allocator acknowledges every window it places, software windows
       included, and ranging measures each response from the window
       acknowledged last.
     - ``make test-rng`` (a software window's response measured from its
       own start)
   * - R23
     - The ranging parameters reach a new ONU in the same TC frame as the
       window's first map, after its map partition. The ONU takes the next
       map's sub-window as its reference, and its delay comes out short by
       the rest of the first frame.
     - serious
     - Ranging raises its quiet request at the third frame sync after
       handing over the parameters, so they are on the line before the
       window's first map.
     - ``make test-rng`` (a lead of exactly three frame syncs)
   * - R24
     - The window's first map falls back, so its sub-windows are lost. The
       ONUs take the next map's first sub-window while ranging keeps the
       acknowledged start, and the delays are wrong.
     - minor
     - The window is acknowledged at the end of the grant pass of the first
       normal map that holds one of its sub-windows, with that sub-window's
       frame and first unit, which is where the ONUs take it to start.
     - ``make test-bwa`` (a software window of 156,250 units from unit
       60,000 whose first map is forced to fall back by an early sync: no
       acknowledgment in that map, then one with the frame and first unit
       of the next map's first sub-window, against the unit model). Not run
       at the top level
   * - R25
     - An idle ONU with no fixed grant, no poll and no message-slot period
       has no burst to carry an acknowledgment. A delivered message fails
       after 32 frames and the ONU is held.
     - serious
     - *Acknowledgment and retry* requires every ONU that is sent messages
       to be granted a burst at least every TIMEOUT - Teqd - 3 frames (its
       traffic, a message-slot period or polls). The engine asks for no
       grants.
     - ``make test-msg`` (an ONU with a burst every TIMEOUT - Teqd - 3 = 4
       frames, for TIMEOUT 8 and the testbench's two-frame header delay
       standing for Teqd 1, gets every message acknowledged at its first
       transmission, and an idle ONU with no burst has its delivered message
       fail at the retry limit). The engine itself checks nothing here
   * - R26
     - With Teqd of 3 frames a corrected delay shows at the OLT after 6
       frames, but DRIFT_HOLD is 4. Stale offsets trigger a second
       correction, and the ONU ends 6 bits early.
     - minor
     - DRIFT_HOLD resets to 6, and *Operation* states that it must be at
       least Teqd + 3. A message that goes out in TC frame *k* + 2 needs
       Teqd + 4, and a remark on this is open.
     - ``make test-rng`` checks the reset value only
   * - R27
     - With Teqd of 3 frames and LOS_FRAMES of 4, window commands go out
       four periods before their words arrive, so loss of signal is
       declared when traffic starts.
     - minor
     - A command for upstream frame *F* makes period *F* + Teqd due, and
       only a due period without a receiver word is dark.
     - ``make test-stat`` (start of traffic at each Teqd from 0 to 3)
   * - R28
     - Broadcast messages are delivered only by ONUs in discovery, so
       disable and enable never reach an ONU that has an ID. An ONU
       disabled and enabled keeps its ID, which is then given to another
       ONU.
     - minor
     - *Ranging messages* says per type which ONUs act on a broadcast. The
       disable and enable message is taken by the ONU whose serial number
       matches, whatever its state.
     - ``make target-review`` (``disable``: an ONU in operation is
       disabled and enabled by ONU_COMMAND, forgets its ID on the disable
       message, and is found and ranged again with an ID that the other
       ONU does not hold). The ONU model follows the rule, so this shows the
       block's part, the disable and enable messages with the serial number
   * - R29
     - The frame counter restarts at 0 after a reset. A key that software
       loads again after the reset repeats every counter block.
     - minor
     - *Encryption* states that every counter block restarts after a reset,
       so software must load new keys after every reset.
     - ``make test-top-reset`` (the ONU model's line parser requires the
       first frame counter after the reset to be 0, so every counter block
       starts again, which is the stated consequence). That software loads
       new keys is not something the block can check
   * - R30
     - DS_ENABLE is read at the header and again at the lanes. A change in
       between sends a key field that does not match the payload.
     - minor
     - The framer takes the encryption decision with each encapsulation
       header and marks that fragment's lanes from it. A DS_ENABLE change
       applies from the next header.
     - not yet covered (``make test-dsf`` passes, but no run changes
       DS_ENABLE during traffic)
   * - R31
     - With Teqd of 0 every discovery response has a round trip above the
       limit of 0, so activation ranges no ONU.
     - minor
     - The specification states that activation needs Teqd of at least 1.
       ENABLE was not refused at Teqd 0 at first. Since R53 a write of
       ENABLE at Teqd 0 is refused, and Teqd 0 written later freezes
       activation.
     - ``make test-act-teqd`` (ENABLE refused at Teqd 0 at the top level);
       ``make test-rng`` (the same refusal in the unit testbench)
   * - R32
     - An ONU more than LATE_THRESHOLD late sends no header, so its first
       correction is never acknowledged and later corrections wait behind
       it for ever. A stopped ONU's deactivate waits the same way, and the
       ONU keeps its ID.
     - serious
     - A delay or deactivate from ranging goes to the head of its ONU's
       queue. It gives up the message in flight (0x84, status bit 3),
       releases a held ONU and goes out at the next sweep, and a queue takes
       one ranging message beyond QUEUE_DEPTH. A deactivate still expects an
       acknowledgment, so a stopped ONU that misses all RETRY_LIMIT + 1
       transmissions keeps its ID. That residue is accepted. Still open: a
       ranging message can be refused (a broadcast queue full of CPU
       broadcasts, or a full pool) without ranging being told.
     - ``make test-msg`` (superseding messages)
   * - R33
     - Quiet windows have one rate, from an allocator register that ranging
       never changes, and the quiet structure does not carry it. A 25 Gb/s
       ONU answers every 10 Gb/s window, is never found and disturbs the
       10 Gb/s responses.
     - serious
     - Ranging chooses each window's rate (QUIET_RATE: 10, 25 or
       alternating) and passes it with the request (``rng_quiet_rate``).
       The allocator keeps it for all maps of the window and sends it in
       bit 13 of every quiet structure, so that an ONU answers only windows
       of its own rate. The ONU rule in *Discovery* still has to say so.
     - ``make test-rng`` (rate per window); the allocator and the
       top-level ONU agent are not yet covered
   * - R34
     - An acknowledgment and an ONU reset of one ONU meet in one cycle. The
       message may end with 0x85 or with 0x84 and status bit 1, and the
       specification gives neither outcome.
     - minor
     - *Where requests meet* gives 0x85 if the acknowledgment is taken
       first and 0x84 otherwise, never both. A reset written in the cycle
       of the header may give either.
     - ``make test-msg`` (the ONU reset's request placed from 20 cycles
       before to 4 cycles after the header that acknowledges the message:
       exactly one event at every offset, 0x84 when the reset's access
       ended two cycles before the header and 0x85 when it began two cycles
       after). Run at the unit's register port only, not through APB
   * - R35
     - A KEY_WRITE in the sync cycle that ends a lock, and a SWITCH_ARM
       written while the builder may already have started frame *S*, have
       no stated outcome, so PSLVERR and *S'* cannot be predicted.
     - minor
     - *Encryption* states that these writes count at A + 1, that a
       KEY_WRITE counting in the sync cycle that ends the lock still finds
       it locked, and that an arm counting after the frame sync of *S* - 1
       may take effect at *S* or *S* + 1.
     - ``make test-review-key_timing`` (KEY_WRITE to the old slot with its
       APB access phase taken from the bus: refused when it counts in the
       sync cycle that ends the lock, accepted when it counts in the cycle
       after. SWITCH_ARM counting before the sync of *S* - 1 must switch at
       *S*, and arms counting in that sync cycle or after it at *S* or
       *S* + 1, told apart by a KEY_WRITE to the old slot in frame
       *S* + Teqd + 2)
   * - R36
     - A discovery response is scrambled with the quiet window's start,
       which the ONU can only take as the first sub-window's. The aligner
       descrambles with the start of the sub-window it lands in, so a
       response past the first sub-window (a 100 us round trip in a
       250 us window from unit 60,000) is lost.
     - serious
     - Every discovery response is scrambled from frame 0 and start 0,
       and the aligner descrambles every response with that seed.
     - ``make test-usa`` (responses in sub-windows at random frames and
       starts); the top-level ONU agent still has to follow it
   * - R37
     - *Decoded stream* (architecture) and *Missing codewords*. One codeword
       of burst 7 is dropped at a full input buffer while burst 7 is being
       walked, so *F* = *S* = 7. The text said both that the walked burst
       *F* loses its remaining lanes and that burst *S* loses 228 lanes, and
       the first reading throws away its good last codeword. A run from the
       burst token of burst 10 to the first codeword of 11 named no rule for
       burst 10, which is neither being walked nor after *F*.
     - serious
     - Fixed (d920d08, deframer 4ae3e69 and ebf8571). Every record from *F*
       up to but not including *S* that has not been used loses its
       remaining lanes, then burst *S* loses ``corrected`` x 228 lanes, or
       the rest of it with ``last`` set. A run spans far fewer than 2^15
       sequence numbers. The text gives both cases as examples.
     - ``make test-usd`` (dropped runs in and across bursts, runs of one,
       runs from a burst token with no burst walked)
   * - R38
     - *Decoded stream*, dropped item. The order queue is full while the
       last codeword of burst 20 and then a discovery response of quiet
       sub-window 21 arrive. The item takes the response's tag (status
       discovery, position bits in ``onu``), its ``corrected`` has no burst
       to count, and the deframer discarded discovery-tagged items before
       the parser, so the records of burst 20 were never skipped.
     - serious
     - Fixed (d920d08, decoder 35c869b, deframer 4ae3e69 and 6252709). A
       discovery response counts 0 codewords, and the deframer takes every
       item with ``dropped`` set as a dropped item whatever its status. An
       item that ends in a quiet window is discarded once the next record
       is newer, or at once when the record queue is empty.
     - ``make test-dec`` (``p8_runs``, a run ending on a response);
       ``make test-usd`` (runs over and ending in quiet windows)
   * - R39
     - *Missing codewords* and *Codeword stream*. Burst 30 of four codewords
       is found with its delimiter in the last word delivered and is then
       cut. The drift report and FOUND count it, but no first codeword goes
       out, only a rest token with *r* = 4 and ``first`` clear. The deframer
       started bursts only on a first codeword, the statistics BURSTS count
       misses the burst, and loss of signal sees it neither found nor
       missing. A quiet window cut the same way would send a rest token with
       status missing and a position in ``onu``.
     - serious
     - Fixed (aligner 0b2ea74 and d061a7c, deframer 4ae3e69, statistics
       41c564b and 3415296). The rest token may stand for the whole burst,
       the deframer starts the burst on it with its header lost, and a quiet
       window sends no rest token. The statistics unit tells such a token by
       a sequence number that differs from the item before it and counts it
       in BURSTS and as a burst found for loss of signal, as FOUND does.
       *Missing codewords* gives the rule (2863c1b).
     - ``make test-usa`` (delimiter in the last word, at both rates, and a
       quiet window with a response in its last word); ``make test-usd``
       (burst cut at the start of codeword 0); ``make test-stat`` (a cut
       burst and a burst sent as one rest token, periods found only through
       one, rest tokens in the random traffic) and ``make test-top-usa``
       (``usa_chain``, BURSTS after a window closed right after its
       delimiter word), both of which fail on the statistics unit before
       3415296
   * - R40
     - *Receiver windows* and *Missing codewords*. With the receiver sending
       a word every cycle, a burst cut inside a codeword by the next
       ``rx_start`` needs two slots on the valid-only codeword stream (the
       closing word and the rest token), and with MARGIN 0 the next window's
       late token or first codeword word wants the second one. A series of
       short cut windows gives one item more than receiver words per close.
     - serious
     - Fixed (112cce9, 0b2ea74, 4c63382). Items leave in order through a
       queue of four places. The receiver keeps a close rule (*Receiver
       windows*): windows closed early, less the cycles with neither a word
       nor a close, never above two. Under it every burst found is cut,
       including the one found after two windows closed early by
       ``rx_start`` with their words in consecutive cycles, which a queue of
       three places sent as a rest token. A burst found with four items in
       view still goes as one rest token of its *n* codewords, so none is
       lost, but only a receiver that breaks the rule can cause it.
     - ``make test-usa`` (the third burst of the chain cut with three items
       waiting, a response kept after two cut windows, the chain that breaks
       the rule, and the checker's no-loss and no-crowded-find assertions in
       every test); ``make test-top-usa`` (``usa_chain`` at 10 and 25 Gb/s);
       both fail on the aligner before 4c63382. ``make formal``
       (``formal-usa_queue_bound``: at most four items wait, for any
       receiver timing; ``formal-usa_queue_rule``: no crowded find under
       the close rule)
   * - R41
     - *Codeword stream* and *Upstream burst aligner registers*. The rest
       token's count is 8 bits (*r* up to 255), but a 20-bit burst length
       allows 486 codewords and the spec gave no longest burst. CLOSED_CW,
       where the aligner counts *r*, was missing from the register table.
     - minor
     - Fixed (d061a7c). CLOSED_CW is at offset 0x030 and does not count the
       cut codeword. A burst lies inside one upstream frame, so *r* is at
       most 181 at 25 Gb/s and 73 at 10 Gb/s (*Missing codewords*,
       2863c1b).
     - ``make test-usa`` (CLOSED_CW in the model, the checker bounds every
       count by 181)
   * - R42
     - *Statistics registers* and *LDPC decoder registers*. A dropped item
       now always has ``corrected`` of 1 or more, and ONU counter
       CORRECTED_BITS added it as corrected bits. An item whose newest
       arrival was a token carries ``empty`` and was skipped by the ONU
       counters. DROPPED did not say whether a merged rest token counts 1 or
       *r*, and the order queue depth, which decides where a run starts, was
       not in the spec.
     - minor
     - Fixed (d920d08, decoder 35c869b, statistics 8070554). A dropped item
       counts once in CODEWORDS and UNCORRECTABLE of its tag's ONU and adds
       nothing to CORRECTED_BITS. DROPPED counts arrivals. The queue holds
       32 items, and a test checks an item against the arrivals it names
       instead of predicting the run. A run over several ONUs still counts
       once, for the newest.
     - ``make test-dec`` (``p8_runs``, DROPPED of 15); ``make formal``
       (``formal-dec_order``: each arrival in exactly one order entry, a
       dropped item's count of its newest burst); the statistics counters
       for dropped items are not named in a test here
   * - R43
     - *Fabric upstream* loss-count list and *Upstream deframer registers*.
       The list names missing and late bursts and dropped codewords, but
       not the bursts that a dropped item skips whole, and BURSTS, BH_BAD
       and SKIPPED_BYTES did not say how such a burst counts.
     - minor
     - Fixed (ebf8571, 2863c1b). The deframer registers state the counts
       of rest tokens and of bursts a dropped item enters or skips, and the
       loss-count list in *Fabric upstream* names a burst that a dropped
       item skips whole. The codewords of a rest token fall under lost
       payload.
     - ``make test-usd`` (BURSTS, BH_BAD and CW_UNMATCHED against the
       model)
   * - R44
     - *Receiver windows* and the deframer's skip of one structure per
       cycle. A burst whose allocations all have size 0 is cut by an early
       ``rx_start`` after its first codeword. Each lost codeword of it costs
       456 cycles to skip, as it would to walk, but a rest token comes with
       no line time behind it, so a map's worth of such codewords (2,048
       structures, about 4,000 cycles) arrives at once while the next
       bursts' codewords keep coming every 249 cycles. The decoder holds
       about eight codewords, so later good codewords can be dropped.
     - minor
     - Fixed (3cdbabe, 17bfc61). The deframer keeps its records in a
       table of 2 x ALLOC_COUNT with the index of each burst's last record
       beside it, skips the rest of a burst in one step and counts the
       skipped allocations behind the walk, holding back only bursts of
       the same ONU. A rest token costs at most five cycles, asserted in
       the bound checker. Size-0 allocations are now walked at one lane
       per cycle, which the test also needed: with the skip alone the
       decoder still dropped 21 codewords.
     - ``make test-top-usd-skip`` (2,040 size-0 allocations cut after
       codeword 0 in three frames, 25 Gb/s, P = 8: DROPPED 30 before the
       fix, 0 after, the decoder's output held at most 4 cycles) and
       ``make test-usd`` (skip runs)
   * - R45
     - *Upstream burst aligner* limits. A data window shorter than 18 words
       is decided missing in the slot where the previous window closes
       early. Both missing tokens went out, but the aligner's MISSING
       counted only one, while the ONU MISSING statistics counter counts
       both.
     - minor
     - Fixed (d2ca363). MISSING adds two in that slot.
     - ``make test-usa`` (a window ended before its delimiter and closed by
       a one-unit window with no burst)
   * - R46
     - *AES-CTR* unit document, upstream table. The 128-entry table of burst
       descriptors was said to hold because about 80 bursts at most lie
       between the aligner and the deframer. The decoder's order queue also
       holds 32 items that take no input slot, and quiet sub-windows use
       sequence numbers too, so 64 commands, nine pipeline stages and 32
       tokens reach 105. A dropped run at a full order queue adds one per
       descriptor it spans, and past about 23 the bursts still queued are
       not decrypted (US_UNMATCHED, frames errored).
     - minor
     - Fixed in the document (2f7fbc9), which now counts the order queue and
       states the long-stall case and its outcome. The table stays at 128
       entries, so the decoded bursts of such a case are still lost as
       errored frames.
     - ``make test-aes`` (at the end of the upstream run the descriptors
       run 136 ahead, so the last bursts find their entries overwritten and
       their lanes must come out undecrypted, marked bad and counted in
       US_UNMATCHED, which is the outcome stated). The long stall of the
       deframer's input that leads there is not run at the top level
   * - R47
     - *Codeword stream* (architecture). The closing word that ends a cut
       codeword has ``eop``, no ``sop`` and count 0, as the aligner and
       decoder documents say, but the count row allowed 1 to 160 outside an
       empty token and 0 only in one. A checker written from the table
       would flag every closing word, and one written from the old text of
       the aligner would expect the count the word would have had, which
       the decoder cannot see in the codeword's last word slot.
     - minor
     - Fixed (2863c1b). The count row names the closing word (``eop``
       without ``sop``) and its count of 0, and the decoder document states
       the count as the stream gives it (21fec81).
     - ``make test-usa`` (the bound checker asserts count 0 on every closing
       word)
   * - R48
     - *Decoded stream*, sequence numbers. The deframer compares *F* and *S*
       modulo 2^16, and a run may start at 65,535 and end at 0 or later. No
       case in ``make test-usd`` named a run across the wrap, so an unsigned
       compare in the parser would have passed every test.
     - minor
     - Fixed (e16dfe1). The test runs from codeword 1 of burst 65,534 to
       codeword 1 of burst 1, and a copy with an unsigned compare hangs
       there and is stopped by the cycle watchdog. The decoder only tests
       sequence numbers for equality when it counts a run, so the wrap does
       not reach it.
     - ``make test-usd`` (dropped run across the sequence number wrap)
   * - R49
     - *Skipping lost lanes* (deframer). A record stays in the record table
       until the walk has passed it, but the engine reads each skipped range
       later from the table's second copy. With 1,024 IDs a map has about
       1,200 records, so while one upstream frame is walked the next two
       maps keep the 2,048-entry table full. Burst 500 of ONU 3 is cut after
       codeword 0, and the skip frees its 50 remaining records at once. The
       prefetch writes the next records into those entries, one a cycle
       from the first, and the engine, which starts no earlier and reads at
       most one entry a cycle, finds them overwritten. It counts the loss of
       the next map's allocations and never that of ONU 3's. The hold on
       ONU 3 ends when the engine is done, so a frame whose middle fragment
       was in burst 500 closes in burst 501 without the errored flag.
     - serious
     - Fixed in the text. The table already takes its tail from the
       engine's read pointer, the oldest queued range or the walk's head, in
       that order, so ``bwa_rec_ready`` falls before a skipped entry can be
       written again. *Skipping lost lanes* now says so.
     - not yet covered. ``make test-usd`` skip runs with the record table
       full at the skip and payload in the skipped allocations would test
       it (the R44 top-level case has only size-0 allocations, which carry no
       fragments)
   * - R50
     - *Queues* (message protocol) and the message engine's kept slots. The
       text takes 16 kept slots to be enough because ranging has at most 16
       delays out, but deactivates share those slots. A lost ONU never
       acknowledges its deactivate, which holds a slot for RETRY_LIMIT + 1
       transmissions (32 frames at reset values). The CPU has filled the
       pool down to the 16 kept slots with messages for other ONUs, and a
       feeder cut loses 16 idle ONUs, whose deactivates take all of them.
       ONU 20 then passes DRIFT_THRESHOLD2. Its deactivate is refused and
       ranging is not told, so ONU 20 keeps ID 20 and its delay. The sweep
       frees ID 20 after 128 to 256 frames, a new ONU is assigned it, and
       both ONUs answer the delay message and every grant of ID 20, so their
       bursts overlap. Fifteen corrections and one ranging delay out at once
       use the kept slots up as well.
     - serious
     - Fixed (135ca6a, 750ed34, f0b10e0, d1deaa7). A ranging message waits
       at ``rng_msg_ready`` for a free slot instead of being refused. The
       engine reports each deactivate once on ``msg_rng_kind``, at its first
       transmission or at its end unsent, and ranging gives no ID out while
       its deactivate has not been reported (*Reuse of an ONU ID*), at any
       TIMEOUT, RETRY_LIMIT and ONU count.
     - ``make test-rng`` (a lost ID freed by the sweep while its deactivate
       waits at a stalled engine is not given out until the deactivate is
       reported, in the 16-, 128- and 256-ONU runs); ``make test-msg``
       (one report per deactivate, at its first transmission or at its end
       unsent); ``make target-ctl``
       (``test-act-lost_pool``: the pool full of CPU messages, a feeder cut,
       and a new ONU never given an ID whose deactivate waits)
   * - R51
     - *Delay messages* (ranging). The 16-entry event queue is said never to
       overflow because at most 16 delays are out, but each delay gives two
       events, its first transmission and its end. An event job may send a
       message (a refused correction goes again at once), so it starts only
       while ranging's four-entry message queue has room. A CPU transfer
       that pauses between beats keeps ``rng_msg_ready`` low for as long as
       it lasts. With Teqd 3, nine corrections reach the engine in frame
       *k*, a CPU transfer then pauses between beats for six frames, and four
       more corrections fill ranging's message queue. The sweep of *k* + 1
       sends the nine (nine events), and their acknowledgments add nine
       more, so the 17th event, an acknowledgment, is lost. That ONU's delay
       bit stays set, so its hold never ends and one of the 16 delays is
       gone for good. A lost first transmission of the context's delay
       would leave the context waiting with no time-out.
     - moderate
     - Fixed in the text (135ca6a). The first transmission goes straight to
       the context, and the queue holds 32 end events against a bound of 31
       (16 delays and at most 15 replaced by the context).
     - not yet covered (``make test-rng`` events with the message port's
       ready held low for several frames and more than eight delays out
       would catch it)
   * - R52
     - *CPU message channels* (header) and *Queues*. A CPU transfer with
       ONU 0xFF and header bit 32 set addresses ONU 255. In the 128-ONU
       build it passes the CPU_BAD check, because the ONU is 0xFF, and the
       message engine document calls it valid only with 256 ONUs. No
       outcome is given, although there is no queue 255 (the broadcast queue
       is queue 128), so a testbench cannot tell whether to expect CPU_BAD,
       a 0x83 event or a message on the line.
     - minor
     - Fixed in the text (135ca6a). In a build of fewer than 256 ONUs the
       transfer is discarded and counted in CPU_BAD.
     - not yet covered (the ONU 255 case of ``make test-msg`` runs in the
       256-ONU build only)
   * - R53
     - *Ranging registers*, CONTROL. A write that sets ENABLE while Teqd is 0
       is refused, but Teqd lives in the global CONTROL register, which
       refuses nothing. Software sets ENABLE at Teqd 2 and then writes Teqd
       0. Activation stays on, the ranging parameters carry Teqd 0 and every
       response is discarded as RANGE_ERROR, which is the state that the
       refusal was added to rule out.
     - minor
     - Fixed in the text (135ca6a). Teqd 0 freezes activation as a clear
       ENABLE does, whenever it is written.
     - ``make test-rng`` (in the register test, Teqd 0 set while ENABLE is
       set leaves every ONU active as a clear ENABLE does, and CONTROL reads
       back unchanged)
   * - R54
     - *Queue reports*. The text derives that a report is taken before map
       *F* + Teqd + 3 starts and then says it counts at most Teqd + 2 maps
       after its own. Read with the section's own use of "counts in map
       *M*", that is map *F* + Teqd + 2, but by the rule in *Where requests
       meet* it counts in map *F* + Teqd + 3 at the latest, with Teqd + 2
       maps of grants between. At Teqd 3 a burst at unit 78,000 of
       upstream frame 10 is decoded after the sync of frame 14 and counts in
       map 16, six maps on, with maps 11 to 15 taken off. A checker that
       bounds the distance by Teqd + 2 fails there. The five kept maps are
       right.
     - minor
     - Fixed in the text. *Queue reports* now says that the report counts
       in map *F* + Teqd + 3 at the latest, with at most Teqd + 2 maps of
       grants between.
     - ``make test-review-report_distance`` (the drain of ``make
       test-top-bwa`` at Teqd 3 with a fixed region up to about unit
       77,000, so the dynamic burst ends the frame: reports count 6 maps
       after their burst's map, which must be reached, every map equals the
       grant model's with five maps taken off, and the model fails any
       report that counts later than Teqd + 3 maps on)
   * - R55
     - *Delay messages* and *Ranging context* (ranging unit document). ONU 7
       is being ranged with delay D1 out. The grant's burst comes 200 bits
       late before D1's acknowledgment is taken, which either order allows,
       so the context hands over correction D2 and the message engine ends
       D1 as superseded. *Delay messages* clears the ONU's bit at any end
       event and ignores an end event without a bit, so D1's failure clears
       it and D2's acknowledgment is dropped, with D2 out and no bit set
       (a 17th delay can then go out). *Ranging context* says D1's event is
       only counted off and D2 counts as usual. The bound of 16 delays, on
       which the kept slots and the event queue rest, holds only with the
       second reading.
     - minor
     - Fixed in the text (135ca6a). *Delay messages* now keeps the bit set
       for the new delay and counts the superseded delay's event off.
     - ``make test-rng`` (a correction given up for a newer one, then lost)
       follows the second reading
   * - R56
     - *Quiet windows* and *Discovery pipeline* (ranging unit document),
       older text met on the way. The tap measures every quiet sub-window
       that the aligner accepts from the window acknowledged last, and the
       text relies on QUIET_PERIOD to keep the next acknowledgment behind
       the last sub-window. A software window does not wait for that. At
       Teqd 2, with 128 ONUs that each have a fixed burst in every frame
       (so a window holds about 256 descriptors per frame, fixed bursts and
       the sub-windows between them), ranging's window of 156,250 units
       from unit 60,000 is taken at map *m*. A software window waiting
       behind it is taken at map *m* + 3 and acknowledged in that map's
       build, about 10,000 cycles after the sync of frame *m* + 2. The
       aligner accepts descriptors only about 73 ahead of the receiver, so
       the sub-windows of maps *m* + 1 and *m* + 2 (upstream frames that
       begin at the syncs of *m* + 3 and *m* + 4) are accepted after that
       acknowledgment. Their distances are taken from the software window's
       start and come out negative, so every response in them is discarded
       as RANGE_ERROR.
     - minor
     - Fixed (f0b10e0). Ranging queues each acknowledged frame and start
       (eight entries) and moves the tap's reference when the aligner accepts
       the quiet descriptor with that frame and start, not at the
       acknowledgment.
     - ``make test-rng`` (a software window acknowledged in map *m* + 3
       before the sub-windows of maps *m* + 1 and *m* + 2 of ranging's
       window: every response is measured from its own window); ``make
       target-ctl`` (``test-act-quiet_behind`` at Teqd 2 with fixed bursts in every
       frame)
   * - R57
     - *Queues* (message protocol), after the slot wait of R50. The pool has
       no free slot, and a ranging deactivate waits with ``rng_msg_ready``
       low for up to 32 frames. A CPU transfer arrives meanwhile. The text
       says that a ranging message goes first when both wait, with
       ``s_cpu_tready`` low while it is stored, and also that a refused CPU
       message never lowers ``s_cpu_tready`` and the channel never blocks.
       It does not say whether the transfer is taken and refused with a
       0x83 event at once or waits behind the deactivate for those frames,
       so a testbench cannot predict ``s_cpu_tready``.
     - minor
     - Fixed (6b88cdb). A ranging message that waits for a slot does not
       hold the ingress. CPU transfers are still taken and refused with a
       0x83 event, and *Queues* and *Where requests meet* say so.
     - ``make test-msg`` (the CPU ingress stays open while a ranging
       message waits for a slot); ``make target-ctl``
       (``test-ctl-cpu_wait``: four CPU transfers taken and refused while
       the kept slots are held by waiting deactivates)
   * - R58
     - *Ranging messages* and *Queues*, with the limit on refused ranging
       broadcasts (ranging unit document), which names a recovery for a
       refused assign and parameters message but none for a disable. The CPU
       keeps QUEUE_DEPTH (4) broadcasts queued, a discovery job hands an
       assign (the fifth, accepted), and a disable command for ONU X with ID
       7 follows before the sweep. The disable is the sixth and is refused,
       and ranging is not told. X keeps ID 7 and is silent only because it is
       no longer granted, and software cannot disable it again, because the
       command no longer fits the state. A later enable frees ID 7 and sends
       the enable message, whose ONU action does not make X forget its ID,
       so the next ONU given ID 7 shares it with X and their bursts overlap.
     - moderate
     - Fixed on ranging's side (f0b10e0, d1deaa7). A disable command also
       sends a deactivate for the ID, which is never refused, unless the ID
       (a lost one) has one out already, and the ID is not given out before
       that deactivate is reported. X forgets ID 7 even when the disable is
       refused, and is sent the disable again when it answers a window. A
       refused enable still leaves X disabled and silent (a README known
       issue), which loses no data and shares no ID.
     - ``make test-rng`` (disable and enable with the engine stalled: the
       deactivate follows the disable and the ID stays held until it is
       reported); ``make test-act-disable_full`` (the broadcast queue held
       full by the CPU refuses a disable, and after an enable no two ONUs
       answer one ID)
   * - R59
     - *Dynamic bursts* (allocator). The fixed structures leave 8 of the 256
       structures of the 128-ID build, and 22 non-fixed allocations on six
       ONUs are polled in every map. The grant pass starts one ONU later
       every map, so the ONUs ahead of ONU 9 in the pass use up the room
       except in the 2 maps of 16 that start at ONU 8 or 9. Allocation 28,
       the third of ONU 9, gets a structure only then, and with fewer than
       three structures left it would get none at all. Its backlog of 3,071
       words at an assured rate of 597 words was not drained 52 maps later.
     - serious
     - The first allocation that a normal map defers at the cap becomes the
       resume point, and the next normal map's grant pass starts there,
       leaving out the lower IDs of that ONU for that map. An allocation
       that keeps asking is deferred at the cap in at most ceil(N / R) maps
       in a row, which the allocator document states with its conditions.
     - ``make test-top-classes-cap`` and ``make target-top-classes-cap``
       (seeds 1 to 3, every queue drained and the bound checked on every map
       by the grant model); ``make test-bwa``
       (structure cap against the unit model with the same rule)
   * - R60
     - *Queue reports*. The allocator keeps the grants of five maps. A report
       whose burst is from map *M* - 7 or earlier, because the deframer held
       it for longer than the specification assumes, was taken with all five
       maps' grants off, and the grants of map *F* + 1 were never taken off,
       so that backlog could be granted twice.
     - moderate
     - The first descriptor number of the map that last left the kept slots
       is kept as a sixth, and a report from before it is dropped and counted
       in STALE_REPORTS.
     - ``make test-bwa`` (grants in flight: a report from the map before the
       kept ones loses all five, one from ten maps back is dropped and
       counted); ``make test-top-bwa-fix`` (drains across a change of Teqd
       from 1 to 3 and across a reset, STALE_REPORTS read as 0)
   * - R61
     - *Upstream burst aligner registers*, MISMATCH, and the corner case of
       a delimiter hit by errors. The text said that a position with at
       most MISMATCH wrong bits is a hit, but not whether errors could let a
       position beside the delimiter hit instead, so a testbench could not
       tell whether a burst with MISMATCH + 1 errors must be missing. The
       unit test had MISMATCH errors at 25 Gb/s only and MISMATCH + 1 at 10
       Gb/s only, and the top level 6 and 20.
     - minor
     - Fixed in the document. With 8 bytes of preamble, every earlier
       position differs from the data delimiter in at least 26 bits (24 for
       discovery), so none hits while MISMATCH plus the errors stays below
       that, and a later position matches only by chance (about 3e-10 each).
       The RTL was right, so these tests pass on it as it was.
     - ``make test-usa`` (MISMATCH and MISMATCH + 1 errors at both rates);
       ``make test-top-usa`` (``usa_mismatch``: 8 errors found and 9 missing
       at 10 and 25 Gb/s, aligner MISSING of 2)
   * - R62
     - *Skipping lost lanes* (deframer) and *Shadow tables*. The walk waited
       for skipped allocations to be counted only while the ONU of the
       record at its head matched a skipped range, which holds only while
       every allocation ID belongs to one ONU. A commit moves allocation 50
       from ONU 9 to ONU 12. Burst 100 of ONU 9 is cut after codeword 0 and
       its record of allocation 50 is skipped, and burst 101 of ONU 12
       starts with allocation 50. The walk reads row 50 before the engine
       writes it, so a frame whose middle fragment was in burst 100 ends in
       burst 101 without the errored flag.
     - serious
     - Fixed. Every record carries the table index of the previous record
       of its allocation ID, and the walk waits at an allocation while that
       record lies between the oldest uncounted skipped record and the head.
       The allocator needs no change, and *Where requests meet* states the
       outcome of such a commit.
     - ``make test-usd`` (moved allocation: fails on the per-ONU hold with
       unmarked frames and the skip checker's read check); ``make
       test-top-usd-move`` (a commit moves an allocation ID while the cut
       burst's records are counted: fails on the per-ONU hold with a frame
       errored that lost nothing, and fails when the walk never waits at
       the moved allocation)
   * - R63
     - *Decoded stream*, dropped item. A dropped item keeps only the newest
       arrival's tag, so a missing burst's token merged into a run loses its
       status. Separately, the decoder testbench matches an item to its run
       by the codeword count, and a run that ends on the first of two
       discovery responses of one quiet window (both count 0) is matched to
       the wrong arrival.
     - minor
     - Fixed. The item's ``iterations`` field counts the burst tokens of
       the run (saturating at 15), and the deframer adds them to BURSTS and
       BH_BAD. The testbench ends a run on the arrival whose tag the item
       carries, since responses of one window differ in their position.
     - ``make test-dec`` (``p8_runs``: three burst tokens in a run, a run
       ending on the second and one ending on the first of two discovery
       responses of one quiet window); ``make test-usd`` (dropped runs with
       tokens and quiet windows, BURSTS and BH_BAD against the model). Both
       fail on the earlier RTL on the burst-token count
   * - R64
     - *Forced stop and drops* (decoder). A halted codeword took ``ok`` from
       per-row syndrome flags, which are unset for rows not yet checked and
       cleared by any later flip in a row's columns. At P = 2, a noiseless
       codeword halted after five layers of its first iteration, or one
       halted a few layers after it converged, leaves with ``ok`` clear and
       is counted lost. The halt was also made while the other engine slot
       was already free, where it frees nothing sooner.
     - minor
     - Fixed. Output entries hold the decisions of all 45 columns, and the
       emitter computes the syndrome of a forced codeword from them before
       it leaves (7L + 3 cycles). A codeword is halted only while both
       engine codewords still decode.
     - ``make test-dec`` (``p2_forced``: every forced codeword against the
       fixed-point model halted after the same layers; on the earlier RTL
       18 of its 19 forced codewords with a zero syndrome are counted lost,
       and ``check`` tests the syndrome check alone with one unsatisfied
       check in each row); ``make test-top-classes`` (seeds 1 to 3)
