Nanded-NVMe microarchitecture
=============================

Nanded-NVMe is built from eleven units, the two host bus multiplexers and a
reset synchronizer, all on the one clock ``clk`` and wired together in
``rtl/top/nd_top.v``. A command passes the units in a fixed order. nd_regs
checks a doorbell and commits it to nd_qctx, nd_sqarb picks an SQ that has
work, nd_sqfetch reads a burst of SQEs into its fetch buffer, and nd_tags
gives each SQE a tag, decodes it and dispatches it to the back end or to the
firmware mailbox. The data of a Write is read from host memory by nd_rdma and
the data of a Read is written by nd_wdma, and both movers get their host
addresses from the pointer walker nd_ptrwalk. When every event a command waits
for has arrived, nd_tags hands its completion record to nd_cq, which writes
the CQE or parks the tag until the CQ has room, and nd_irq sends the MSI-X
message once the CQE write has its response. nd_ctl runs enable, controller
reset, shutdown and queue deletion.

=========== ===================================== ==============================
Unit        Job                                   Main storage
=========== ===================================== ==============================
nd_regs     BAR0 and firmware registers, doorbell MSI-X table, mailbox, data
            check, MSI-X table, firmware mailbox, buffer, event queue
            transfers and events
nd_qctx     context of every SQ and CQ            static fields in RAM, pointers
                                                  in flops
nd_sqarb    one SQ grant per cycle, credits       candidates, credit counters
nd_sqfetch  SQE bursts, in-order retire           16 x 512 B fetch buffer
nd_tags     tags, decode, dispatch, join, aborts  command table, join vectors
nd_ptrwalk  PRP and SGL walk, list prefetch       walk state and two list lines
                                                  per tag, prefetch pool
nd_rdma     host-to-device data                   job queue, reorder buffer
nd_wdma     device-to-host data                   beat queue, burst buffer,
                                                  write tracker
nd_cq       CQE posting, holding lists, drain     link RAM, outstanding writes
nd_irq      coalescing, MSI-X writes, pending     per-vector counts and timers
nd_ctl      CSTS, enable, drain, shutdown,        two state machines, per-VF
            queue deletion, VF enable and         reset vectors
            function reset
=========== ===================================== ==============================

Control state is reset and RAM contents are not. At the end of a controller
reset ``ctl_clear`` puts the control state of every unit back to its reset
value, except AQA, ASQ, ACQ, the MSI-X table, the vector owners and the
firmware configuration.
Wherever two requests can meet on one resource the RTL fixes the winner, and
:doc:`interface` lists the outcomes seen at the ports.

Functions
---------

With SR-IOV the block is one physical function (PF, function 0) and NUM_VF
virtual functions, each an NVMe controller with the registers, doorbells,
admin pair and MSI-X table of its own (:doc:`interface`, section
Functions). The units stay shared. We give every queue pair, vector and tag
an owner function, carry it with every job, and put it on ``host_aruser``
or ``host_awuser`` of every host transaction. Function numbers are
``FUNC_W`` = 6 bits wide everywhere. A VF's admin pair is an ordinary global
I/O pair with the admin class, so the queue tables keep their size.

Firmware assigns the pairs and vectors through the function table in
nd_regs. The table is bookkeeping only. A doorbell commits only to a pair
whose recorded owner is the writing function, and the MSI-X table and PBA of
a function show only vectors it owns, so a wrong range can misroute no host
access between functions.

The state added for functions is listed below with its size at the default
build (NUM_IOQ = 128, NUM_TAGS = 1,024, NUM_VF = 32).

=========================== =========== ===================================
State                       Unit        Held in, default size
=========================== =========== ===================================
CC, CSTS of every function  nd_regs     flops, 33 x 25
AQA, ASQ, ACQ of every VF   nd_regs     RAM, 32 x 152 (the PF's stay in
                                        flops)
function table              nd_regs     flops, 33 x 76
vector owner                nd_regs     flops, 129 x 6
owner, local QID of a pair  nd_qctx     RAMs: +12 bits in the doorbell
                                        check RAM, +14 in the SQ static
                                        RAM, +6 in the CQ static RAM
owner, admin class of SQs   nd_qctx     flops, 129 x 7, read by nd_sqarb
bound bit of a vector       nd_qctx     flops, 129 x 1, read by nd_regs
served, debt and ahead bits nd_sqarb    flops, 129 x 3
tag counts per function     nd_tags     flops, 33 x 35 (count, count held
                                        by firmware, count of the old
                                        epoch, epoch, rearm)
function, epoch of a tag    nd_tags     +8 bits in the queue table (with
                                        the mailbox bit)
function, local SQID        nd_tags     +14 bits in the record table
function of a held Read     nd_tags     +6 bits in the held command RAM
function of a walk          nd_ptrwalk  +6 bits in the walk state RAM
                                        and in the first-line table
function of a job           nd_rdma     +6 bits in the job queue RAM
                                        (1,028 entries)
owner of a CQE write        nd_cq       +6 bits in each stage and in the
                                        outstanding FIFO, 64 x 6
function of a message,      nd_irq      +7 bits in the message queue, +6
generation of a vector                  in the tracker (64 x 6), flops
                                        129 x 2
=========================== =========== ===================================

The parameters and widths are given in `Parameters`_ under Unit
interfaces, and the signals added between the units in `Function signals`_ there.
The new register offsets are in ``nd_regmap.vh``.

A VF is reset on its own (CC.EN cleared, FLR, FW_FUNC_RESET) as
`Function reset`_ under Control gives. Shutdown and queue deletion of a
single function are not built yet: the PF keeps the controller reset,
shutdown and deletion of the release, which act on the whole block, and
the VF cases are handled as :doc:`interface` lists (section Functions, What
is not yet built).

Registers and doorbells
-----------------------

nd_regs serves both AXI4-Lite slaves, whose maps are in :doc:`regmap`. On each
slave AW and W have a holding register of their own, so both are ready outside
reset whatever the other channel does. On BAR0 a write fires as soon as both
halves are present and the B register is free, so the host can ring a doorbell
every cycle as long as it takes the B responses.

The firmware slave keeps its write ports away from the registers behind the
decode. A write fires only from registered state, so AW and W each get a
two-entry skid: the head entry feeds the decode and the second entry catches
the write that arrives while the head waits. The ready outputs are high while
the second entry is empty. The B channel counts up to two responses and a
write fires while fewer than two are held, without looking at BREADY. A write
accepted in one cycle therefore fires in the next, and back-to-back writes go
at one per cycle as long as the master takes the B responses (32 writes take
35 cycles, measured by ``make top-fw_write_rate``). A write stalled behind a
completion post, a busy transfer start or the buffer port fills the second
entry and then drops the ready outputs. Reads run one at a time.

A doorbell passes two stages in ``nd_regs_db``.

===== ======================================================================
Stage Work
===== ======================================================================
L     register the decoded doorbell and look the queue up in nd_qctx with
      its value
C     nd_qctx answers whether the queue exists and whether the value fits
      its size and posted range, and the doorbell commits to nd_qctx or is
      dropped with an event
===== ======================================================================

A doorbell is dropped with EV_DB_REG while CSTS.RDY is 0 or when the queue
does not exist, and with EV_DB_VALUE when the value is above the size or a CQ
head lies outside the posted range, which runs from the current head to the
tail along the ring. The value compares are made in nd_qctx on its registered
answer, so nd_regs only combines one bit with its own checks before the
commit leaves it. The commit of one doorbell falls in the lookup cycle of
the next, and nd_qctx includes same-cycle writes in its answer, so two
doorbells to one queue in consecutive cycles see each other.

The MSI-X table keeps the address and data dwords of each vector in one RAM
and the mask bits in flops. nd_irq needs every mask at once, and vector
control reads then need no RAM slot. nd_irq owns the table read port whenever
it asks, and BAR0 reads take the cycles it leaves free.

On the firmware side nd_regs holds the mailbox (a RAM FIFO of 32 SQEs with
their tag and SQID), the completion post into nd_tags, the event queue (32
events in flops, registered on arrival, then up to five sources packed in a
fixed order per cycle, a sticky overflow bit), queue creation, deletion and abort requests, the
configuration registers, and the transfer engine with its 4 KiB data buffer. A
transfer loads the walker through ``regs_pwl`` and then either queues an H2D
job for nd_rdma or streams the buffer to nd_wdma as one packet. nd_rdma owns
the buffer write port and the stream owns its read port whenever they need
them, and firmware dword accesses take the cycles left over. The firmware
slave sits in ``nd_regs_fw`` and its control, status and configuration
registers with their read-back in ``nd_regs_fw_file``.

Every BAR0 access carries its function in the AW or AR holding register.
CC and CSTS of every function sit in flops, because nd_ctl and the doorbell
check watch EN, SHN and RDY of all of them at once. AQA, ASQ and ACQ of the
PF stay in flops for ``ctl_load_admin``, and those of the VFs sit in a small
RAM that BAR0 reads and the VF enable of nd_ctl share. A VF's CAP differs
from the PF's only in AMS. The function table (QBASE, QCOUNT, VBASE, VCOUNT,
TAG_QUOTA, NS_ATTACH, ONLINE) is in flops in ``nd_regs_fw_file``, because
the doorbell path, nd_tags and nd_sqfetch select from it by function in one
cycle. A write of QBASE, QCOUNT, VBASE, VCOUNT or ONLINE is taken only while
CC.EN and CSTS.RDY of the function are 0 and no controller reset is running,
and otherwise sets the reject flag. For a VF, QBASE = 0 and VBASE = 0 are
rejected too, so no VF can reach the PF's admin pair or vector 0. NS_ATTACH
and TAG_QUOTA writes are always taken and pulse ``regs_func_barrier_valid``
with the function to nd_tags.

The doorbell keeps its three cycles. In the handshake cycle nd_regs selects
the writing function's QBASE, QCOUNT and RDY from the table by the
registered function and registers them with the doorbell. In L it forms the
global QID as QBASE + y, an 8-bit add ahead of the lookup address, and
checks y against QCOUNT and the global QID against NUM_IOQ. In C nd_qctx
answers ``qctx_db_exists`` only if the pair's owner, read with its size,
equals the function, a 6-bit compare made on its registered answer beside
the value compares. So the path from the answer to the commit stays one gate
deep. A dropped doorbell's event carries the function in bits 15:10 and the
local QID y in bits 7:0.

An MSI-X table or PBA access of function f adds VBASE to the entry number
and checks the owner of the global vector in a cycle of its own before the
RAM or PBA read, so these reads return four cycles after AR. The PBA read
selects 32 pending bits from VBASE + 32k and clears those f does not own.
The owner of every vector is kept in flops. A VBASE or VCOUNT write is
registered, and in the next cycle every vector compares itself with the old
and new range of the function. If any vector whose owner would change has
its bound bit set (``qctx_vec_bound``, a CQ is created on it), the write is
rejected in that cycle and nothing changes. Otherwise each vector whose
owner changes gets the new
owner, its mask flop set, and a clear pulse to nd_irq (``regs_vec_clear``),
held two cycles, that clears its pending bit, count and timer and turns its
coalescing off. Per vector nd_regs also registers the function term of the
mask, ``!pcie_msix_enable[owner] || pcie_msix_func_mask[owner]``, from
registered port bits, and ORs it with the vector control mask, which keeps
its release timing.

The mailbox entry gains the function and local SQID (14 bits), and every
event source adds its function into bits 15:10.

A few timing details of nd_regs follow from where the state sits. A PF
doorbell still checks the live CSTS.RDY in C, as before, and only a VF's RDY
is the copy taken at the handshake, so the PF drops and commits exactly as a
block without functions. A BAR0 read of a VF's AQA, ASQ or ACQ goes through
the RAM and returns three cycles after AR, later while nd_ctl reads the RAM.
A dword of that RAM that was never written reads 0, because a flop per dword
and VF records the first write, which then also clears the bytes its strobes
skip. An MSI-X table write takes one cycle for the owner check before it
reaches the RAM or the mask flop, and every read in the MSI-X and PBA
windows, vector control included, returns four cycles after AR. The mask
flop of a moved vector is set at the same edge as its new owner, so it is
set in both cycles of the clear pulse. A firmware transfer asks nd_tags for
the function of its tag in state FUNC and takes ``tags_xfer_func_valid`` in
the cycle of the handshake or any later one. A TAG_QUOTA or NS_ATTACH write
holds the function's barrier bit low in the cycle the write fires and the
two after it, and FW_IRQ_STATUS and FW_IRQ_ENABLE are 9 bits wide (FRST in
bit 8 is the OR of FW_FUNC_RST, not a flop of its own).

The function table and the vector owners sit in ``nd_regs_func`` and the VF
admin registers in ``nd_regs_vfcfg``.

For the function reset of a VF, nd_regs does the following. Bit 0 of
``ctl_func_stop``, ``ctl_func_flr`` and ``ctl_func_rip`` is ignored, so the
PF is never stopped and a build with NUM_VF = 0 behaves as before whatever
these inputs hold.

* A doorbell takes the stop bit of its function in the handshake cycle,
  next to RDY, and ORs in the stop bit of the lookup cycle on its way into
  C. A doorbell whose function was stopped in either cycle is dropped in C
  without a commit or an event. The commit still comes in C, so the
  doorbell keeps its three cycles, and a doorbell checked in the cycle the
  stop rises commits, one cycle before nothing of the VF may leave.
* The function term of each vector mask ORs in the stop bit of the owner.
  ``ctl_func_stop`` leaves a flop of nd_ctl, so it skips the register that
  the PCIe port bits go through, and ``regs_msix_mask`` is set in the cycle
  after the stop rises and clears in the cycle after it falls. Vector
  Control reads still show the table's own mask bit.
* A FW_FUNC_RESET write with a function from 1 to NUM_VF gives a
  ``regs_func_rst_valid`` pulse in the cycle after it fires. Any other
  function sets the reject flag with that function and offset 0x28.
* FW_FUNC_RST is NUM_FUNC flops in ``nd_regs_func``. A bit of
  ``ctl_func_rst_take`` sets its flop at the next edge, and a W1C write of
  FW_FUNC_RST_LO or FW_FUNC_RST_HI clears the bits written as 1 except those
  set in the same cycle. FRST in FW_IRQ_STATUS is the OR of the flops, and
  ``fw_irq`` follows it one cycle later, as for every cause. RIP in
  FW_FUNC_CTL_STATUS is ``ctl_func_rip`` of the selected function.
* The BAR0 slave registers ``ctl_func_flr``. A write fires as before, with
  its B response, but acts on nothing while the FLR bit of its function is
  high in both the flop and the input, which is from the cycle after the
  rise until the fall. A read whose data is formed in such a cycle returns
  0.
* In the clear step (``ctl_func_clear_valid`` in c1) every vector whose
  owner is the function is compared in c1 and joins the vector-clear path
  of an owner change, so ``regs_vec_clear`` is high in c2 and c3. With
  ``flr`` the mask flops of those vectors are set at the same edge as the
  clear starts. With ``offline`` ONLINE of the function clears at that edge,
  over a firmware write in the same cycle. With ``regs`` CC of the function
  clears at that edge, over a BAR0 write, and the written flags of its five
  dwords in ``nd_regs_vfcfg`` clear too. A dword whose flag is clear reads
  0 and its next write clears the bytes its strobes skip, exactly as after
  ``rst_n``, so AQA, ASQ and ACQ are 0 from c2 without a RAM write, and
  neither nd_ctl nor BAR0 waits for the RAM port. A clear of function 0 or
  a function above NUM_VF does nothing.

Queue context
-------------

nd_qctx keeps the admin pair in flops, loaded from AQA, ASQ and ACQ by
``ctl_load_admin``, so the I/O tables are exactly NUM_IOQ deep. Static fields
are written only at creation. Each client that reads them has a RAM of its
own, so a doorbell check never delays a CQ lookup. The dynamic pointers have
one writer each and live in flop arrays (``nd_qctx_ptrs``).

======================== ================================ ==================
Field                    Held in                          Written by
======================== ================================ ==================
SQ and CQ size           RAM of the doorbell check        creation
SQ base, size, CQID      RAM of nd_sqfetch                creation
CQ base, size, vector,   RAM of nd_cq                     creation
IEN
SQ class                 flops                            creation
SQ and CQ owner          flops                            creation
valid bits               flops                            creation, deletion,
                                                          function clear,
                                                          controller reset
SQ tail                  flops                            doorbell
SQ fetch head            flops                            nd_sqfetch
SQ consumed head         flops                            nd_sqfetch
CQ head                  flops                            doorbell
CQ tail and phase        flops                            nd_cq
======================== ================================ ==================

Every read port registers its entry with the writes of the request cycle
already applied. A RAM returns old data on a same-address write, so a read of
the admin pair or of a queue created in the same cycle is answered from an
override register instead. A creation request from nd_regs is registered
before it is applied, because its queue ID decodes into every pointer entry
and read port, so the queue exists one cycle after ``regs_qc_valid``. Firmware
reports the creation to the host only after that. The SQ work vector is registered from the
next-state tail and fetch head of every valid SQ. A creation wins over a
same-cycle pointer write or disable of the same queue, and ``ctl_clear`` wins
over everything.

Each pair also records its owner function and local QID. The admin pair 0
is the PF's, with local QID 0, as constants. For the I/O pairs the owner of
the SQ and of the CQ is added to the doorbell check RAM, the owner and local
QID to the SQ static RAM that nd_sqfetch reads, and the owner to the CQ
static RAM that nd_cq reads. The owner and an admin-class bit of every SQ
are also kept in flops beside the class, for nd_sqarb. A firmware creation
takes them from FW_QC_OWNER, and for the PF the local QID is the global one,
whatever FW_QC_OWNER holds, which nd_qctx applies itself.

Every vector has a bound bit in flops. A CQ creation sets the bit of its
vector, and the deletion of a CQ that exists clears the bit of the vector
recorded at its creation, which nd_qctx keeps per CQ in flops (128 x 8).
``ctl_clear`` clears them all, and the PF's admin load sets the bit of
vector 0. nd_regs
uses the bits to refuse a range write that would move a vector from under a
live CQ. NVMe lets two CQs share a vector, and then the first deletion
clears the bit although the other CQ still uses the vector. We accept that,
because the bits only back up firmware's own range rule.

