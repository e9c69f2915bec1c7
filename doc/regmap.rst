Register map
============

Nanded-NVMe has two register ports. The host sees BAR0, a 32-bit AXI4-Lite
slave with a 14-bit address that follows the NVMe base specification
(revision 1.4) for the controller registers and doorbells, and the PCI
Express MSI-X layout for the interrupt table. Each function (the PF and
every VF) has a BAR0 map of its own. The firmware CPU sees its own
32-bit AXI4-Lite slave with a 16-bit address, which carries the mailbox,
completion posting, transfers, events, queue management and configuration,
and a 4 KiB data buffer. Both ports are served by nd_regs. The controller
state machine (CSTS, enable, drain, shutdown, deletion) is nd_ctl.

Every register is 32 bits wide and sits at a dword address, and the low two
address bits of an access are ignored. Both ports always answer OKAY. The offsets and field positions are
kept in ``rtl/include/nd_regmap.vh`` and, for software, in ``sw/nd_regs.h``.

Access types used in the tables:

====== ==========================================================
Access Meaning
====== ==========================================================
RO     read only, writes are ignored
RW     read and write
W1C    write 1 to clear, 0 leaves the bit alone
WO     write only, the write starts an action and reads return 0
RC     the value read is a live hardware state
====== ==========================================================

On BAR0 the byte strobes are honoured by every RW register and by the MSI-X
table. Doorbells take bits 15:0 whatever the strobes. On the firmware
port, registers are always written as whole dwords and the strobes matter
only in the data buffer.

Bus behaviour
-------------

Both slaves accept AW and W independently and can take one write per cycle
for as long as the master takes B responses, and they are ready in the first
cycle after reset. While ``rst_n`` is asserted no ready output of nd_regs is
high (the mailbox input from nd_tags included), so no transfer is accepted in
reset. The read side takes one read at a time. A register read returns R
two cycles after its AR handshake, a read of the data buffer three cycles
after it, and a read of the MSI-X table or the PBA four cycles after it,
because the entry is first mapped to its global vector and checked against
its owner. A read of the MSI-X table or the data buffer can take longer
while the RAM's read port is taken by nd_irq or by a device-to-host
transfer.

An address that no register or window decodes is reserved. A read of a
reserved offset returns 0 and a write to one is dropped with an OKAY
response. Reserved bits in a register read 0.

BAR0
----

Controller registers
~~~~~~~~~~~~~~~~~~~~

====== ===== ====== ===================== ===================================
Offset Name  Access Reset                 Content
====== ===== ====== ===================== ===================================
0x0000 CAP   RO     0x00000020_1403FFFF   capabilities, see below
0x0008 VS    RO     0x00010400            version 1.4.0
0x000C INTMS RW     0                     write 1 sets mask bits, reads the
                                          mask
0x0010 INTMC RW     0                     write 1 clears mask bits, reads the
                                          mask
0x0014 CC    RW     0                     controller configuration
0x001C CSTS  RO     0                     controller status, from nd_ctl
0x0024 AQA   RW     0                     admin queue attributes
0x0028 ASQ   RW     0                     admin SQ base, 64 bits
0x0030 ACQ   RW     0                     admin CQ base, 64 bits
====== ===== ====== ===================== ===================================

The 64-bit registers are two dwords, low dword first. The offsets between
and after these registers up to 0x0FFF are reserved (NSSR at 0x0020 among
them, because CAP.NSSRS is 0).

INTMS and INTMC keep a 32-bit mask as the specification describes, but the
controller only signals MSI-X, so the mask has no effect on any interrupt.

CAP fields:

