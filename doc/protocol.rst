Completion ring protocol
========================

This document fixes how nd_cq fills a host completion queue and how the host
gives slots back. It follows the contract of the reference document "The NVMe
completion queue and its Phase Tag" and adds the rules for requests that meet
inside the block. The rules were settled with the two Murphi models in
``model/`` (see its README), and every counterexample they produced is listed
with the test that now covers it.

Ring and ownership
------------------

A CQ of N entries has a 0's based size of N - 1 and slots 0 to N - 1, each 16
bytes at base + 16 x slot. The block keeps a tail and a phase per CQ, and the
host moves the head with the CQ head doorbell. The next slot after tail is
tail + 1, or 0 when tail equals the size, and the CQ is full when that slot is
the head. A full CQ therefore holds N - 1 entries the host has not released
(section "Queue depth limits the producer").

Only a head doorbell that the block has committed returns slots. An entry that
the host has read but not yet released through the doorbell is still the
host's (section "The Phase Tag does not replace head tracking"), and entries
left in memory from earlier passes are never free space (section "Old entries
can still look valid").

The phase written into an entry is the wrap parity of its slot: 1 on the first
pass after the CQ is created and inverted after every write to slot N - 1
(section "The expected phase changes at the wrap"). For N = 2 the slots get
phases 1, 1, then 0, 0, then 1, 1. Because the producer never runs more than
one pass ahead of the host's head, one bit tells the two passes apart (section
"One bit suffices for adjacent generations").

Order of host writes
--------------------

A command's CQE write is issued only after the responses of all its data
writes have arrived. CQE writes use their own AXI ID, so the CQEs of one CQ
reach memory in slot order. When the CQE write response arrives, the tag is
freed on ``cq_free`` and, if the CQ has interrupts enabled and the response is
OKAY, ``cq_irq`` names the CQ's vector in the next cycle. The MSI-X write of
that vector is issued only after that pulse, never with the CQE write.

A CQE write that returns SLVERR or DECERR sets CSTS.CFS, posts an
EV_CQE_WR_ERR event with the CQID and tag, and still frees the tag. It raises
no interrupt.

Holding queue and drain
-----------------------

Every completion goes through the four stages of nd_cq. C2 decides with the
live head, which includes a head doorbell committing in that same cycle. A
completion parks when the CQ is full, and a fresh completion also parks when
its CQ has parked tags or a replay in flight. Otherwise it takes slot tail with
the current phase and writes the next tail and phase back to nd_qctx.

Parked tags sit on a per-CQ list in arrival order. A CQ is marked for draining
when a head doorbell commits on it while it has parked tags or a replay in
flight, and when a fresh completion parks on it although the live head leaves
room. The mark stays set while the CQ drains. It is cleared when a replay
finds the CQ full again, or when the last parked tag has posted, and a mark set
in the same cycle as a clear wins.

The drain engine picks one marked CQ at a time (round robin), takes the head of
its list and asks nd_tags to replay that tag. At most one replay per CQ is in
flight, from the request until the replayed record leaves C2. A replay that
still finds the CQ full goes back to the front of its list, so parked
completions post in arrival order and a fresh completion never overtakes a
parked one. The lists hold every tag, so the holding queue never stalls the
join. Draining a CQ depends only on the host's head doorbell and the host write
channel.

While ``ctl_discard`` is high, C2 frees every record, fresh or replayed,
without a CQE write, and the drain engine replays every list whether marked or
not. A CQE write response and a discard in the same cycle both need
``cq_free``, so the response goes first and the discard waits a cycle.
``ctl_clear`` empties the lists and the marks.

Requests that meet in one cycle
-------------------------------

The table gives the outcome wherever two requests meet on one CQ. The last
column names the model variant whose counterexample made the rule necessary
(``model/README.rst``).

=================================================== ============================================== =======================
Meeting                                             Outcome                                        Counterexample
=================================================== ============================================== =======================
head doorbell in the cycle nd_cq reads the context  the read answer includes it                    (read port rule)
(record in C0)
head doorbell while the record is in C1             nd_cq applies it to the context it holds       VAR_NO_C1_SNOOP
head doorbell in the C2 decision cycle              the decision uses it, the completion posts     VAR_C1_HEAD
head doorbell while C2 waits for C3                 the decision is taken again with the new head  VAR_C1_HEAD
head doorbell after a completion parked             the CQ is marked and the tag is replayed       VAR_NO_DB_MARK
two completions on one CQ in back-to-back cycles    the second sees the tail the first wrote and   VAR_NO_TAIL_BYPASS
                                                    takes the next slot