The owner of every CQ is also kept in flops, written when the CQ is
created, so a CQ created without its SQ has an owner of its own. They leave
the unit as ``qctx_cq_owner_vec`` for nd_cq and nd_ctl. The clear step of a
function reset (``ctl_func_clear_valid`` with ``ctl_func_clear_func``)
compares the owner flops of every SQ and every CQ with the function, and
each one that matches is disabled at the next edge, as a deletion disables
it, with a creation of the same cycle winning as it does over a deletion.
So a pair exists no longer from the cycle after the pulse (c2). The clear
also unbinds the vectors of the function's CQs. Rather than compare the
vector of every CQ with every vector, each vector keeps in flops the owner
of the CQ that set its bound bit last, and the clear step clears every bound
bit whose owner is the function. A CQ of another function on the same
vector (which firmware's range rule does not allow) would lose its bound bit
too, as with two CQs on one vector at a deletion. The ``flr``, ``regs``
and ``offline`` flags of the clear are used only by nd_regs.

A VF's admin pair is loaded by nd_ctl with one pulse,
``ctl_vf_load_valid``, carrying the function, QBASE, VBASE, AQA, ASQ and
ACQ. nd_qctx registers it and writes the SQ in the next cycle and the CQ in
the cycle after, at global pair QBASE with the admin-class bit set, owner f
and local QID 0, the SQ bound to the CQ of the same pair and the CQ to
vector VBASE with IEN set. The SQ takes QPRIO urgent beside its admin bit,
as the PF's admin SQ does. The two writes win over firmware creations,
which wait oldest first in a hold of two entries in ``nd_qctx_create``. Two
entries cover a creation in every cycle around one load, and the hold drains
in any cycle without a load write, because nd_ctl loads the next VF at the
earliest four cycles later. A bound checker assertion watches for an
overflow. The SQ exists from the cycle after its write and the CQ likewise,
so the pair exists three cycles after the pulse.

Arbitration and credits
-----------------------

nd_sqarb registers the work vector from nd_qctx and then has two stages, and
makes one decision per cycle. Stage 1 removes the queues that have a grant in
flight from the registered work vector and registers one candidate per group
with a round-robin pick from the group's pointer. The
groups are the admin SQ and either all I/O SQs together (CC.AMS = 0) or the
urgent, high, medium and low classes (CC.AMS = 1). Stage 1 also finds the
candidate that follows the one being granted, so a group can win every cycle.
Stage 2 takes admin first, then urgent, then the weighted round robin over
high, medium and low, checks the credits of the winner's class and registers
the grant. ``ctl_stop_all`` holds back every grant and ``ctl_stop_io`` every
grant but admin. The stops and ``sqarb_gnt_ready`` arrive late in the cycle,
so the pick is formed without them and they only decide whether the grant
register, the candidates, the pointers and the credit counters take it. The burst granted is 2^AB SQEs (8 for AB = 3 or
more), cut to the tags the class may take.

The weighted round robin counts commands, as the Arbitration feature of the
NVMe base specification does. Each of the high, medium and low classes has a
credit counter of 11 bits (weights up to 255 give up to 512). A grant debits
the burst granted in the cycle of the grant, and ``sqfetch_done`` returns the
SQEs that the fetch did not read (``sqfetch_done_unused``), so in the end a
class pays exactly the SQEs fetched for it. The burst of a weighted class is
cut to its credit as well as to 2^AB and to the tag credit, so a credit never
goes below zero, and a class may be granted while its credit is above zero.
Refunds are always taken, also while a stop holds the grants back.

The turn stays with the class of the last grant while that class has a
candidate and credit, and otherwise passes to the next class in the order
high, medium, low that has both. A class that has commands (an SQ of the
class with entries not yet fetched, whether or not its fetch is in flight)
and credit keeps its place in the round. While all its SQs have a fetch in
flight, or the class waits in its turns (below), the other classes with
credit go ahead, but a class without credit
waits, and the arbiter leaves the cycle idle if no class with credit has a
candidate. A new round starts in a cycle in which some class has a candidate
and no class with commands has credit. Each class then adds weight + 1 (the
weights are 0's based) to its credit, and the grant of that same cycle is
decided on the new credits, so a round start costs no cycle. Every update of a
credit, round add and refund alike, is capped at 2 x (weight + 1), so a class
that was in flight when a round ended keeps what it did not use for one more
round at most. A class that has no work and no grant in flight is held at
weight + 1, which is also its value after reset and after ``ctl_clear``, so an
idle class never banks credit and the first grant after an idle period is
never held back. A change of FW_ARB takes effect in the next cycle, and a
credit above the new cap is cut at its next update.

In the RTL weight + 1 of each class is registered beside its credit, and AB
is registered as the burst limit. Every credit is written in every cycle, so
a credit above a new cap is cut one cycle after the new weight is registered.
Within a cycle the round add and the refund come first and the debit of a
grant last, and the sum is capped. A done is registered before its refund is
added, so the refund reaches the credit a cycle after ``sqfetch_done``, which
is still ahead of the next candidate of that SQ. A class counts as idle when
its work, taken from the work input and delayed to line up with the
candidates, is clear and none of its SQs was masked in the cycle before. The
commands of a class are the same work bits (``wrr_work_q``), so a class
keeps the round open from the cycle its work shows to the cycle its last
fetch head does. The PF's weighted mechanism can be granted when a class
with a candidate has credit, or when some class has a candidate and no
class with commands has credit, and only then does it count as having a
candidate in the turns between functions.

As an example take AB = 0, HPW = 7, MPW = 3 and LPW = 1, with enough SQs in
every class that each class has a candidate in every cycle. Each round then
grants 8, 4 and 2 commands, and the shares are 8/14, 4/14 and 2/14. With AB = 3
and weights of 0 every grant is one SQE, so a round is three grants. With a
high SQ that the host rings one entry at a time, a grant reads one SQE and
returns the rest, so the high class pays one command per grant and the low
class takes every cycle that high cannot use. With a single SQ per class
the shares are still 8/14, 4/14 and 2/14. The SQ of each class is masked
for about eight cycles after its grant, medium and low use their credit
while high waits, and then the arbiter waits for the high SQ until high has
used its 8, so a round takes about 64 cycles for 14 commands
(``make unit-sqarb`` checks the shares within 5%).

A work-vector change reaches the grant register in 3 cycles: the work
register, stage 1 and stage 2. The queue stays masked from the grant until
``sqfetch_done`` names it, which keeps one SQ from getting two fetch decisions
computed from one head. The mask clears one cycle after the new fetch head
reaches nd_qctx, which is the cycle in which the work register shows it.
nd_sqarb registers CC.AMS and the group membership of every SQ, so a change
takes effect one cycle later. They change only while the controller is
disabled or the queue is empty, and the register takes them off the candidate
search.

The round-robin pick (``nd_sqarb_pick``) takes the pointer as a mask of the
queues at or above it and returns, besides the winner, the mask of the queues
above the winner, where an incremented index and a compare per queue would
come first. The search runs in two levels. The queues form groups of eight
(17 groups for 129 queues), and a prefix OR over the group terms finds the
first group with a request, which gives the upper index bits. Inside every
group a three-level prefix OR finds the first request at the same time, and
the winning group selects its lower index bits. The mask above the winner is
the group prefix ORed with the prefix inside the group. For example, with
requests at queues 13 and 40 and the pointer at 20, group 5 wins and the
index is 5 x 8 + 0. The winner's one-hot is the edge of its mask. After a grant the group's
pointer becomes the winner's mask, and the next pick of that group starts
from it.

The arbiter also shows what is on its way to a fetch. ``sqarb_sq_busy[q]`` is
set while SQ q has its work bit registered, is a candidate or has a grant in
flight (from the grant to ``sqfetch_done``), and ``sqarb_gnt_busy`` tells
whether any admin or any I/O grant is in flight. nd_ctl ends its drains on
these.

Two credits gate the grant, tags and fetch slots. Admin and urgent each have a
reserve of their own, ``max(1, NUM_TAGS / 128)`` tags and one fetch slot, and
every class draws on the shared pool first. A class may take tags (or fetch
slots) only if the free count minus what is left of each other class's reserve
is above zero. In round-robin mode nothing is granted as urgent, so the urgent
reserve is open to every I/O queue. The counters take a grant's whole burst
and one slot at the grant, and get them back from the refund of SQEs that were
not fetched (``sqfetch_rfd``), from every tag free and from every slot
release.

Stage 2 reads the three credit checks (admin, urgent, normal) from flops
(``credit_q``). Each cycle we form them from the counts of the next cycle
four times, for no grant and for a grant of each class, and the grant of
the cycle only selects one set. The decision therefore starts from a
register instead of the reserve and availability arithmetic, and the
flags are exact in every cycle. The burst sizes are still formed from the
counters, beside the decision.

As an example take 1,024 tags (a reserve of 8) with 12 tags free, admin
holding 3 tags and urgent holding none. What is left of the reserves is 5 for
admin and 8 for urgent.

===================== ================ =========================
Class                 Free minus       Outcome
                      reserves left
===================== ================ =========================
normal, weighted      12 - 5 - 8 = -1  waits
urgent                12 - 5 = 7       burst of up to 7
admin                 12 - 8 = 4       burst of up to 4
normal, round robin   12 - 5 = 7       burst of up to 7
===================== ================ =========================

With functions the groups of stage 1 become the admin group (pair 0 and
every SQ with the admin-class bit), the PF's groups (plain round robin, or
urgent, high, medium and low, restricted to I/O SQs owned by the PF), the VF
group of every other I/O SQ, and the fallback, which holds the same SQs as
the VF group. Membership comes from the owner and admin flops of nd_qctx and
is registered as today. The admin group has a hold and a next search like the
other groups, so the admin SQs of all functions take turns. Stage 2 takes, in
order: the admin candidate, unless the admin group was granted in the cycle
before and the PF's urgent group can be granted; the PF's urgent candidate;
and then the I/O turn of a function. Every SQ with the admin bit is granted
with class ``CRD_ADMIN``, which nd_tags uses to decode its SQEs as admin
commands, and ``sqarb_gnt_busy`` counts such a grant as an admin grant.

An admin grant made while ``ctl_stop_io`` is high does not hold back the
admin grant after it, because the urgent SQ cannot go then. The stop arrives
too late to enter the pick, so in the one cycle in which it rises an admin
SQ that yields to a waiting urgent SQ loses that cycle. Besides the
weighted wait above, only a VF candidate that is held back near the quota
and a group that waits in its turns (both below) can leave a cycle idle
while a grantable SQ has work.

The turn between functions is kept as a served mask. ``pf_served_q`` is one
flop, and every SQ has a served bit and a debt bit. The VF group's hold and
next searches run on its eligible SQs with the served bits removed. The
fallback search runs without them and also leaves out the current VF
candidate, so a fallback granted in the cycle after a VF grant is never the
SQ just granted. Stage 2 gives the I/O turn to the PF's mechanism if
``pf_served_q`` is clear and the PF has a candidate, otherwise to the VF
candidate. When neither exists, a round ends: stage 2 grants the PF if it
has a candidate and the fallback otherwise, the served bits are loaded from
the debt bits with the granted function's set, ``pf_served_q`` is set only
if the PF was granted, and the debt bits are cleared. Each VF grant sets the
served bit of every SQ whose owner equals the granted SQ's owner. The owner
is read from the registered candidate by an AND-OR over its one-hot and
compared with the 129 owners beside the grant decision, off the path to the
grant register.

The served bits reach the search one cycle after the grant, so the
candidate registered in the grant cycle may be of the same function. Stage
2 takes it, so no cycle is lost, and because its served bit is already set
the grant sets the function's debt bits instead. A function with debt sits
out the next round, so each function gets one grant per round on average.

A round end loads new served bits, which the VF search of that cycle cannot
see yet. A fourth VF search, the renewal, therefore runs beside the others
on the eligible SQs less those with debt (less nothing in a fresh round,
below), and less the fallback candidate when the fallback is the one
granted. At a round end the VF candidate register takes the renewal, so the
first VF candidate of the new round is already right. Without it the stale
candidate would end the round a second time in the next cycle and wipe the
debt bits.

A round can also end while every function that has work is in debt. Then
loading the debt bits as served bits would leave only the functions without
debt, which are the ones without work, and in a cycle model the PF got 175
grants against 118 for a VF. So in that case the debt bits are not loaded,
the fallback candidate is granted, only its own function is marked served,
and ``pf_served_q`` is left clear, which gives the PF the first turn of the
new round. The flag that every VF SQ with work is in debt is registered from
the eligible SQs and the debt bits, including the debt that a grant of the
same cycle adds. It reads clear in the cycle after a round end, because the
debt bits are clear then.

With 8 functions holding full SQs and AB = 0, every function got 122 to 126
of 1,000 grants, with the SQs of each function together, interleaved, and
interleaved with the PF in weighted round robin (``make unit-sqarb``, which
checks every grant against a cycle model of the two stages and each share
against 119 to 131).

A function at its TAG_QUOTA is kept off the search in the work register.
With R = max(1, NUM_TAGS / 128) nd_tags sends registered room flags:

========================== ======== ==============================
Flag                       Width    Set while the count is below
========================== ======== ==============================
``tags_func_room_admin``   NUM_FUNC TAG_QUOTA
``tags_func_room_io``      NUM_FUNC TAG_QUOTA - 2R for the PF,
                                    TAG_QUOTA - R for a VF
``tags_pf_room_urgent``    1        TAG_QUOTA - R of the PF
========================== ======== ==============================

Every compare is made as count + reserve < quota with one more bit, so a
quota written below the count, or below the reserve, shows no room instead
of wrapping. The work register ANDs every SQ's work bit with the flag of
its owner and class (admin flag for an SQ with the admin bit, the urgent
flag for a PF SQ of the urgent class while CC.AMS = 1 and for every PF I/O
SQ while CC.AMS = 0, the I/O flag otherwise), a multiplexer of NUM_FUNC
inputs per SQ. The owner and the
group membership it reads are the registered ones, so the multiplexer sits
in front of the work register only. The separate urgent flag keeps the
PF's urgent SQ fetchable while its normal SQs fill the quota. In
round-robin mode there is no urgent class, and the release lets I/O SQs
use the urgent reserve of the shared pool, so the PF's I/O SQs take the
urgent flag and its limit of quota - R. A build with NUM_VF = 0 then holds
as many I/O tags as the release, which the tests that put every tag in
flight need. The tag and slot credits of the
release are unchanged and apply to every function.

The flags follow a grant by six cycles. A burst reaches the count in F2,
three cycles after its grant is taken, and the flag register, the work
register and stage 1 follow, so the six grants decided after a grant do not
see it. nd_sqfetch sizes every burst from the exact count, and without a
further rule the grants of those six cycles would be sized to zero once
the first has filled the quota. Each would still move its group's pointer,
and an SQ of a function at its quota could wait for ever while the other
SQs of its group took the room in turn. nd_tags therefore also sends ample
flags, set while the count plus the reserve plus 56 (seven full bursts,
the six unseen grants and the one being made) is at most the quota:

========================== ======== ==============================
Flag                       Width    Set while
========================== ======== ==============================
``tags_func_ample_admin``  NUM_FUNC count + 56 <= TAG_QUOTA
``tags_func_ample_io``     NUM_FUNC count + 2R + 56 <= TAG_QUOTA for
                                    the PF, count + R + 56 for a VF
``tags_pf_ample_urgent``   1        count + R + 56 <= TAG_QUOTA of
                                    the PF
========================== ======== ==============================

While its ample flag is clear, an SQ is held back whenever its function has
a grant in flight that can take the tags it needs. An admin grant may fill
the whole quota and holds back every SQ of its function, an urgent grant
holds back the PF's urgent and normal SQs, and a normal grant holds back the
normal SQs of its function only, because a grant never takes the count past
the limit of its own class. A function near its quota thus has one grant at
a time of each such kind, and each is sized from a count that shows every
earlier grant, so it reads at least one SQE while its SQ has entries and its
room flag is set. A function with ample room is granted as before.

The holds are formed per function and then spread to the SQs. For each
function we OR the mask after the dones of the cycle over its SQs (all of
them, and its admin SQs alone), add the function of the grant of the
cycle, and AND the result with the inverted ample flag. That gives one
I/O hold and one admin hold per function, and for the PF an urgent hold
(its admin and urgent grants) and a normal hold (any grant of the PF, with
the ample flag that its normal SQs use in the current mode). A
multiplexer by owner then picks the hold of every SQ into ``block_d``,
which is ANDed into the work register, so the searches pass over held SQs
from the next candidate on. ``block_d`` is also registered as
``block_q``, which stage 2 ANDs into the admin, VF and fallback
candidates as it does the stop bits. The PF's normal and urgent SQs use
the registered holds ``pf_normal_block_q`` and ``pf_urgent_block_q``
instead. A candidate registered in the cycle of a grant of its own
function is the one that stage 2 can find held. For the PF it only means
that the PF's turn passes to a VF. A held VF candidate still counts as
present, so the round does not end, and the I/O turn goes unused in that
cycle unless it is the PF's. The unit test counts these cycles, most of
them in its phases with every VF at its quota.

The first grant after a hold is decided one cycle later than the room
flags need, because the hold clears with ``sqfetch_done``, five cycles
after the earlier grant was taken.

Inside a group the SQs take turns in the cyclic order of their QIDs, and
the order carries on from one pass over the group to the next. For the PF's
groups and the admin group the group's own pointer gives that order. A VF
is different, because its grants come from the VF group and from the
fallback, and each of those keeps one pointer over the SQs of every VF. So
each VF keeps its own pointer, as an ahead bit per SQ (``ahead_q``) that is
set while the SQ lies after the last granted SQ of its VF. A VF or fallback
grant to SQ g sets the bits of the SQs of g's VF above g, clears the rest of
that VF's bits and leaves the other VFs alone. An SQ whose bit is clear is
skipped (``skip_q``) while an SQ of its VF that is ahead holds SQEs, and the
VF, fallback and renewal searches take the ahead bits as the upper part of
their round robin. Every VF then offers the searches either only SQs after
its pointer or only SQs at or before it, so the first SQ of a VF that a
search finds is the next one in its turns, whichever search it is. The order
of the VFs within a round stays free. An SQ that joins a VF starts with its
bit clear, because its place in the turns is not known.

A pointer alone is not enough, because a search only sees SQs without a
fetch in flight. It skips an SQ whose fetch is in flight and can find an SQ
behind it that got SQEs late, and once the pointer has moved past the SQ in
flight, an SQ that comes before it in the next pass can be granted a second
time before it. So a grant marks (``mark_q``) the SQs of its group, or of
its VF, that lie cyclically between the group's previous grant and itself,
if the group has a fetch in flight, and clears the group's marks if it has
none. Fetches end in the order of their grants, so an SQ in flight was
granted before everything that the pointer has passed since, and every SQ
that a search can find behind it carries a mark. A group waits while one of
its marked SQs holds SQEs and it has a fetch in flight. The grants in flight
end within a few cycles, no new one is made meanwhile, and the next grant
goes to the SQ in turn and clears the marks. The PF's groups and the admin
group wait through ``turn_group_wait_q``, which stage 2 ANDs into their
candidates, and a VF through ``skip_q``. A VF also counts the fetches of its
admin SQ as in flight, which only makes it wait a little more often.
Holding SQEs is taken from the raw work bits, because room, holds and stops
are the same for every SQ of a PF group or of a VF, and an SQ with a fetch
in flight still shows work until its new fetch head is written. The
fetches in flight of every group and function are registered from the
grant mask after the done and the grant of the cycle, so they match the
mask that the searches see. Loads on ``mask_q`` itself would slow the
searches.

The candidates registered in the cycle of a grant were found with the
pointer and marks from before it. Stage 2 therefore passes over a VF or
fallback candidate in the next cycle when it belongs to the VF just granted
and lies at or below that grant, or when its VF now waits, through
``block_q``. A grant that wraps round its VF, because it lies at or below
the VF's old pointer, also has stage 2 pass over the VF's SQs above the old
pointer in the next cycle. One of them can become eligible in the grant
cycle, and the search of that cycle, which still takes it as ahead, finds
it before an SQ that lies between the grant and the old pointer. The
fallback search leaves out the VF candidate, so while the VF candidate is
not granted the other SQs of its VF are passed over in the same way. Such
a VF candidate counts as present, like one held near the quota, and its
cycle can go unused. This logic is in ``nd_sqarb_turn``.

As an example take SQs 1, 2 and 3 of the PF in round robin, with SQ 3 empty.
SQ 2 is granted in cycle t and SQ 1 in t + 1, which marks SQ 3, since the
fetch of SQ 2 is still in flight. SQ 3 is rung in t + 2. The search starts
after SQ 1, skips SQ 2 while it is in flight and would find SQ 3. A grant of
SQ 3 would move the pointer past SQ 2, and SQ 1 could then be granted again
before SQ 2. Instead the group waits, because SQ 3 is marked and holds SQEs.
When the fetches of SQs 1 and 2 are done, the next grant goes to SQ 2 and
clears the marks, and SQ 3 follows. In a VF with SQs 54, 55 and 56 that all
hold SQEs and a last grant to 56, the ahead bits are clear, so the searches
find 54. Its grant sets the bits of 55 and 56, so 54 is skipped until both
have had their turn, whether the VF group or the fallback grants them.
Now say 55 is granted next while 56 is empty, so the searches wrap round
the VF and find 54, and 55 still holds SQEs when its fetch ends. If 56 is
rung so that it becomes eligible in the cycle in which 54 is granted, the
search of that cycle still sees the pointer after 55 and finds 56, although
55 comes first in the new turns. Stage 2 passes over 56 in the next cycle,
and the search of that cycle, with the pointer after 54, finds 55.

The admin group keeps one pointer over the admin SQs of every function.
Each function has one admin SQ, the PF's pair 0 or the pair that a VF
enable loads and the VF's reset deletes, so the turns inside a function
hold by themselves. Room, holds and stops differ between functions, and an
admin SQ whose function cannot be granted is passed over while the admin
SQs of the other functions go on. Two admin SQs of one function would not
keep their order near its quota, because the hold of the one in flight
would let the pointer pass the other.

A work change still reaches the grant register in three cycles. The served
and debt bits add AND terms to the requests of the VF searches, as the
in-flight mask does, the ahead bits take the place of the group pointer on
the VF, fallback and renewal searches, and those searches sit in parallel.
The turns add no logic to the searches themselves, and stage 2 reads them
from registers.
The weighted credits, CC.AMS and FW_ARB are the PF's, a VF's QPRIO is
ignored, and the burst of every VF grant is 2^AB of the PF's FW_ARB like any
other.

A function reset stops the SQs of its VF in the arbiter. The stop bit of
every function is ANDed into its room flags, so the multiplexer of NUM_FUNC
inputs that already selects the room of each SQ by its owner also takes the
stop, and the SQs of a stopped function leave the work register in the
cycle after ``ctl_func_stop`` rises, whatever work nd_qctx still shows for
them. Their candidates are gone one cycle later. A candidate registered in
the cycle the stop rose can still belong to the stopped function, so the
stop bit of every SQ's owner is also registered beside the work register,
and stage 2 passes over an admin, VF or fallback candidate whose SQ has it
set. Only these three groups can hold an SQ of a VF. A grant decided in the
cycle the stop rises is registered and goes on to nd_sqfetch, which retires
it, and no grant of the function is decided after that cycle.

``sqarb_func_busy`` is registered from the SQs of each function in the
work register (with the stop mask), the candidate registers and the grant
mask, which holds a grant from its grant register to its ``sqfetch_done``.
The done comes two cycles after the count raise of its fetch, so the tag
count of nd_tags already holds the SQEs when the busy bit falls a cycle
after the mask has cleared. For example, take a VF whose SQs hold rung SQEs
and whose stop rises in cycle s. Its SQs leave the work register in s + 1
and the candidates in s + 2, so with no grant of it in flight its busy bit
is low from s + 3. If a grant of it was decided in s, the busy bit stays
high until the cycle after the done has cleared the mask.

The stop adds no register to the doorbell path, so the idle latency of 10
cycles and the urgent bound of 24 cycles are unchanged. It adds an AND term
to the room multiplexer in front of the work register, an AND-OR of the
registered stop bits with the candidate of each of the three groups ahead of
stage 2, which runs beside the credit compares, and the busy reduction, an
owner compare per SQ and function into a register. These have not yet been
through ``make synth-sqarb``.

SQE fetch
---------

nd_sqfetch turns a grant into one host read of up to 8 SQEs.

===== =====================================================================
Stage Work
===== =====================================================================
F0    take the grant, read the SQ context (base, size, tail, fetch head)
F1    register the answer
FS    size the burst, add the ring offset into the low page bits and
      form the upper base with its increment
F2    count the SQEs into the queue's count in nd_tags, take the next slot
      of the 16-slot ring, pick the upper address by the carry, present AR
      (or queue it), refund unused credits
F3    write the new fetch head to nd_qctx from a register
F4    pulse ``sqfetch_done`` with the SQEs of the grant that were not read
===== =====================================================================

The burst is the smallest of the granted burst, 8 - (head mod 8), the entries
present and the entries before the wrap. A tail is never past the size, so
when the tail is behind the head the entries present reach the wrap, and the
burst is bounded by the entries before the wrap alone. The second term keeps every read
inside one 512-byte block, so no read crosses a 4 KiB page either. Take head
60 of a 64-entry SQ with the tail at 3 and a granted burst of 8. There are 7
entries present, 4 to the end of the block and 4 before the wrap, so we read 4
SQEs at offsets 0xF00 to 0xFFF of the queue and the new fetch head is 0. The
next grant reads the 3 entries at 0 to 2. With head 1 and tail 9 the first
read takes 7 SQEs (offsets 0x040 to 0x1FF) and the second takes 1.

The fetch head is written at grant + 4 from a register, because in nd_qctx it
feeds the work compare of every SQ, and done follows at grant + 5. With the
work register and the two arbiter stages in front, one queue can be
re-granted every 8 cycles, which is still faster than its 8 SQEs retire. The
grant to AR takes 3 cycles. AR leaves straight from F2 when nothing waits in
front of it, and a grant is taken only while the 4-entry AR queue has room for
every grant in F1, FS and F2.

Read data lands in the fetch buffer at slot x 16 + beat, in any order. Slots
retire in ring order, so every queue's SQEs reach nd_tags in order. Retire
reads the low and then the high half of an SQE, and hands one SQE to nd_tags
per two cycles. In the cycle after each SQE is taken, the queue's consumed
head is written with the index after that SQE, so the CQE of a command
always reports a head past its own entry. When the last SQE of a slot is
taken, the slot is freed. The consumed head is the head CQEs report, so the
host never gets back a slot whose entry has not been read. A read that returns
SLVERR or DECERR is dropped when its slot reaches the front of the ring, so
its side effects keep ring order. Its SQEs leave the queue count, their
credits come back, CSTS.CFS is set and EV_SQ_FETCH_ERR is posted. Credit
returns wait in per-class counters, because a refund, a dropped read and a
retiring slot can fall in one cycle.

With functions the context answer in F1 also carries the SQ's owner and
local QID. The owner goes with the AR as ``sqfetch_aruser`` and into the
fetch slot, with the local QID, for nd_tags. In F1 nd_sqfetch registers the
owner's tag count, including the rise of a fetch of the same function in F2
in that cycle, and its TAG_QUOTA less the reserve of the grant's class: 0
for ``CRD_ADMIN``, R for a PF urgent grant and for every VF I/O grant, 2R
for a PF normal grant while CC.AMS = 1 and R while CC.AMS = 0 (both are
multiplexers by owner, from nd_tags and nd_regs, and nd_sqfetch takes
``regs_cc`` for the mode). FS takes the room they leave, less the burst of a fetch of the same
function that is in F2 in the FS cycle, saturates it at 0 and cuts the burst
to it, beside the ring and block limits. The tags freed in the meantime are
not seen, so the room is never overstated. A zero burst issues no read and
is returned whole with ``sqfetch_done_unused``, ``sqfetch_rfd`` and
``sqfetch_slot_free``, as a grant on an empty SQ is. F2 raises the
function's count together with the queue count (``sqfetch_cnt_inc_func``),
and the slot keeps ``tags_func_epoch`` of the function as shown in that
cycle. The slot hands its function, local QID and epoch to nd_tags with
every SQE, and a dropped read lowers the count with the same function and
epoch. Its CFS set names the owner (``sqfetch_cfs_func``), and the event
carries it in bits 15:10.

For example, take R = 8, a VF with TAG_QUOTA 20 that holds 9 tags and a
burst of 4 SQEs of the same VF in F2 during FS. A grant of 8 on another SQ
of that VF is cut to 20 - 8 - 9 - 4 = -1, so to zero, and is returned whole.

The stop of a function is checked where the read is decided and again
before the AR is shown. In FS nd_sqfetch selects the stop bit of the
grant's owner and registers it beside the burst. A grant whose function is
stopped in its FS cycle is retired in F2 as a zero-length fetch: no count
raise, no slot, no AR and no fetch head write, and the whole burst comes
back with ``sqfetch_done_unused``, ``sqfetch_rfd`` and ``sqfetch_slot_free``
as for a grant on an empty SQ. A grant that goes ahead in F2 in the cycle
its stop rises may show its AR in that cycle, and no AR of the function is
shown for the first time after it.

Every fetch slot keeps a stop flag, which is set from its F2 cycle on in
any cycle in which the stop bit of its function is high (a selection per
slot, registered). An AR waiting in the AR queue that has not yet been
shown is popped without a handshake once its slot's flag is set, and the
slot is marked complete with no beats. The flag of the slot at the head of
the AR queue is registered a cycle ahead, so the AR valid is one gate
deeper than before. An AR that has been shown is held until it is taken,
as the handshake requires.

When a slot with its flag set reaches the front of the ring before any of
its SQEs has gone to nd_tags, it is dropped as a failed read is, in ring
order and once all its beats are in: its SQEs leave the queue and function
counts with the slot's epoch, and its credits and slot come back, but CSTS.CFS
is not set and no event is posted, also when the read failed. A slot whose
first SQE has already been handed over retires in full, and nd_tags drops
the rest at decode. For example, take a VF whose stop rises in cycle s
while one read of 4 SQEs of it is on the host and another of 4 waits
unshown in the AR queue behind an AR of the PF. The queued one leaves the
queue without an AR when it reaches the head. The first is dropped at
retire once its last beat is in and the slots before it have retired, and
the second once the PF's read ahead of it has retired, each lowering the
VF's count by 4.

The port rule of a function reset (no AR of the VF after x + 6) assumes
that the host takes ARs. An AR that nd_sqfetch showed before the stop and
that waits for a stalled read multiplexer, or that waits in the register
slice of the multiplexer, is still sent when the host takes it.

Command table
-------------

nd_tags owns the NUM_TAGS tags. Fresh tags are counted out of a counter after
reset, so no initialization pass is needed, and freed tags come back through a
RAM FIFO. A recycled tag leaves the FIFO in the cycle after dispatch takes it,
which keeps the take off the FIFO's counters. Dispatch never takes in two
cycles in a row, and the FIFO head is not offered in that cycle. Dispatch has two stages.

===== ======================================================================
Stage Work
===== ======================================================================
S1    decode the SQE as it is taken, write the table entry, then either put
      the SQE in the firmware mailbox or load its data pointer into
      nd_ptrwalk, and park a held Read in the held command RAM
S2    load the command of S1 or a held Read from the read-back register
      (S1 first, the Read after it has lost one load), queue the H2D job
      in nd_rdma if the command is a Write, then present the back end
      command
===== ======================================================================

The back end thus never sees a tag before its data pointer is loaded, and the
H2D job of a Write is queued before the back end sees the command. Read, Write
and Flush on an I/O queue with an active NSID (Flush also FFFFFFFFh), a length
within MDTS, PSDT 00b, 01b or 10b and FUSE 00b go to the back end. Everything
else goes to the mailbox unchanged.

With functions each tag records its function and the epoch its SQE was
counted in (queue table, 7 bits, beside a bit set when decode sends the
tag to the mailbox) and its local SQID (record table, with the function).
The slot of nd_sqfetch brings all three. ``be_cmd_func``, the pointer load
of nd_ptrwalk, the H2D job of nd_rdma, the mailbox entry and
the completion record all carry the function. A held Read keeps its function
in its word of the held command RAM, so the back end command it sends later
needs no table read. The command error event takes the function from the
record table with the record.

Decode also drops the SQEs of a stopped function (Function reset under
Control). The NS_ATTACH register loads the stop bit of the offered
function beside the namespaces, so an SQE taken in cycle t is dropped when
the stop bit of its function was high in t - 1, and dispatch keeps its
latency. A dropped SQE still takes its tag and writes its table entry,
with no route and nothing to wait for, so the join never finishes it. In
the cycle after the write, or later if nd_cq frees a tag in that cycle, S1
frees the tag through the free port that ``cq_free`` uses, and the tag
comes back to the FIFO, its queue and function counts fall and its credit
returns on ``tags_free`` exactly as after a completion, but without a
record. The two frees never meet, because S1 waits for a cycle without
``cq_free``. An SQE that has passed decode when the stop rises is left
alone, so a mailbox entry of a stopped function that waits behind a full
mailbox still reaches firmware, which posts it while RIP is set.

A firmware transfer gets the function of its tag from a read of the queue
table, which nd_regs asks for before it loads the walker. The read port of
the queue table serves a tag free first, then the function query, then the
abort scan, so ``regs_xfer_func_rd_ready`` is low only in the cycle of a
free. The answer (``tags_xfer_func_valid`` with ``tags_xfer_func``) comes
in the cycle after the accepted request.

Decode tells an admin SQE by the class of its fetch slot (``CRD_ADMIN``)
and never by the global QID, because a VF's admin SQ is an I/O pair of the
global table. Opcodes 00h to 02h on any admin SQ go to the mailbox.

Decode checks the namespace against the function. Retire hands over an SQE
in two cycles and the function is known in the first, so nd_tags registers
the NS_ATTACH of that function then, and reloads the register in the cycle
of an NS_ATTACH write. The register loads every cycle from the function on
``sqfetch_sqe_func`` together with that function. If the function of an
offered SQE differs from the registered one, ``sqfetch_sqe_ready`` stays low
for that cycle, so an SQE is never decoded with the namespaces of another
function. This costs a cycle only where retire shows the function no earlier
than the handshake. A Read, Write or Flush goes to the back end only with
an active and attached NSID, and a VF's Flush of FFFFFFFFh goes to the
mailbox.

Every function has a tag count, which rises at F2 by the burst and falls at
every tag free and every dropped SQE, each fall carrying the function and
epoch recorded at F2. So the count covers SQEs in the fetch buffer, as the
queue counts do. A rise and two falls can meet in one cycle. The room flags
for nd_sqarb are registered from the counts and quotas. The queue table
gives the function, epoch and mailbox bit of a freed tag in the cycle after
``cq_free``, and this event is registered once more before it meets the
counts, so a free lowers ``tags_func_count`` three cycles after ``cq_free``.
A rise and a dropped SQE act in their own cycle. Each room flag is
registered from the count of the next cycle, so it follows the rise of F2 by
one cycle.

The barrier of a TAG_QUOTA or NS_ATTACH write needs no scan of the table.
Every function has an epoch bit, a count of the old epoch and a count of
the tags it holds in firmware, which rises when decode sends a tag to the
mailbox and falls when such a tag is freed. At the write the epoch flips
and the old count is loaded with the count less the firmware count. An
old-epoch tag decrements the old count when decode sends it to the mailbox
and when it is freed while not held by firmware, so each tag leaves the old
count once. The barrier bit is set when the old count is 0. A write that
comes while the old count is not 0 sets a rearm bit, and the flip is
repeated when the count reaches 0, so one epoch bit per tag is enough. For
example, with 40 tags of VF 3 held at a detach, one of them an Asynchronous
Event Request in firmware, the barrier bit sets when the last of the other
39 is freed or reaches the mailbox, whatever VF 3 fetched after the write.
The AER never holds the barrier.

nd_tags registers ``regs_func_barrier_valid`` and flips in the next cycle,
the flip cycle. In that cycle the old count loads the next-state count
less the next-state firmware count, that is with the cycle's falls and
mailbox dispatches applied, but without the cycle's rise, and ``tags_func_epoch`` already shows
the new epoch, so the fetch counted in that cycle carries the new epoch and
stays out of the old count. A repeated flip of the rearm bit follows the same
rule. The bound checker asserts that the old count always equals the number
of tags of the function that carry the old epoch and are not held by
firmware.

The mailbox dispatch of the barrier is the table write of a tag that decode
sends to the mailbox, which also sets the tag's mailbox bit in the queue
table. It is registered like a free. The barrier bit is registered too. It
is cleared in the flip cycle, and set in the cycle after the old count is
seen at 0 with no rearm, so it reads 0 from the third cycle after the write
fires and sets at the earliest in the fourth. A write of a function above
NUM_VF changes nothing, and a controller reset clears every count, epoch
and rearm bit and sets every barrier bit.

Held Reads
~~~~~~~~~~

A Read whose SGL1 is a Segment or Last Segment descriptor would reach the back
end before the walker has any of its list, and the back end may send its D2H
data at once. nd_wdma would then ask for a segment that cannot be answered for
a host read's time, and because D2H is one stream every other Read would wait
behind it. So such a Read is held until its first list line is on chip.

A held Read leaves the dispatch path in S1. It writes its table entry and
loads its data pointer with ``tags_pwl_hold`` set like any other Read, and in
the cycle of the load handshake it leaves S1 (the park), writes its back end
fields into the held command RAM at its tag and sets its bit in the held
vector. It does not pass through S2, so the next SQE enters S1 in the
following cycle, exactly as behind a PRP Read, and nothing fetched later waits
for it. Every tag has its own bit and its own RAM word, so every tag can hold
a Read. At the top level the admin reserve of the tag credit (Arbitration and
credits) keeps at most NUM_TAGS - max(1, NUM_TAGS / 128) Reads held, fewer
from queues that must also leave the urgent reserve, and a command that finds
no free tag waits for one as it would behind any other commands. The walker reports the tag on ``ptrwalk_first`` when the lines of
its first descriptor are on chip, when a read of them failed, or at once when
the walk failed at load. The report sets the tag's bit in the reported vector.
A tag whose held and reported bits are both set is ready, and ready tags are
picked, read back from the RAM and dispatched through S2. All of this sits in
``nd_tags_hold``.

==================== ============================ ===========================
State                At 1,024 tags                Written by
==================== ============================ ===========================
held vector          1,024 flops                  set at the park, cleared
                                                  by the take register
reported vector      1,024 flops                  set from H0, cleared by the
                                                  take register
held command RAM     1,024 x 80, ``nd_ram_1r1w``  the park (NSID, SLBA, NLB,
                                                  FUA)
report register (H0) valid and tag                ``ptrwalk_first``
take register        valid and tag                the take in H1
read-back (H2)       valid and tag, with the RAM  the take register
                     output register
pick                 ``nd_group_pick``, 32 group  the take register
                     pointers of 5 bits
turn flop            ``tags_turn_hold_q``         S2
==================== ============================ ===========================

The registers are ``tags_hold_first_valid_q`` and ``tags_hold_first_tag_q``
(H0), ``tags_hold_held_q``, ``tags_hold_reported_q``,
``tags_hold_take_q`` and ``tags_hold_take_tag_q``,
``tags_hold_back_valid_q`` and ``tags_hold_back_tag_q`` (H2) and
``tags_hold_busy_q`` in ``nd_tags_hold``, and ``tags_turn_hold_q`` in
``nd_tags_dispatch``.

A word keeps six bits of NSID and nine of NLB, because a command that reaches
the back end has an active namespace and a length within MDTS, so it is 80
bits (6 + 64 + 9 + 1) and the tag is its address. The RAM holds 81,920 bits
at 1,024 tags and 5,120 at 64 tags, both tiled from register-file macros, and
becomes flops in the 8-tag formal build. The new flops come to about 2,280
(two vectors, the pick and four small registers). The 32 hold entries they
replace held 2,976 flops and a 32-way tag compare on every report.

===== ======================================================================
Stage Work
===== ======================================================================
H0    register ``ptrwalk_first_valid`` and ``ptrwalk_first_tag``, decode the
      tag to one bit per tag, set its reported bit and pass it to the group
      look-ahead as a new request
H1    in the group that nd_group_pick registered, find the first ready tag
      at or after the group's pointer, and take it into the take register
      when the read-back register is empty or S2 loads it in this cycle
T     from the take register, clear the tag's held and reported bits, move
      the group pointers past it and read its RAM word
H2    the read-back register and the RAM output hold the Read until S2
      loads it, and S2 forms the byte count from NLB as it loads
===== ======================================================================

The load goes out only once the table write has its grant, so the park
falls in the cycle of the load handshake and the report comes in that cycle
at the earliest. H0 holds it a cycle later, when the held bit is set, so the
new request for the look-ahead is the H0 bit ANDed with the held vector. A
report for a tag without an open hold load cannot occur, since the walker
reports exactly once per load with ``hold``. The checker of nd_tags asserts
it, and the checker of the hold asserts that no tag is reported twice and no
park finds its held bit set. The park writes the RAM in some cycle c and the
earliest RAM read of that tag is in c + 3, so the RAM needs no bypass. A
tag's word is only written again after the tag has been dispatched,
completed and allocated anew.

The pick is ``nd_group_pick`` with ``INNER_ROUND_ROBIN`` set. It is the round
robin over groups of min(32, NUM_TAGS) tags that the pending records of the
join and the refused refills of the walker use, and in addition each group
has a pointer, so inside the group the first ready tag at or after the
pointer is taken and the pointer moves past it. Those two users keep the
lowest-first pick. Lowest first would let a low tag that is held again go
ahead of a high one any number of times, and the bounds below need every tag
to be passed at most once. The group round robin pointer moves past the
taken tag's group on a take only, never merely because a group was
registered, so a cycle in which the take is blocked changes nothing.

The group is chosen a cycle ahead and registered, so H1 holds only the 32:1
select of the group's bits, the decode of its 5-bit pointer into a mask and
two 32-bit find-firsts (at or above the pointer, and over the whole group)
with a 2:1 select. The take is registered, and the 1,024 bit clears, the
pointer moves, the look-ahead's exclusion of the taken tag and the RAM
address all work from that register in the next cycle (T). In that cycle the
taken tag is still set in the vectors, so the pick gives no tag, and takes
are at least two cycles apart. A take may fall in the cycle in which S2 loads
the read-back register, so the late ``be_cmd_ready`` reaches only the take
register, never the bit clears or the pointers. Ready Reads therefore leave
at one per two cycles at most, the rate at which S1 offers fresh commands
too. In the netlist of ``make synth-tags`` (ideal clocks, wide nets not yet
buffered) the pick from the registered group to the take register has 410 ps
of slack at 480 MHz, and the tightest path of the hold, from the take
register through the look-ahead's exclusion to the registered group, has
58 ps.

S2 is the register that drives the back end command, so the back end outputs
leave from flops. It loads either the command in S1 or the Read in the
read-back register. When only one of them waits it goes at once. When both
wait, the command of S1 goes first, unless the Read has already lost a load.
The flop ``tags_turn_hold_q`` is set when the Read in the read-back register
loses a load to S1 and cleared when a Read loads, so a back end that takes
fewer commands than arrive cannot hold ready Reads back for longer than
every second command. Between the cycle in which a command that is not held
is ready in S1 and its own handshake, at most one held Read is handshaked.

With a back end that takes every command, S1 never offers in two cycles
running, so a held Read uses the cycle in between and S2 is empty again when
the next command of S1 is ready. A Flush, a Write, a PRP Read or a Read with a
data block in SGL1 that finds S2 empty therefore reaches ``be_cmd_valid`` in
exactly the cycles it takes on an idle controller, however many Reads are
held, and the checker of the dispatch asserts that no held Read goes ahead
of it. A Write keeps S2 for two cycles, so a held Read that lost to it goes
ahead of the command after it, which then comes one cycle late.

A held Read reaches the back end within a bound counted in cycles in which S2
can load, which are those with ``be_cmd_valid`` low or ``be_cmd_ready`` high,
leaving out the cycles in which a Write in S2 waits to queue its H2D job. Let
its report be ``ptrwalk_first_valid`` in cycle r. It is in H0 in r + 1 and
can be taken from r + 2. A Read taken in r + 1 may still be on its way, and
it has loaded into S2 by r + 4, when the next take can happen. Between two
takes from its group the group round robin takes at most once from each
other group, and the pointer reaches the tag after at most
min(32, NUM_TAGS) - 1 takes in its own group, so at most NUM_TAGS - 1 tags
are taken ahead of it. Each take costs at most three counted cycles: the
take, the RAM read in T and one load lost to S1 in H2, and the next take
falls in the cycle in which S2 loads. After its own take come T, H2, a lost
load, the load of S2 and ``be_cmd_valid``, so ``be_cmd_valid`` rises within
3 x NUM_TAGS + 5 counted cycles of the report (3,077 at 1,024 tags, 197 at
64 and 29 at 8). The checker of the dispatch asserts it for every held Read.

As an example take the 64-tag build, a back end that takes every command,
tags 3 and 9 held with their lines on the bus, and the pointer of group 0 at
5. The walker reports tag 3 in cycle 200 and tag 9 in cycle 201, and a PRP
Read is ready in S1 in cycle 204.

===== ====================================================================
Cycle What happens
===== ====================================================================
201   H0 holds tag 3, whose held bit is set, so the look-ahead registers
      group 0
202   H1 finds nothing at or above 5, wraps and takes tag 3. H0 holds
      tag 9.
203   T clears the bits of tag 3, moves the pointer of group 0 to 4 and
      reads word 3. The pick gives no tag.
204   the read-back register holds tag 3, but the PRP Read of S1 goes
      first and tag 3 loses its load
205   ``be_cmd_valid`` with the PRP Read, S2 loads tag 3, and H1 takes
      tag 9 (at or above 4) as the read-back register empties
206   ``be_cmd_valid`` with tag 3, T reads word 9
207   the read-back register holds tag 9 and S2 loads it
208   ``be_cmd_valid`` with tag 9
===== ====================================================================

The PRP Read reaches ``be_cmd_valid`` one cycle after it is ready in S1, as
on an idle controller.

A held Read is always dispatched in the end, because every list read returns
and every hold load gets its report. An abort mark or an SQ deletion does not
take it out of the held vector, so it can reach the back end after the
deletion has started or CC.EN has been cleared. The back end sends its data
and returns done as for any Read, the walker gives an aborted tag bucket
segments, and the Read completes with 07h or 08h. A Read whose first list
read failed, or whose walk failed at load, is dispatched too. Its segments are
then error segments and it completes with the walker's status. ``ctl_clear``
clears the vectors, the pick pointers, H0, the take register, the read-back
register and the turn flop like ``rst_n`` does. It only ever finds them
empty, because nd_ctl pulses it once ``tags_idle`` is high, and the checker
of the hold asserts that, but clearing the reported vector keeps a stray
report from one controller session out of the next. The RAM is not reset,
because every word is written at its park before it is read.

A held Read's tag is in use, so ``tags_idle`` stays low and its SQ's count
stays above zero until the tag is freed, as for any command. The hold also
drives ``tags_hold_busy`` into ``tags_idle`` and ``tags_hw_idle``: a flop that
holds the OR of the held vector together with a park of that cycle, ORed with
H0, the take register and the read-back register. The 1,024-bit OR thus stays
behind a flop, and a park shows in the cycle after it, before its held bit
could be missed.

Flop vectors hold what each tag still waits for: the back end done, the finish
of its mover, the firmware post, and the finish of each firmware transfer that
has started on it. The join therefore needs no RAM read. It runs in two
stages.

===== ======================================================================
Stage Work
===== ======================================================================
J0    register every event from another unit (back end done, firmware post,
      transfer start, the finishes of nd_rdma and nd_wdma) with its tag,
      both as a number and decoded to one bit per tag, and copy the list
      read register of the read multiplexer
J1    update the vectors and, for a tag whose last awaited event is in J0,
      start the table read, whose output register is the completion record,
      unless a list read of the tag waits on AR
===== ======================================================================

The join is built from three modules under nd_tags_join. nd_tags_event holds
J0. J1 is shared by nd_tags_finish, which keeps the vectors, looks up the
flags and holds the pending pick, and nd_tags_record, which reads the table
into the record register, fixes the status of records with an error or abort
and raises the command error event.

The decode in J0 keeps the 1,024-wide vectors and the finish logic
behind flops. ``ctl_abort_all`` passes J0 too, so an abort still marks exactly
the commands whose last event reaches the port after it. A tag freed by
nd_cq in the J1 cycle of an event is compared by number, so the free mask
stays off the finish path. Replay requests of nd_cq take the read port first.
Tags that finish while the port is taken, or with a transfer error in that
cycle (see below), wait in a pending vector and leave in round-robin order, picked in groups of 32 because a flat find-first over 1,024
bits would not fit one cycle. The group is chosen a cycle ahead and
registered, from the pending vector together with the tags finishing in that
cycle and without a group whose last pending tag is being taken. The lowest
pending tag of the registered group is then taken, cleared from the vector
through the group and the one-hot bit of the search. When the fast path takes
the only finishing tag of the chosen group, the next cycle gives no pick.

Record path
~~~~~~~~~~~

The command table is four RAMs read together with one address. Table A holds
SQID, CQID, CID and the error code of nd_rdma, table B the status, table D DW0
and DW1, and table C the error code of nd_wdma. The status in table B is the
final status of the record by the time the record is read, so the record ports
are the RAM outputs with no bypass and no choice after them. Earlier the
status was chosen behind the RAM from the three tables through a write bypass,
and that path missed setup at the slow corner in layout (``make pnr-tags``).

At 1,024 tags each table is tiled from 16 or 32 register-file macros, so the
RAM output is still picked among the tile rows. The row of a read is
registered one-hot at the edge on which the macros take the address, and the
pick is an AND-OR in which each select bit reaches only the tiles of its own
row. With a binary row number every select bit went to the pick gates of
every tile, and in layout those nets crossed the die through long buffer
chains.

A back end done writes its status into table B and zero into table D, and a
firmware post writes its status, DW0 and DW1. The status and the dwords have
tables of their own because a fix writes the status alone. With one table the
dwords needed a write mask, and that one net reached over 2,000 macro pins,
which the layout could not buffer in time (``make pnr-tags``). Both write in
the cycle in which they are taken at the port, a cycle before the join sees
them, so a tag whose last event is a done or a post can be read in J1. The
error codes of nd_rdma and nd_wdma are written in J1, for the first error of a
tag only. No tag is read in the cycle in which it is written, which a bound
check asserts, so a tag with a transfer error in J1 does not take the read at
once and goes through the pending vector.

The status of a record is a transfer error of the walker or a mover, else an
abort (07h, or 08h for SQ deletion), else the back end or firmware status.
The error and abort flags are looked up in J1 for each fresh read candidate.
For a tag that finishes in J1 the lookup adds an error or abort mark that
lands in the same cycle, and a pending tag finished earlier, so its flags no
longer change. A fresh read of a tag with an error or abort flag is a fix
pass and shows no record. In the next cycle the error codes of tables A and C
are at the RAM outputs, and the status chosen from them and the flags is
registered. It is written into table B in the first cycle in which no done or
post uses that port, and the tag is then read again, after replays and ahead
of the pending pick, as a final record. One fix runs at a time. A fresh read
that needs a fix while one is under way shows no record either, and its tag
goes back into the pending vector a cycle later. A replay shows the status
that was fixed before the first showing.

The read port serves, in this order: a replay request of nd_cq, the final read
of a fix, a tag whose last event is a data write response of nd_wdma, a tag
released from the list wait register (see below), the pending pick, and a tag
finished by any other event in J1. A Read's CQE has one spare cycle against
its bound after its last data response, and an MSI-X address in the write
multiplexer can take it (see `Host bus`_), so its record must not lose a cycle
here as well, and it leaves marked due (``tags_rec_due``). For example, when a
Flush done and the last data response of a Read reach J1 together, the Read
takes the read and the Flush goes into the pending vector. Data write
responses come at most one per cycle and stop once the data writes in flight
have their responses, so a pending tag is never held back for long.

With nothing else in the way, a record without an error or abort shows at
the port of nd_tags two cycles after its last event was at the port, and a
record with one five cycles or more after it. The command error event of a
fresh record is registered and leaves nd_tags one cycle after the record first
shows. The idle outputs come from flops that reduce the next state of the
live vectors, which gives the values of a reduction of the vectors
themselves, because a path from the vectors to the ports did not fit the
cycle in layout.

A second copy of each tag's SQID, CID and credit class sits in a queue table.
Its read port serves tag frees first, which return the credit class to
nd_sqarb and lower the queue count, and the abort scan in every other cycle.
Its tile row is picked one-hot as in the record tables, because
``tags_xfer_func`` and ``tags_free_cls`` leave nd_tags straight from it.
The scan walks the table one entry per free cycle and marks live tags of the
target (SQID and CID, or SQID).

A firmware abort marks only the commands that hold a tag in the cycle nd_tags
takes the request. In that cycle the vector of active tags is copied into a
snapshot of NUM_TAGS flops, and the scan marks a tag only while its snapshot
bit is set. A bit clears as soon as its tag is no longer active, which a
command always is before its tag is freed, so a command that takes the tag
later is never marked. The one SQE that can hold a tag without a table entry
yet sits in dispatch stage 1, and it is matched against the request in that
cycle and marked as its entry is written. For example, with Reads of SQ 2 on
tags 4 and 9 when firmware aborts SQ 2, a Read of SQ 2 taken a cycle later on
tag 12 runs normally, although the scan reaches tag 12 after it. The same
holds for a new command that reuses the CID of an aborted or completed one.

An SQ deletion covers more. Fetches of the SQ stop first, the scan marks every
active tag of the SQ, and new entries of the SQ are matched as they go in
until the deletion ends, so SQEs that were still in the fetch buffer end with
08h too. A controller reset marks every tag at once.

The per-queue count rises by the SQEs of each fetch when it is issued, falls
by the SQEs of a failed read and by one at every tag free, and so covers SQEs
still in the fetch buffer. The count events are registered with their queue
decoded before the counters add them, and a raise that waits in that register
already counts as busy in ``tags_qidle``.

List reads on the host port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A list read that the read multiplexer has put in the output register of its
AR slice must stay there until the host takes it, and the host may hold
ARREADY low for thousands of cycles while it takes the data writes of the
command. Once the host has seen the CQE it may reuse the list, so we keep the
CQE of a command behind the host's acceptance of any list read of it that is
on AR (Nanded-NVMe interface specification, section Data pointers).

The multiplexer holds the tag of the walker read in its output register (see
`Host bus`_). J0 keeps a copy of that register, loaded from its next state
(``rd_list_next_valid``, ``rd_list_next_tag``), so the copy names the read in
exactly the cycles in which it is on AR. In J1 the tag of each event (done,
post and the two mover finishes) is compared with the copy. A tag that
finishes while the copy names it takes neither the fast path nor the pending
vector. It goes to the list wait register together with its record flags,
which no longer change once the tag has finished. In the first cycle in which
the copy no longer names it, the tag asks for the table read, behind a data
write response and ahead of the pending pick.

============ ==========================================================
Cycle        What happens
============ ==========================================================
t            the multiplexer takes a list read of Write tag 9, and
             nd_rdma finishes tag 9, its last awaited event
t + 1        the copy names tag 9, J1 sees the finish, and tag 9 goes
             to the list wait register
h            the host takes the list read
h + 1        the copy is clear, and tag 9 takes the table read
h + 2        the record of tag 9 shows at the port of nd_tags
h + 7        the CQE write address is on the host port
============ ==========================================================

The path from the acceptance to the CQE address has as many registers as the
path from a data response (see `Latency paths`_), and the bound of 8 cycles
counts from h + 1 (Nanded-NVMe interface specification, section Data
pointers). A record read in h + 1 has its CQE address on the host port in
h + 7, and one read in h + 2 in h + 8. A data write response, a replay and
the final read of a fix take the read port first, though, and no read starts
while the record shown waits with ``tags_rec_ready`` low. The wait register
therefore counts the cycles that its tag loses at the read port from h + 1
on, in two bits that stop at 2. A record read in h + 1 or h + 2 leaves
due (``tags_rec_due``), like a Read on its data response, so its CQE address
may still give one cycle to an MSI-X address in the write multiplexer. A
record read in h + 3 or later leaves due and late (``tags_rec_late``). nd_cq
loads the late hint into the late flag of C0, so its CQE address goes ahead
of every MSI-X address that can still wait (see `Host bus`_).

For example, take Read A whose list read the host takes in cycle h, while
Reads R1 and R2 get their last data write responses in h and h + 1:

===== ==============================================================
Cycle What happens
===== ==============================================================
h + 1 A is released, and R1 takes the table read
h + 2 R2 takes the table read, and A has lost two cycles
h + 3 A takes the table read and leaves due and late
h + 6 R1's CQE address is in C3, with the late hint of the run
h + 8 A's CQE address is in C3
h + 9 A's CQE address is on the host port, at its bound
===== ==============================================================

The three CQE addresses need the write port in h + 6, h + 7 and h + 8, so an
MSI-X address that must also go in one of those cycles leaves no order that
meets every bound. The message goes first, as on any tie, and one of the CQE
addresses reaches the host a cycle after its bound. Three data write
responses from h on, or any other three lost cycles, put A's CQE address past
its bound with no message at all. Both cases are listed limits, like the
run of four Reads in `Latency paths`_.

Only one list read can wait on AR at a time, but when the host takes it and
the multiplexer takes the next walker read in the same cycle, a second tag
can finish while the first is still waiting for the read port. The wait
register therefore has two entries, served oldest first. The first entry has
always been released by the time a second tag comes in, so only the first
asks for the read port, and each entry counts its own lost cycles. A third
tag can come in only after two more list reads have been taken by the host
while the first entry waited, so by then the first entry has lost two cycles
and leaves late. The second entry then goes into the pending vector a cycle
later, in the way that a fresh record needing a busy fix stage does, and a
register keeps its tag, so that the pick marks it due and late when it takes
it. A second push while that register is full takes it over, and the earlier
tag leaves unmarked.

A tag that finished while no list read of it was on AR never gets one later,
so the pending pick, fixes and replays need no compare. The walker presents
no list read of a tag once its walk is over (`End of a walk`_), and the walk
is over before J1 sees the last event of the command. The tightest case is a
Write ended by ``rdma_fin``: the walker masks ARVALID of the tag's reads in
the cycle after the finish, and J1 sees the finish in that same cycle, so a
read that the multiplexer took in the cycle of the finish is already in the
copy. The bound checker of the join asserts that no table read of any kind
starts for the tag in the copy.

The copy is a register of nd_tags rather than the multiplexer's own, because
the multiplexer sits in nd_top and its output would reach the finish logic
through a port of nd_tags at 20% of the period. Each compare starts from two
flops of J0 and gates its finish reduction in the last AND. The next state of
the copy comes from the host's ARREADY through a few gates of the
multiplexer, with the 55% driver share of ``ptrwalk_arready``, and goes only
into the eleven flops of the copy.

Pointer walker
--------------

nd_ptrwalk returns, in order, the segments of a tag's transfer. Each tag has a
walk state word in RAM (remaining length, the current data source, the next
list address and length, two list line slots and the failure code) and two
64-byte list lines in a line store, which in the default build is 1,024 x 128
bytes (128 KiB). The Nanded-NVMe architecture (section Pointer walker) planned
16 shared list windows instead. They thrash as soon as more than 16 large
Reads interleave packet by packet, so every tag now has its own lines. A line
is refilled as soon as the walk leaves it (in a segment at an odd qword, once
the walk has read from the next line), so a walk at full rate always has the
next eight PRP entries or up to four SGL descriptors on chip, however many
commands interleave.

One five-stage pipeline (``nd_ptrwalk_pipe``) serves data pointer loads, the
segment requests of both movers, returning list lines, the looks of the
list prefetch and the retries of refused refills. Stage w2 sits in ``nd_ptrwalk_decide`` and stage w3 in
``nd_ptrwalk_size``.

With functions the load writes its function (``tags_pwl_func`` or
``regs_pwl_func``) into the walk state word, and every operation of the
walk reads it back with the rest of the state. The segment answer carries
it to ``wdma_seg_rsp_func``, and each list line request takes it along: a
refill into its fetch entry, a first line into its word of the first-line
table, and a prefetch stream into a register per stream. The read address
register puts it on ``ptrwalk_aruser``. Answers to nd_rdma leave it out,
because nd_rdma takes the function of its job.

===== ======================================================================
Stage Work
===== ======================================================================
w0    pick one operation whose tag is not in w1 to w4, read its walk state
w1    read both words of the line the walk is at, one from each bank
w2    decode a load, place an arrived line, or pick the segment kind (data,
      bucket, error, skip, wait), and limit the request's maximum by the
      transfer length left
w3    size the segment, add the low address halves, find the next line to
      fetch, and form each high half plus one
w4    pick the high halves, start a list fetch, write the state back,
      answer the port
===== ======================================================================

Fills go first at w0 because they free read IDs, then loads, then the nd_rdma
and nd_wdma ports, then the prefetch's look and last a refill retry
(Refused refills). A request, a look or a retry never overtakes the load of
its tag. Each port has one request in flight and answers about 6 cycles
after the request. A request that meets a line still on the bus parks until
a fill arrives and is then sent again, and one that meets a descriptor to
skip is sent again at once.

A segment ends at the request's maximum, the end of the transfer, the end of
the current descriptor or, for data, the end of a 4 KiB page. The first two
are compared in w2. In w3 the segment is the least of that limit, the source
length and the room to the page end, and the new address, source length and
transfer length are formed for each of the three at once, so that the compares
and the adds run side by side and the pick only selects. A room compare needs
no subtract, because a length below 4096 minus the page offset is a length at
most the inverted offset. With the source at 0x1_0000_0F80, 0x2000 bytes left
in it and 0x3000 in the transfer, the room (0x80) wins and the address becomes
0x1_0000_1000. The first PRP
segment starts at the PRP1 offset. PRP2 is the second page for a transfer
within two pages and a list pointer otherwise. When a list line is the last
one of its page and more entries remain than the line holds, its last entry
chains to the next list page. With PRP2 at 0x5000FC0 and 20 entries still to
go, the line holds seven data entries and a chain pointer, and the next line
comes from the page the pointer names. For an SGL, a Segment or Last Segment
descriptor redirects the list, an SGL longer than the transfer is cut at the
transfer length, and a bit bucket in a Read becomes a bucket segment. A bit
bucket in a Write is skipped as length 0, which is what the NVMe base
specification gives for a source buffer (see :doc:`interface`), rather than
failed with 11h as the Nanded-NVMe architecture (section Errors) had it. A
Segment or Last Segment descriptor where a data descriptor belongs, which
includes any inside a Last Segment, fails with 0Dh (Invalid SGL Last Segment
Descriptor), or with 0Eh when its length is bad.

A segment may start at any qword, so at an odd qword every fourth descriptor
straddles two lines. The line store keeps the even and the odd 32-byte word
of every line in two banks, and w1 reads one word from each. A descriptor is
then two adjacent qwords of the 64 bytes, and a descriptor that starts in the
last qword of a line takes that qword from the odd bank of the other slot. In
such a segment a line holds the descriptors that end in it. With a segment at
0x1008, the line at 0x1000 holds the descriptors at 0x1008, 0x1018 and
0x1028, the line at 0x1040 those at 0x1038 up to 0x1068, and a segment at
0x1038 first fetches the line at 0x1000 for its first 8 bytes alone. Two rules keep the
line before in place. The walk keeps a line of such a segment after leaving
it, until it has read from the next one. And a line whose pointer starts in
the line before, if it arrives first, waits as held until that line arrives,
and that fill reads the pointer. Segment addresses must be qword aligned, and
any other fails with 0Eh.

List reads use 32 read IDs. A fetch takes an ID and the tag's free line slot
before its AR goes out. It keeps the ID until the walk pipeline takes the
fill, and the slot until the walk has left the line. Once a walk has failed (a
bad offset, a bad descriptor, a short SGL or an error on a list read) every
later segment of the tag is an error segment with the code, and a tag with its
abort mark set gets bucket segments, so a mover always reaches the last byte.

A walk of a stopped function (Function reset under Control) is treated as
one with its abort mark. w1 selects the stop bit of the walk's function, the
load's own for a load, and ORs it into the registered abort mark, so its
segments are bucket segments, it wants no refill, and the prefetch starts
no stream for it and drops its stream. The list fetch makes sure no read of
a stopped function reaches the bus later than a cycle after the stop bit
rises. Each read ID registers the stop bit of its function every cycle
(the new function in the cycle it is taken), the AR pick skips IDs whose
bit is set, and one such queued ID per cycle ends as a failed read without
a bus access. Its fill goes down the pipeline as for an SLVERR, which the
stopped walk never reaches, and a first line of a held load that ends this
way gives the report at once, so the Read dispatches and finishes. A
prefetch read of a stopped function in the holding register is answered
with one failed last beat in a cycle without read data. ``ptrwalk_func_busy``
is registered from the next state of one bit per read ID and pool line, set
when the AR register loads the read and cleared by its last beat, so it
rises with ``ptrwalk_arvalid`` and falls the cycle after the last beat has
passed the read data register. A refused refill of a stopped walk keeps its
pending bit until its retry, which finds the mark at w4 and clears it.

Refused refills
~~~~~~~~~~~~~~~

A refill that finds every list read ID taken at w4 cannot start, and the walk
would otherwise read that line only at its next operation. For a Read whose
packets the back end spreads over hundreds of open Reads, that is the next
packet of the same Read, often many microseconds later, and its segment
request then waits a whole host read. So a refused refill is kept as one bit
per tag in a pending vector of NUM_TAGS flops (``nd_ptrwalk_refill``).

Every operation that passes w4 makes the refill decision for its tag and
writes the tag's bit, whatever its type: a segment request (also one sent
again after parking), a fill, a load, a look of the list prefetch and a
retry. The bit is set when the refill is wanted and refused, and cleared
otherwise. A refill is wanted when the walk's list fetch is active, the next
slot is empty and has no read on the bus, and the walk, with this operation's
own segment already counted, still has bytes left, has not failed, has no
abort mark and waits for no first lines. A walk waits for first lines while
its want bit is set or while either slot holds a first line that is still
pending or on the bus (First list line). A load is no exception, so a PRP list
load or an SGL load without ``hold`` whose first fetch is refused sets the bit
too. A refused refill changes nothing else. The slot stays empty and the list
position (address, length and fetch state) is not advanced, so a retry finds
the same line to fetch.

