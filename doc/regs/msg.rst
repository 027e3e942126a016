Message engine registers (unit 9)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ================ ==== ==================================================
Offset  Name             Type Description
======= ================ ==== ==================================================
0x000   TIMEOUT          RW   Bits 7:0: frames from a transmission to its
                              retransmission; 0 acts as 1; reset 8
0x004   RETRY_LIMIT      RW   Bits 3:0: retransmissions before the message
                              fails; reset 3
0x008   QUEUE_DEPTH      RW   Bits 3:0: messages a queue may hold, the one in
                              flight included; 0 acts as 1; reset 4
0x00C   ONU_RESET        WO   Bits 7:0: ONU whose sequence restarts; reads 0
0x010   REFUSED          RO   Messages refused because the queue or the pool
                              was full
0x014   FAILED           RO   Messages given up, at the retry limit or by an
                              ONU reset
0x018   UP_DROPPED       RO   Upstream messages and discovery responses
                              dropped because their buffer was full
0x01C   CPU_BAD          RO   CPU transfers discarded as malformed
0x020   SENT             RO   Downstream transmissions, retransmissions
                              included
0x024   ACKED            RO   Messages retired by an acknowledgment
0x028   UP_SENT          RO   Transfers of types 0x81 and 0x82 sent to the CPU
0x02C   FREE_SLOTS       RO   Bits 8:0: free slots in the message pool
======= ================ ==== ==================================================

The counters are 32 bits, wrap, and are cleared by reset only. A write to a
read-only register, a write of an ONU ID that is not below the number of
ONUs, and any access to an unmapped address answer with an error. A change of
TIMEOUT, RETRY_LIMIT or QUEUE_DEPTH applies from the next decision that uses
it; messages already queued above a lowered depth stay queued.