a replay and a fresh completion                     the parked one posts first                     VAR_FRESH_OVERTAKES
the last parked tag is popped as a fresh one parks  the fresh tag becomes the list's only entry    VAR_STALE_APPEND
a replay request taken as the next pick is formed   the popped CQ is left out of that pick         VAR_PICK_SAME
a replay that finds the CQ full and a doorbell      the doorbell's mark wins, the tag is replayed  (mark rule)
CQE write response and a discard                    the response frees first                       (free channel)
=================================================== ============================================== =======================

Three further counterexamples came from the message model and fix the order of
host writes: a CQE released with the data write instead of its response
reaches memory before its data (VAR_CQE_AT_DATA_AW), an MSI-X write sent with
the CQE write arrives before the CQE (VAR_MSIX_AT_AW), and a controller that
counts a reaped slot as free overwrites an entry the host has not released
(VAR_CONSUMED_IS_FREE).

The park mark set by a fresh completion on a CQ with room turned out to be
implied by the others in this design, because the mark stays set while a CQ
drains (VAR_NO_PARK_MARK finds no error). It is kept so that the rule does not
depend on how the mark is cleared.

Interrupts
----------

With coalescing off, nd_irq reads the vector's MSI-X table entry in the cycle
of ``cq_irq`` and presents the write two cycles later, as measured in the unit
test. With the register in nd_cq and the write multiplexer, that counts four
cycles from the CQE write response to the MSI-X write address. In the same way
nd_cq presents the CQE write three cycles after it takes the record, and the
unit test sees the address accepted in the fourth.

A vector with coalescing on counts CQEs and fires on the (T + 1)-th, where T is
the 0's based threshold. The first counted CQE starts the timer. A sweep of all
vectors every 100 us counts it down, and a time of U units fires at the U-th
sweep, between (U - 1) x 100 us and U x 100 us plus one cycle per vector after
the first counted CQE (U = 0 acts as 1). Firing clears the count and the timer.
Vector 0 and vectors with coalescing disabled fire on every CQE.

A fire on a masked vector (its mask bit, the function mask, or MSI-X disabled)
sets its pending bit. Fires that meet a pending bit merge into it. When the
mask clears, one message is sent per cycle at most, in round-robin order
from the vector after the last one served, and the bit clears. SLVERR or DECERR on an MSI-X write sets CSTS.CFS and posts an
EV_MSIX_WR_ERR event with the vector. ``ctl_clear`` clears counts, timers and
pending bits and keeps the coalescing configuration.

Directed tests
--------------

Each counterexample is a directed test. The unit tests run in ``dv/unit/cq``
against models of nd_tags, nd_qctx and the host. The top-level cases are for
the top-level testbench, with the host driver and memory models.

======================== ======================================================== ===========
Test                     Stimulus and expected result                             Level
======================== ======================================================== ===========
doorbell offsets         2-entry CQ, one entry reaped and not released, a new     unit cq
                         completion, and the head doorbell 4 cycles before to 12
                         cycles after it, one offset per run; the completion
                         posts to the freed slot within 60 cycles
back-to-back records     24 records to two CQs presented one per cycle; every     unit cq
                         CQE takes the next slot
pop and append           one parked tag, the replay request held, a fresh         unit cq
                         completion, the request taken 0 to 6 cycles later; both
                         post in arrival order
withheld head            2-entry CQ shared by all SQs, the host withholds its     unit cq
                         doorbell for stretches of 100 to 600 cycles through 200
                         completions; all 64 tags park and every completion posts
                         once, in order
discard                  discard raised with tags parked and CQE writes in        unit cq
                         flight; every record is freed exactly once
CQE after data           data write responses held back by the host model; no     top
                         CQE write before the last of them
MSI-X after CQE          CQE write responses delayed; no MSI-X write before the   top
                         response of its CQE
reaped is not released   the host reaps every entry and withholds doorbells; no   top
                         CQE lands in a reaped slot before its doorbell
doorbell offsets at top  as the unit case, with the doorbell written over BAR0    top
                         at every offset against the last data write response
======================== ======================================================== ===========