So the bit clears when the refill starts, when the walk no longer wants the
line (the segment ended the transfer, the walk failed or the tag is aborted),
and at the next load of the tag. Because the vector holds one bit per tag, a
refusal can never meet a full queue. A walk whose two slots are both empty
wants one line per operation. A retry that finds an ID fetches the first of
them and writes the bit clear, and the second line is decided by the next
operation of the tag, at the latest the fill of the first line.

The write is registered once after w4 (call it w5), so that the ID search of
w4 does not reach the vector and its group pick in the same cycle. A later
operation of the tag reaches w4 four cycles after that write at the earliest,
so the writes of one tag keep their order. The abort marks and the over bits
(End of a walk) clear the bits of their tags as a level, in every cycle, and
``ctl_clear`` clears the whole vector, so no bit outlives its walk. The mask also applies to the write at
w5, so a bit whose mark is up when its write lands is never stored, even
though w4 saw the mark as it stood at w1. A mark that rises while a bit is
set clears it at the next edge. In the cycle in between the pick may still
take the tag, and that retry then finds the mark at w4 and fetches nothing.

The vector is served round robin in groups by ``nd_group_pick``, the pick
that also serves the pending records of nd_tags. A group holds min(32,
NUM_TAGS) tags, so the default build has 32 groups, the 64-tag build two and
the 8-tag formal build one group of eight. The group is chosen a cycle ahead
and registered, and the lowest set bit of the registered group is taken. The
tags at w4 and at w5 are left out of the pick, because their own write
decides the bit. A taken tag moves into a retry register, which clears its
bit, and the pick takes the next tag only once the register is empty again.
The register offers its tag at w0 as a retry operation in the last place,
after the prefetch's look, under the same rules as the other operations. It
waits while its tag is anywhere in w1 to w4 and while a load waits in a full
slice. A retry changes nothing in w2, reads no line in w1, and at w4 fetches
like any other operation, or sets the bit again when the ID went elsewhere.
When another operation of the tag reaches w4 while the tag waits in the
register, the register is emptied, because that operation writes the bit
afresh.

