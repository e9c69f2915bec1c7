Nanded-NVMe interface specification
===================================

Nanded-NVMe is the NVMe host interface of a PCIe Gen5 x4 SSD controller. It
sits between the user interface of the PCIe controller and the flash back
end. The host rings doorbells through BAR0, the block fetches submission
queue entries (SQEs) over a 256-bit AXI4 master, hands Read, Write and Flush
commands to the back end under a tag, moves their data, and posts a
completion queue entry (CQE) and an MSI-X message when each command ends.
Every other command goes to the firmware CPU, which posts its completion back
through the block.

This document describes what is seen at the ports and registers, in enough
detail to verify the block from it. The register maps are in
:doc:`regmap`, the completion-ring rules in :doc:`protocol` and the
microarchitecture in :doc:`design`.

Build parameters
----------------

=========== =========== ======= ============================================
Parameter   Range       Default Meaning
=========== =========== ======= ============================================
NUM_IOQ     1 to 128    128     I/O queue pairs, so NUM_IOQ + 1 MSI-X vectors
NUM_TAGS    8 to 1024   1024    commands in flight, a power of two
NUM_RD      4 to 48     48      outstanding 512-byte host reads of data
NUM_VF      0 to 63     32      SR-IOV virtual functions, so NUM_VF + 1
                                functions (NUM_FUNC)
=========== =========== ======= ============================================

The shipped build is the default. CI also builds NUM_IOQ = 1 (with
NUM_VF = 1), NUM_TAGS = 64 and NUM_RD = 4, and a build with NUM_VF = 0 runs
lint, elab and a top-level smoke test. The formal proofs use NUM_TAGS = 8.
Fixed values are a 4 KiB memory page (CAP.MPSMIN = CAP.MPSMAX = 0), an MDTS
of 256 KiB, 64-byte SQEs, 16-byte CQEs, queues of up to 65,536 entries and
32 namespaces.

Clock and reset
---------------

There is one clock, ``clk``, specified at 480 MHz and shared with the user
interface of the PCIe controller. ``rst_n`` is an asynchronous active-low
reset. It is synchronized inside the block and released on the second rising
edge of ``clk`` after it goes high.

While ``rst_n`` or its synchronized copy is asserted no port accepts a
transfer. Every ready and valid output is low, and ``host_rready`` and
``host_bready`` are low too. After the release every ready output of an
AXI4-Lite port may be high in the first cycle, so an access in that cycle is
taken.

``rst_n`` clears every register of the block, including the firmware
configuration, AQA, ASQ and ACQ. Every MSI-X vector leaves reset masked, and
the address and data words of the MSI-X table are undefined until written,
as for any MSI-X table after a function reset. The block keeps no record of
transactions that were open when the reset came, so ``rst_n`` must reset the
neighbours too. The user AXI port of the PCIe controller must drop every
burst that was partly transferred and every read or write response still
owed, the back end must forget every tag (no done, D2H beat or H2D request of
a command dispatched before the reset may appear after it), and the firmware
must forget the mailbox entries and tags it held. The testbench resets its
models of the three neighbours with ``rst_n``.

The controller reset of NVMe (CC.EN written from 1 to 0) is not a reset net.
It is a sequence that drains the block, described under `Controller reset,
shutdown and queue deletion`_.

Ports
-----

BAR0 (AXI4-Lite slave)
~~~~~~~~~~~~~~~~~~~~~~

=============== === ===== ==============================================
Signal          Dir Width Meaning
=============== === ===== ==============================================
bar_awvalid     in  1     write address valid
bar_awready     out 1
bar_awaddr      in  14    byte address in BAR0
bar_awuser      in  6     function that the write targets
bar_wvalid      in  1
bar_wready      out 1
bar_wdata       in  32
bar_wstrb       in  4
bar_bvalid      out 1
bar_bready      in  1
bar_bresp       out 2     always OKAY
bar_arvalid     in  1
bar_arready     out 1
bar_araddr      in  14
bar_aruser      in  6     function that the read targets
bar_rvalid      out 1
bar_rready      in  1
bar_rdata       out 32
bar_rresp       out 2     always OKAY
=============== === ===== ==============================================

Accesses are 32 bits wide; a 64-bit register is written as two dwords, low
first. Every function has the BAR0 map of its own, selected by
``bar_awuser`` or ``bar_aruser``, which hold with the address. The map is
given in :doc:`regmap`. Writes take effect in the order of
their write responses, and a read issued after a write response has been
received returns the written value.

Host memory (AXI4 master)
~~~~~~~~~~~~~~~~~~~~~~~~~

=============== === ===== ==============================================
Signal          Dir Width Meaning
=============== === ===== ==============================================
host_aw*        out       ``awid`` 8, ``awaddr`` 64, ``awlen`` 8,
                          ``awsize`` 3 (always 5, 32 bytes),
                          ``awburst`` 2 (always INCR)
host_awuser     out 6     function that owns the write
host_aruser     out 6     function that owns the read
host_w*         out       ``wdata`` 256, ``wstrb`` 32, ``wlast``
host_b*         in        ``bid`` 8, ``bresp`` 2
host_ar*        out       ``arid`` 8, ``araddr`` 64, ``arlen`` 8,
                          ``arsize`` 3 (always 5), ``arburst`` 2 (INCR)
host_r*         in        ``rid`` 8, ``rdata`` 256, ``rresp`` 2,
                          ``rlast``
=============== === ===== ==============================================

Every burst is INCR with 32-byte beats, at most 16 beats long, and lies
inside one 512-byte aligned block of host memory, so no burst crosses a 4 KiB
page either. Write strobes mark the bytes written, so a burst may start and
end in the middle of a beat. ``host_rready`` and ``host_bready`` are high
from the second cycle after the release of reset on, because every read is
issued only with room for all its beats and every write response is always
taken. No read or write can be outstanding before that cycle.