======= ====== ======= =========================================================
Bits    Field  Value   Meaning
======= ====== ======= =========================================================
15:0    MQES   0xFFFF  65,536 entries per queue (0's based)
16      CQR    1       queues must be physically contiguous
18:17   AMS    01b     weighted round robin with urgent priority class
23:19   --     0       reserved
31:24   TO     20      ready timeout of 10 s, in 500 ms units
35:32   DSTRD  0       doorbell stride of 4 bytes
36      NSSRS  0       no NVM subsystem reset
44:37   CSS    01h     NVM command set
47:45   --     0       reserved (BPS and later fields are 0)
51:48   MPSMIN 0       4 KiB pages
55:52   MPSMAX 0       4 KiB pages
63:56   --     0       reserved
======= ====== ======= =========================================================

TO covers the controller reset drain, which waits for every back end done
and every command held by firmware.

CC fields (bits 3:1 and 31:24 read 0):

======= ====== ======= ================================================
Bits    Field  Reset   Meaning
======= ====== ======= ================================================
0       EN     0       enable
6:4     CSS    0       I/O command set, must be 0
10:7    MPS    0       memory page size, must be 0 (4 KiB)
13:11   AMS    0       arbitration, 0 round robin, 1 weighted round robin
                       with urgent
15:14   SHN    0       shutdown notification
19:16   IOSQES 0       I/O SQ entry size, must be 6
23:20   IOCQES 0       I/O CQ entry size, must be 4
======= ====== ======= ================================================

CSTS fields (bits 31:4 read 0):

======= ====== ==================================================
Bits    Field  Meaning
======= ====== ==================================================
0       RDY    ready, doorbells are taken only while it is 1
1       CFS    fatal status, cleared only by ``rst_n``
3:2     SHST   00b normal, 01b shutdown in progress, 10b complete
======= ====== ==================================================

AQA holds ASQS in bits 11:0 and ACQS in bits 27:16 (0's based). The other
bits read 0. ASQ and ACQ keep all 64 bits as written, including bits 11:0,
which the specification reserves. We keep them so that nd_ctl can refuse a
base that is not 4 KiB aligned.

AQA, ASQ and ACQ are kept across a controller reset. CC is only changed by
the host.

Enable checks
~~~~~~~~~~~~~

When CC.EN goes from 0 to 1, nd_ctl checks the settings below. If every one
holds it loads the admin queue pair from AQA, ASQ and ACQ and sets CSTS.RDY.
If any fails it sets CSTS.CFS and RDY stays 0 until the host clears EN and
enables again.

* ASQS and ACQS are not 0. They cannot exceed MQES, because their fields are
  12 bits wide.
* ASQ and ACQ bits 11:0 are 0.
* CC.MPS = 0, CC.CSS = 0, CC.AMS is 0 or 1.
* CC.IOSQES = 6 and CC.IOCQES = 4.

When EN goes from 1 to 0, the controller stops fetching, aborts every
command, discards completions, waits until every unit is idle and every
command held by firmware is posted, clears the queue contexts, the holding
lists and vector state, and then clears RDY and SHST. An enable written
during this drain takes effect once it ends.

Shutdown
~~~~~~~~

A write of CC.SHN = 01b or 10b while RDY is 1 sets SHST to 01b. I/O fetches
stop (the admin SQ is still served) and firmware gets a shutdown request
(FW_IRQ_STATUS.SHN). SHST becomes 10b once firmware has written FW_SHN_ACK
and every command still in use is held by firmware. A command held by
firmware, such as a pending Asynchronous Event Request, does not hold up
shutdown, because the acknowledge covers it. SHST keeps 10b until the next
controller reset. A write of SHN while RDY is 0 is stored in CC and does
nothing else.

Functions on BAR0
~~~~~~~~~~~~~~~~~

Every access carries its function on ``bar_awuser`` or ``bar_aruser`` (PF 0,
VF n is n), and every function sees the whole map below. CC, CSTS, AQA, ASQ
and ACQ are kept per function, and so are the doorbells, the MSI-X table and
the PBA, through the function's ranges of pairs and vectors. CAP and VS read
the same for every function, except that a VF's CAP has AMS = 00b (round
robin only), so its value is 0x00000020_1401FFFF. A VF's INTMS and INTMC read
0 and ignore writes. A function number above NUM_VF decodes nothing: reads
return 0 and writes are dropped, with an OKAY response and no event.

The enable checks above hold for every function. A VF also needs CC.AMS = 0
and, in its firmware table entry, ONLINE = 1, QCOUNT of at least 1,
VCOUNT of at least 1, TAG_QUOTA above max(1, NUM_TAGS / 128), QBASE from 1
to NUM_IOQ and VBASE at most NUM_IOQ, and global pair QBASE must not exist
yet. If these hold, the VF's admin pair is loaded into global pair QBASE,
with the admin CQ on vector VBASE. An enable that fails them sets the VF's
CFS, which clears when the VF writes CC.EN = 0 while its RDY is 0. An
enable whose CC.EN is already 0 again when nd_ctl reads the VF's registers
does nothing. A VF's CC.EN written from 0 to 1 while its
RDY is still 1 and a VF's CC.SHN are stored in CC and not yet acted on, and a
controller reset of the PF clears CSTS.RDY of every VF at its end (and sets
CFS of each VF whose CC.EN is then 1, except a VF whose enable rose during
the drain and waits to be served), as :doc:`interface` describes in
section Functions. A VF's CC.EN written from 1 to 0 while its RDY is 1
starts a function reset of the VF (:doc:`interface`, section Function
reset).

While a VF is under FLR, from the cycle after nd_ctl reports the FLR
(``ctl_func_flr``) until that report falls, its BAR0 writes are dropped with
an OKAY response and its reads return 0, whatever the offset. A write that
fires in the cycle the report rises is still taken.

Doorbells
~~~~~~~~~

The doorbell window spans 0x1000 to 0x1FFF. The SQ y tail doorbell is at
0x1000 + 8y and the CQ y head doorbell at 0x1004 + 8y, with y = 0 for the
admin queues and 1 to NUM_IOQ for the I/O queues. The new value is taken
from bits 15:0 of the write data whatever the byte strobes are. A read of
any doorbell offset returns 0.

For function f, y is the local QID and the doorbell goes to global pair
QBASE + y of f's table entry. A doorbell write is checked against the
function and the queue context and either committed or dropped. A dropped
write changes nothing and posts one event to the firmware event queue. The
checks run in this order:

================================================ ===================
Condition                                        Event
================================================ ===================
CSTS.RDY of f is 0                               EV_DB_REG
y > NUM_IOQ, y >= QCOUNT of f, or                EV_DB_REG
QBASE + y > NUM_IOQ
the queue is not created, is being deleted, or   EV_DB_REG
is owned by another function
SQ tail > queue size (0's based)                 EV_DB_VALUE
CQ head > queue size                             EV_DB_VALUE
CQ head outside the posted range (below)         EV_DB_VALUE
================================================ ===================

The posted range of a CQ runs from its current head to its current tail
along the ring, both ends included. A new head h is accepted if it can be
reached from the current head without passing the tail. For example, with 8
entries, head 6 and tail 2, the accepted values are 6, 7, 0, 1 and 2. A
head equal to the current head is accepted and changes nothing.

A doorbell of a VF whose reset has stopped it is dropped before these
checks, without an event. The stop bit of the VF counts if it is set in the
cycle of the doorbell's handshake or in the next one (the lookup), so a
doorbell whose check and commit fall in the cycle the stop rises still
commits.

The event payload holds the local QID in bits 7:0 (y modulo 256 for
y > 255), bit 8 set for a CQ head doorbell, the function in bits 15:10, and
for EV_DB_VALUE the written value in bits 31:16.

A doorbell is handled in three cycles: the AXI handshake, the context
lookup, and the check with the commit. Doorbells to one queue in
consecutive cycles each see the ones before them, because a commit lands in
the lookup cycle of the next doorbell and the context port includes it.

MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~

The MSI-X table of function f at 0x2000 holds VCOUNT entries of 16 bytes,
entry i at 0x2000 + 16i, which is global vector VBASE + i. An entry that f
does not own, and every offset past entry VCOUNT - 1 up to 0x2FFF, is
reserved. For the PF after reset, entry i is vector i, as in a block
without functions.

====== ================= ====== ========= ===================================
Offset Name              Access Reset     Content
====== ================= ====== ========= ===================================
0x0    Message Address   RW     undefined bits 31:0 of the message address
0x4    Message Upper     RW     undefined bits 63:32 of the message address
0x8    Message Data      RW     undefined data of the message write
0xC    Vector Control    RW     1         bit 0 is the mask, bits 31:1 read 0
====== ================= ====== ========= ===================================

The entries are kept in RAM and are not reset, so software must write an
entry before it unmasks the vector. Every vector starts masked. The mask bits
are also kept in flops and driven to nd_irq. nd_irq reads an entry in the
cycle after its request, and its reads take precedence over BAR0 reads. A
message read requested in the cycle of a table write handshake sees the old
entry, and from the next cycle on it sees the new one. How long a message
can still leave after its mask is set is given in :doc:`interface`, section
Interrupts.

The PBA of function f at 0x3000 holds one pending bit per table entry, entry
i in bit i mod 32 of the dword at 0x3000 + 4 (i / 32). It is read only and
shows the pending bit of global vector VBASE + i. Bits of entries that f
does not own, and of entries past VCOUNT - 1, read 0.

The table and the PBA keep their contents across a controller reset.

Firmware port
-------------

The firmware sees the commands that the hardware does not execute in the
mailbox, posts their completions, moves their data through the 4 KiB data
buffer, reads errors from the event queue, and manages queues and settings
for the admin commands it serves. Each group below has its own block of
offsets.

A firmware command is typically served like this (a Get Log Page with 512
bytes of data, for example):

#. ``fw_irq`` rises with FW_IRQ_STATUS.MB set. Firmware reads FW_MB_ENTRY and
   the SQE dwords it needs, then writes FW_MB_POP.
#. It writes the log page into the data buffer, sets up FW_XFER_TAG,
   FW_XFER_CTRL (device to host, PSDT from the SQE), FW_XFER_LEN = 512,
   FW_XFER_OFF and the four DPTR dwords, and writes FW_XFER_START.
#. It writes FW_POST_TAG, FW_POST_DW0, FW_POST_DW1 and then FW_POST_STATUS.
   The CQE is written only after the transfer has finished, so firmware
   need not wait for FW_IRQ_STATUS.XFER first.

Interrupt, control and status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ============== ====== ===== ===============================================
Offset Name           Access Reset Content
====== ============== ====== ===== ===============================================
0x0000 FW_IRQ_STATUS  mixed  0     interrupt causes, bits below
0x0004 FW_IRQ_ENABLE  RW     0     enable of each cause, same bit layout
0x0008 FW_CTL_STATUS  RO     0     CSTS and CC as the host sees them
0x000C FW_SHN_ACK     WO     --    any write acknowledges a shutdown request
====== ============== ====== ===== ===============================================

``fw_irq`` is high while any bit of FW_IRQ_STATUS is set together with its
enable bit.

==== ===== ====== ==============================================================
Bit  Name  Access Set when
==== ===== ====== ==============================================================
0    MB    RC     the mailbox holds at least one entry
1    EV    RC     the event queue holds at least one event
2    XFER  W1C    a firmware transfer has finished
3    QDEL  W1C    a queue deletion has finished (the same flop as
                  FW_QDEL_STATUS.DONE)
4    SHN   W1C    the host has written CC.SHN, and firmware must write
                  FW_SHN_ACK once it has finished its own shutdown work
5    RST   W1C    the host has cleared CC.EN and firmware must post every
                  command it holds (those completions are discarded)
6    FUNC  W1C    a function table write was rejected (the same flop as
                  FW_FUNC_REJECT.REJ)
7    BAR   W1C    a barrier bit of FW_FUNC_BARRIER has set
8    FRST  RO     a bit of FW_FUNC_RST_LO or FW_FUNC_RST_HI is set: a VF is
                  being reset and firmware must post every command of it
                  that it holds (those completions are discarded)
==== ===== ====== ==============================================================

FW_CTL_STATUS holds RDY in bit 0, CFS in bit 1, SHST in bits 3:2, CC.EN in
bit 8 and CC.SHN in bits 10:9, all of the PF. RST and SHN are raised by the
PF. The same fields of any function are in FW_FUNC_CTL_STATUS.

Mailbox
~~~~~~~

The mailbox holds up to 32 commands in arrival order, each with its tag, its
function, the global and the local ID of its SQ, and the whole 64-byte SQE as
fetched. When it is full, nd_tags waits to
dispatch more firmware commands, so firmware must drain it without waiting
for any command to finish.

============== =============== ====== ===== =========================================
Offset         Name            Access Reset Content
============== =============== ====== ===== =========================================
0x0100         FW_MB_STATUS    RC     0     bits 5:0 number of entries (0 to 32)
0x0104         FW_MB_ENTRY     RC     0     head entry, tag in bits 9:0, function
                                            in bits 15:10, global SQID in bits
                                            23:16, local SQID in bits 31:24
0x0108         FW_MB_POP       WO     --    any write removes the head entry
0x0140-0x017C  FW_MB_SQE       RC     0     dword n of the head SQE at 0x0140 + 4n
============== =============== ====== ===== =========================================

With the mailbox empty, FW_MB_ENTRY and FW_MB_SQE read 0 and a pop does
nothing.

Completion post
~~~~~~~~~~~~~~~

============== =============== ====== ===== ===========================================
Offset         Name            Access Reset Content
============== =============== ====== ===== ===========================================
0x0200         FW_POST_TAG     RW     0     bits 9:0 tag of the command
0x0204         FW_POST_DW0     RW     0     CQE dword 0
0x0208         FW_POST_DW1     RW     0     CQE dword 1
0x020C         FW_POST_STATUS  RW     0     bits 14:0 status {DNR, M, CRD, SCT, SC};
                                            a write posts the completion
============== =============== ====== ===== ===========================================

A write of FW_POST_STATUS hands tag, DW0, DW1 and status to nd_tags, which
completes the command once every transfer it started has finished too. The
firmware port holds further writes until nd_tags has taken the post, so the
registers can be rewritten at once. The tag must be one the firmware holds.

Transfers
~~~~~~~~~

A transfer moves between host memory and the data buffer for a command that
firmware holds. Firmware fills in the registers below and writes
FW_XFER_START. A host-to-device transfer loads the data pointer into the
pointer walker and queues a job for nd_rdma, which writes the buffer. A
device-to-host transfer loads the pointer and then streams the buffer to
nd_wdma as one packet. The movers report the end of the transfer, which
updates FW_XFER_STATUS and FW_XFER_LAST and sets FW_IRQ_STATUS.XFER.

=============== ================ ====== ===== =================================================
Offset          Name             Access Reset Content
=============== ================ ====== ===== =================================================
0x0300          FW_XFER_TAG      RW     0     bits 9:0 tag of the command
0x0304          FW_XFER_CTRL     RW     0     bit 0 direction (1 device to host), bits 5:4
                                              PSDT of the command
0x0308          FW_XFER_LEN      RW     0     bits 12:0 length in bytes, 1 to 4,096
0x030C          FW_XFER_OFF      RW     0     bits 11:5 buffer offset in 32-byte units
0x0310-0x031C   FW_XFER_DPTR     RW     0     the command's DPTR (SQE dwords 6 to 9)
0x0320          FW_XFER_START    WO     --    any write starts the transfer
0x0324          FW_XFER_STATUS   mixed  0     bits 15:0 transfers finished (RO, wraps),
                                              bits 23:16 status code of the last failed
                                              transfer (RO), bit 24 ERR (W1C), bit 31
                                              BUSY (RO)
0x0328          FW_XFER_LAST     RO     0     the last finished transfer, tag in bits 9:0,
                                              error in bit 16, direction in bit 17
=============== ================ ====== ===== =================================================

The registers are copied when the transfer starts, so firmware can set up the
next one at once. BUSY is set from the start until the transfer has been
handed to the movers (for a device-to-host transfer, until the last beat has
left the buffer). A write of FW_XFER_START while BUSY is held on the bus
until BUSY clears. Several transfers can be in flight. Each one reports its
end once, and ERR is set when one ends with an error. A transfer that its
function's reset stops moves no more data and reports its end once, without
ERR. The buffer words of a
transfer must not be changed by firmware until it has finished. A transfer
that runs past the end of the buffer wraps to its start.

PSDT 01b or 10b makes the pointer an SGL and 00b a PRP pair. Lengths of 0 or
above 4,096 are not supported.

Event queue
~~~~~~~~~~~

Events are 64-bit words with the code in bits 63:56 and the function in bits
15:10 (codes and payloads in the design document, section Unit interfaces).
Queue IDs in events are global, except in the two doorbell events, which
carry the local QID that the host wrote. The queue holds 32 events.
Up to five events can arrive in one cycle (from nd_regs, nd_sqfetch,
nd_tags, nd_cq and nd_irq), and as many as there is room for are stored, in
that order. An event that finds the queue full is dropped and sets the
sticky OVF bit.

====== ============= ====== ===== =====================================================
Offset Name          Access Reset Content
====== ============= ====== ===== =====================================================
0x0400 FW_EV_STATUS  mixed  0     bits 5:0 number of events (RO), bit 31 OVF (W1C)
0x0404 FW_EV_LO      RC     0     bits 31:0 of the oldest event
0x0408 FW_EV_HI      RC     0     bits 63:32 of the oldest event
0x040C FW_EV_POP     WO     --    any write removes the oldest event
====== ============= ====== ===== =====================================================

With the queue empty, FW_EV_LO and FW_EV_HI read 0 (code EV_NONE).

Queue create and delete
~~~~~~~~~~~~~~~~~~~~~~~

============== ================ ====== ===== ==============================================
Offset         Name             Access Reset Content
============== ================ ====== ===== ==============================================
0x0500         FW_QC_QID        RW     0     bits 7:0 queue ID (1 to NUM_IOQ)
0x0504         FW_QC_BASE_LO    RW     0     base bits 31:0, 4 KiB aligned
0x0508         FW_QC_BASE_HI    RW     0     base bits 63:32
0x050C         FW_QC_SIZE       RW     0     bits 15:0 size (0's based)
0x0510         FW_QC_SQ_ATTR    RW     0     bits 7:0 CQID, bits 17:16 QPRIO
0x0514         FW_QC_CQ_ATTR    RW     0     bits 7:0 interrupt vector, bit 16 IEN
0x0518         FW_QC_CREATE     WO     --    bit 0 = 0 creates the SQ, 1 the CQ
0x051C         FW_QC_OWNER      RW     0     bits 5:0 owner function, bits 15:8
                                             local QID
0x0580         FW_QDEL_REQ      WO     --    bits 7:0 QID, bit 16 set for a CQ; starts
                                             the deletion
0x0584         FW_QDEL_STATUS   mixed  0     bit 0 DONE (W1C), bit 1 BUSY (RO), bits 15:8
                                             QID and bit 16 CQ of the last deletion (RO)
============== ================ ====== ===== ==============================================

A create writes the queue context in the cycle after the write and resets the
queue's pointers. Firmware checks the fields of the host's command first.
FW_QC_QID, the CQID and the vector are global. The queue takes its owner and
local QID from FW_QC_OWNER. For an owner of 0 (the PF) the local QID is the
global QID, whatever bits 15:8 hold, so PF firmware need not write the
register. The CQ and the vector of a VF's SQ must be the VF's own.

A deletion runs in nd_ctl. For an SQ it stops the SQ's fetches, aborts its
commands with status 08h and waits until none is left. For a CQ it waits
until no completion is parked on it or being written. DONE is then set and
stays set until firmware clears it, so a deletion can never be lost the way
an event can. BUSY is set from the request until DONE. A request written
while BUSY is set is ignored, so firmware must wait for DONE before the
next one.

A deletion that firmware gave up on at a controller reset can still finish
afterwards. To keep its DONE from being taken for the next deletion, DONE,
its QID and its CQ bit are cleared when a request is accepted and when the
controller reset ends (CSTS.RDY falls). FW_IRQ_STATUS.QDEL is the same flop
and is cleared with it.

Abort
~~~~~

============== ================ ====== ===== ==============================================
Offset         Name             Access Reset Content
============== ================ ====== ===== ==============================================
0x0600         FW_ABORT_CID     RW     0     bits 15:0 command ID
0x0604         FW_ABORT_REQ     WO     --    bits 7:0 SQID, bit 16 set to abort only the
                                             command FW_ABORT_CID of that SQ; a write
                                             starts the abort
0x0608         FW_ABORT_STATUS  RO     0     bit 0 BUSY until nd_tags has taken the request
============== ================ ====== ===== ==============================================

A request names the commands that hold a tag when nd_tags takes it, and BUSY
clears in the next cycle. With bit 16 clear every command of the SQ that it
names is aborted, and with bit 16 set the one with CID FW_ABORT_CID. Aborted
commands end with status 07h. SQEs that are still in the fetch buffer when
the request is taken, commands fetched later and a new command that reuses
the CID of an aborted or completed command are not aborted, so a command
fetched after BUSY reads 0 always ends with its own status. A request
written while BUSY is set is ignored. The write of
FW_ABORT_REQ copies FW_ABORT_CID into the request, so the pending request
keeps that command ID until nd_tags takes it. FW_ABORT_CID can be written
while BUSY is set. It then reads back the new value, which the next request
takes.

Configuration
~~~~~~~~~~~~~

============== ================ ====== =========== ==========================================
Offset         Name             Access Reset       Content
============== ================ ====== =========== ==========================================
0x0700         FW_NS_ACTIVE     RW     0           bit n set when NSID n + 1 is active
0x0704         FW_ARB           RW     0x00000003  bits 2:0 AB, 15:8 LPW, 23:16 MPW, 31:24 HPW,
                                                   as in the Arbitration feature
0x0708         FW_COAL_CFG      RW     0           bits 7:0 THR (0's based), bits 15:8 TIME
                                                   (100 µs units)
0x070C         FW_COAL_VEC      RW     0           bits 7:0 vector, bit 16 CD; a write sets the
                                                   vector's coalescing from FW_COAL_CFG and CD
============== ================ ====== =========== ==========================================

Commands for an inactive NSID go to the mailbox. The reset burst of 8
commands (AB = 3) keeps the arbiter usable before firmware sets it. These
registers keep their values across a controller reset.

Functions
~~~~~~~~~

The function table holds one entry per function. FW_FUNC_SEL selects the
entry that the registers from 0x0804 to 0x0818 show. FW_FUNC_REJECT and the
barrier bits cover every function at once.

================ ================== ====== =========== ==========================================
Offset           Name               Access Reset       Content
================ ================== ====== =========== ==========================================
0x0800           FW_FUNC_SEL        RW     0           bits 5:0 function of the entry shown
0x0804           FW_FUNC_QUEUES     RW     see below   bits 7:0 QBASE, bits 15:8 QCOUNT
0x0808           FW_FUNC_VECTORS    RW     see below   bits 7:0 VBASE, bits 15:8 VCOUNT
0x080C           FW_FUNC_TAG_QUOTA  RW     see below   bits 10:0 TAG_QUOTA
0x0810           FW_FUNC_NS_ATTACH  RW     see below   bit n set when NSID n + 1 is attached
0x0814           FW_FUNC_ONLINE     RW     see below   bit 0 ONLINE
0x0818           FW_FUNC_CTL_STATUS RO     0           CSTS and CC of the function, in the
                                                       layout of FW_CTL_STATUS
0x081C           FW_FUNC_REJECT     mixed  0           bit 0 REJ (W1C), bits 13:8 function and
                                                       bits 23:16 offset bits 7:0 of the last
                                                       rejected write (RO)
0x0820           FW_FUNC_BARRIER_LO RO     see below      bit f is the barrier bit of function f
0x0824           FW_FUNC_BARRIER_HI RO     see below      bit f - 32 for functions 32 to 63
0x0828           FW_FUNC_RESET      WO     --          bits 5:0 function; a write starts a
                                                       function reset of that VF
0x082C           FW_FUNC_RST_LO     W1C    0           bit f set when a reset of function f
                                                       starts (bit 0 stays 0)
0x0830           FW_FUNC_RST_HI     W1C    0           bit f - 32 for functions 32 to 63
================ ================== ====== =========== ==========================================

After ``rst_n`` the PF's entry holds QBASE = 0, QCOUNT = NUM_IOQ + 1,
VBASE = 0, VCOUNT = NUM_IOQ + 1, TAG_QUOTA = NUM_TAGS, NS_ATTACH all ones and
ONLINE = 1. Every VF's entry is 0. The barrier bits of functions up to
NUM_VF are 1. Barrier bits of functions above NUM_VF read 0, and so does the whole entry of such a function, whose writes are
rejected. The PF's QBASE and ONLINE read as above and ignore writes. The
table keeps its contents across a controller reset.

QBASE, QCOUNT, VBASE, VCOUNT and ONLINE are taken only while the function is
disabled, that is while its CSTS.RDY and CC.EN are 0 and no controller reset
is running. Any other write to them changes nothing, sets REJ (and
FW_IRQ_STATUS.FUNC, the same flop) and records the function and offset. So
does a write to an entry of a function above NUM_VF, a write of a VF's
FW_FUNC_QUEUES with QBASE = 0 or of its FW_FUNC_VECTORS with VBASE = 0
(firmware empties a range by writing a count of 0 with a base of 1), and a
FW_FUNC_VECTORS write that would move a vector on which a created CQ
signals. Firmware must keep
QBASE + QCOUNT and VBASE + VCOUNT at most NUM_IOQ + 1, must keep the ranges
of different VFs apart, and must not give a VF a pair or vector that a
queue of another function uses.

TAG_QUOTA and NS_ATTACH are taken at any time. Each write of either clears
the function's barrier bit, which sets again once every SQE and tag that the
function held at the write has been freed or handed to firmware, and then
also sets FW_IRQ_STATUS.BARRIER. A new NS_ATTACH acts on the SQEs decoded after the
write, and a new TAG_QUOTA on the fetches sized after it. A VF should get a
TAG_QUOTA above max(1, NUM_TAGS / 128) before it is brought online, because
its I/O SQs are fetched only while the quota has room beyond that reserve,
and an enable with a smaller quota fails. For isolation between functions
the TAG_QUOTA of the online functions must sum to at most NUM_TAGS - 2 x
max(1, NUM_TAGS / 128). The block does not check the sum.

FW_FUNC_CTL_STATUS has the layout of FW_CTL_STATUS and also bit 4 RIP,
set while a function reset of the function runs (:doc:`interface`, section
Function reset). A VF's reset sets its bit of FW_FUNC_RST in the cycle its
stop begins, and a set wins over a clear of the same bit in that cycle.
Firmware then posts every command of the VF that it holds or that reaches
the mailbox while RIP is set, in any order, and clears the bit. The reset
waits for those posts, not for the clear. A FW_FUNC_RESET write reaches
nd_ctl in the cycle after it fires on the port, and bits 31:6 of the data
are ignored. A FW_FUNC_RESET write for
function 0 or a function above NUM_VF changes nothing and sets REJ with
the function written in bits 5:0 and offset 0x28, as a rejected table write
does. FW_FUNC_RESET is taken whatever the enable state of the VF and
during the controller reset of the PF. A write for a VF
whose reset runs is merged into it, or starts a new reset after it once its
clear steps have begun. A FW_FUNC_RESET clears ONLINE of the VF, so a
CC.EN rise of the VF after it fails with CFS until firmware sets ONLINE
again.

A VBASE or VCOUNT write assigns every vector in the new range to the
function, and returns every vector that leaves it to the PF. Every vector
whose owner changes is masked (its Vector Control mask set), its pending bit
is cleared and its coalescing and timer are turned off, in the cycle after
the write. Its message address and data are kept, so the new owner's
software must write the entry before it unmasks it.

Data buffer
~~~~~~~~~~~

The 4 KiB data buffer is mapped at 0x8000 to 0x8FFF. Firmware reads and
writes it in dwords with byte strobes. It is a RAM of 128 words of 256 bits,
and the writes of nd_rdma take precedence over firmware writes, which wait.
In the same way the reads of a device-to-host transfer take precedence over
firmware reads.
Offsets from 0x9000 to 0xFFFF are reserved.