A retry goes only while more read IDs are free than retries are in w1 to w4,
plus one when the next free ID belongs to a first line (below). The fetch
keeps a registered count of free IDs, and the refill unit counts the retries
in the pipeline (at most four). An ID freed by a fill that w0 takes in some
cycle counts as free from the next cycle, for this gate as for every other
taker. The walker reports idle only when no bit is set, no write at w5 sets
one, the retry register is empty and no retry is in the pipeline.

Refills and first lines share the IDs as follows:

* A refill at w4 takes the free ID of its cycle, except on a first line's
  turn.
* A first line in the head register of the first-line pick takes a free ID
  that no refill takes in that cycle while no refused refill waits (a bit
  set, a write at w5 that sets one, a full retry register or a retry in w1
  to w4).
* While a refused refill waits, a first line takes an ID only on its turn,
  or once it is late (below). Every refill start while a first line waits
  gives the turn to the first lines, and a first line that takes an ID gives
  it back. On its turn the head goes ahead of the refill at w4, which is
  refused and sets its bit, and the retry gate keeps that ID back.
* First-line reads never hold more than 16 of the 32 IDs.

A first line waits from its push until it takes an ID, so the turn and the
claim also hold while its tag is pending or on its way into the head
register. A refill then finds the ID held back for a cycle or two until the
line is in the head register, and refills and first lines keep alternating
across the change of head. So with both waiting they take freed IDs in turn,
and with only one waiting it takes every ID. With no first line pending the
refills have the turn, because the last first line to leave took an ID. The
turn is one flop in ``nd_ptrwalk_fetch``, and the claim only gates
``alloc_ready``, so it adds one gate to the refill path of w4.

A line in the head register is late once it has waited ten cycles there in
which an ID was free and first-line reads held fewer than 16 IDs. A four-bit
counter in ``nd_ptrwalk_fetch`` counts those cycles and clears when the line
takes its ID, and a late line claims the next such cycle as if it had the
turn. Without it, the wait of a line off its turn ended only at the next
refill start, and that start can be held back at w0 by fills, loads and
requests for as long as they come.

The time from a refusal to the start of its refill, or to the operation that
drops it, is bounded in cycles in which a read ID is free for refills,
because only those cycles let a retry go. The round robin visits the groups
that hold a bit in turn and takes one bit per visit, so between two takes
from the group of tag T there is at most one take from each other group, and
at most min(32, NUM_TAGS) - 1 bits lie below T in its group. T is therefore
taken within NUM_TAGS takes, provided no bit below it is set again in that
time. We allow eight cycles with a free ID per take: one to load the retry
register, one at w0, four while the retry is in w1 to w4 and holds the only
free ID, and two for operations that go ahead of it at w0. With two cycles
for the write register, the bound is 8 x NUM_TAGS + 2 cycles with a free ID,
which is 8,194 at 1,024 tags and 514 at 64. A first line's turn does not
count, since ``alloc_ready`` is low in it. It is not a proof, because both
allowances depend on the traffic, and a retry of T that is refused again
counts against the same bound. The bound checker watches one refused refill
at a time and asserts the bound in every simulation run. The longest wait in
``make unit-ptrwalk`` was 1,247 such cycles at 1,024 tags and 158 at 64.

A first line's wait for its ID is bounded in cycles in which a read ID is
free and first-line reads hold fewer than 16 IDs (counted cycles). Cycles at
the cap are left out, because only first-line fills end them. A line in the
head register takes an ID within 11 counted cycles, the ten that make it
late and the one it claims, whatever the refills and the other operations
do. When the last line of one tag leaves the head register in cycle t, the
pick takes the next tag in t + 1 and the table word is in the head register
in t + 2, so a line takes its ID within 13 counted cycles of the line issued
before it.

The order of the pick is exact, unlike that of the refill retries, because
each group of the first-line vector has a pointer (First list line). Between
two takes from the group of tag T the group round robin takes at most once
from each other group, and the pointer reaches T after at most
min(32, NUM_TAGS) - 1 takes in its own group, so at most NUM_TAGS - 1 tags
are taken ahead of T. A tag pushed while the vector and the head register
are empty is in the head register two cycles later. A held load whose push
is in cycle p therefore gets its first-line ID within 13 x (L + 1) + 2
counted cycles, where L is the number of first lines issued after p and
before its own. These are at most two lines still in the head register at p
and two lines of each tag taken ahead, so L is at most 2 x NUM_TAGS and the
bound at most 26,639 counted cycles at 1,024 tags, 1,679 at 64 and 223 at
8. A second line follows within 11 more counted cycles. Both bounds follow
from the counter and the pick alone, not from the traffic, though they are
derived here and not proved. The bound
checker asserts them for every held load in every simulation run and counts
L from the first lines it sees issued.

============================ ===== ============= ================
Run                          Tags  Longest wait  Most lines ahead
============================ ===== ============= ================
``make unit-ptrwalk``        1,024 440           390
``make unit-ptrwalk``        64    83            69
``make unit-ptrwalk_refill`` 1,024 1,314         1,107
``make unit-ptrwalk_refill`` 64    53            33
============================ ===== ============= ================

The table gives the longest wait of a first line in counted cycles over the
three seeds of each run, and the most first lines issued ahead of one held
load, which need not be the same load. The longest second line took 10 more
counted cycles. The refill runs put 1,024 and 64 held loads against refused
refills while the host memory gives back one read at a time, with up to 943
loads held at once at 1,024 tags, and a burst of loads that keeps the
retries from w0 makes five or six lines late in each run.

In the case that made us add the turns, the host latency is 2 µs and the back
end interleaves 512-byte packets of 40 Reads of 256 KiB whose segments hold
64-byte data blocks. Each packet uses two lines, so the walks want about 40
refills per host read against 32 IDs, and the pending vector never empties.
Without the turns, a new held Read's first line would wait until those Reads
end, about 2.5 ms. With the turns the head register takes one of the next two
IDs that free up.

Retries also read the lines of walks that their mover has not reached yet.
A Write queued behind others has its walk loaded at dispatch, and its refill
is refused at load or at its first fill while the IDs serve walks under way.
Before retries, such a line was read only when nd_rdma reached the Write. Now
it is read as soon as an ID is free, so the list reads of a deep queue of
Writes come early. Every line is still read once, but a measurement that
starts with hundreds of Writes loaded sees those reads. In
``make top-tput_wr128k_prp`` the 60,000-cycle window moves 14.99 GB/s, where
the walker without retries moved 15.32 GB/s (14.89 and 15.26 GB/s in
``tput_wr128k_sgl``), because the list beats of the queued Writes take turns
on the read data channel.

First list line
~~~~~~~~~~~~~~~

