Ranging registers (unit 8)
~~~~~~~~~~~~~~~~~~~~~~~~~~

======= ================ ==== ==================================================
Offset  Name             Type Description
======= ================ ==== ==================================================
0x000   CONTROL          RW   Bit 0 ENABLE: activation on. Bit 1 DISCOVERY:
                              ask for quiet windows. A write that sets ENABLE
                              while Teqd is 0 is refused, and Teqd 0 written
                              later freezes activation as if ENABLE were
                              clear. Reset 0
0x004   QUIET_PERIOD     RW   Bits 15:0: frames between quiet window requests;
                              values below 8 act as 8. Reset 16
0x008   QUIET_UNITS      RW   Bits 17:0: quiet window length in units. Values
                              above 156,250 (250 us) act as 156,250. A value
                              of 0 gives no window, so ranging's request stays
                              up and software windows wait until a nonzero
                              value is written. Reset 156,250
0x00C   DRIFT_THRESHOLD1 RW   Bits 15:0: drift in bits beyond which a corrected
                              delay is sent, and the largest ranging offset
                              accepted. Reset 8
0x010   DRIFT_THRESHOLD2 RW   Bits 15:0: drift in bits beyond which the ONU is
                              stopped. Reset 48
0x014   DRIFT_HOLD       RW   Bits 3:0: frames after the last transmission of
                              an acknowledged corrected delay during which an
                              offset is not filtered and only stops the ONU
                              past DRIFT_THRESHOLD2; at least Teqd + 4.
                              Reset 8
0x018   RANGE_TIMEOUT    RW   Bits 7:0: frames after the ranging grant is placed
                              before it is asked for again. Reset 8
0x01C   RANGE_RETRIES    RW   Bits 3:0: ranging grants asked for after the
                              first before the ONU ID is freed. Reset 3
0x020   RANGE_DELAY      RW   Bits 3:0: frame syncs from the delay message's
                              first transmission to asking for the ranging
                              grant; at least 3. Reset 3
0x024   LOB_COUNT        RW   Bits 3:0: consecutive missing bursts that raise
                              loss of burst; 0 acts as 1. Reset 4
0x028   ONU_SELECT       RW   Bits 7:0: ONU ID. A write takes a snapshot of
                              that ONU's entry into the four registers below
0x02C   ONU_STATUS       RO   Bit 31: snapshot taken. Bits 2:0 state (0 free,
                              1 discovered, 2 ranging, 3 operation, 4 lost,
                              5 disabled), bit 4 loss-of-burst alarm, bit 5
                              rate, bits 11:8 missing count
0x030   ONU_SERIAL_HI    RO   Serial number bits 63:32 (response bytes 0 to 3)
0x034   ONU_SERIAL_LO    RO   Serial number bits 31:0
0x038   ONU_EQD          RO   Equalization delay in bits
0x03C   ONU_COMMAND      WO   Bits 7:0 ONU ID, bits 9:8 command: 1 disable, 2
                              enable
0x040   COMMAND_STATUS   RO   Bit 0: a command is waiting to be carried out
0x044   QUIET_RATE       RW   Bits 1:0: rate of ranging's quiet windows: 0
                              every window at 10 Gb/s, 1 every window at
                              25 Gb/s, 2 or 3 alternating, from 10 Gb/s.
                              Reset 0
0x080   RESPONSES        RO   Discovery responses that were given an ONU ID
0x084   DROPPED          RO   Discovery responses dropped: no free ONU ID, the
                              discovered queue full, or the sub-window unknown
0x088   RANGE_ERROR      RO   Responses discarded because the round-trip time
                              was out of range
0x08C   RANGED           RO   ONUs that entered operation
0x090   RANGE_RETRY      RO   Ranging grants asked for again
0x094   RANGE_FAILED     RO   ONU IDs freed after the last ranging retry, or
                              at once because the corrected delay would be
                              below zero
0x098   CORRECTIONS      RO   Corrected delays sent in operation
0x09C   STOPPED          RO   ONUs stopped beyond DRIFT_THRESHOLD2
0x0A0   LOSS_OF_BURST    RO   ONUs lost by loss of burst
0x0A4   QUIET_WINDOWS    RO   Quiet windows acknowledged while ranging's own
                              request was up
0x0A8   EVENT_OVERFLOW   RO   Offsets and missing bursts lost to a full event
                              queue
0x0AC   KNOWN            RO   Discovery responses whose serial number already
                              held an ONU ID
======= ================ ==== ==================================================

Unused bits read as 0. Counters wrap at 2^32 and are cleared only by reset.
A write to a read-only register answers with an error.

A write to ONU_COMMAND while COMMAND_STATUS is 1, with an ONU ID of
ONU_COUNT or more, or with command 0 or 3 answers with an error and is
ignored. Disable moves any ONU that is not free or disabled to disabled and
sends the disable message, followed by a deactivate message for its ID
unless a deactivate for that ID is still waiting.
Enable moves a disabled ONU to free and sends the enable message. A command that does not fit the ONU's state is dropped
without a message. Snapshot fields read 0 until the snapshot is taken, which
happens within a few hundred cycles of the write, and the snapshot is not
updated afterwards.

With ENABLE and DISCOVERY set, the ranging parameters message is handed over
at the first frame sync after they were set and then at every
QUIET_PERIOD-th frame sync, unless the previous request is still waiting for
its acknowledgment. The quiet window request follows three frame syncs after
each message. Activation needs Teqd of at least 1, and ENABLE is refused at Teqd 0. The ranging
context and the sweep count frame syncs too.

Clearing ENABLE freezes the unit. Offsets, missing bursts and responses are
no longer taken, no job runs except snapshots, the ranging timers stop, a
request that is up stays up until its acknowledgment, and every ONU counts as
active. The ONU table keeps its contents, and setting ENABLE again carries on
from there. CONTROL, thresholds and time-outs may
be written at any time; a new value applies to the next event that reads it.
