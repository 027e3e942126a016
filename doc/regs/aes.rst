AES key registers (unit 10)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

======== ============ ==== =====================================================
Offset   Name         Type Description
======== ============ ==== =====================================================
0x000    KEY0         WO   Key bytes 0 to 3 for the next KEY_WRITE, byte 0 in
                           bits 31:24; reads return 0
0x004    KEY1         WO   Key bytes 4 to 7
0x008    KEY2         WO   Key bytes 8 to 11
0x00C    KEY3         WO   Key bytes 12 to 15
0x010    KEY_WRITE    WO   Bits 7:0 ONU, bit 8 slot: copies KEY0 to KEY3 into
                           that key slot; reads return 0
0x014    SWITCH_FRAME RW   Low 32 bits of the switch frame *S*; reset 0
0x018    SWITCH_ARM   WO   Bits 7:0 ONU: arms a switch of that ONU at *S*;
                           reads return 0
0x01C    CONTROL      RW   Bit 0 DS_ENABLE: the framer encrypts the payload of
                           port IDs marked for encryption, from the next
                           encapsulation header it builds; reset 0
0x020    STATUS       RO   Bit 0: some ONU has a switch armed
0x024    US_UNMATCHED RO   Upstream payload lanes with a key index whose burst
                           had no counter entry, wrapping at 2^32
0x1000 + ONU_STATE    RO   Bit 0 active slot, bit 1 switch armed, bit 2
4 x ONU                    inactive slot locked, bits 6:4 frame syncs left in
                           the lock (0 to 6)
======== ============ ==== =====================================================

Every register is 32 bits; bits not listed write as don't care and read as 0.
KEY0 to KEY3 keep their value after a KEY_WRITE, so one key can be written to
several ONUs. The following accesses answer PSLVERR and change nothing:

* KEY_WRITE or SWITCH_ARM with an ONU of ONU_COUNT or more (128 by default);
* KEY_WRITE to the active slot, to the inactive slot while a switch is armed
  for that ONU, or to a locked slot;
* SWITCH_ARM for an ONU whose switch is already armed;
* a write to SWITCH_FRAME while any ONU has a switch armed;
* a write to STATUS, US_UNMATCHED or ONU_STATE, and a read of ONU_STATE past
  the last ONU.

ONU_STATE and STATUS change for a switch when the framer starts TC frame
*S'*, as *Encryption* says. Keys are never readable. After reset every key slot holds the all-zero key,
slot 0 is active for every ONU, no switch is armed and nothing is locked.