A load with ``hold`` set (an SGL Read whose SGL1 is a Segment or Last
Segment descriptor) starts the read of the lines that hold its first
descriptor at load, into the tag's line slots, as the walk would on its first
segment request. That is one line, or two when the segment starts in the last
qword of a line (address bits 5:3 all ones), because the first descriptor
then straddles two lines. The walker reports the tag once on
``ptrwalk_first``: when the fills of those lines have been taken by the walk
pipeline, when a read returned SLVERR or DECERR, or at once when the load
itself failed the walk (a bad segment length or address). A load without
``hold`` gets no report.

The load never waits for a read ID. It records that its first lines are
wanted, and the walker issues them as IDs become free, under the rules of
Refused refills: behind the refills of walks already under way, in turns
with refused refills, and on at most 16 of the 32 list read IDs. So a burst
of new SGL Reads cannot starve the list reads of Reads that are already
moving data, and those Reads cannot starve a new one. Sixteen first lines per
host read is far more than the Reads need (about 0.1 per microsecond at
128 KiB and 3.4 at 4 KiB). Since IDs are freed by fills alone, a report never
depends on dispatch.

The first lines are read whatever the tag's abort mark, so every hold load
gets its report. An error on such a read follows the rule for lists read
ahead: it counts only when the transfer reaches the line, and an aborted tag
gets bucket segments and never does, so it completes with 07h or 08h. The
walker may read the first line at load for other SGL loads too, where that
costs nothing, but reports only those with ``hold``.

In the walker the load sets a want bit in the walk state. When the load
passes w4 the walk state is written as if the walk had fetched those lines
itself (the slots pending and marked as first lines, the list position past
them), and the lines are pushed into ``nd_ptrwalk_first`` instead of taking
an ID there and then. For the second line w3 sizes the line after the first
one as well. The push sets the tag's bit in the first-line vector (one flop
per tag) and writes the line address, the slot and whether a second line
follows into the first-line table at the tag (``nd_ram_1r1w``, 60 bits a
word). The vector holds every tag, so it never fills, however many Reads
nd_tags holds. Pending tags are picked by ``nd_group_pick`` with
``INNER_ROUND_ROBIN`` set, the pick with a pointer in every group that nd_tags
uses for ready held Reads (Held Reads). The picked tag's bit is cleared and
its table word is read into the head register, from which the fetch issues
its first line and then its second. The pick takes only while the head
register is empty, so the late ``first_take`` of the fetch never reaches the
1,024 bit clears or the group pointers. The take itself is registered, and the
bit clear, the move of the group's pointer and the look-ahead's exclusion of
the taken tag all act from that register a cycle later. Takes are at least
two cycles apart, because the head register is full in the cycle after one,
so the bit that is still set in that cycle is never taken twice. The pick
cycle thus holds only the group select, the two find-firsts and the table's
read address. A push writes the table in some cycle c and the pick can take
the tag from c + 1, when the write has landed, so the table needs no bypass.

A fill of a first line clears the slot's first-line mark and reports the tag
from w4 once the other slot holds no first line still pending or on the bus,
and the report leaves through a register. A fill whose read failed reports at
once and clears the first-line marks of both slots, so when the other line of
a two-line load returns later, its fill is an ordinary fill of a line read
ahead and reports nothing. Every hold load is thus reported exactly once,
whichever line fails and in whichever order the two return. By the time that
late fill comes, the Read may have ended and its tag may hold a new walk. The
load of the new walk cleared both slots, so the old fill finds its slot not
pending and only clears the slot's busy bit, and the new walk's own first
lines start only when that fill has passed w4 (below). An old fill therefore
never reports a later held Read on the same tag. Other SGL
loads start their first line at w4 as before, when an ID is free. Two cases
keep the want bit set past the load. A slot may still wait for a line of the
tag's previous walk, and then the first lines start when that fill passes
w4. And a look of the list prefetch at a walk that waits for its first lines
starts no stream (List prefetch).

Abort marks leave the first-line bits alone, since every hold load must get
its report. ``ctl_clear`` clears the vector, the group pointers and the head
register, which it only ever finds empty, because nd_ctl waits for
``ptrwalk_idle`` first. The walker is idle for first lines when no bit is set
(a flop holds the OR of the vector as it will be in the next cycle), the head
register is empty and no report is in its register.

As an example take the 64-tag build with every read ID but one held by walks
under way and group 1's pointer at 40. Held loads push tag 45 in cycle 300,
tag 33 in cycle 301 and tag 41, whose segment starts at qword 7 and so has
two lines, in cycle 302. Tag 45 is picked in cycle 301 and is in the head
register in 302, when the pointer moves to 46. Its line takes the free ID on
its turn. The next pick finds nothing at or above 46, wraps and takes 33,
and the one after takes 41, the first at or above 34, which issues its two
lines from one visit to the head register. If tag 34 is pushed after 41 has
been taken (a new held Read on a reused tag), it lies below the pointer at
42 and waits until the pointer wraps, where a lowest-first pick would put it
ahead of every tag still pending above it.

A segment at qword 1, 3 or 5 whose first descriptors run on into the next
line has one first line, and the other slot is empty once the load has
passed w4. The first-line mark keeps any later operation of the tag (a look
or a retry) from refilling that slot, so the next line is read only after
the first line is in, by the refill of its fill at w4.

List prefetch
~~~~~~~~~~~~~

A tag's own two lines keep a walk fed only while the list runs in long
segments. The address of the next segment is known only once the line
holding the Segment descriptor has arrived, so a list of short segments comes
in one segment per host read. With segments of three 4 KiB blocks and 1 µs
reads that is 12 KiB per µs, less than nd_rdma takes at full rate, and the
list of a command has to be read well before nd_rdma starts on it.

``nd_ptrwalk_ahead`` reads the lists of the oldest SGL walks ahead into a
pool of 32 lines, 8 for each of four streams. Every SGL load puts its tag
into a queue of NUM_TAGS entries. When a stream is free, the oldest queued
tag goes down the walk pipeline as a look operation, which changes nothing
and returns where the walk's own fetches stand: the next list address and
length and the fetch state. The stream starts there, so its lines are
exactly the ones the walk will ask for next. It reads them one by one under
read IDs 32 to 63 (stream and pool line), each into a pool line reserved
before its AR. From the line that holds a segment's last descriptor it takes
the Segment or Last Segment descriptor and goes on at the next segment
without waiting for the walk. A stream ends at the Last Segment, at a
descriptor that is not a valid pointer, after a read error, and before a
segment at an odd qword, which it leaves to the walk.

A look at a walk that waits for a pointer starts no stream. The tag stays the
candidate and goes down the pipeline again about 64 cycles later, and the
queue behind it waits. A walk that waits for its first lines (its want bit is set
or a slot holds a first line that is still pending or on the bus) is
answered the same way, so the look at a held Read is repeated until its
report has gone out, and its stream starts at the first look after that, at
the list position behind the lines that the walk has read itself. A stream
thus never reads a held Read's list before its first line, and the
candidate holds up the queue until the report, one host read after the first
line has taken its ID. In
``make unit-ptrwalk`` a held walk whose first line comes 1,500 cycles late
is looked at while it waits and gets its stream after the report.

When the walk starts a fetch, its line is compared with the next line of the
stream that has the tag. On a match the fetch takes a read ID and the line
slot as usual but puts no read on the bus, and once the pool line is in it is
copied into the slot, one 32-byte word per cycle in cycles that list beats
leave free. The fill then goes down the pipeline as for a host read, with
the error of the host read if it had one. Anything else drops the stream: a
fetch that does not match, a new load, the abort mark or the end of the
walk of the tag (End of a walk), or 32,768 cycles without a match, which is how streams of Reads whose data the
back end sends much later give their lines back. A dropped stream frees its
lines as their reads return. A line that the walk takes from a stream may
still be on the bus, and then the walk waits for that read. Its address went
out before the walk asked for the line, unless it was still waiting behind
list reads of the walk itself, which go first. The prefetch changes when
lines arrive but never what the walk does with them, and a dropped stream
only means that the walk reads its lines itself.

With commands of 4 KiB blocks in segments of three, nd_rdma finds the list
of each command from the second on already read
(``tput_wr128k_sgl``, dv/known_issues.rst).

The list of one command comes in at one segment per host read at best,
because the address of each segment is in the one before, and that sets the
limit for a Read whose packets the back end sends in a run. The lists of
``tput_rd128k_sgl`` have segments of 3, 7 or 8 blocks of 4 KiB, which is
12, 28 or 32 KiB per host read of 480 cycles, or 25.6, 59.7 and 68.3 bytes a
cycle, against the 32 bytes a cycle of D2H. Only lists of three blocks can
therefore be outrun, and only by a run of one Read's packets that lasts
longer than the lines already read for it. A Read outside the four streams
has its own two lines, which in that shape hold at least three blocks ahead
of the walk, so four of its packets within one host read can make the fourth
wait. A stream holds up to eight lines, four segments of three blocks, and
once they are used a run that goes on waits as well, whatever the prefetch
does. The back end of the test picks each packet at random among the Reads
it holds, some 500, so a run of one Read cannot be foreseen from load or
dispatch order, and four streams cover too few Reads to matter there.

End of a walk
~~~~~~~~~~~~~

A walk is over once no transfer length is left or the walk has failed, which
the pipeline sees at w4 of the operation that answers the last or the first
error segment, and once nd_rdma finishes the tag (``rdma_fin``). The finish
matters for a Write that nd_rdma stops asking for after a failed data read or
an abort, because its walk never reaches its last segment. After that the
walker puts no list read of the tag on the host port until the tag is loaded
again, so no list read of a command is presented after its CQE, which always
follows the end.

We keep one over bit per tag (``over_q`` in ``nd_ptrwalk_pipe``), set by the
finish and, from a register after w4, by the operation that ends the walk.
The next operation of the tag reaches w1 two cycles after w4 at the earliest,
so it always sees the bit. A load clears the bit while it is in w1, so that
the bit of the last walk does not mask a refill that the load leaves pending. The end is
also sent as an event, the tag at w4 or the finish, to the parts that hold
list reads. An abort mark already dropped the stream and the pending refill
of its tag at once, and an aborted walk is over when its Read has taken the
last bucket segment or nd_rdma has finished its Write.

======================== ==================================================
List read                What the end of the walk does
======================== ==================================================
refill at w4             not started when w1 read the over bit, or the
                         finish of the tag came while the operation was in
                         w1 to w3
pending refill           bit cleared as a level, as by the abort mark
walk read in the fetch   the read ID of the tag is flagged and ends as a
                         failed read without the bus, one per cycle, as for
                         a stopped function
prefetch stream          dropped, with a flag that stays set until the
                         stream starts again
held prefetch read       answered with one failed beat instead of going
                         on the bus
read in the AR register  withdrawn and ended like a queued read of its
                         kind (walk or prefetch)
read on the host port    stays until the host takes it, and the CQE of the
                         tag waits for that
look                     starts no stream
======================== ==================================================

The flags are registered, so a read that the read multiplexer takes in the
cycle the walk ends still goes out, and none goes out after that. The
multiplexer takes a list read only straight into its output register (`Host
bus`_), so the read is on the host port in the next cycle. An ID that is
taken in the cycle of a finish of its tag is flagged at once, because the
refill that took it was decided before the finish. A load at w4 flags every queued
read of its tag as well, so a read of the last walk never goes out under the
new one.

A read in the AR register of ``nd_ptrwalk_fetch`` can wait there for
thousands of cycles, behind SQE reads and while the host holds ARREADY low.
ARVALID is the register's valid bit masked with the flag of its read (the
end or stop flag of its read ID, or the dropped flag of its stream), so it
falls in the cycle after the end, before the multiplexer can take the read.
In that cycle a walk read ends as a failed read. A prefetch read gets one
failed beat in the first cycle without read data. The register is free again
in the same cycle. The handshake checker of the walker allows ARVALID to fall
without ARREADY for these cases only.

A read that is on the host port stays there until the host takes it, and
nd_tags keeps the CQE of its command back until then (`List reads on the host
port`_). A read that is already on the bus comes back as
usual. Its line lands in the line store or the pool, but a stream whose walk is over follows no pointer in
it, and a walk fill of a walk that is over starts no refill. If the tag has
been loaded again meanwhile, the fill finds its slot not pending and only
clears the slot's busy bit (First list line).

As an example take a 1 KiB Read whose list goes on for two segments past the
transfer, where the line of the first of them comes back 1,500 cycles after
its read. The stream has read up to that line when the mover takes the last
segment. When the line comes back, its Last Segment pointer is not followed
and the second segment is never read. ``make unit-ptrwalk`` runs this list
for Reads, Writes and held Reads, for Writes that nd_rdma finishes early,
and for Reads and Writes whose walks end while the host holds ARREADY low for
200 to 2,000 cycles. The bound checker asserts the rule in every run: no
list read of a tag is presented or waits on AR from the second cycle after
its last or first error segment is presented, or after nd_rdma finishes it,
until a load of the tag has passed w4.

The cost is NUM_TAGS flops and a lookup in w1 next to that of the abort mark,
a tag compare per read ID and per stream, and one more flop input to the
refill decision at w4, so the timing of the walk pipeline is unchanged.
ARVALID of the walker is a 32-way select and a gate behind its register.

Host-to-device mover
--------------------

nd_rdma serves one job queue, holding the Writes of nd_tags and the firmware
transfers in the order it accepted them. The queue holds NUM_TAGS + 4
entries, a flop FIFO of four in front of a RAM FIFO of NUM_TAGS, so that the
RAM stays a power of two deep. A tag has at most one Write job, and at most
four firmware jobs may wait in the queue, so a Write is never refused for
lack of room, only for a firmware job that takes its turn. That matters because
nd_tags dispatches in order and presents a Write to the back end only after
its job is queued. With a short queue the Writes waiting for their data would
hold every later command, Reads included, away from the back end, and the
tags would not all fill. ``make top-cc_disable_mixed`` checks that every tag
reaches the back end or the firmware when Writes are fetched ahead of Reads
at NUM_RD = 4 with 1 µs host reads.

For the oldest job nd_rdma asks the walker for up to 4 KiB at a time and cuts
each segment into reads that stay inside a 512-byte block. It keeps the bytes
of the job not yet answered, so a returned length meets one subtract and one
compare with that count before its register. A segment of 0x300 bytes at 0x80170, for example, becomes
reads of 5, 16 and 4 beats. Each read takes the next slot of the reorder ring
and is issued only when one is free, and the slot number is its ARID[5:0].
Returning beats are written at slot x 16 + beat.

Slots leave in issue order once all their beats are back, one beat per cycle,
into a realigner (``nd_rdma_pack``) that packs the bytes from byte 0 of the
H2D packet and sets TKEEP on the last beat. A firmware job writes firmware
buffer words with byte strobes instead. A bucket or error segment, an abort
mark or an earlier read error of the job makes the issue stage take a slot
without a read, so the end of the job still reaches the realigner in order.
The realigner then ends the packet with TLAST and TUSER, swallows the rest of
the job and reports the finish with the error code. The last slot of a job
waits while the job's walk is still being asked for, so the finish never lets
the tag go ahead of a segment request.

The back end learns a tag from its command, so the first beat of a Write's
H2D packet waits until the back end has taken that Write on ``be_cmd``.
nd_tags queues the job before it presents the command, presents the Writes
in job order and presents every Write whose job is queued, aborted ones
included. The realigner output therefore counts the Write handshakes
(``be_cmd_valid``, ``be_cmd_ready`` and ``be_cmd_write`` high) whose packet
has not started, and it shows the first beat of a packet only while that
count is above zero. The count is TAG_W + 1 bits wide, since every Write in
it holds a tag. The reads of the job are not held back. For example, when
the back end holds ``be_cmd_ready`` low for 1,500 cycles after a 4 KiB Write
is presented, the eight reads of the Write return into their slots and the
packet starts in the cycle after the handshake. A back end that takes
commands at once loses nothing, because the reads take far longer than the
command. Note that a firmware job behind such a Write in the job queue waits
with it, as it does while ``h2d_tready`` is low.

Each job gets a number when the request stage takes it, and the stop and
read-error logic compares these numbers between stages. They are wide enough
to tell apart every job from the request stage to the oldest slot, which is
NUM_RD + 6 jobs when every job is a single short read.

The abort marks of the tag being asked for and of the tag being cut are
selected from ``tags_abort_vec`` and registered before use, because picking
one of 1,024 bits from the port leaves no time for the issue logic behind it.
A mark is thus seen one cycle after it rises, and a read decided in that cycle
still goes out. In the same way read addresses leave through a two-entry
register slice, so ``rdma_arready`` ends in the slice and not in the issue
decision with the slot table writes behind it.

The stop of a function acts through the same registers. Beside each of the
three mark selects we select the ``ctl_func_stop`` bit of the function that
the job carries for ``rdma_aruser`` and OR it into the mark before its flop,
so a job of a stopped function is handled exactly as an aborted one. The
request stage asks the walker for nothing more, the issue stage takes a slot
without a read, and the realigner ends the H2D packet with TLAST and
``h2d_tuser``. A read decided in the cycle the stop rises still goes out,
and no read of the function is decided after that. The select is 64 to 1
on six bits, much smaller than the mark's, so it adds no stage. Note that a
read decided before the stop can wait in the spare entry of the AR slice
while ``rdma_arready`` is low and is presented when the main entry leaves,
so under back-pressure it reaches the read multiplexer later than a cycle
after the stop, as it does after an abort mark. The finish of a stopped job
may carry no error where the walk failed behind its early end, because the
segments after the early end are dropped unread.

The stages sit in modules of their own under ``nd_rdma``. ``nd_rdma_req``
holds the job queue, the request stage and the segment FIFO,
``nd_rdma_issue`` cuts the segments into reads and keeps the abort marks, the
stop state and the AR slice, and ``nd_rdma_reorder`` holds the slot ring, the
slot table, the reorder buffer and the drain into ``nd_rdma_pack``.

Device-to-host mover
--------------------

nd_wdma takes whole packets from one source at a time, the back end or the
firmware buffer, and queues their beats in a 64-beat RAM FIFO. It asks the
walker only for bytes that have arrived. While a packet is still coming in it
asks each time 1 KiB has arrived that it has not asked for yet, and for the
rest when the last beat is in. The position of each tag lives in the walker's
state, so nd_wdma keeps no per-tag offset.

``nd_wdma_pack`` holds the current input beat in a register and looks at the
queue head as the next one, so every output beat is one rotate of the two.
Each segment becomes bursts that end at 512-byte host boundaries, and a burst
is written whole into the 2 KiB burst buffer before it is queued. AW is
presented only with a whole burst in the buffer, and its beats are read into a
short W queue ahead of the AW handshake, so W follows AW without gaps. At most
two bursts wait for their W beats, so data AWs never fill the write
multiplexer's order queue and a CQE or MSI-X address behind them is taken at
once. Dropped segments (bucket, error, abort, or a tag whose earlier write
failed) are consumed at one beat per cycle.

The stop of a function counts as an abort mark on every tag of that
function. The ``ctl_func_stop`` bit of the segment's function is ORed into
the mark at both places where the mark acts: at the load of a segment,
which is then dropped whole, and in the flop that stops the active segment
part way. A beat of a stopped function is thus never put in the burst
buffer later than one cycle after the stop rises, and an open burst is
closed with the beats it already holds. Bursts already in the AW queue are
written and finish normally, because their W beats may have left ahead of
the AW. While W or the write multiplexer holds them back, the eight bursts
of that queue and the closed one can present their AW after the stop, as
they do after an abort mark.

Every AW takes the next of 64 slots in the write tracker (``nd_wdma_track``).
A slot holds the tag, a flag for the command's last burst and a finish flag.
The B responses come back in order, so each one retires the oldest slot in
its own cycle, and a slot with either flag reports the command's finish in
that cycle.

A command whose last segment is dropped (a bucket at the end of a Read, a
walk error, an abort, or a tag whose earlier write failed) has no last burst
to finish on. Its data-less end goes down the AW queue behind the command's
bursts, so when it reaches the head every write of the command is already in
the tracker. A last-slot RAM, eight tags to a word, keeps the slot of the
newest AW of each tag, and a written bit per tag says whether that word has
been written since reset or ``ctl_clear``. The end stays at the head of the
AW queue while it reads the RAM and registers the slot with the compare of
its tag and flags, and in its third cycle at the head it decides:

* The slot is live, holds the same tag and has neither flag. The command
  still has its newest write in flight, so we set the finish flag of that
  slot. If the slot retires in the deciding cycle, its retire carries the
  finish at once.
* The slot is live with the same tag but already has a flag. It belongs to
  an earlier transfer on the tag, which firmware may start before the first
  one has finished. The end waits at the head until that slot retires.
* Otherwise every write of the tag has retired. The finish leaves at once
  if no other finish takes the cycle, and else goes into a one-entry finish
  register. The register leaves in the first cycle in which no retire
  reports a finish, a waiting end may load it in the cycle it empties, and
  while it stays full the next data-less end waits at the head of the AW
  queue.

The status of a finish is the command's write error first (an error response
to any of its writes, kept per tag), then the error of the slot, then that of
the data-less end. Take two Reads A and B, each a 512-byte data block and a
512-byte bucket, whose write responses arrive in cycles t and t + 1. Both
ends find their own write still in flight and flag it, so A finishes in t and
B in t + 1. Had A's response come before its end was checked, A would finish
two cycles after its end reached the head of the AW queue, whatever happens
to B's writes.

Because a retire goes ahead of the register and of a free end, the tag and
function of ``wdma_fin`` depend on the B response of the cycle, as its valid
and status do. Reset and ``ctl_clear`` clear the written bits, the flags,
the end in its check and the register, and ``wdma_idle`` stays low while any
of them holds work.

The walk state of every tag holds its function, so every list fetch carries
it on ``host_aruser`` and every segment hands it to nd_rdma and nd_wdma.
nd_rdma keeps the function of a job beside its tag in the job queue and
hands it through the segment FIFO and the cutting stage to the AR slice, so
every data read of the job carries it. nd_wdma keeps the function of each
segment answer in its segment FIFO and its burst queue and puts it on the
burst's AW. A burst ends at the end of its segment, so it never mixes tags
and never mixes functions.

Completion engine
-----------------

nd_cq runs the records of nd_tags, which sends replays ahead of fresh records,
through four stages behind a skid buffer of one record.

===== ======================================================================
Stage Work
===== ======================================================================
C0    register the record, read the CQ context and the consumed head of the
      record's SQ
C1    hold the context and apply the head doorbells and own tail writes
      that commit while the record waits here
C2    decide with the live head, which includes a head doorbell committing
      in that cycle. Park if the CQ is full, or if the record is fresh and
      the CQ has parked tags or a replay in flight. Otherwise take slot tail
      with the current phase and write tail + 1 back (0 with the phase
      inverted at the wrap)
C3    present the CQE write address, and push the beat into a W queue and
      the entry into the outstanding FIFO
===== ======================================================================

``tags_rec_ready`` is the inverted valid bit of the skid buffer, so the C2
decision never reaches nd_tags in the cycle it is made. A record offered while
C0 is free or leaving goes straight into C0 and costs no cycle. A record
offered while C0 stalls is taken into the skid buffer and moves into C0 when
C0 leaves, and ready is low for the cycle it waits there. The stages still
take one record a cycle, and a stall leaves one empty input cycle behind it.
Each stage carries the due mark of its record and a late bit, which C3
turns into the hints of its address (see `Host bus`_).

A stalled C2 decision is taken again every cycle with the newest head. C2
keeps the compare of tail + 1 with its registered head in a flop and compares
tail + 1 with the doorbell value beside the queue ID compare, so a doorbell
reaches the decision through two compares and a 2:1 mux. Both successors of
the tail are formed in C1, so back-to-back records to one CQ take consecutive
slots. The CQE address adds the slot into bit 12 and up only, because the base
is page aligned. C2 adds the 8 slot bits into bits 19 to 12, and their carry
enters each 11-bit group of the base above bit 20 only if the groups below it
are all ones. C1 registers those all-ones flags, so no carry ripples through
all 44 upper bits.