Read IDs carry the source in ``arid[7:6]`` (0 SQE fetch, 1 PRP or SGL list
fetch, 2 data read) and a slot number in ``arid[5:0]``. The host may return
reads of different IDs out of order and interleave their beats; beats of one
ID must come back in order. Writes use one fixed ID per source (``01h``
MSI-X, ``02h`` CQE, ``03h`` data), and the endpoint must return the B
responses of one ID in issue order. At most 64 data writes wait for their
responses at any time, counted from the handshake of the address to the B
response.

A CQE is one write of 16 bytes. An MSI-X message is one write of 4 bytes.
Both are single-beat bursts.

An SLVERR or DECERR response is handled as follows.

=============================== ============================================
Failing transaction             Outcome
=============================== ============================================
SQE fetch                       the SQEs of that read are dropped, CSTS.CFS
                                is set and an event is posted
PRP or SGL list fetch           the command ends with 04h Data Transfer Error
data read or data write         the command ends with 04h, its remaining
                                data is discarded
CQE write                       CSTS.CFS is set and an event is posted, the
                                tag is freed
MSI-X write                     CSTS.CFS is set and an event is posted
=============================== ============================================

PCIe sideband
~~~~~~~~~~~~~

=================== === ===== ==============================================
Signal              Dir Width Meaning
=================== === ===== ==============================================
pcie_msix_enable    in  F     MSI-X Enable of each function's MSI-X
                              capability, function f in bit f
pcie_msix_func_mask in  F     Function Mask of each function's MSI-X
                              capability
pcie_vf_flr_req     in  V     FLR request of VF n in bit n - 1
pcie_vf_flr_done    out V     FLR done of VF n in bit n - 1
=================== === ===== ==============================================

F is NUM_FUNC and V is NUM_VF. With NUM_VF = 0 the two FLR ports are one bit
wide and unused. All are levels synchronous to ``clk``. While MSI-X of a
function is disabled or the function is masked, every message of a vector
that the function owns sets its pending bit instead. A change of either bit
acts from the second cycle after it is seen at the port.

The FLR ports form a four-phase handshake per VF. The PCIe controller raises
the request for an FLR of the VF, and for every VF when VF Enable is cleared,
and holds it until done rises. The block raises done when the function reset
has finished and holds it until the request falls, then lowers it. The
request may rise again only after done has fallen. A PF FLR and a
conventional reset reach the block as ``rst_n``. The function reset behind
the handshake is given in `Function reset`_. With NUM_VF = 0 done stays
low.

Back end command
~~~~~~~~~~~~~~~~

=============== === ===== ==============================================
Signal          Dir Width Meaning
=============== === ===== ==============================================
be_cmd_valid    out 1
be_cmd_ready    in  1
be_cmd_tag      out 10    tag, below NUM_TAGS
be_cmd_func     out 6     function that issued the command
be_cmd_read     out 1     one-hot opcode
be_cmd_write    out 1
be_cmd_flush    out 1
be_cmd_nsid     out 32
be_cmd_slba     out 64    starting LBA
be_cmd_nlb      out 16    number of logical blocks, 0's based
be_cmd_fua      out 1     Force Unit Access
be_cmd_bytes    out 19    transfer length, (NLB + 1) x 512, 0 for Flush
=============== === ===== ==============================================

The logical block size is 512 bytes. A command is dispatched to the back end
only after its data pointer has been taken by the walker, so the back end may
start moving data at once.

A Read whose SGL1 is a Segment or Last Segment descriptor is held. It is
dispatched only once the 64-byte lines that hold its first descriptor have
been read from host memory, or a read of them failed, or its SGL1 was found
invalid. Every tag can hold a Read, but the tag credit keeps max(1, NUM_TAGS
/ 128) tags for the admin queue, so at most NUM_TAGS - max(1, NUM_TAGS /
128) I/O Reads are held at once, and fewer from queues that must also leave
the urgent reserve (:doc:`design`, section Arbitration and credits). A
command that finds no free tag waits for one, whether the tags in use are
held Reads or not.

