Upstream deframer registers (unit 6)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ================ ==== ==================================================
Offset  Name             Type Description
======= ================ ==== ==================================================
0x000   AGE_LIMIT        RW   Bits 3:0: the sweep closes a partial frame
                              that has been open longer than this many
                              frames; 0 turns the age check off; reset 8
0x004   FREE_CELLS       RO   Reassembly cells not held by any frame
0x008   BURSTS           RO   Bursts matched to a burst record by a codeword,
                              a burst token or a rest token
0x00C   BH_BAD           RO   Burst headers of those bursts not reported: bad
                              HEC, ONU other than the record's, uncorrectable
                              codeword, or an empty token in its place
0x010   HEC_CORRECTED    RO   Burst, allocation and encapsulation headers with
                              one bit corrected
0x014   MSG_SENT         RO   Upstream messages forwarded
0x018   MSG_DISCARDED    RO   Message slots dropped: every slot in an
                              uncorrectable codeword, and a slot with a
                              nonzero type behind a header counted in BH_BAD
0x01C   CW_UNMATCHED     RO   Codewords and empty tokens without a record,
                              discovery responses included
0x020   AH_BAD           RO   Allocation headers with a bad HEC or an
                              allocation ID other than the record's
0x024   RPT_SUPPRESSED   RO   Reports not sent because their codeword was
                              uncorrectable
0x028   EH_BAD           RO   Encapsulation headers with a bad HEC or a length
                              that does not fit the allocation
======= ================ ==== ==================================================

Per-port-ID counters sit at 0x1_0000 + 16 x port ID, per-allocation-ID
counters at 0x2_0000 + 8 x allocation ID. Both windows are read-only.

====== ================= ======================================================
Offset Name              Description
====== ================= ======================================================
+0x0   FRAMES_GOOD       Frames sent to the fabric without the errored flag
+0x4   FRAMES_ERRORED    Frames sent with the errored flag
+0x8   FRAMES_DROPPED    Frames dropped because the cell buffer was full
+0xC   FRAGS_DISCARDED   Fragments with no open frame to join, fragments that
                         would take a frame past 9,600 bytes, and frames that
                         closed with no payload
====== ================= ======================================================

====== ================= ======================================================
Offset Name              Description
====== ================= ======================================================
+0x0   LOSS              Bits 15:0: loss count of the allocation ID
+0x4   SKIPPED_BYTES     Payload bytes of the allocation ID that were lost or
                         skipped, the 8 bytes of a bad encapsulation header
                         included
====== ================= ======================================================

A burst that a dropped item enters or skips whole counts in neither BURSTS
nor BH_BAD, and a dropped item whose newest arrival has no record does not
count in CW_UNMATCHED. The burst tokens that merged into a dropped item (its
``iterations`` field) are the exception: each adds one to BURSTS and to
BH_BAD, as the token would have on its own. The allocations of such bursts count in LOSS and
SKIPPED_BYTES like every allocation that loses lanes.

Unused bits read as 0. The global counters are 32 bits, the per-port-ID
counters 16 bits, and all wrap. Every counter is cleared by reset only. A
write to any register but AGE_LIMIT, and a read past the last port ID or
allocation ID, answers with an error.

A read of a per-port-ID or per-allocation-ID counter returns the value before
or after an update made in the same cycles, never a mix. A per-allocation-ID
counter read during an allocation of that ID returns the value from before
the allocation.

The allocations that the deframer skips without walking them (the rest of a
burst after a rest token, a burst token or a dropped item with ``last``,
and bursts that never came or that a dropped item covers whole) are added
to LOSS and SKIPPED_BYTES in the background, one allocation per cycle in the
order of the skips. A read soon after such a skip can therefore return a
value without some of them. The errored flag of a frame does not depend on
this, because the deframer waits for them before it starts another
allocation with the same allocation ID.