The held context of C1 loads every cycle, because a record that enters C1
takes the read port's answer in its first cycle and nothing reads the flops
then. Only the record, the valid bits and the C2 stage wait for the stall
decision.

The tail write to nd_qctx is registered and leaves one cycle after the post.
A record that enters C1 in that cycle gets a context read that misses the
write, so C1 applies it. The CQE address still leaves C3 in the cycle after
the post. A head doorbell check in nd_regs sees the new tail in the same
cycle as that address, which only keeps it conservative, because the host
cannot see the CQE before its write. The skid buffer and the registered tail
write cost the CQE no cycle, and the last data response is followed by the
CQE address 7 cycles later when idle (``make top-latency``) and at most 8
under 512-byte reads (``make top-tput_rd512``).

The outstanding FIFO holds 64 CQE writes. On each B response the tag is freed,
and with IEN set and an OKAY response the vector goes to nd_irq one cycle
later. An error response sets CSTS.CFS and posts EV_CQE_WR_ERR instead.
Each CQ also counts its CQE writes from post to B response, for queue
deletion. Both next values of a count, with a post and without, are formed
ahead, so the post, which follows the AW ready of the write multiplexer
late in the cycle, only picks one.

A parked tag joins its CQ's holding list. Head, tail and count of each list
are flops, with a flop beside each count that tells a list that is not empty,
and the links sit in a RAM of NUM_TAGS entries, so the lists hold every tag
and never back-pressure the join. A CQ is marked for draining when a head
doorbell commits on it while it has parked tags or a replay in flight, and
when a fresh record parks although the live head leaves room. A replay that
still finds the CQ full goes back on the front of its list. The rules and the
cases they cover are in :doc:`protocol`.

The drain engine picks a marked CQ round robin and asks nd_tags to replay its
list head, with one replay in flight per CQ, from the request until the record
leaves C2. It runs in two registered steps:

======= ================================================================
Step    Work
======= ================================================================
pick    find the next marked CQ above the round-robin mask and register
        it one-hot, along with the new mask
request read the picked CQ's list head into the request register that
        drives ``cq_rpl_valid`` and ``cq_rpl_tag``
======= ================================================================

The pick loads only while the pick or the request register is empty, which
is known from flops, so ``cq_rpl_ready`` never reaches the 129-way search.
The search leaves out the CQs held in both registers, and a picked CQ stays
eligible until it is popped, because only a pop or a replay of that CQ
changes its list or its mark. A popped CQ's new list head arrives from the
link RAM a cycle later, while the CQ already has its replay in flight. The
discard that drains every list at a controller reset reaches the pick a
cycle late. The request costs one cycle more than a search straight into the
request register, and with nd_tags ready every cycle the drain issues two
requests in three cycles.

With functions C1 also reads the CQ's owner with the CQ context, and C3 puts
it on ``host_awuser``. The outstanding FIFO keeps the owner beside the tag,
so an error response sets CFS of the CQ's owner (``cq_cfs_func``) and its
event carries that function. The record carries the local SQID of its command,
which goes into the CQE's SQID field, while the global SQID still addresses
the SQ head read in C1. No stage is added.

A function reset stops the CQE writes of its function (``ctl_func_stop``).
C2 and C3 each keep a flop with the stop bit of the owner of the record
they will hold in the next cycle, selected from ``ctl_func_stop`` by the
owner that C1 read (or that the stage already holds). A record in C2 whose
flop is set is freed without a CQE, as under ``ctl_discard``, and neither
parks nor posts. A record in C3 whose flop is set before its address has
shown on the port is freed too, and its slot stays unwritten, since the
tail write has already left and the clear step deletes the CQ anyway. An
address that has shown stays until it is taken, as AXI requires. So an
address decided in the cycle the stop rises never shows, and no new CQE
address of the function shows from the cycle after the stop. The free
channel serves B responses first, then C3, then C2. The stop flops only
gate the existing decisions, so the CQE latency is unchanged.

Parked tags of a stopped function would wait for a head doorbell that the
host never writes. nd_cq therefore keeps the stop bit of every CQ's owner
in flops, selected by the owner flops of nd_qctx (``qctx_cq_owner_vec``),
and the drain treats every CQ whose flop is set as marked. Each parked tag
is replayed through nd_tags and freed in C2 like any other record of the
function.

``cq_func_busy`` tells nd_ctl which functions still have work here. A CQ
is busy with a record in the skid buffer or C0 to C2, a parked tag or a
replay in flight, or a CQE write from its post to its B response (the same
per-CQ busy that a queue deletion waits on). Each function ORs the busy bits
of the CQs it owns, by the owner flops, and the output is the OR of that
term in the last two cycles, registered. It is high from the second cycle
after a record arrives and falls in the third cycle after the B response
of the function's last CQE write.

Interrupts
----------

nd_irq counts CQE responses per vector. A vector with coalescing on fires when
its count passes the threshold or its timer expires. Vector 0 and vectors with
coalescing disabled fire on every CQE. Every vector starts with coalescing
disabled, which fires as a threshold of 0 would, so only a vector that
firmware has set counts as coalescing when nd_irq classes its traffic (see
`Host bus`_). The timers are swept from a 100 us prescaler, one vector per
cycle. The configuration survives a controller reset.

The vector that nd_cq sends with a CQE response is registered first, together
with its one-hot decode, and the next cycle decides the fire from that
register. When an unmasked vector fires and the message queue has room, nd_irq
reads its MSI-X table entry in that decision cycle. The answer arrives a cycle
later and is the head message at once if the 4-entry message queue is empty,
so its address goes to the write multiplexer in the cycle of the answer.
Otherwise it goes into the queue, whose room was taken when the read went out.
The message address leaves from the head, and its single beat waits apart in
a W queue. The event register costs one cycle and the fall-through of the empty queue
wins it back, so an idle CQE response is followed by the MSI-X address on the
host port 4 cycles later (``make top-latency`` measures 4):

===================================================== ======
Step                                                  Cycles
===================================================== ======
nd_cq registers the vector                            1
nd_irq registers the event                            1
fire decision and table read                          1
write multiplexer register (the answer is AW valid)   1
===================================================== ======

A message that waits behind others in the queue gains nothing from the
fall-through, so under bursts of CQE responses faster than one every two
cycles the event register adds its cycle to the wait, which gives the bound
of 2n + 9 cycles for n vectors in :doc:`interface`, or 2n + 7 at the AW port
of nd_irq. The full burst of ``make unit-irq`` sees 13 cycles there over 7
vectors and 31 over 16.

A fire that cannot be served at once, or any fire on a masked vector, sets the
vector's pending bit, and later events of the vector merge into it. Pending
unmasked vectors are served round robin, one per cycle
when the table port is free. The scan works on a flop vector of the pending
bits masked with the masks of the cycle before, so a mask change reaches the
129-way pick only a cycle late. In the cycle that a mask rises on any vector
of that flop vector the scan serves nothing, so no vector is read while it is
masked. Every queued message carries its vector one-hot, and the mask check
as its address leaves is one AND-OR over the masks. The PBA shows the pending
bits of masked vectors. A 64-entry tracker keeps the vector of every message
until its B response. The vector enters the tracker a cycle after the address
handshake, which the response cannot overtake, and an error response sets
CSTS.CFS and posts EV_MSIX_WR_ERR.

A message still in the queue answers every later event of its vector,
because its address leaves after them. So nd_irq keeps a queued flag per
vector, set by the table read and cleared when a message of the vector
leaves the head, taken or dropped. A fire of an unmasked vector whose flag
is set merges into that message, with no table read and no pending bit.
Threshold and timer fires merge the same way. If a mask later drops the
message at the head, the drop sets the pending bit, so the merged events
are still answered after the unmask. Take five CQE responses on vectors 1,
2, 1, 3, 1 in consecutive cycles while the host holds back the message of
vector 1. The queue then holds one message each for vectors 1, 2 and 3, and
the last two responses of vector 1 merge. Without the flag the queue would
hold five, and while CQE and MSI-X addresses alternate in the write
multiplexer it drains no faster than new messages arrive, so paced
responses after such a burst would wait behind messages that nobody needs.

The flag of a taken message is cleared from the tracker push register, a
cycle after the address handshake, which keeps the handshake off the 129
flags. A fire in that cycle still merges. Its CQE response came at least two
cycles earlier, and the address is on the host port by then. A pending
vector whose flag is set stays out of the scan until its message has left,
so no vector ever has two messages of one owner between table read and
head.

With functions nd_irq takes the mask of every vector from nd_regs with the
function term already ORed in, so its one AND-OR check as a message leaves
is unchanged, and the PCIe MSI-X Enable and Function Mask no longer reach
nd_irq. The per-function MSI-X enable and function mask act from the
second cycle after they change at the port, which is far inside any
configuration write. The table answer brings the vector's owner from the
owner flops, the message carries it, and it leaves as ``host_awuser``. The
tracker keeps it with the vector, so an error response sets CFS of the
function the message was sent for (``irq_cfs_func``), even if the vector
has moved since. nd_sqfetch likewise sets CFS of the SQ's owner on a failed
SQE read.
``regs_vec_clear`` clears the pending bit, count, timer and queued flag of a
vector that changes owner and turns its coalescing off. It is held two
cycles, so a message of that vector that meets the new mask in those cycles is dropped
rather than marked pending. A message can also wait longer than that in the
message queue, behind one of another vector that the host holds back. To
cover it, every vector has a generation bit that flips in the first cycle of
its clear, and every message carries the generation of its table read (the
old one for a read in a clear cycle). A message of an older generation that
meets the mask is dropped without setting the pending bit. The queued flag
follows the same rule. A read in a clear cycle does not set it, and only a
message of the current generation clears it as it leaves, so a CQE of the
new owner never merges into a message read for the old one. Two owner
changes of one vector while an old message still waits bring the bit back
to its old value. That message would then set the pending bit of the new
owner, or clear its queued flag early, so the new owner could see one
spurious message. No message
goes out under the wrong function in that case.

``irq_func_busy`` tells nd_ctl which functions have a message on its way.
The function of a message is known only from the table answer, so nd_irq
counts the messages of every function from the answer until the B response
or the drop of a masked message, and registers a busy bit from the next
count. A function is busy from the second cycle after the table read. An
answer dropped at once under a mask still makes its function busy for one
cycle. The stop of a function reaches nd_irq only through the vector masks
from nd_regs.

Control
-------

nd_ctl has one state machine for enable, controller reset and shutdown, and a
second one for queue deletions, so a deletion can finish while the host resets
or shuts down the controller.

========== ================================== ==============================
State      Entered                            Action
========== ================================== ==============================
IDLE       after reset or a drain             nothing is granted
FAIL       CC.EN set with a bad setting       CSTS.CFS set, RDY stays 0
READY      CC.EN set with good settings       admin pair loaded, RDY set a
                                              cycle later
SHN_WAIT   CC.SHN written                     SHST 01b, I/O fetch stopped,
                                              firmware asked, then a wait for
                                              its acknowledge, for every
                                              tag in use to sit with
                                              firmware and for every unit
                                              that moves host data to be
                                              idle
SHN_DONE   shutdown finished                  SHST 10b
DRAIN      CC.EN cleared while running        every tag aborted, completions
                                              discarded, firmware asked to
                                              release its tags, then a wait
                                              until every unit is idle,
                                              ``ctl_clear`` and RDY 0
========== ================================== ==============================

The waits end on the state of the fetch path itself, whatever its depth. A
fetch on its way to an SQ count is always seen in one of the following, and
each hands over to the next in the same cycle:

================================= =============================================
State                             Held from and to
================================= =============================================
``qctx_sq_work[q]``               a doorbell commit until the fetch head
                                  catches up, or the SQ is disabled
``sqarb_sq_busy[q]``              the work register of nd_sqarb, the candidate
                                  registers, and the grant until
                                  ``sqfetch_done``
``tags_qidle[q]`` low             the fetch count (F2) until every tag of the
                                  SQ is free
================================= =============================================

An SQ deletion disables the SQ and marks its tags with 08h at once, then waits
until all three are clear for the SQ in one cycle. Take a grant of SQ 5 that
waits at nd_sqfetch behind four queued reads when the deletion comes: the
grant keeps ``sqarb_sq_busy[5]`` set for as long as it waits, its zero-length
fetch after the disable drops it, and the SQEs of the queued reads count in
nd_tags until their tags are freed with 08h. A CQ deletion waits until the CQ
has no parked tag, no record in nd_cq and no CQE write outstanding, then
disables it. The controller reset drain ends when no grant of either class is
in flight (``sqarb_gnt_busy``) and every unit is idle in two cycles running,
and shutdown when no I/O grant is in flight, every hardware tag is free and
the movers are idle. A stop blocks the grant in the cycle it is raised, so
nothing enters the arbiter's grant register after the drain begins.

With functions nd_ctl also enables the VFs. nd_ctl registers the CC.EN bit
of every function, and a VF's CC.EN rising while its RDY is 0 is kept as a
pending bit, and so is a rise while a reset of the VF runs. A rise while
RDY is 1 and no reset runs is ignored, because a second load would
overwrite a live admin pair. The pending
VFs are served one at a time in round robin, and none is served while the
PF's controller reset drain runs, so an enable that rises then waits for
the drain to end. For each, nd_ctl reads the VF's CC, AQA, ASQ and ACQ from
nd_regs, makes the checks of the release and also CC.AMS = 0, ONLINE,
QCOUNT >= 1, VCOUNT >= 1, TAG_QUOTA > R and that global pair QBASE exists
neither as an SQ nor as a CQ (``qctx_pair_valid``), and then either loads the
admin pair through nd_qctx and raises the VF's RDY in the cycle the pair
exists, three cycles after the load pulse, or sets the VF's CFS. The checks
also require 1 <= QBASE <= NUM_IOQ and VBASE <= NUM_IOQ, because nd_qctx
ignores a load outside the I/O pairs and RDY would then rise on no pair. A
served VF whose CC.EN has fallen again by the time of the register read is
dropped, and a rise after that read is kept pending. A rise of the VF in
service up to its register read is taken by that service, and a rise after
its load is stored only, as a rise while RDY is 1 is, so a live pair is
never checked or loaded again. CFS of a VF clears in any cycle in which its CC.EN and RDY are both
0, and that clear wins over an error pulse of the same cycle.

The enable runs as follows, one register stage each, with c0 the cycle in
which the pending VF is picked:

===== ==============================================================
Cycle Work
===== ==============================================================
c0    round-robin pick of a pending VF, its pending bit cleared
c1    ``ctl_vf_cfg_rd_valid``, the VF's table entry registered
c2    the register answer checked with the entry and
      ``qctx_pair_valid``
c3    ``ctl_vf_load_valid``, or CFS of the VF set a cycle earlier
c6    RDY of the VF
===== ==============================================================

A check that meets the start of the PF's drain loads nothing and sets the
pending bit again, so the enable is served after the drain. When the drain
ends, CFS is set for every VF whose CC.EN is 1 and whose enable is not
pending. A load in flight at that point cannot outlive the drain, because
the drain takes at least two cycles after its start and ``ctl_clear`` wins
over the load's writes in nd_qctx. Enables are not on a throughput path. A VF's
CC.SHN is not acted on yet, as :doc:`interface` states. The controller
reset of the PF drains the whole block as before, and when it ends it also
clears RDY of every VF and sets CFS of those whose CC.EN is 1.

Function reset
~~~~~~~~~~~~~~

nd_ctl keeps, per VF, a reset flag, the causes merged into it (FLR,
firmware), the FLR handshake state and the CSTS of the VF, all in flops.
Every VF whose cause is seen in cycle x is taken in x + 1 (its reset flag
and ``ctl_func_rst_take`` bit), and its bit of ``ctl_func_stop`` rises in
x + 2. There is no per-function state machine: the stop, the wait and the
clear steps of all VFs are vectors of NUM_FUNC bits. With NUM_VF = 0 none
of this is built and the FLR done port is 0. ``ctl_clear`` leaves the
reset flags, causes and FLR state alone.

The stop is carried out in the units. Every unit that decides a host
transaction, an SQ grant, a dispatch or a CQE write does so with the
function that travels with the work, and treats a function whose stop bit
is set as follows:

=========== ===================================================================
Unit        Work of a stopped function
=========== ===================================================================
nd_regs     doorbells dropped (no commit, no event); the function term of the
            vector masks includes the stop bit, so messages and the pending
            scan of nd_irq treat the function's vectors as masked
nd_sqarb    the function's SQs leave the work register and are no candidates;
            a grant already registered goes on to nd_sqfetch
nd_sqfetch  a grant not yet at its AR decision (F2) is retired without a
            read, as a zero-length fetch, and a queued AR not yet shown is
            dropped; the SQEs of a read already issued or dropped from the
            queue are dropped at retire, as after a failed read but without
            CFS or an event, and their counts fall
nd_tags     an SQE of the function not yet dispatched (to the back end, the
            mailbox or the hold) is dropped at decode and its tag freed
            without a record, as a dropped SQE is
nd_ptrwalk  no list or first-line read; segments are bucket segments, as for
            a tag with its abort mark, and a held Read's first-line report is
            given without the read
nd_rdma     a job of the function is treated as a job whose tag has its abort
            mark: no host read, and its H2D packet ends with ``h2d_tuser``;
            a read already in the AR slice still goes out
nd_wdma     bytes are consumed without a host write, as for an abort mark; a
            burst already in the AW queue is written
nd_cq       no CQE write: records of the function are freed as under
            ``ctl_discard``, and every CQ whose owner is stopped and that has
            parked tags is marked for replay, so its parked tags are freed the
            same way
nd_irq      nothing new: its messages are masked by nd_regs, and the pending
            bits are cleared by the clear step
=========== ===================================================================

Each unit registers the bit of the function it is deciding for (a
NUM_FUNC-to-1 selection of the flop vector), so a transaction decided in
the cycle the stop rises can still leave the unit one cycle later, and
none after that. The host multiplexers add their register slices, which is
why the port rule is x + 6. The movers decide a read or a burst ahead of its
address, and what they decided before the stop can still wait behind
back-pressure, as the sections on the two movers describe. nd_cq takes the owner of every CQ from owner
flops of nd_qctx (``qctx_cq_owner_vec``), since its parked CQs are found by
owner and not through a record.

Each VF in reset waits until, in two cycles running, it holds no tag
(``tags_func_count`` of the function is 0, which covers SQEs in flight,
walks, data moves and firmware-held commands), nd_sqarb has no SQ of it in
its work, candidate or grant registers and no grant of it is in flight to
nd_sqfetch (``sqarb_func_busy``), nd_ptrwalk has no list, prefetch or
first-line read of it outstanding (``ptrwalk_func_busy``), nd_cq has no
record, parked entry or unanswered CQE write of it (``cq_func_busy``),
nd_irq has no message of it between the table answer and its B response
(``irq_func_busy``), the queue deletion machine is not working on a pair
it owns, and no enable of it is in service (from its pick to its RDY or
CFS). Each busy vector is registered in its unit. ``cq_func_busy`` falls
in the third cycle after the B of the last CQE write. The message of that
CQE is read from the MSI-X table in the second cycle after the B and makes
``irq_func_busy`` rise in the fourth, so at most one cycle between them has
neither bit high, and the two cycles running cover that hand-over.

nd_ctl counts the idle cycles only while the stop bit is high, and the wait
of a VF is over in the cycle after its second idle cycle. A VF with nothing
in flight is therefore picked at x + 4 at the earliest, its clear pulse
comes at x + 5 and its reset ends at x + 10. The deletion machine holds the
wait of the owners of both the SQ and the CQ of the pair it works on, taken
from ``qctx_sq_owner`` and ``qctx_cq_owner_vec`` when the deletion is
accepted, from that cycle until its done. A deletion accepted in the pick
cycle itself is not seen. It can only be on a pair that is idle, so it ends
a few cycles later, before the VF can be enabled again.

A VF whose wait is over joins the clear vector. A round-robin pick takes
one VF of it per clear step, and its payload is latched at the pick:

===== ==============================================================
Cycle Work
===== ==============================================================
c0    round-robin pick of a VF whose wait is over, causes latched
c1    ``ctl_func_clear_valid`` with the function, ``flr`` (an FLR or
      FW_FUNC_RESET in the reset), ``regs`` (an FLR in the reset) and
      ``offline`` (a FW_FUNC_RESET in the reset)
c2    nd_qctx disables every SQ and every CQ the function owns, each
      by its own owner flops; nd_regs raises ``regs_vec_clear`` for
      every vector the function owns and, with ``flr``, sets their
      mask bits; with ``offline`` it clears ONLINE of the function
c5    nd_regs has written CC, AQA, ASQ and ACQ of the function to 0
      (with ``regs``)
c6    RDY of the VF 0, CFS cleared (FLR) or set (FW_FUNC_RESET without
      FLR, CC.EN 1), the stop bit and RIP cleared, FLR done raised; the
      next pick may be taken
===== ==============================================================

A cause taken for a VF in reset before its pick (c0) is merged into it. A
cause taken from c0 on is kept and starts a new reset in the cycle after
c6. The level cause (CC.EN 0 with RDY 1) is not taken while the VF is in
reset. The VF enable machine serves no VF that is in reset or has a reset
due (a cause kept from c0 on, or taken in c6), and a CC.EN rise during the
reset stays pending. If the FLR request falls before done has risen, done
is not raised and ``ctl_func_flr`` falls once the reset has ended. An enable in service when a reset of
its VF is taken holds the wait until its RDY or CFS, and its pair is then
disabled by the clear step, so RDY is 0 at the end of every reset. The
PF's drain and the VF resets run side by side, and each ends on its own
conditions; a clear step that meets ``ctl_clear`` leaves the same state
behind.

Host bus
--------

The read multiplexer passes AR in fixed priority (nd_sqfetch, nd_ptrwalk,
nd_rdma) through a register slice. nd_sqfetch and nd_ptrwalk are bounded by 16
and 32 reads outstanding, so nd_rdma cannot starve. A list read of nd_ptrwalk
is taken only when it goes straight into the output register of the slice,
that is, with the spare register empty and the output register empty or
taken by the host in that cycle. Otherwise it waits in the walker, which can
withdraw it when its walk ends (End of a walk), and nd_rdma waits behind it.
nd_sqfetch keeps its priority and may still use the spare register, so the
idle doorbell latency is unchanged. The ARREADY of nd_ptrwalk therefore
follows the host's ARREADY within a few gates, as the AWREADY of the write
multiplexer does. R comes back through one register and is steered by
RID[7:6]. The write multiplexer passes AW through a register slice, nd_irq
and nd_cq by the deadline rule below and nd_wdma after both, and queues the
source of every AW, so W follows AW order one whole burst at a time. Each
source may have a share of bursts whose AW has gone ahead of their last W beat
(16 for nd_irq, 8 for nd_cq, 4 for nd_wdma). nd_cq and nd_irq keep their
single beat in a W queue apart from the address, so their next AW never waits
for data bursts that the W channel still owes. B is steered by BID, and each
source has one write ID, so its responses return in issue order.

The walker sends the tag of each list read beside its address
(``ptrwalk_artag``). A register beside the read slice holds the tag of the
walker read in the output register, set when the read is taken and cleared
by the host's handshake. Its next state goes to nd_tags, which keeps the CQE
of that tag back until the host has taken the read (`List reads on the host
port`_).