While list read IDs are free, holding adds one host read of a list line and
a few cycles to a Read's latency. The AR of that line waits for a list read
ID, which first-line reads and the list reads of walks under way take in
turns, and :doc:`design` (section Refused refills) bounds that wait inside
the walker. From the last beat (RLAST) of the read of the line, or of the
later line when the first descriptor straddles two, or from an error
response to either, the Read reaches ``be_cmd_valid`` within
4 x NUM_TAGS + 18 cycles in which ``be_cmd_valid`` is low or
``be_cmd_ready`` is high (4,114 at 1,024 tags). Of these, 12 are an
allowance for the walker to take the fill and report it, and the rest is
the pick and turn of nd_tags (:doc:`design`, section Held Reads). Each
firmware transfer that starts in that time can add one cycle, because it
can delay the host-to-device job of a Write by one. The nd_tags part
(4 x NUM_TAGS + 6 from the walker's report) is asserted in every simulation
run, and the walker's allowance is derived from its pipeline, not asserted.
Held Reads can reach the back end after commands that were fetched later,
and after CC.EN has been cleared or the deletion of their SQ has started, in
which case their data is discarded.

A Flush, a Write, a PRP Read or a Read with a data block in SGL1 is never
held and never waits behind a held Read before the command port. Where it
and a ready held Read both wait for the port, it goes first, and the held
Read goes once it has lost one such turn. So at most one held Read is
dispatched between the cycle in which a command that is not held is ready
and its own dispatch. When such a command is ready while the port is idle
(``be_cmd_valid`` low) and the back end keeps ``be_cmd_ready`` high, it is
presented in exactly the cycles it takes on an idle controller, however many
Reads are held. The one exception is a Write ahead of it whose
host-to-device job waited for a firmware transfer. Every command that is not
held reaches the back end in the order of the SQEs it was fetched from,
within one SQ.

Back end data
~~~~~~~~~~~~~

=============== === ===== ==============================================
Signal          Dir Width Meaning
=============== === ===== ==============================================
h2d_tvalid      out 1     host-to-device data of Writes
h2d_tready      in  1
h2d_tdata       out 256
h2d_tkeep       out 32    all ones except on a partial last beat
h2d_tlast       out 1
h2d_tid         out 10    tag
h2d_tuser       out 1     abort, on the last beat of a packet cut short
d2h_tvalid      in  1     device-to-host data of Reads
d2h_tready      out 1
d2h_tdata       in  256
d2h_tlast       in  1
d2h_tid         in  10    tag
=============== === ===== ==============================================

H2D carries one packet per Write, in the order the Writes were dispatched,
with the command's bytes packed from byte 0 of the first beat. The first H2D
beat of a Write comes after the handshake of its command on the back end
command port, no earlier than the cycle after it, although host reads of its
data may start earlier. A Write that fails a host read or is aborted ends
early with ``h2d_tuser`` set on its last beat. The back end must take a Write
command without waiting for its H2D data, and must accept H2D data of a
dispatched Write without waiting for any other stream of the block. A
firmware host-to-device transfer queued behind a Write whose command the back
end has not taken waits for it, as it waits behind that Write's packet.

D2H carries the data of Reads in packets of at most 4 KiB with full beats.
The packets of one command arrive in order and add up to its transfer length.
Packets of different commands may interleave at packet boundaries. The back
end always sends the full length of a Read, even when the media failed, and
reports the failure in the done status.

Back end done
~~~~~~~~~~~~~

=============== === ===== ==============================================
Signal          Dir Width Meaning
=============== === ===== ==============================================
be_done_valid   in  1
be_done_ready   out 1     high whenever the block is out of reset
be_done_tag     in  10
be_done_status  in  15    {DNR, M, CRD[1:0], SCT[2:0], SC[7:0]}
=============== === ===== ==============================================

The back end returns exactly one done per dispatched tag, in any order, and
after the last D2H beat of a Read. The done of a Write may come before its
H2D packet has ended.

Firmware (AXI4-Lite slave and interrupt)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The firmware port has the same signals as BAR0 with the prefix ``fw_`` and a
16-bit address. ``fw_irq`` is a level, high while any enabled bit of the
firmware interrupt status is set. The map is in :doc:`regmap`.

Functions
---------

The block presents one physical function (PF, function 0) and NUM_VF
virtual functions (VF n is function n), as the virtualization enhancements
of the NVMe base specification describe them: the PF is the primary
controller and every VF a secondary controller. Each function has the BAR0
registers, doorbells, admin pair and MSI-X table of an NVMe controller of
its own. The functions share the queue pairs, vectors, tags and data paths
of the block. A build with NUM_VF = 0, and a block whose firmware never
brings a VF online, behave as a block without functions, with three
differences: the new fields read 0, the mailbox entry repeats the SQID as
the local SQID, and BAR0 reads of the MSI-X table and PBA take one cycle
more (:doc:`regmap`, section Bus behaviour).

Queue pairs and vectors
~~~~~~~~~~~~~~~~~~~~~~~

The NUM_IOQ + 1 queue pairs and the NUM_IOQ + 1 vectors of the block are
global resources. Firmware gives each function a range of each in the
function table (:doc:`regmap`, section Functions). Local QID y of function f
is global pair QBASE + y for y < QCOUNT, and local QID 0 is the function's
admin pair. MSI-X table entry i of f is global vector VBASE + i for
i < VCOUNT. The PF has QBASE = 0, so its local and global QIDs are the same.
After ``rst_n`` the PF owns every pair and every vector, and every VF owns
nothing.

The ranges are firmware's bookkeeping, and isolation does not rest on them.
Every pair records its owner function and its local QID when it is created:
the admin pair of a VF when the VF is enabled, an I/O pair when firmware
creates it (FW_QC_OWNER). Every vector records its owner when a VBASE or
VCOUNT write places it in the range of a VF. A vector that leaves every VF's
range returns to the PF. The PF's ranges may overlap those of the VFs (at
reset they cover everything), and the owner decides. A doorbell, an MSI-X
table access or a PBA bit of function f reaches a pair or vector only when
f owns it.

What each host transaction carries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every host transaction carries the function that owns what it serves, on
``host_aruser`` or ``host_awuser``, from which the PCIe controller forms the
Requester ID.

=============================== ============================================
Transaction                     Function
=============================== ============================================
SQE fetch                       owner of the SQ
PRP or SGL list fetch           function of the command's tag
data read or data write         function of the command's tag, also for a
                                firmware transfer
CQE write                       owner of the CQ
MSI-X message                   owner of the vector
=============================== ============================================

The function of a tag is the owner of the SQ its command was fetched from.
``be_cmd_func`` gives it to the back end with every command, and the
mailbox entry gives it to firmware.

Doorbells
~~~~~~~~~

A doorbell write of function f for local QID y (SQ y tail at
0x1000 + 8y, CQ y head at 0x1004 + 8y, as in :doc:`regmap`) is committed to
global pair QBASE + y only when every condition below holds, and otherwise
it is dropped with an event that names f and y. The checks run in this
order.

================================================ ===================
Condition that drops the write                   Event
================================================ ===================
f is above NUM_VF                                none (see below)
CSTS.RDY of f is 0                               EV_DB_REG
y > NUM_IOQ, y >= QCOUNT of f, or QBASE + y >    EV_DB_REG
NUM_IOQ
the pair is not created, is being deleted, or    EV_DB_REG
its owner is not f
the value fails the checks of the release        EV_DB_VALUE
(tail or head above the size, head outside the
posted range)
================================================ ===================

A write to a function above NUM_VF decodes nothing and posts no event. The
event payload holds the local QID y, not the global one. A doorbell of any
function takes the three cycles of the release, and two doorbells to one
pair in consecutive cycles see each other, whichever functions wrote them.

