Downstream queue manager registers (unit 1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Address bits 19:16 select a table and bits 15:2 an entry in it, so entry *n*
of a table is at its base plus 4n. The port-ID tables have 4,096 entries and
the ONU table ``ONU_COUNT`` entries.

============== ============= ==== =============================================
Offset         Name          Type Description
============== ============= ==== =============================================
0x00000        CONTROL       RW   Bit 0 HOLD: while 1 the scheduler takes no
                                  new decision. Frames already chosen still
                                  leave. Bit 1 SHADOW: table writes go to the
                                  shadow bank only (see *Table banks*).
                                  Reset 0
0x00004        STATUS        RO   Bit 0 ready: initialization has finished.
                                  Bit 1 commit pending, bit 2 active bank
0x00008        FREE_CELLS    RO   Free 64-byte cells, 0 to ``DSQ_CELLS``
0x0000C        ACCEPTED      RO   Frames accepted into a queue, wrapping at
                                  2^32
0x00020        COMMIT        RW   Write 1 to bit 0 to swap the table banks at
                                  the next frame sync. Reads bit 0 as 1 while
                                  the commit is pending
0x10000 + 4p   PORT_LIMIT    RW   Bit 31 enable, bits 19:0 threshold in bytes.
                                  Reset 0x800F_FFFF (enabled, no limit)
0x20000 + 4p   PORT_MAP      RW   Bits 7:0 ONU, bits 9:8 class (0 is served
                                  first). Reset: ONU p mod ``ONU_COUNT``, class 0
0x30000 + 4p   PORT_SERVICE  RW   Bits 19:0 quantum in bytes, bit 31 crypt (the
                                  frames leave with ``dsq_ds_crypt`` set).
                                  Reset 0x0000_2580 (9,600 bytes, clear)
0x40000 + 4o   ONU_QUANTUM   RW   Bits 19:0 quantum in bytes. Reset 9,600
0x50000 + 4p   DROPS         RO   Frames of legal length refused at their
                                  first beat, wrapping at 2^32
0x60000 + 4p   LENGTH_ERRORS RO   Frames shorter than 64 or longer than 9,600
                                  bytes, wrapping at 2^32
============== ============= ==== =============================================

Counters are not cleared by a read. Unused bits read as 0 and are ignored on
writes. A write to a read-only register, an entry past the end of its table,
an unused address, or a PORT_MAP write whose ONU is ``ONU_COUNT`` or more
answers with an error and changes nothing. Every access before ``dsq_init_done``
answers with an error. The unit answers within 6 cycles of the request (the
longest seen in ``make test-dsq``, under traffic), within the 12 allowed.

Table banks
^^^^^^^^^^^

PORT_LIMIT, PORT_MAP, PORT_SERVICE and ONU_QUANTUM each have two banks. The
datapath reads the active bank. With SHADOW at 0 (direct mode, the reset
state) a table write goes to both banks and takes effect at once, and a
table read returns the active bank. With SHADOW at 1 a write goes to the
shadow bank only and a read returns the shadow bank, so software can build a
new configuration while traffic runs on the old one. Writing COMMIT makes
the banks swap at the frame sync after the commit, by the rule of *Shadow
tables* in the interface specification. While a commit is pending, every
table access answers with an error, and a second COMMIT changes nothing. A
commit is never refused. After a swap the shadow bank holds the table that
was active before, so software rewrites the entries it changes before the
next commit. Both banks are set to the reset values after reset.

Admission
^^^^^^^^^

The queue manager decides at the first beat of every frame whether to keep
it. A frame is kept if its port ID is enabled, the port ID's queue holds fewer
bytes than its threshold, and more than 150 cells (one maximum frame) are
free. The byte count covers the frames already linked into the queue, which
excludes the frame being received and at most four finished frames that are
still waiting to be linked. A queue can therefore pass its threshold by those
frames. Free cells are exact at the first beat. A refused frame is still taken
from the bus at full speed.

At the last beat a frame outside 64 to 9,600 bytes is counted in
LENGTH_ERRORS and discarded, whether or not it was kept, and is never counted
in DROPS. A refused frame of legal length is counted in DROPS. The threshold
0 refuses every frame, like a cleared enable bit.

``s_ds_tready`` is low until ``dsq_init_done``, in the cycle after the last
beat of a one-beat frame, while the cell write queue, the queue of finished
frames or the next free cells run short, and for a cycle after an over-long
frame (longer if the cells of the previous over-long frame are still being
freed). Ingress takes at least 0.5 beats per cycle (46 Gb/s) for every mix of
legal frames. Every beat except the last must carry 32 bytes.

Scheduling
^^^^^^^^^^

The scheduler keeps a ring of backlogged ONUs and, for each ONU and class, a
ring of backlogged port IDs. A port ID joins the tail of its class ring with a
deficit of 0 when a frame is linked into its empty queue. Its ONU joins the
tail of the ONU ring in the same way if it had no backlog. The ONU and class
are those of PORT_MAP at the first beat of that frame, and the port ID keeps
them until its queue empties again. Frames are linked in the order of their
last beats.

Each decision takes the head ONU, its lowest-numbered backlogged class and the
head port ID of that class ring, sends that port ID's oldest frame (*L*
bytes) and subtracts *L* from both deficits. Then, first for the port ID in
its class ring and then for the ONU in the ONU ring:

#. if it has nothing left, it leaves the ring;
#. otherwise, if its deficit is 0 or less, the deficit is raised to -9,600 if
   it is lower, its quantum is added and it moves to the tail;
#. otherwise it stays at the head.

With every quantum at 9,600 bytes or more, long-run byte shares follow the
quanta. A smaller quantum still sends one frame each time its turn comes. The
quanta are read at each decision. Decisions come at most once every four
cycles.

``dsq_ds_onu`` is the ONU whose ring the port ID is in. ``dsq_backlog`` is 1
from the second cycle after the last beat of a kept frame is taken until the
last beat of every kept frame has been sent, except while HOLD is set, so
that the framer sends idle filler rather than starving the line. In the last beat of a frame the
bytes past its end are 0.

Where requests meet
^^^^^^^^^^^^^^^^^^^

================================== ============================================
Requests                           Outcome
================================== ============================================
A frame is linked into a queue     The decision goes first. If it sent the
while a decision sends from it     queue's last frame, the port ID leaves and
                                   rejoins at the tail with a deficit of 0;
                                   otherwise the frame is appended
A port ID joins a class ring while The decision acts on the ring with the new
that ring's head is being sent     member at its tail
PORT_LIMIT or PORT_MAP written     The frame uses the values read at its first
during a frame                     beat
Quantum written while its member   The new quantum is used from the next
is backlogged                      decision that reads it
Counter read while it is updated   The value before or after the update; no
                                   update is lost
================================== ============================================