Between a CQE address and an MSI-X address the write multiplexer serves the
earlier deadline first. Each source says how many cycles its address may
still lose and meet its bound, and the CQE address goes first only when it
has fewer. On a tie the MSI-X address goes, so a message at its idle bound,
which has none to lose, never waits.

nd_cq gives two hints with its address. nd_tags marks a record due when it
reads it at once on the data write response that finished the tag, or in
one of the first two cycles after the host takes the list read that held it
(``tags_rec_due``). Its CQE address then has one cycle to spare against its
bound (8 cycles from that response, where the idle path takes 7), or two for
a released record read in the first of those cycles. A due record is late
once it has no cycle left to give. nd_tags marks a released record read
after those two cycles late (``tags_rec_late``, see `List reads on the host
port`_), and nd_cq marks any due record late that is held at the port of
nd_tags, taken into the skid buffer, or held in a stage.
A CQE address that waits holds back every record
right behind it up to the first empty stage, so ``cq_aw_due`` and
``cq_aw_late`` cover that whole run, from C3 back to the skid buffer. The
CQE address may lose one cycle while a record of the run is due, none once
one is late, and as many as the MSI-X source can offer otherwise.

nd_irq gives ``irq_aw_slack``, the cycles its head message may still lose.
A message read at once on its CQE event shows its address 3 cycles after the
response, so it may lose its bound less 4: none at the idle bound, 2 in
paced traffic and 7 in a faster burst, where we take the bound of 11 for one
vector so that the count fits in 3 bits. The slack of every queued message
counts down while it waits, and an entry is kept at or below the slack of
each message behind it less their distance, because a head that waits holds
the queue back. A coalesced fire read at once gets 7 when another CQE event
came in the 30 cycles before it and none otherwise. A message read from the
pending vector, every timer fire among them, starts with none, and while a
pending vector waits for the table port nd_irq offers none at all. The hint
leaves a flop.

The class of each message comes from the CQE events that nd_irq has seen.
Only unmasked events of vectors without coalescing count. A class starts
again after 4 cycles without such an event, a second one within that time
makes the traffic paced, and one in the next cycle makes it a faster burst
until the class starts again. The interface lets a class go on for as long
as a message is still owed as well, so ours never lasts longer than the
interface's, and the bound we take is never above the one that applies.

For example, take three Reads whose last data responses come in cycles 0, 1
and 2, so their CQE addresses show in cycles 6, 7 and 8 and must be taken by
7, 8 and 9. Two messages in paced traffic show in cycles 6 and 8 with 2
cycles of slack each:

===== ============================= ============================== =========
Cycle CQE address (hints)           MSI-X address (slack)          Taken
===== ============================= ============================== =========
6     Read 0 (due)                  message 1 (2)                  Read 0
7     Read 1 (due)                  message 1 (1)                  message 1
8     Read 1 (late)                 message 2 (2)                  Read 1
9     Read 2 (late)                 message 2 (1)                  Read 2
10                                  message 2 (0)                  message 2
===== ============================= ============================== =========

Each CQE address reaches the host within 8 cycles of its response, and the
messages 5 and 6 cycles after theirs. A fourth Read due in cycle 9 would
need a sixth address in the five cycles from 6 to 10. No order meets both
bounds then, and the tie in cycle 10 goes to message 2, so the fourth CQE
address follows its response by 9 cycles.

Both multiplexers pass ``aruser`` or ``awuser`` with the address through
the same register slice, so the function of each transaction is chosen by
its source and never by the multiplexer.

Five rules keep the block free of deadlock.

#. A read master reserves room for every beat before its AR (a fetch slot,
   the tag's line slot, a prefetch pool line, a reorder slot), and RREADY is
   high outside reset.
#. A write master presents AW only with its whole burst buffered, and BREADY
   is high outside reset.
#. ``be_done_ready`` is high outside reset, because the table already holds
   the tag. D2H back-pressure waits only on host writes.
#. The holding lists and the join hold every tag, so neither back-pressures,
   and every tag has list line slots of its own.
#. A CQE waits only for the host to accept a list read of its command that is
   on AR, and that read needs nothing more from the block, so the wait
   depends on the host alone.

RAMs
----

Every RAM sits behind ``nd_ram_1r1w``. Arrays of 4,096 bits or less become
flops, larger ones are tiled from the ASAP7 register-file macros.

======================= ========== ============== ===========================
RAM                     Unit       Words x bits   Content
======================= ========== ============== ===========================
fetch buffer            nd_sqfetch 256 x 256      16 slots of 512 B
static SQ context       nd_qctx    128 x 90       base, size, CQID, owner,
                                                  local QID
static CQ context       nd_qctx    128 x 83       base, size, vector, IEN,
                                                  owner
queue sizes             nd_qctx    128 x 44       sizes and owners for the
                                                  doorbell check
record table            nd_tags    1024 x 54      SQID, CQID, CID, nd_rdma
                                                  error, function, local
                                                  SQID
status table            nd_tags    1024 x 15      status
dword table             nd_tags    1024 x 64      DW0, DW1
write error table       nd_tags    1024 x 8       nd_wdma error
held commands           nd_tags    1024 x 80      NSID, SLBA, NLB, FUA of
                                                  held Reads
queue table             nd_tags    1024 x 33      SQID, CID, credit class,
                                                  function, epoch
free tags               nd_tags    1024 x 10      FIFO
walk state              nd_ptrwalk 1024 x 276     walk position and
                                                  function per tag
line store, even words  nd_ptrwalk 2048 x 256     two 64 B lines per tag
line store, odd words   nd_ptrwalk 2048 x 256
prefetch queue          nd_ptrwalk 1024 x 10      SGL loads, oldest first
prefetch pool           nd_ptrwalk 64 x 256       32 lines of 64 B
first-line table        nd_ptrwalk 1024 x 60      first line address, slot
                                                  and second line of held
                                                  Reads
reorder buffer          nd_rdma    768 x 256      NUM_RD slots of 512 B
beat queue              nd_wdma    64 x 257       D2H beats and TLAST
burst buffer            nd_wdma    64 x 256       2 KiB
holding links           nd_cq      1024 x 10      next tag of each list
MSI-X table             nd_regs    129 x 96       address, data
mailbox                 nd_regs    32 x 544       SQE, tag, SQID, function,
                                                  local SQID
VF admin registers      nd_regs    32 x 152       AQA, ASQ, ACQ of each VF
data buffer             nd_regs    128 x 256      4 KiB
======================= ========== ============== ===========================

Latency paths
-------------

The registers on the path of each latency target are listed below, one cycle
each. The measured results are in the README and in :doc:`verification`.

======================== ==================================================
Path                     Registers
======================== ==================================================
doorbell handshake to    nd_regs L and C, the work vector in nd_qctx, the
first SQE AR             work register and the two stages of nd_sqarb, the
                         F1, FS and F2 registers of nd_sqfetch, the read
                         multiplexer slice (ten)
last data B to CQE AW    the J0 event register of nd_tags (nd_wdma presents
                         the finish in the cycle of the response), the record
                         register of nd_tags, C0 to C3 of nd_cq (four), the
                         write multiplexer slice
host AR handshake of a   the copy of the list read register in J0 of
list read held on AR to  nd_tags, the record register of nd_tags, C0 to C3
CQE AW                   of nd_cq, the write multiplexer slice
CQE B to MSI-X AW        the vector register of nd_cq, the event register
                         of nd_irq, the table answer (the message queue is
                         passed by when empty), the write multiplexer slice
======================== ==================================================

The CQE path has one cycle of slack, which an MSI-X address may take in the
write multiplexer. The join serves a data write response ahead of every other
finish, so the record loses no cycle there, and the multiplexer serves the
earlier deadline first (see `Host bus`_). Once a message has taken the cycle,
the CQE addresses of the run behind it go ahead of every message that can
still wait, and a message read at once can wait for two of them in paced
traffic and seven in a burst. Up to three Reads whose last responses come in
consecutive cycles therefore keep 8 cycles against such messages, while every
message keeps its bound. Four or more can meet more messages than the run
leaves room for, and then one CQE address comes 9 cycles after its response,
as the example in `Host bus`_ shows. A late CQE address also loses to a
message read from the pending vector, every timer fire among them, and to a
coalesced fire with no other CQE event in the 30 cycles before it, since these
offer no slack. The hints do not see a record at the port of nd_tags, so a
Read there behind four records without a bound can lose its cycle before nd_cq
marks it late.

Functions add no register to these paths. On the doorbell path the
function's QBASE, QCOUNT and RDY are selected in the handshake cycle from
registered inputs, L gains an 8-bit add ahead of the lookup address, and C
gains a 6-bit owner compare beside the value compares in nd_qctx, so the
count stays at ten for a doorbell of every function. On the CQE path the
owner is read in C1 with the CQ context, so the count stays at eight. On
the MSI-X path the owner comes with the table answer and the function term
of the mask is registered ahead, so the idle count stays at four. The
urgent SQ of the PF waits behind at most one admin grant, as with one admin
SQ, so its bound of 24 cycles holds with every queue of every function
ringing. Near the PF's quota the urgent SQ is also held until that admin
grant's fetch ends (``sqfetch_done``, five cycles after the grant is
taken). ``make top-sriov_urgent_quota`` measures the bound near the quota,
but with no admin fetch in flight. These counts are by design and are still to be measured by ``make
top-latency`` on a VF queue once the RTL exists.

Timing at the slow corner allows about one 32-bit add per stage. SQE and CQE
addresses add at most 20 bits into bit 12 and up, data read addresses in
nd_rdma are concatenations, and the walker adds the low 32-bit half of an
address in w3 and picks the high half, incremented in w3, in w4.

Timing of the front units
-------------------------

A unit synthesized alone sees its inputs arrive as late as the budgets of
pnr/README.rst allow, most of them 30% into the cycle, so the front units
keep deep logic off their input ports. nd_sqarb registers the
work vector, the group membership and CC.AMS, and forms its pick without the
stops and the grant ready. nd_sqfetch registers the context answer before it
sizes a burst. nd_qctx registers creation requests, and makes the doorbell
value compares on its own registered answer, so the doorbell path in nd_regs
from the lookup answer to the commit is one gate deep. nd_regs registers
events on arrival and acts on firmware writes from the head of its skids.

Each of the five meets 480 MHz alone by the estimate of synthesis, measured by
``make synth-ctl``, ``synth-sqarb``, ``synth-sqfetch``, ``synth-qctx`` and
``synth-regs``, and their figures are in the synthesis notes (Results). Two
netlists as written still miss before layout buffers them. In nd_sqarb it is
the candidate search, from ``mask_q`` to ``cand_index_q`` and
``cand_above_q``, and in nd_sqfetch the read of the AR queue to its
outputs. The layouts of the release closed, and neither has been run on the
RTL with functions.

The candidate search of nd_sqarb stays in one cycle. Split over two, it would
add a cycle to the idle doorbell latency, which is at its target of 10 cycles
(``make top-latency``). With the two-level search the netlist misses by
103.1 ps (``make synth-sqarb``, -22.9 ps before the function groups), and
much of that is in the final choice between the two searches, a net that
is not yet buffered. The layout estimate meets the clock by 3.9 ps. The
served and debt bits are AND terms on the requests of the VF searches, and
the fallback and renewal searches run beside the others. The weighted
credits stay off this path. The pick of the weighted class reads registered
flags of a nonzero credit, and the credit update starts from registered
weights and AB.

Unit interfaces
---------------

Every unit runs on ``clk`` and the synchronized reset ``rst_n`` from
``nd_rst_sync``. Each channel between units is named after the unit that
starts it, and its ready signal carries the same prefix even though the
receiving unit drives it (``tags_rjob_ready`` is driven by nd_rdma). The
wiring is in ``rtl/top/nd_top.v``. Widths come from ``rtl/include/nd_defs.vh``
and ``rtl/include/nd_params.vh``.

Parameters
~~~~~~~~~~

``nd_top`` and the top module of every unit take the build parameters of
:doc:`interface` (section Build parameters), and pass them down by name.

========== ======= =========================================================
Parameter  Default Taken by
========== ======= =========================================================
NUM_IOQ    128     ``nd_top`` and every unit
NUM_TAGS   1024    ``nd_top`` and every unit
NUM_RD     48      ``nd_top`` and every unit
NUM_VF     32      ``nd_top`` and every unit
========== ======= =========================================================

``nd_params.vh`` derives NUM_FUNC = NUM_VF + 1 beside NUM_Q, so every
module that includes it declares NUM_VF. A submodule that takes no function
port keeps the default, which it does not use. The fixed widths
(``FUNC_W``, ``TAG_QUOTA_W``, ``NS_ATTACH_W``, ``AXI_USER_W``) come from
``nd_defs.vh``. A port whose
width is NUM_VF is max(1, NUM_VF) bits wide, so the NUM_VF = 0 build keeps
one unused bit there.

The builds are the default (NUM_VF = 32), NUM_VF = 0 for lint, elab and the
top-level smoke test, and the NUM_IOQ = 1 build with NUM_VF = 1. The
NUM_TAGS = 64 and NUM_RD = 4 builds keep the default NUM_VF.

Conventions
~~~~~~~~~~~

* A channel with ``_valid`` and ``_ready`` is a handshake with the AXI rules:
  valid never waits for ready, and the payload holds while valid is high and
  ready low. A ``_valid`` without a ``_ready`` is a one-cycle pulse that the
  receiver always takes.
* Queue sizes are 0's based as in NVMe (``size`` = entries - 1). Queue
  pointers are entry indices below 65,536.
* Tags inside the block are ``TAG_W`` bits. nd_tags, nd_rdma and nd_wdma
  widen or narrow them to ``BE_TAG_W`` at the back end ports.
* Data words are little-endian: byte 0 of a 256-bit beat is ``[7:0]``,
  and an SQE's dword n is ``[32n+31:32n]``.
* Event words are 64 bits with the code in ``[63:56]``. Payloads:

  =============== ========================================================
  Code            Payload
  =============== ========================================================
  EV_DB_REG       ``[7:0]`` QID, ``[8]`` 1 for a CQ head doorbell
  EV_DB_VALUE     ``[7:0]`` QID, ``[8]`` CQ, ``[31:16]`` written value
  EV_SQ_FETCH_ERR ``[7:0]`` SQID, ``[9:8]`` RRESP
  EV_CMD_ERR      ``[9:0]`` tag, ``[23:16]`` SQID, ``[39:24]`` CID,
                  ``[54:40]`` status
  EV_CQE_WR_ERR   ``[7:0]`` CQID, ``[25:16]`` tag
  EV_MSIX_WR_ERR  ``[7:0]`` vector
  =============== ========================================================

  Every event also carries its function in ``[15:10]``, the function that
  owns the queue, tag or vector. Queue IDs are global, except the QID of
  the two doorbell events, which is the local QID that the host wrote.

Controller state and sequencing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``regs_cc``, ``regs_aqa``, ``regs_asq`` and ``regs_acq`` are the register
values as written by the host (CC in the NVMe bit layout). nd_ctl drives:

==================== ======= ==================================================
Signal               Kind    Meaning
==================== ======= ==================================================
ctl_csts_rdy         level   CSTS.RDY; doorbells are dropped while it is 0
ctl_csts_cfs         level   CSTS.CFS, set by ``*_cfs_set`` pulses and bad
                             enable settings, cleared only by ``rst_n``
ctl_csts_shst        level   CSTS.SHST
ctl_fw_shn_req       pulse   host wrote CC.SHN, firmware must acknowledge
                             with ``regs_shn_ack``
ctl_fw_rst_req       pulse   CC.EN cleared, firmware must post every tag it
                             holds (the completion is discarded)
ctl_stop_all         level   nd_sqarb grants nothing
ctl_stop_io          level   nd_sqarb grants the admin SQ only
ctl_abort_all        level   nd_tags marks every tag in use and every new one
ctl_discard          level   nd_cq frees tags without writing CQEs and drains
                             its holding lists the same way
ctl_clear            pulse   end of a controller reset: contexts, holding
                             lists, credits and vector state go back to their
                             reset values (AQA, ASQ, ACQ, MSI-X table and
                             firmware configuration are kept)
ctl_load_admin       pulse   load the admin pair from AQA, ASQ, ACQ
ctl_qdis_*           pulse   disable one queue (``cq`` selects SQ or CQ): its
                             doorbells are dropped and an SQ leaves the work
                             vector
ctl_sq_abort_valid   pulse   nd_tags marks every tag of the SQ, and every tag
                             it allocates for that SQ, with 08h
ctl_sq_abort_clear   pulse   stop marking new tags of that SQ
ctl_qdel_done_*      pulse   queue deletion finished
==================== ======= ==================================================

nd_ctl watches ``*_idle`` (no host transaction outstanding and nothing
buffered), ``tags_idle`` (no tag in use), ``tags_hw_idle`` (every tag in use
sits with firmware, dispatched to the mailbox and not yet posted),
``tags_qidle[q]`` (the per-queue count of SQ q is zero), ``cq_busy[q]``
(CQ q has parked tags, a replay or a CQE write outstanding),
``qctx_sq_work[q]``, ``sqarb_sq_busy[q]`` (SQ q may still be granted or has a
grant in flight) and ``sqarb_gnt_busy`` (bit 0 an admin grant, bit 1 an I/O
grant in flight).

Doorbells and queue context
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Lookup: ``regs_db_lk_valid`` in cycle t with ``regs_db_lk_cq``,
  ``regs_db_lk_qid`` and the written value ``regs_db_lk_value``. In cycle t+1
  nd_qctx drives ``qctx_db_exists`` and ``qctx_db_value_ok`` (the value is
  within the queue's size and, for a CQ head, within the posted range). The
  lookup never stalls.
* Commit: ``regs_db_sq_wr`` or ``regs_db_cq_wr`` pulse with
  ``regs_db_wr_qid`` and ``regs_db_wr_value``. nd_cq watches the CQ head
  commit too, for its live head and drain marks.
* Every context read port (doorbell, ``sqfetch_ctx_rd``, ``cq_ctx_rd``)
  answers one cycle after the request with every write committed up to and
  including the request cycle, from any client. A write committed in the
  answer cycle is not included; nd_cq follows head commits itself.
* ``qctx_sq_work[q]`` is registered: it reflects writes committed up to the
  previous cycle. ``qctx_sq_class`` holds each SQ's QPRIO (admin reads as
  urgent but is arbitrated on its own).
* ``regs_qc_*`` creates a queue: base (4 KiB aligned), 0's based size, and for
  an SQ its CQID and class, for a CQ its vector and IEN. Creation resets the
  queue's pointers (tail, heads 0, CQ phase 1) one cycle after the request.
* ``sqfetch_fhead_wr`` writes the fetch head, ``sqfetch_chead_wr`` the
  consumed head, ``cq_tail_wr`` a CQ tail with its phase.

Arbitration and fetch
~~~~~~~~~~~~~~~~~~~~~

* ``sqarb_gnt`` (handshake) grants one SQ with ``sqarb_gnt_burst`` (1 to 8
  SQEs) and its credit class (``CRD_ADMIN``, ``CRD_URGENT``, ``CRD_NORMAL``).
  A grant has already taken one fetch slot and ``sqarb_gnt_burst`` tag
  credits of that class. The queue stays masked in nd_sqarb until
  ``sqfetch_done_valid`` names it.
* ``sqfetch_done_valid`` pulses one cycle after the fetch head write of the
  grant commits (or after the grant is dropped), and the mask lifts a cycle
  later, so the work register that nd_sqarb reads then is already current.
  The done always follows the count raise of its fetch (``sqfetch_cnt_inc``).
* ``sqarb_sq_busy`` and ``sqarb_gnt_busy`` go to nd_ctl, as described in
  `Controller state and sequencing`_.
* ``sqfetch_done_unused`` comes with ``sqfetch_done_valid`` and gives the
  SQEs of the grant that the fetch did not read (burst granted minus SQEs
  requested, all of them for a grant that was dropped). nd_sqarb returns them
  to the weighted round robin credit of the SQ's class.
* ``sqfetch_rfd`` returns tag credits a grant did not use (burst granted minus
  SQEs requested) and every credit of SQEs dropped after a failed read.
* ``sqfetch_slot_free`` returns one fetch slot: after the slot's last SQE has
  gone to nd_tags, after a failed read, or at once for a grant that fetched
  nothing.
* ``tags_free`` returns one tag credit of the given class when a tag is freed.
* ``sqfetch_sqe`` (handshake) delivers SQEs one at a time in retire order, with
  SQID, CQID and credit class.
* ``sqfetch_cnt_inc`` raises a queue's count by the SQEs of a read when it is
  issued, ``sqfetch_cnt_dec`` lowers it by the SQEs of a failed read.

Dispatch, data pointers and movers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``tags_pwl`` and ``regs_pwl`` (handshakes) load a tag's data pointer into
  nd_ptrwalk: the 128-bit DPTR of the SQE, ``sgl`` for PSDT 01b or 10b, and
  the transfer length in bytes. A load always precedes the first segment
  request of its tag. ``tags_pwl_hold`` asks for a report of the first list
  line.
* ``ptrwalk_first_valid`` pulses with ``ptrwalk_first_tag`` once per load
  with ``hold``, when the lines of its first descriptor are on chip, a read
  of them failed or the walk failed at load. It has no ready, and nd_tags
  takes every report, whether it comes before, with or after the cycle in
  which nd_tags parks the Read.
* ``tags_rjob`` (handshake) queues a Write's H2D job; ``regs_rjob`` a firmware
  transfer into the firmware buffer at a 32-byte aligned offset. nd_rdma
  serves jobs in the order it accepts them.
* ``*_seg_req`` asks nd_ptrwalk for the next bytes of a tag, at most
  ``req_max`` (1 to 4,096). ``*_seg_rsp`` answers in request order with a host
  address and a length that never exceeds ``req_max`` or crosses a 4 KiB
  page, ``last`` on the segment that ends the transfer, ``bucket`` for bytes
  to be consumed without a host access, and ``err`` with ``sc`` once the walk
  has failed. An error segment is consumed like a bucket and every later
  segment of the tag is an error segment, so a mover always reaches
  ``last``. A tag whose abort mark is set gets bucket segments.
* ``tags_abort_vec[t]`` is tag t's abort mark. A mover presents no new host
  transaction for a marked tag later than one cycle after the mark rises.
  nd_rdma registers the mark before it uses it, so a read that it decided in
  the cycle the mark rose still goes out in the next cycle.
* ``rdma_fin`` and ``wdma_fin`` pulse once per job (per command for
  nd_wdma) when its last byte has been consumed and every host transaction of
  it has finished, with ``fw`` for firmware transfers and ``err``/``sc`` for
  the first failure. nd_ptrwalk takes ``rdma_fin`` as the end of the
  tag's walk. ``wdma_fin`` leaves the tracker in the cycle of the B
  response that retires the command, and nd_tags registers it on arrival.
* ``regs_fws`` streams firmware-buffer data for a device-to-host transfer into
  nd_wdma as one packet (TID = tag). Bytes past the transfer length in its
  last beat are ignored.
* ``rdma_fwb_wr`` writes one 256-bit word of the firmware buffer with byte
  strobes and is always taken.
* ``regs_xfer_start`` tells nd_tags that a firmware transfer on a tag has
  started, so its completion also waits for that mover.
* ``ptrwalk_artag`` carries the tag of a list read beside its address on the
  walker's AR.

Completion
~~~~~~~~~~