Arbitration between functions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SQs are fetched in this order:

#. the admin SQs of every function, in turns;
#. the urgent class of the PF (only the PF has weighted round robin);
#. the I/O SQs, one grant per function in turn. In the PF's turn its own
   mechanism picks (round robin, or weighted round robin over high, medium
   and low as CC.AMS and FW_ARB select), and in a VF's turn its I/O SQs
   take turns.

The admin SQs never take two grants in a row while an urgent SQ of the PF
waits, so an urgent SQ waits behind one admin grant at most. Near the PF's
quota (below) it also waits until the fetch of that grant has ended. A function
that holds its whole TAG_QUOTA is not granted. While an SQ of a group holds
SQEs, no other SQ of that group gets two grants that read SQEs before it
gets one, and no grant reads nothing because of the function's quota. The
groups are the admin SQs, the PF's I/O SQs (or each of its classes) and
the I/O SQs of each VF. A VF's CAP.AMS offers round
robin only, and the QPRIO of a VF's I/O SQ is ignored. Every VF SQ takes
the VF's turn in the same way.

While 8 functions each have full SQs, the grants over 1,000 commands are
shared equally between them to within 5% (with AB = 0, so one command per
grant, each function gets 119 to 131 commands). With larger bursts the
shares stay within two bursts per function of equal. The arbiter misses no
cycle while a function that is not near its quota has an SQ that can be
fetched. A function near its quota has one fetch in flight at a time
(below), so its SQs wait until that fetch has ended, and the cycle after
a grant to a VF near its quota can go unused. An SQ that gets SQEs after
its turn went by while a fetch of its group was in flight keeps its group
waiting until the group's fetches in flight have ended (for a VF, its
admin fetch included). In the cycle after a grant to a VF, or after an SQ
of a VF was next in line and not granted, the other SQs of that VF can
wait a cycle, and that cycle can go unused. A VF's SQ bursts use the
PF's Arbitration Burst (FW_ARB.AB).

A function that gets an extra grant in one round sits out its turn in the
next. When every function with work owes a turn, the round starts afresh
with the PF's turn, so no function keeps a lead from round to round,
whether its SQs lie together or between those of other functions.

Tags and namespaces per function
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Function f never holds more than its TAG_QUOTA tags, whatever holds them
(the fetch buffer, the movers, the back end, firmware or the holding queue).
An SQE counts from its fetch to the free of its tag. The I/O SQs of f leave
part of its quota for its admin SQ, as the table below gives. The global rules of
the release (shared pool, admin and urgent reserves) apply as well. A
function whose host withholds its CQ head doorbells parks at most its quota,
so the back end and every other function keep running.

With R = max(1, NUM_TAGS / 128), the room each class needs in the
function's quota is:

================================ ===================================
SQs                              Fetched while the function holds
================================ ===================================
admin SQ of any function         fewer than TAG_QUOTA
urgent SQs of the PF             fewer than TAG_QUOTA - R
other I/O SQs of the PF          fewer than TAG_QUOTA - 2R with
                                 weighted round robin (CC.AMS = 1),
                                 fewer than TAG_QUOTA - R with round
                                 robin (CC.AMS = 0)
I/O SQs of a VF                  fewer than TAG_QUOTA - R
================================ ===================================

A fetch reads no more SQEs than leave the count within that limit. A limit
at or below 0 means no room, and a quota written below the count never
wraps round to room. While fewer than 56 tags are left below a limit, the
function is near its quota and has at most one fetch in flight that can
take those tags, so each fetch is sized from a count that holds every
earlier one. A TAG_QUOTA write acts on fetches sized after it, so a fetch
in flight when the quota is lowered can still read nothing. These limits
keep an urgent SQ of the PF fetchable
while the PF's normal SQs fill its quota. Round robin has no urgent class,
and its I/O SQs may use the urgent reserve of the shared pool as in a block
without functions, so the PF alone holds as many tags as that block.

Isolation between functions needs one rule of firmware: the TAG_QUOTA of
the online functions must sum to at most NUM_TAGS less the admin and urgent
reserves (2R). The block does not check the sum. If it is exceeded, a
function that parks its whole quota can take tags that another function
needs.

A Read, Write or Flush of f goes to the back end only if its NSID is active
and attached to f (FW_FUNC_NS_ATTACH). A Flush with NSID FFFFFFFFh goes to
the back end only from the PF, and goes to firmware from a VF. Everything
else goes to the mailbox, as in the release.

Firmware can write TAG_QUOTA and NS_ATTACH of any function at any time. A
new TAG_QUOTA acts on the fetches sized after the write, and a new NS_ATTACH
on the SQEs decoded after it. Each write clears the
function's barrier bit (FW_FUNC_BARRIER), which sets again once every SQE
and tag that the function held at the write has been freed. Firmware
completes a Namespace Attachment that detaches a namespace from an enabled
function only after the barrier has set, so no command to the detached
namespace is then still in the back end. Tags that the function holds in
firmware do not hold the barrier. A tag leaves the barrier's count when it
goes to the mailbox, and a tag held by firmware at the write never enters
it, so an Asynchronous Event Request kept by firmware does not delay the
detach.

A VF that keeps sending commands to an unattached namespace fills the
mailbox, which all functions share. Firmware must take mailbox entries
without waiting on any other event, as in the release, or the firmware
commands of every function are held up.

Host errors
~~~~~~~~~~~

A host error response (SLVERR or DECERR) sets CSTS.CFS of exactly one
function and posts its event with that function in bits 15:10:

