Downstream framer registers (unit 2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ============ ==== ======================================================
Offset  Name         Type Description
======= ============ ==== ======================================================
0x000   PON_ID       RW   Bits 63:32 of the PSBd PON ID structure; reset 0
0x004   PROFILE      RW   Bits 7:0 go into bits 63:56 of the PSBd operation
                          structure; bits 31:8 read as 0; reset 0
0x008   FRAMES       RO   PHY frames started on the line (one per ``dsf_sync``),
                          wrapping at 2^32
0x00C   IDLE_BYTES   RO   Bytes of idle encapsulation built, headers included,
                          wrapping at 2^32
0x010   STATUS       W1C  Bit 0 underrun: after the first word was sent,
                          ``ser_ready`` was high in a cycle with no word to send.
                          Sticky; it should never be set
======= ============ ==== ======================================================

A write to FRAMES or IDLE_BYTES answers with an error and changes nothing. The
PHY stage takes PON_ID and PROFILE when a frame's first coded word reaches it,
which is up to an output FIFO's worth of words (256 words of 20 bytes) before
that frame's PSBd goes out on the line. A write therefore shows in the first
frame whose first coded word arrives after the write. IDLE_BYTES counts when the
builder creates the idle item, which is ahead of the line by the depth of the
pipeline behind it.

If an underrun and a write of 1 to STATUS bit 0 happen in the same cycle, the
flag stays set.