* ``tags_rec`` (handshake) carries a finished command to nd_cq: tag, SQID,
  CQID, CID, final status, DW0 and DW1. ``tags_rec_replay`` marks the answer
  to a replay request, which nd_tags sends ahead of fresh records.
* ``cq_rpl`` (handshake) asks nd_tags to present a parked tag's record again.
* ``rd_list_next_valid`` and ``rd_list_next_tag`` give the walker read that
  the output register of the read multiplexer holds in the next cycle.
  nd_tags registers them as its copy of that register.
* ``cq_free`` pulses when a tag's CQE write has its response, or the
  completion was discarded. nd_tags then frees the tag.
* ``cq_irq`` pulses with the CQ's vector when a CQE write of a CQ with IEN
  set has an OKAY response.
* ``irq_tbl_rd`` reads an MSI-X table entry. ``regs_tbl_rd_addr`` and
  ``regs_tbl_rd_data`` answer in the next cycle; the read never stalls.
* ``regs_msix_mask`` holds each vector's mask bit, ``irq_pba`` each pending
  bit.
* ``regs_coal_wr`` sets one vector's aggregation threshold (0's based), time
  (100 µs units) and coalescing disable.

Function signals
~~~~~~~~~~~~~~~~

The signals below are added for functions. Every existing name keeps its
meaning, except that ``regs_db_lk_qid`` and ``regs_db_wr_qid`` carry the
global QID (QBASE + y). A per-function bus holds function f in bits
``[W*f +: W]`` and a per-queue or per-vector bus holds entry q in
``[W*q +: W]``. NUM_Q = NUM_IOQ + 1 counts the pairs and also the vectors,
and R = max(1, NUM_TAGS / 128) is ``TAG_RESERVE``. "Registered" means the
signal leaves a flop of the driving unit. A payload named "with" a channel
is valid exactly when that channel's valid is high, and holds with its
payload.

Function table and control, from nd_regs and nd_ctl:

.. list-table::
   :header-rows: 1
   :widths: 27 20 10 14 29

   * - Signal
     - Width
     - From
     - To
     - Kind and timing
   * - ``regs_func_qbase``
     - NUM_FUNC x QID_W
     - nd_regs
     - nd_ctl
     - level, registered (table flops)
   * - ``regs_func_qcount``
     - NUM_FUNC x QID_W
     - nd_regs
     - nd_ctl
     - level, registered
   * - ``regs_func_vbase``
     - NUM_FUNC x VEC_W
     - nd_regs
     - nd_ctl
     - level, registered
   * - ``regs_func_vcount``
     - NUM_FUNC x VEC_W
     - nd_regs
     - nd_ctl
     - level, registered
   * - ``regs_func_tag_quota``
     - NUM_FUNC x TAG_QUOTA_W
     - nd_regs
     - nd_tags, nd_sqfetch, nd_ctl
     - level, registered, new value from the cycle after the write fires
   * - ``regs_func_ns_attach``
     - NUM_FUNC x NS_ATTACH_W
     - nd_regs
     - nd_tags
     - level, registered, as TAG_QUOTA
   * - ``regs_func_online``
     - NUM_FUNC
     - nd_regs
     - nd_ctl
     - level, registered (bit 0 is 1)
   * - ``regs_func_barrier_valid``, ``regs_func_barrier_func``
     - 1, FUNC_W
     - nd_regs
     - nd_tags
     - pulse with payload, registered, in the first cycle the new TAG_QUOTA
       or NS_ATTACH shows; nd_tags flips in the cycle after
   * - ``tags_func_barrier``
     - NUM_FUNC
     - nd_tags
     - nd_regs
     - level, registered, reflects a write from three cycles after it
       fires; nd_regs masks bit f for those three cycles and sets
       FW_IRQ_STATUS.BARRIER on a rise of the masked bit
   * - ``regs_func_cc_en``
     - NUM_FUNC
     - nd_regs
     - nd_ctl
     - level, registered CC.EN of every function (bit 0 equals
       ``regs_cc[0]``)
   * - ``ctl_vf_cfg_rd_valid``, ``ctl_vf_cfg_rd_func``
     - 1, FUNC_W
     - nd_ctl
     - nd_regs
     - pulse with payload, never stalls; nd_ctl wins the RAM port over
       BAR0
   * - ``regs_vf_cfg_cc``, ``regs_vf_cfg_aqa``, ``regs_vf_cfg_asq``,
       ``regs_vf_cfg_acq``
     - REG_DATA_W, REG_DATA_W, ADDR_W, ADDR_W
     - nd_regs
     - nd_ctl
     - answer in the cycle after the read (RAM output register, CC from
       its flop registered beside it)
   * - ``ctl_func_rdy``, ``ctl_func_cfs``
     - NUM_FUNC each
     - nd_ctl
     - nd_regs
     - level, registered; bit 0 equals ``ctl_csts_rdy`` and
       ``ctl_csts_cfs``
   * - ``ctl_func_shst``
     - NUM_FUNC x 2
     - nd_ctl
     - nd_regs
     - level, registered; VF fields stay 00b until the shutdown of a
       function is built
   * - ``ctl_drain_busy``
     - 1
     - nd_ctl
     - nd_regs
     - level, registered, from the PF's CC.EN clear to ``ctl_clear``;
       table writes of QBASE to ONLINE are rejected while it is high
   * - ``ctl_vf_load_valid``, ``ctl_vf_load_func``,
       ``ctl_vf_load_qid``, ``ctl_vf_load_vec``, ``ctl_vf_load_aqa``,
       ``ctl_vf_load_asq``, ``ctl_vf_load_acq``
     - 1, FUNC_W, QID_W, VEC_W, REG_DATA_W, ADDR_W, ADDR_W
     - nd_ctl
     - nd_qctx
     - pulse with payload, registered; SQ written at t + 1, CQ at t + 2,
       pair seen by every read port from t + 3; nd_ctl raises RDY of the
       VF at t + 3
   * - ``sqfetch_cfs_func``, ``cq_cfs_func``, ``irq_cfs_func``
     - FUNC_W each
     - nd_sqfetch, nd_cq, nd_irq
     - nd_ctl
     - payload with the existing ``*_cfs_set`` pulse
   * - ``pcie_vf_flr_req``, ``pcie_vf_flr_done``
     - NUM_VF each (1 at NUM_VF = 0)
     - port, nd_ctl
     - nd_ctl, port
     - levels, bit n - 1 for VF n; the request is registered in nd_ctl
       and a rise of the registered copy is the cause; done leaves a flop
       of nd_ctl
   * - ``regs_func_rst_valid``, ``regs_func_rst_func``
     - 1, FUNC_W
     - nd_regs
     - nd_ctl
     - pulse with payload, registered, for a FW_FUNC_RESET write with a
       function from 1 to NUM_VF
   * - ``ctl_func_stop``
     - NUM_FUNC
     - nd_ctl
     - nd_regs, nd_sqarb, nd_sqfetch, nd_tags, nd_ptrwalk, nd_rdma,
       nd_wdma, nd_cq
     - level, registered; bit f from the cycle after the reset of VF f is
       taken to the end of its clear step (c6); bit 0 is 0. nd_regs ORs
       it into the function term of the vector masks
   * - ``ctl_func_rst_take``
     - NUM_FUNC
     - nd_ctl
     - nd_regs
     - pulse per bit, registered, in the cycle before ``ctl_func_stop``
       rises; nd_regs sets the bit of FW_FUNC_RST at the next edge, and a
       set wins over a W1C clear of the same bit in that cycle
   * - ``ctl_func_rip``
     - NUM_FUNC
     - nd_ctl
     - nd_regs
     - level, registered, FW_FUNC_CTL_STATUS.RIP; equals ``ctl_func_stop``
   * - ``ctl_func_flr``
     - NUM_FUNC
     - nd_ctl
     - nd_regs
     - level, registered, with ``ctl_func_stop`` for a reset taken on an
       FLR, held until done falls; BAR0 writes of the function are
       dropped from the cycle after it rises and its reads return 0
   * - ``ptrwalk_func_busy``
     - NUM_FUNC
     - nd_ptrwalk
     - nd_ctl
     - level, registered: a list, prefetch or first-line read of the
       function on the host, from its AR to its last R beat
   * - ``qctx_cq_owner_vec``
     - NUM_Q x FUNC_W
     - nd_qctx
     - nd_cq, nd_ctl
     - level, registered: owner of every CQ, from owner flops written
       when the CQ is created (a CQ without its SQ has its own owner)
   * - ``sqarb_func_busy``
     - NUM_FUNC
     - nd_sqarb
     - nd_ctl
     - level, registered: an SQ of the function in the work, candidate or
       grant registers, or its grant not yet retired by ``sqfetch_done``
   * - ``cq_func_busy``
     - NUM_FUNC
     - nd_cq
     - nd_ctl
     - level, registered: a record, parked entry or unanswered CQE write
       of a CQ the function owns, from the second cycle after the record
       arrives to the second cycle after the B response
   * - ``irq_func_busy``
     - NUM_FUNC
     - nd_irq
     - nd_ctl
     - level, registered: a message of the function, from the cycle after
       its table answer to its B response or its drop
   * - ``ctl_func_clear_valid``, ``ctl_func_clear_func``,
       ``ctl_func_clear_flr``, ``ctl_func_clear_regs``,
       ``ctl_func_clear_offline``
     - 1, FUNC_W, 1, 1, 1
     - nd_ctl
     - nd_qctx, nd_regs
     - pulse with payload, registered (c1); nd_qctx disables every SQ and
       every CQ whose own owner is the function in the next cycle; nd_regs
       raises ``regs_vec_clear`` for the function's vectors in the next
       cycle, sets their mask bits with ``flr``, clears ONLINE with
       ``offline``, and with ``regs`` writes CC, AQA, ASQ and ACQ of the
       function to 0 within four cycles

Queue context:

.. list-table::
   :header-rows: 1
   :widths: 27 20 10 14 29

   * - Signal
     - Width
     - From
     - To
     - Kind and timing
   * - ``regs_db_lk_func``
     - FUNC_W
     - nd_regs
     - nd_qctx
     - payload with ``regs_db_lk_valid``; ``qctx_db_exists`` in the next
       cycle is 0 unless the pair's owner equals it
   * - ``regs_qc_owner``, ``regs_qc_local_qid``
     - FUNC_W, QID_W
     - nd_regs
     - nd_qctx
     - payload with ``regs_qc_valid``, from FW_QC_OWNER
   * - ``qctx_sq_owner``
     - NUM_Q x FUNC_W
     - nd_qctx
     - nd_sqarb, nd_ctl
     - level, registered (flops beside the class), changes with the valid
       bit one cycle after a creation is applied
   * - ``qctx_sq_admin``
     - NUM_Q
     - nd_qctx
     - nd_sqarb
     - level, registered as ``qctx_sq_owner``; bit 0 is 1
   * - ``qctx_sf_owner``, ``qctx_sf_local_qid``
     - FUNC_W, QID_W
     - nd_qctx
     - nd_sqfetch
     - with the answer to ``sqfetch_ctx_rd`` (F1)
   * - ``qctx_cq_owner``
     - FUNC_W
     - nd_qctx
     - nd_cq
     - with the answer to ``cq_ctx_rd`` (C1)
   * - ``qctx_vec_bound``
     - NUM_Q
     - nd_qctx
     - nd_regs
     - level, registered, set a cycle after a CQ creation on the vector,
       cleared a cycle after a CQ deletion on it and by ``ctl_clear``
   * - ``qctx_pair_valid``
     - NUM_Q
     - nd_qctx
     - nd_ctl
     - level, registered, SQ valid OR CQ valid of each pair

Arbitration, fetch and tags:

.. list-table::
   :header-rows: 1
   :widths: 27 20 10 14 29

   * - Signal
     - Width
     - From
     - To
     - Kind and timing
   * - ``tags_func_room_io``
     - NUM_FUNC
     - nd_tags
     - nd_sqarb
     - level, registered; count + 2R < quota for the PF, count + R <
       quota for a VF
   * - ``tags_func_room_admin``
     - NUM_FUNC
     - nd_tags
     - nd_sqarb
     - level, registered; count < quota
   * - ``tags_pf_room_urgent``
     - 1
     - nd_tags
     - nd_sqarb
     - level, registered; count + R < quota of the PF, used for the PF's
       urgent SQs and, while CC.AMS = 0, for all its I/O SQs
   * - ``regs_cc``
     - REG_DATA_W
     - nd_regs
     - nd_sqfetch
     - existing level, now also read by nd_sqfetch, which registers
       CC.AMS and takes the PF's normal reserve from it
   * - ``tags_func_count``
     - NUM_FUNC x TAGCNT_W
     - nd_tags
     - nd_sqfetch
     - level, registered count flops; nd_sqfetch adds its own F2 burst
   * - ``tags_func_epoch``
     - NUM_FUNC
     - nd_tags
     - nd_sqfetch
     - level, not registered: the epoch flop XOR the flip of this cycle,
       both flops of nd_tags; nd_sqfetch selects it by owner in F2
   * - ``sqfetch_cnt_inc_func``
     - FUNC_W
     - nd_sqfetch
     - nd_tags
     - payload with ``sqfetch_cnt_inc_valid`` (F2); the rise takes the
       epoch shown on ``tags_func_epoch`` in that cycle
   * - ``sqfetch_cnt_dec_func``, ``sqfetch_cnt_dec_epoch``
     - FUNC_W, 1
     - nd_sqfetch
     - nd_tags
     - payload with ``sqfetch_cnt_dec_valid``, epoch kept in the slot
   * - ``sqfetch_sqe_func``, ``sqfetch_sqe_local_qid``,
       ``sqfetch_sqe_epoch``
     - FUNC_W, QID_W, 1
     - nd_sqfetch
     - nd_tags
     - payload of the ``sqfetch_sqe`` handshake, from the fetch slot
       (the slot's function, local SQID and epoch)

Dispatch, movers and firmware:

.. list-table::
   :header-rows: 1
   :widths: 27 20 10 14 29

   * - Signal
     - Width
     - From
     - To
     - Kind and timing
   * - ``tags_pwl_func``
     - FUNC_W
     - nd_tags
     - nd_ptrwalk
     - payload of the ``tags_pwl`` handshake; kept in the walk state
   * - ``regs_pwl_func``
     - FUNC_W
     - nd_regs
     - nd_ptrwalk
     - payload of the ``regs_pwl`` handshake
   * - ``wdma_seg_rsp_func``
     - FUNC_W
     - nd_ptrwalk
     - nd_wdma
     - payload of the ``wdma_seg_rsp`` handshake, the walk's function
   * - ``tags_rjob_func``
     - FUNC_W
     - nd_tags
     - nd_rdma
     - payload of the ``tags_rjob`` handshake; nd_rdma puts it on the
       job's reads
   * - ``regs_rjob_func``
     - FUNC_W
     - nd_regs
     - nd_rdma
     - payload of the ``regs_rjob`` handshake
   * - ``regs_xfer_func_rd_valid``, ``regs_xfer_func_rd_ready``,
       ``regs_xfer_func_rd_tag``
     - 1, 1, TAG_W
     - nd_regs
     - nd_tags
     - handshake; nd_regs asks before it loads the walker for a firmware
       transfer
   * - ``tags_xfer_func_valid``, ``tags_xfer_func``
     - 1, FUNC_W
     - nd_tags
     - nd_regs
     - pulse with payload, one per request, from the queue table read
   * - ``tags_mb_func``, ``tags_mb_local_sqid``
     - FUNC_W, QID_W
     - nd_tags
     - nd_regs
     - payload of the ``tags_mb`` handshake, into the mailbox entry
   * - ``tags_rec_local_sqid``
     - QID_W
     - nd_tags
     - nd_cq
     - payload of the ``tags_rec`` handshake, written to the CQE
   * - ``be_cmd_func``
     - FUNC_W
     - nd_tags
     - back end port
     - payload of ``be_cmd``
   * - ``*_ev_data[15:10]``
     - FUNC_W
     - every event source
     - nd_regs
     - in the existing event word: the function of the queue, tag or
       message (the writing function for doorbell events)

Host bus and interrupts:

.. list-table::
   :header-rows: 1
   :widths: 27 20 10 14 29

   * - Signal
     - Width
     - From
     - To
     - Kind and timing
   * - ``sqfetch_aruser``, ``ptrwalk_aruser``, ``rdma_aruser``
     - AXI_USER_W each
     - nd_sqfetch, nd_ptrwalk, nd_rdma
     - read mux ``s0``, ``s1``, ``s2_aruser``
     - payload of each AR; the SQ's owner, the walk's function, the job's
       function
   * - ``host_aruser``
     - AXI_USER_W
     - read mux ``m_aruser``
     - ``nd_top`` port
     - through the AR register slice with the address
   * - ``irq_awuser``, ``cq_awuser``, ``wdma_awuser``
     - AXI_USER_W each
     - nd_irq, nd_cq, nd_wdma
     - write mux ``s0``, ``s1``, ``s2_awuser``
     - payload of each AW; the message's function, the CQ's owner, the
       segment's function
   * - ``host_awuser``
     - AXI_USER_W
     - write mux ``m_awuser``
     - ``nd_top`` port
     - through the AW register slice with the address
   * - ``bar_awuser``, ``bar_aruser``
     - AXI_USER_W each
     - ``nd_top`` port
     - nd_regs
     - payload of BAR0 AW and AR, registered with the address
   * - ``pcie_msix_enable``, ``pcie_msix_func_mask``
     - NUM_FUNC each
     - ``nd_top`` port
     - nd_regs
     - level, registered in nd_regs before use
   * - ``pcie_vf_flr_req``, ``pcie_vf_flr_done``
     - max(1, NUM_VF) each
     - ``nd_top`` port
     - nd_ctl
     - as in the table above
   * - ``regs_msix_mask``
     - NUM_Q
     - nd_regs
     - nd_irq
     - existing level, now the vector control mask OR the registered
       function term of the vector's owner
   * - ``regs_tbl_rd_func``
     - FUNC_W
     - nd_regs
     - nd_irq
     - with ``regs_tbl_rd_addr`` and ``regs_tbl_rd_data``, the cycle
       after ``irq_tbl_rd``, from the owner flops
   * - ``regs_vec_clear``
     - NUM_Q
     - nd_regs
     - nd_irq
     - registered, held two cycles, starting the cycle after the range
       compare of an accepted VBASE or VCOUNT write

The record to nd_cq does not carry the function, because nd_cq takes the
CQ's owner from C1, and its per-function discard selects the stop bit of
that owner.

Common library
~~~~~~~~~~~~~~

Every unit builds on the modules of ``rtl/common``. All take non-ANSI ports;
an index width written ``IW`` below is ``max(1, $clog2(N))``.

* ``nd_ram_1r1w #(WIDTH, DEPTH)``: ``clk``, ``wr_en``, ``wr_addr[AW-1:0]``,
  ``wr_data[WIDTH-1:0]``, ``wr_mask[WIDTH-1:0]`` (1 writes that bit),
  ``rd_en``, ``rd_addr[AW-1:0]``, ``rd_data[WIDTH-1:0]``, with
  ``AW = max(1, $clog2(DEPTH))``. Read data is registered. It appears the
  cycle after ``rd_en`` and holds while ``rd_en`` is low. A read of the
  address written in the same cycle returns the old data, so the caller
  bypasses. Contents are not reset. Arrays of 4,096 bits or less become
  flops, larger ones ASAP7 fakeregfile tiles.
* ``nd_ram_sp #(WIDTH, DEPTH)``: ``clk``, ``en``, ``we``, ``addr``,
  ``wr_data``, ``rd_data``, one port with a registered read. Arrays above
  4,096 bits use the single-port SRAM macros, or ``nd_ram_1r1w`` where no
  macro divides the array.
* ``nd_fifo #(WIDTH, DEPTH)`` in flops: ``clk``, ``rst_n``, ``in_valid``,
  ``in_ready``, ``in_data``, ``out_valid``, ``out_ready``, ``out_data``,
  ``count[CW-1:0]`` with
  ``CW = $clog2(DEPTH+1)``. ``out_data`` is the head entry whenever
  ``out_valid`` is high and a push shows at the output the next cycle.
  ``in_ready`` is low while the FIFO is full, even in a cycle with a pop.
* ``nd_fifo_ram #(WIDTH, DEPTH)``: the same ports, held in ``nd_ram_1r1w``
  with a two-entry output stage that is read ahead, so entries leave at one
  per cycle once DEPTH is 4 or more.
* ``nd_skid #(WIDTH)``: ``clk``, ``rst_n``, ``in_valid``, ``in_ready``,
  ``in_data``, ``out_valid``, ``out_ready``, ``out_data``, registered in both
  directions.
* ``nd_rst_sync``: ``clk``, ``rst_n``, ``rst_sync_n``, asserted
  asynchronously and released through two flops.
* ``nd_ffs #(WIDTH)``: ``in_vec[WIDTH-1:0]``, ``found``, ``index[IW-1:0]``,
  the lowest set bit. ``nd_find_first`` gives the same with a one-hot
  output as well.
* ``nd_rr_pick #(WIDTH)``: ``req[WIDTH-1:0]``, ``ptr[IW-1:0]``, ``found``,
  ``index[IW-1:0]``, the first set bit at or above ``ptr``, wrapping.
* ``nd_group_pick #(NUM_TAGS, INNER_ROUND_ROBIN)``: ``clk``, ``rst_n``,
  ``clr``, ``req``, ``req_new`` (requests set in this cycle), ``take``,
  ``found``, ``index[IW-1:0]`` and ``onehot`` (the bit within its group), a
  round robin over groups of min(32, NUM_TAGS) with the group registered a
  cycle ahead. The group pointer moves past the taken group on a take only.
  Inside the group it takes the lowest request, and the caller clears the
  taken request in the cycle of ``take``. With ``INNER_ROUND_ROBIN`` = 1
  (default 0) it takes the first request at or after the group's own
  pointer instead. The take is then registered, and in the next cycle the
  pointers move and the look-ahead leaves the taken request out, the caller
  clears it, and ``found`` is low, so takes are at least two cycles apart.
  Between two takes from a group every other group is taken from at most
  once, so a request waits for at most NUM_TAGS - 1 other takes.
* ``nd_rr_arb #(WIDTH)``: ``clk``, ``rst_n``, ``req``, ``advance``,
  ``gnt_valid``, ``gnt_onehot``, ``gnt_index``. The grant is combinational
  from ``req``, and the arbiter keeps its own pointer and moves it past the
  grant on ``advance``.
* ``nd_axi_rd_mux`` and ``nd_axi_wr_mux``: the host multiplexers, with the
  ports used in ``nd_top``. RREADY and BREADY are high outside reset, so a
  read master must have room for every beat it asks for and a write master
  takes every B response. R beats are routed by RID[7:6] and B responses by
  BID. Each AR and AW source also has an ``aruser`` or ``awuser`` of
  ``AXI_USER_W`` bits that leaves on ``m_aruser`` or ``m_awuser`` with its
  address. The write mux grants AW in fixed priority (irq, cq, wdma), and W
  follows AW order one whole burst at a time. Each source may have up to
  ``S0_AHEAD``, ``S1_AHEAD`` or ``S2_AHEAD`` bursts (16, 8, 4) whose AW has
  gone ahead of their last W beat. A master presents AW only with its whole
  burst buffered and then sends its W beats without gaps.
* ``nd_hs_chk #(WIDTH)`` (testbench side, ``dv/sva``): ``clk``, ``rst_n``,
  ``valid``, ``ready``, ``data``, a generic handshake checker that bound
  checkers instantiate.