=============================== ============================================
Failed transaction              CFS set for
=============================== ============================================
SQE fetch                       owner of the SQ
CQE write                       owner of the CQ
MSI-X message                   function the message was sent for (the
                                vector's owner when it left)
=============================== ============================================

The other functions keep running. A list fetch or data error ends its
command with 04h as in the release and sets no CFS.

Enable of a VF
~~~~~~~~~~~~~~

A VF's CC.EN from 0 to 1 while its CSTS.RDY is 0 runs the checks of the
release, and also requires CC.AMS = 0, ONLINE = 1, QCOUNT >= 1,
VCOUNT >= 1, TAG_QUOTA > max(1, NUM_TAGS / 128), 1 <= QBASE <= NUM_IOQ,
VBASE <= NUM_IOQ, and that neither the SQ nor the CQ of global pair QBASE
exists. If they hold, the VF's admin pair is
loaded into global pair QBASE from the VF's AQA, ASQ and ACQ, with admin
class, the admin CQ bound to vector VBASE, interrupts enabled, owner f and
local QID 0, and CSTS.RDY of the VF is set. If any fails, CFS of the VF is
set and RDY stays 0. A VF's CFS clears when the VF writes CC.EN = 0 while
its RDY is 0. An enable whose CC.EN has fallen again by the time the block
reads the VF's registers is dropped without a load or CFS.

A rise of a VF's CC.EN while its RDY is 1 and no reset of it runs is
stored in CC and does nothing else, so an admin pair in use is never
loaded again. A rise during the
PF's controller reset drain is held and served when the drain has ended.
An admin SQ of a VF is an admin queue in every respect: its opcodes 00h to
02h go to firmware as admin commands, never to the back end.

Function reset
~~~~~~~~~~~~~~

A function reset of VF f starts on any of three causes:

* the VF's CC.EN at 0 while its CSTS.RDY is 1 and no reset of it runs,
  which a write of CC.EN from 1 to 0 gives (a controller reset of the VF);
* a rise of ``pcie_vf_flr_req`` for the VF (an FLR);
* a firmware write of FW_FUNC_RESET with function f (firmware takes the VF
  offline).

A cause seen in cycle x (the CC.EN flop already at 0, the request high for
the first time, the firmware write fired) takes the reset in x + 1. At the
ports, x is the cycle after the handshake that completes the BAR0 write
clearing CC.EN, the second cycle after the handshake of the FW_FUNC_RESET
write, and the cycle after the first with ``pcie_vf_flr_req`` high. From
x + 2 the VF is stopped:

* its doorbells are dropped without an event, no SQ of it is granted, and
  a grant of it that has not reached the host yet is retired without a
  read;
* no host transaction of it starts: SQE and list fetches, data reads and
  writes, CQE writes and MSI-X messages of the VF are not issued. SQEs
  that come back for it are dropped without an event or CFS;
* SQEs of the VF that have not been dispatched yet are dropped at decode,
  so they reach neither the back end nor the mailbox, and free their
  tags. A command of the VF that passed decode before x + 2, a held Read
  included, can still be presented on ``be_cmd_valid`` after it, as late
  as the back end takes it, and then runs as an aborted command;
* commands of the VF already with the back end run on as aborted
  commands: their data move without host accesses, the H2D packet of a
  Write is cut short with ``h2d_tuser`` as for an abort, they get their
  back end done, and they end without a CQE. Every CQE the VF still has,
  parked ones on a CQ whose head the host withholds included, is
  discarded;
* firmware is asked to post every command of the VF that it holds: bit f
  of FW_FUNC_RST is set (:doc:`regmap`, section Functions), and must post
  every command of the VF it holds or receives while the VF's
  FW_FUNC_CTL_STATUS.RIP is set. Those posts are discarded.

From x + 3 on the units decide no host transaction of the VF. What they
decided before is presented and accepted as the host allows: an AR or AW
already presented stays until the host takes it, as AXI requires, and so
do the ones queued behind it in the register slices of the host port. The
data writes are decided a burst ahead of their address: up to eight bursts
of the VF wait in the AW queue of the data writes, and one more is closed
with the beats it holds at the stop, and their W beats may already have
left. These go out as the W channel allows. So a host that takes every
address at once sees no AR and no CQE or MSI-X write of the VF after
x + 6, and at most nine data write bursts of it, and a host that holds the
address channels back sees the queued ones later. Transactions that left
before the stop finish normally. The reset
then waits until the VF holds no tag, no SQE, list or first-line read of
it is in flight and no CQE or MSI-X write of it waits for its response.
Resets of several VFs run these waits at the same time, each on its own
VF, so a reset never waits on another function's CQ, doorbells or reset.
It can wait behind another function's host reads where the functions
share a stream in order: the H2D packets of Writes go to the back end in
dispatch order, and SQE fetch slots return in ring order. When the wait is
over, the VF's clear steps run, one VF at a time in turn, in seven cycles
each:

* every SQ and every CQ the VF owns is deleted (its admin pair too), and
  the counts, timers and pending bits of every vector it owns are
  cleared, with coalescing off;
* after an FLR or FW_FUNC_RESET, the mask bit of every vector it owns is
  also set in its MSI-X table;
* after an FLR, CC, AQA, ASQ and ACQ of the VF return to 0;
* after a FW_FUNC_RESET, ONLINE of the VF clears in its function table.

Then the reset ends: CSTS.RDY of the VF goes to 0, an FLR raises
``pcie_vf_flr_done`` and RIP clears. CFS of the VF clears at the end of a
reset with an FLR in it. A reset with a FW_FUNC_RESET and no FLR in it
that ends while the VF's CC.EN is 1 sets the VF's CFS, as the PF's
controller reset does for a VF whose CC.EN is 1. The first access after
the end is served as on an idle VF: a CC.EN rise in the cycle after RDY
fell enables the VF again, if it is online.

A cause that is taken for a VF whose reset runs is merged into that reset
if the reset has not yet reached its clear steps, and otherwise starts a
new reset of the VF when the current one has ended. An FLR merged into a
reset gets its done when the reset ends. The level cause is not taken
again while a reset of the VF runs. From x + 3 after an FLR's request
until its done falls, BAR0 writes to the VF are dropped and reads of its
registers return 0. A CC.EN rise of the VF while a reset of it runs is
kept, and acted on once the reset has ended, as a rise during the PF's
controller reset is. A FW_FUNC_RESET for function 0 or a function above
NUM_VF is rejected (FW_FUNC_REJECT). The PF's controller reset may overlap
the resets of VFs: each ends on its own conditions, and the PF's does not
touch the state of a VF's reset.

What the block keeps over a function reset: the function table entry
(except ONLINE after a FW_FUNC_RESET), the MSI-X table addresses and data,
the owner of every pair and vector, and, for a controller reset or
FW_FUNC_RESET, the VF's CC, AQA, ASQ and ACQ.

What is not yet built
~~~~~~~~~~~~~~~~~~~~~

Shutdown and queue deletion of one function are not yet built, and the
PF's controller reset still acts on the whole block. The block does the
following meanwhile, so that nothing is lost or corrupted.

* A VF's CC.SHN is stored in CC and does nothing else. SHST of the VF stays
  00b.
* The PF's controller reset is the sequence of the release and acts on the
  whole block: every command of every function is aborted, every pair and
  the holding lists are cleared, and at its end CSTS.RDY of every VF is
  cleared too. A VF whose CC.EN is 1 at that point also gets CFS, unless
  its enable rose during the drain and is still to be served.
* The PF's shutdown is the one of the release: it stops the I/O grants of
  every function, keeps every admin SQ served, and waits until every tag of
  every function is held by firmware.
* Queue deletion is the single deletion of the release (FW_QDEL_REQ with a
  global QID), for a pair of any function. Firmware must not delete a VF's
  admin pair.
* ``rst_n`` resets every function.

The function table entry of a VF can be rewritten once a reset of the VF
has ended with its CC.EN at 0, after ``rst_n`` or after a controller reset
of the PF.

Commands
--------

The block decodes only the fields it acts on and passes every SQE it does not
execute to the firmware mailbox unchanged, together with its tag, function,
global SQID and local SQID.

======================================================= =====================
SQE                                                     Goes to
======================================================= =====================
Read (02h), Write (01h) or Flush (00h) on an I/O queue,  back end
active NSID (Flush also FFFFFFFFh), length within MDTS,
PSDT 00b, 01b or 10b, FUSE 00b
every admin command, every other opcode, and any Read,   firmware mailbox
Write or Flush that fails one of the checks above
======================================================= =====================

Fields used: opcode, FUSE and PSDT (DW0), CID (DW0), NSID (DW1), DPTR
(DW6 to DW9), SLBA (DW10, DW11), NLB and FUA (DW12).

SQs are fetched in the order of the arbitration mechanism that CC.AMS
selects. With round robin the admin SQ goes first and the I/O SQs take turns.
With weighted round robin the admin SQ goes first, then the urgent class, and
the high, medium and low classes share what is left by their weights (FW_ARB,
0's based), counted in commands as in the Arbitration feature of the NVMe
base specification. A fetch reads at most 2^AB SQEs (8 at most) from one SQ,
and fewer where the class has fewer commands left in its round. While every
class has commands, the shares of the three classes are (HPW + 1), (MPW + 1)
and (LPW + 1) over their sum, to within one burst per round, however many
SQs each class has. A class with commands and credit left keeps its place in
the round while its SQs have fetches in flight, so the arbiter can leave a
cycle idle then. It leaves no cycle idle while a class with credit, or any
class at the start of a round, has an SQ that can be fetched, unless the
PF is near its TAG_QUOTA (Arbitration between functions). A class whose
SQs all have fetches in flight never holds up the turn of a VF. The first
fetch after an idle period is never held back by the weights.

Each CQE carries DW0 and DW1 (0 for commands the hardware executes, as posted
by firmware otherwise), the SQ head pointer, the SQID (the local QID of the
SQ in its function), the CID, the phase tag and the status field. The SQ
head pointer is the consumed head of the SQ: the index after the last SQE
the block has read from host memory and taken into a tag. The host may
reuse every slot before that index.

The status of a command is chosen in this order:

#. a transfer error found by the walker or a mover (below);
#. an abort: 07h Command Abort Requested (firmware abort) or 08h Command
   Aborted due to SQ Deletion;
#. the back end status, or the status posted by firmware.

================================================= ================= ======
Condition                                         Status (SCT 0)    Code
================================================= ================= ======
PRP1 not dword aligned, PRP list entry with a     PRP Offset        13h
nonzero offset                                    Invalid
SGL descriptor type or subtype not supported      SGL Descriptor    11h
                                                  Type Invalid
Segment or Last Segment descriptor where a data   Invalid SGL Last  0Dh
descriptor belongs, such as inside a Last Segment Segment
                                                  Descriptor
SGL segment length zero or not a multiple of 16,  Invalid Number of 0Eh
or segment address not qword aligned              SGL Descriptors
SGL shorter than the transfer                     Data SGL Length   0Fh
                                                  Invalid
SLVERR or DECERR on a list fetch, data read or    Data Transfer     04h
data write                                        Error
================================================= ================= ======

Every transfer error in the table above also posts an event with the tag,
SQID, CID and status, for the firmware's error log. Aborts post no event,
because firmware or the controller itself asked for them.

Data pointers
~~~~~~~~~~~~~

PRP transfers follow the NVMe base specification. PRP1 may carry a dword
aligned offset. PRP2 is the second page when the transfer ends within two
pages and a list pointer otherwise. The last entry of a full list page points
to the next list page when more entries remain. SGL transfers accept Data
Block and Bit Bucket descriptors with dword aligned addresses and lengths,
and Segment and Last Segment descriptors that point to qword aligned
segments, so a descriptor may straddle a 64-byte line or a host page. In a Read a Bit Bucket discards its bytes. In a Write
a Bit Bucket counts as length 0 and is skipped, as the NVMe base
specification gives for a source buffer. An SGL longer than the transfer is
cut at the transfer length.

The block may read an SGL ahead of its use, up to 18 lines of 64 bytes past
the descriptor that the transfer needs next, across Segment descriptors, and
also lines that hold only descriptors past the transfer length. An error on
such a read ends the command with 04h only when the transfer reaches that
line. The host must leave a command's list in place until its CQE. The block
presents no list read of a command on AR once its transfer has ended. A list
read presented before that stays on AR until the host accepts it, and the CQE
of the command follows the host's acceptance of every list read of the
command that is on AR. The data of such a read may still return after the
CQE. The bound of 8 cycles from the last data write response to the CQE
write address then counts from the later of that response and the cycle
after the acceptance. For
example, a Read whose last data write response comes at cycle 1,000, while a
list read of its SGL waits on AR until the host accepts it at cycle 1,500,
has its CQE write address on the host port by cycle 1,509.

A Read whose transfer ends in a Bit Bucket can have its last data write
response before the block has passed over the bucket's bytes. The block
handles the D2H stream in order, so it has passed over them by the Read's
pass point. This is the first cycle in which the block presents the address
of a data write of D2H data that the back end or firmware gave after the
Read's last D2H beat. If no such address comes within 400 cycles of that
beat, the pass point is the 400th cycle after it, provided that those cycles
were quiet. They are quiet when in none of them:

* a read or write address of any source (SQE fetch, list read, data read,
  data write, CQE or MSI-X) or a W beat was presented and not taken;
* a list read of any command was on the host port (from its AR to its last
  R beat);
* a firmware transfer of either direction was in progress (from its
  FW_XFER_START write until FW_XFER_STATUS counts it finished);
* 64 data writes were waiting for their responses.

Otherwise the Read has no bound until such an address comes. For such a
Read the bound of 8 cycles counts from the later of its last data write
response, if it has one, and the first cycle at or after its pass point in
which the host gives no data write response. For example, a Read whose data block is answered at
cycle 1,000 and whose bucket ends on D2H at cycle 980, where the address of
the next Read's data write comes at cycle 1,020 and data write responses
come in cycles 1,020 to 1,023, has its CQE write address on the host port by
cycle 1,032.

Completion queues
-----------------

The block writes CQEs and the host consumes them, as described in the
reference document "The NVMe completion queue and its Phase Tag". The block
keeps its own tail and phase for every CQ. The phase tag of every entry
written in one pass over the ring is the same, it starts at 1 after creation
and it inverts at each wrap. Only a CQ head doorbell frees slots. A CQ of N
entries holds at most N - 1 unconsumed entries. Entries left in host memory
from earlier passes are never taken for free space.

A CQE is written only after the write response of every data write of its
command has arrived, and an MSI-X message only after the response of the CQE
write that raised it. Completions for a full CQ wait in a holding queue, which
holds every tag, so the back end keeps running until the tags run out.
Draining a CQ depends only on the host's head doorbell and the host write
channel. The detailed rules are in :doc:`protocol`.

Interrupts
----------

Each CQ names an MSI-X vector and an interrupt enable. A CQE of a CQ with
interrupts enabled counts on its vector. With coalescing off (vector 0
always, other vectors by their configuration) every such CQE sends one
message. With coalescing on, a vector fires when its count passes the
threshold or its timer, started by the first uncounted CQE, expires. A vector
that is masked (its vector control mask bit, or the function mask or MSI-X
disabled for the function that owns the vector) sets its pending bit
instead, and clearing the mask sends the message and clears the bit.

A message tells the host to look at its CQs, so what counts is that a
message of the vector is written after the CQE. Events of one vector that
are waiting for the same message merge into it, so a burst of CQEs on one
vector may raise fewer messages than CQEs. A message is never issued for a
vector that has no CQE response, timer expiry or unmask behind it.

With coalescing off, the write address of a message issued after a CQE write
response appears on the host port within these bounds, counted from the
response:

======================================================= ==================
Traffic                                                 Bound (cycles)
======================================================= ==================
idle                                                    4
CQE responses of distinct vectors at most one per two   6
cycles
faster bursts over n distinct vectors                   2n + 9
======================================================= ==================

A message of the vector can still have its write address presented up to
two cycles after the handshake of the write that sets its mask, and none
later. A message stopped by the mask sets the pending bit instead. When the
mask clears, the table entry is read again and the message carries its
current address and data.

Controller reset, shutdown and queue deletion
---------------------------------------------

======================= ======================================================
Event                   Action
======================= ======================================================
CC.EN 0 to 1            the settings are checked (AQA sizes, ASQ and ACQ
                        4 KiB aligned, MPS 0, CSS 0, AMS 0 or 1, IOSQES 6,
                        IOCQES 4), the admin pair is loaded and CSTS.RDY set;
                        a bad setting sets CSTS.CFS and leaves RDY at 0
CC.EN 1 to 0            fetching stops, every tag is aborted, completions
                        are discarded, every host transaction drains, every
                        back end done and firmware release is awaited, the
                        queues, holding lists and vector state are cleared,
                        then RDY goes to 0
CC.SHN written          SHST goes to 01b, I/O fetches stop, the block waits
                        until every tag still in use is held by firmware,
                        no host transaction is outstanding and firmware has
                        acknowledged, then SHST goes to 10b
Delete I/O SQ           fetching of the SQ stops, its tags (including SQEs
                        already fetched) end with 08h, except completions
                        already parked on a full CQ, which keep their
                        status, the block waits for its count to reach 0
                        and reports done to firmware
Delete I/O CQ           the block waits for no parked tag and no CQE write
                        on the CQ, clears it and reports done to firmware
======================= ======================================================

AQA, ASQ, ACQ, the MSI-X table, the owner of every vector and the firmware
configuration (the function table included) survive the controller reset. A pending Asynchronous Event Request held by firmware does
not hold up shutdown; firmware releases it at the controller reset. A
deletion done is reported in a sticky status register that firmware clears,
never only as an event, because events may be dropped when the event queue
is full.

Requests that meet
------------------

Where two requests can meet on one address or resource, the outcome is
fixed as below, or the order is stated to be free.

=========================================== =================================
Meeting                                     Outcome
=========================================== =================================
a doorbell and an engine on one queue in    both see the newest value; a
one cycle                                   context read returns every write
                                            committed up to its own cycle
two doorbells to one queue in back-to-back  the second is checked against
cycles                                      the value the first committed
two completions on one CQ                   they take consecutive slots in
                                            the order they enter the
                                            completion pipeline; the order
                                            between different commands is
                                            free
a head doorbell and a park decision on the  the decision uses the head
same CQ in one cycle                        including that doorbell, so the
                                            completion posts; no completion
                                            is left parked on a CQ with room
a replay and a fresh completion on one CQ   the parked completion posts
                                            first; a fresh completion never
                                            overtakes a parked one
a firmware post and its own transfer        the CQE waits until the transfer
                                            has finished; firmware must start
                                            every transfer of a command
                                            before it posts the command
an abort and a back end done on one tag     the done is taken; once the tag
                                            is marked, the abort status wins
                                            over the back end status
a firmware abort request and an SQE of its  the command is aborted only if
SQ (and CID) taken into a tag               its SQE was taken into a tag
                                            before the cycle the request is
                                            taken; a command taken in that
                                            cycle or later, including one
                                            that reuses the CID of an
                                            aborted or completed command,
                                            ends with its own status. At the
                                            ports: a command whose SQE read
                                            is issued after FW_ABORT_STATUS
                                            has read BUSY 0 is never aborted
                                            by that request
an abort or SQ deletion and the completion  a command whose completion is
of a command it names                       decided before the scan marks
                                            its tag ends with its own
                                            status, any other with 07h or
                                            08h
a ready held Read and another command at    the other command goes first,
the back end command port                   and the held Read goes once it
                                            has lost one turn, so neither
                                            waits for more than one command
                                            of the other kind
a doorbell while CSTS.RDY is 0              dropped, with an invalid
                                            doorbell register event
CC.EN written to 1 during the drain of a    takes effect when the drain has
controller reset                            finished
a read of a doorbell                        returns 0
an MSI-X table write and a message of the   the message uses the old or the
same vector in one cycle                    new entry; the order is free
a transfer into the firmware buffer and a   the transfer's write goes first;
firmware access to the same word            the data the firmware reads is
                                            defined only after the transfer
                                            has reported done
doorbells of two functions that map to one  each is checked against the
global pair in consecutive cycles           owner, so only the owner's can
                                            commit; the other is dropped
                                            with EV_DB_REG
a doorbell of f in flight while QBASE,      cannot meet: these entries are
QCOUNT or ONLINE of f is written            taken only while f is disabled,
                                            and a doorbell of a disabled f
                                            is dropped; a write while f is
                                            enabled is dropped and flagged
                                            in FW_FUNC_REJECT
a doorbell of f and a write of f's          the order is free, neither
TAG_QUOTA or NS_ATTACH                      changes the other's outcome
NS_ATTACH of f written while an SQE of f    the SQE is decoded with the old
is in decode                                value if its decode is no later
                                            than the cycle after the write
                                            fires, with the new one from the
                                            second cycle after; either way
                                            the barrier waits for its tag
a second NS_ATTACH or TAG_QUOTA write of f  the barrier bit stays clear and
while its barrier bit is clear              sets once every SQE and tag held
                                            at the second write is freed
TAG_QUOTA of f reached while fetches of f   the fetches in flight were
are in flight                               counted when they were sized and
                                            complete; f gets no further
                                            fetch until tags free
TAG_QUOTA of f written below the tags f     nothing is aborted; f gets no
holds                                       grant until it holds fewer than
                                            the new quota
a VBASE or VCOUNT write that moves a        the vector is masked, its pending
vector while its message is pending         bit cleared and its coalescing
                                            and timer turned off in the
                                            cycle after the write; the
                                            pending message is never sent
a VBASE or VCOUNT write that moves a        a message already taken by the
vector while its message is in the host     write path leaves with the old
write path                                  owner's function, address and
                                            data; the message answers a CQE
                                            or timer of the old owner, so
                                            that is the right Requester ID.
                                            A vector bound to an existing
                                            CQ cannot move, so such a
                                            message can come only from a CQ
                                            deleted just before or from the
                                            vector's timer
a VBASE or VCOUNT write that would move a   the write is rejected and
vector bound to an existing CQ              flagged in FW_FUNC_REJECT
a NS_ATTACH or TAG_QUOTA write of f and a   the fetch gets the new epoch
fetch of f in one cycle                     and does not hold the barrier;
                                            a tag freed or sent to the
                                            mailbox in that cycle leaves the
                                            old count
a VF's CC.EN rising during the PF's         the enable is held and served
controller reset drain                      after the drain has ended
a VF's CC.EN rising while its RDY is 1      stored only; nothing is loaded
and no reset of it runs
a VF's CC.EN rising while a reset of it     the enable is held and served
runs                                        after the reset has ended
a second reset cause of a VF during its     merged before the clear steps,
reset                                       else a new reset after the end
an MSI-X table or PBA access of f to a      reads return 0 and writes are
vector that f does not own                  dropped
``pcie_msix_func_mask`` or                  as for a vector mask, acting
``pcie_msix_enable`` of f and a message of  from the second cycle after the
a vector that f owns                        change at the port
the admin pair load of a VF enable and a    the two writes of the load go
firmware queue creation in one cycle        first; the creation waits until
                                            they are done, two cycles at
                                            most
a BAR0 access to a function above NUM_VF    reads return 0, writes are
                                            dropped, no event
=========================================== =================================
