Verification
============

Each unit has a self-checking testbench in ``dv/unit/<unit>``, and the
top-level testbench in ``dv/top`` drives nd_top through bus-functional models
of the host, the back end and the firmware. Expected values come from models
written from the interface specification and the register map, never from the
RTL. Assertion checkers in ``dv/sva`` are bound into every run. The common
library has testbenches of its own in ``dv/unit/common_*``.

Tests
-----

A test registers itself in its ``tests.mk`` (``UNIT_TESTS`` or ``TOP_TESTS``)
with its seeds and parameter sets, and every seed runs with every set.
``make test`` runs all of them, ``make unit-NAME`` and ``make top-NAME`` run
one. A run passes when the simulator exits without error and the testbench
prints ``TEST PASSED``. The unit and top-level testbenches have a cycle
watchdog, so a hang is a failure, and those of the common library run a fixed
number of cycles. A test that fails and cannot be fixed at once is listed with
a reason and its failure message in ``dv/known_issues.mk``. A failed run of it
is reported apart and does not fail the target only when it reached its
closing line and every error in its log is the listed message, once per error
counted (``scripts/known_failure.py``). A unit testbench that closes with
another line names it in ``KNOWN_CLOSING_name``, and the messages of its
bound checkers, which it does not count, in ``KNOWN_CHECKER_name``. Any
other error, a time-out or a crash fails the target as for any other test.

Top-level tests
~~~~~~~~~~~~~~~

Every top-level test boots the block through the host driver, which enables
the controller and creates its queues through admin commands served by the
firmware model. The reference model checks every CQE, every byte written to
host memory and every MSI-X write, and the checkers of ``dv/sva`` (with
``nd_top_inv_chk`` on the ports of nd_top) run alongside. A test passes only
when the model has checked at least one CQE and nothing failed. The seeds and
builds of each test are in ``dv/top/tests.mk``, where ``MIN_BUILD`` is
NUM_IOQ = 1, NUM_TAGS = 64, NUM_RD = 4 and NUM_VF = 1, the low-end build of
the interface specification.

The tests and their common steps are tasks of the class ``nd_tests``, which
``tb_top.sv`` declares around ``nd_tests.svh`` and the files it includes, and
``run_test`` maps each test name to its task. A new test is a task in one of
those files, a line in ``run_test`` and its registration in
``dv/top/tests.mk``. A class cannot hold an ``always`` block, so port monitors
and the variables they write go in ``nd_monitors.svh`` at module scope, where
the tasks still see them. We use a class because Verilator inlines a module
task into every caller but compiles a class method once (Coverage, below). For
the same reason the host driver builds each SQE in a class method.

At the top level the CQ checkers ``nd_cq_chk`` and ``nd_fv_cq_chk``, which
are bound into nd_cq, also watch queue creation and deletion on their way
into nd_qctx (``regs_qc_*`` and ``ctl_qdis_*``), through the define
``ND_CHK_QUEUE_EVENTS`` in ``dv/top/files.f``. A deleted CQ is forgotten, and
a created one is checked from tail 0, head 0 and phase 1 at the base and size
it was created with, so a CQ created again under its old ID is checked
against its new ring (``qdel_recreate``). They also follow the clear step of
a function reset (``ctl_func_clear_valid`` with ``ctl_func_clear_func``),
which deletes every CQ whose owner is that function, and forget those CQs
with their records. A CQ forgotten this way is learnt again from its first
tail write (``nd_cq_chk``) or context read (``nd_fv_cq_chk``), because the
admin pair of a VF enabled again is loaded by nd_ctl, not created. The unit
testbench of nd_cq has no nd_qctx, and there these inputs are tied off.

======================== ===============================================
Test                     Stimulus and what it checks beyond the model
======================== ===============================================
smoke                    one Read and Write on one queue
identify                 Identify through the firmware buffer, 4 KiB
                         written in full
latency, latency_load    doorbell, CQE and MSI-X latencies, idle and
                         under 4 KiB traffic on four queues
urgent_latency           an urgent SQ rung while all 129 queues ring
rw_prp                   Read, Write and Flush of 512 B to 8 KiB with
                         PRP1 offsets, PRP2 pages and back end status
random                   the random mix: every pointer shape and
                         error, aborts, media errors, SLVERR and
                         back-pressure on the host and back end ports
random_init              the same from random register values
random_known             the random mix with the SGL shapes of the
                         known issues
random_wrr               the random mix under weighted round robin
random_coal              the random mix with coalescing (below)
random_abort_race        the random mix with FW_ABORT_CID written
                         while BUSY is set
data_slverr              SLVERR on a data write and a data read, 04h
prp_misaligned           PRP1 not dword aligned, 13h and an event
prp_list_chain           PRP lists with a nonzero PRP1 offset whose
                         last entry chains to a new page
prp_list_slverr          SLVERR and DECERR on a PRP list fetch, 04h
prp_list_lengths         every transfer from 1 to 64 pages, with lists
                         that chain at every position
db_past_size             SQ tail and CQ head doorbells past the queue
                         size and to a missing queue, dropped with
                         their events
sqe_fetch_err            SLVERR on an SQE fetch, CSTS.CFS and an event
reset_traffic(_init)     ``rst_n`` under traffic, and an access in the
                         first cycle after it
cc_disable               CC.EN cleared with every tag in use
cc_disable_full          CC.EN cleared with every tag and every data
                         read in use, 1,024 commands and 48 reads at
                         the default build, and also at NUM_TAGS = 64
                         and at NUM_RD = 4
cc_disable_mixed         the same with Writes submitted among the
                         Reads, also at NUM_RD = 4
shutdown_aer, shn_open   shutdown with an AER held by firmware, and
                         with a command still open
qdel_inflight            SQ deletion with 24 commands at the back end
qdel_overflow            deletion with the event queue overflowing
qdel_recreate            SQ 1 and CQ 1 deleted and created again under
                         the same IDs at new addresses
drain_in_flight          deletion and controller reset while fetches
                         are held on the host read channel
sq_reuse, sq_batches     SQ slots refilled as CQEs release them, and
                         doorbell batches of 1 to 12 entries
cq_shared                a 2-entry CQ shared by three SQs with its
                         head doorbell withheld while 200 commands
                         run, then released
cq_shared_stretches      the same CQ with the head doorbell withheld
                         in stretches of 100 to 600 cycles through 200
                         completions
db_offsets               a head doorbell at every cycle offset
                         against a completion on a full CQ
drain_burst              16 CQs with parked completions and their
                         doorbells written back to back
msix_mask, msix_burst,   masks, pending bits and MSI-X bursts
msix_mask_race
fw_abort, abort_data     firmware aborts of a whole SQ and of single
                         commands with data moving
abort_completing         a firmware abort of one Flush, with its back
                         end done released 4 cycles after to 12 cycles
                         before the abort scan reads its tag, so that
                         the scan once finds it joined with its CQE not
                         yet written, and a done after that read must
                         give 07h
abort_late_sq            four Reads written into SQ 1 0, 100, 200 and
                         300 cycles after an abort request for the
                         empty SQ 1 has been taken (BUSY read 0), with
                         eight Reads running on SQ 2: all 16 must end
                         with the back end status
abort_cid_reuse          12 rounds of an abort by CID of Read A, held
                         at the back end beside eight other Reads of
                         its SQ and released once BUSY reads 0, and
                         Read B with the CID of A submitted once A is
                         reaped: A may end with 07h or its own status,
                         B must end with its own (a media error in odd
                         rounds)
h2d_before_cmd           one 4 KiB Write while the back end holds
                         ``be_cmd_ready`` and ``h2d_tready`` low:
                         ``h2d_tvalid`` must stay low for 1,500 cycles
                         while the command waits on the port
be_cmd_stall_mix         Reads, Writes and Flushes of every shape on
                         four SQs while the back end drops
                         ``be_cmd_ready`` for 200 to 3,000 cycles at a
                         time, with back-pressure on H2D, D2H and the
                         host write channel (seeds 1 and 2): every
                         command completes as the model predicts, at
                         least five Writes wait through a stall, and no
                         H2D beat comes before its command handshake
fw_xfer_behind_write     a 4 KiB Write left at the command port for
                         2,000 cycles while firmware moves the 4 KiB
                         of a mailbox Write into its buffer: the
                         transfer finishes after the Write's handshake,
                         the buffer holds the host's bytes and both
                         commands complete
abort_meets_free         40 abort requests of SQ 1 while 48 commands
                         (40 at NUM_TAGS = 64) complete and are
                         fetched around them, seeds 1 to 3 at the
                         default build and NUM_TAGS = 64: a command
                         whose SQE read starts after BUSY reads 0 and
                         that is not open at a later request ends with
                         its own status
fw_arb_reserved          FW_ARB written with 0x000000F8 and other
                         patterns must read back with bits 7:3 at 0
                         and the fields as written
flush_burst, flush_mix   Flushes on every NSID kind and at full rate
sgl_shapes, sgl_errors,  SGL shapes, straddles, bit buckets and every
sgl_straddle,            SGL status code
sgl_last_segment,
sgl_bucket
tput_rd4k, tput_wr4k,    throughput targets with 1 µs host latency
tput_rd512
tput_rd128k_prp, ...     128 KiB commands through PRP lists and SGL
                         segments, with the list-wait count (below).
                         The window of the Writes opens once the first
                         Write is done, whose list cannot be read
                         ahead. SGL Reads (seeds 1 to 3) must also
                         reach 13.8 GB/s and send no segment request
                         before their first list line, and only their
                         chain-limited waits are allowed
sgl_read_fast            SGL Reads of every shape with the back end
                         sending D2H data at once: Segment chains, a
                         first segment in the last qword of a line,
                         bit buckets, and a data block or bucket in
                         SGL1, at 1 µs host latency and then with the
                         back end taking one command in four cycles
sgl_read_list_slverr     SLVERR and DECERR on the first list fetch of
                         SGL Reads beside good traffic: 04h, an event,
                         no data written, and a controller reset that
                         ends
sgl_read_cc_disable      CC.EN cleared while SGL Reads wait 6,000
                         cycles for their first list lines, then
                         enabled again
sgl_hold_full            44 held Reads on one SQ, two of them failing
                         at load with 0Eh, with PRP Reads and Flushes
                         behind them, then a controller reset that
                         must find every tag free, at the default
                         build and NUM_TAGS = 64
sgl_hold_dispatch        a Flush, a Write and a PRP Read on a second SQ
                         behind 32 and then 33 held Reads, each asked
                         to reach the back end before any held Read
                         has its lines, with its cycles from the
                         doorbell printed beside those on an idle
                         controller
sgl_hold_all             held Reads for every tag open to I/O over 15
                         SQs, all holding tags before the first list
                         line, then a Flush, a Write and a PRP Read
                         behind them within 32 cycles of their idle
                         times, at the default build and NUM_TAGS = 64
sgl_hold_ccen            CC.EN cleared with 96 held Reads (40 at
                         NUM_TAGS = 64) waiting for first lines beside
                         other traffic: the drain ends within its bound
                         with nothing open, and a new enable runs traffic
                         at once and gives I/O every tag again
sgl_hold_sqdel           Delete I/O SQ with 96 held Reads (40) waiting
                         on SQ 1 beside traffic on three SQs: fetched
                         SQEs end with 0 or 08h in fetch order, those
                         never fetched post nothing, a held Read sent
                         after the deletion started writes no data, and
                         the deletion completes within the test's bound
                         (a known failure)
walk_end_all_tags        eight SQs of 130 entries filled with 512-byte
                         SGL Reads before one doorbell each, every list
                         line asked for in that phase back after 6,000
                         cycles: all NUM_TAGS - R I/O tags hold such a
                         Read before the first line is back, and every
                         Read then completes as the model predicts
                         while the walks of other tags end around it
sgl_write_cold           one 128 KiB Write after idle on eleven
                         Segments of three 4 KiB blocks, asking that no
                         segment request waits on a list line (a known
                         failure)
list_after_cqe_read,     a 1 KiB SGL Read, a 1 KiB Write and a 2 KiB
list_after_cqe_write,    Read, each on three to five Segments of two
list_after_cqe_held      data blocks, the last at byte 48 of a line,
                         and then two segments that lie past the
                         transfer length. The first of those comes back
                         1,500 cycles after its read, well after the
                         CQE, and other list lines after 10 to 60
                         cycles. No read of the list may follow the CQE
list_after_cqe_ar_stall  24 rounds of two such commands on SQs 1 and
                         2 (1 KiB and 2 KiB, Reads and Writes) beside
                         4 KiB Reads on SQ 3, while the host holds AR
                         ready low for 200 to 2,000 cycles at a time
                         (seeds 1 and 2): no list read may be accepted
                         after the CQE address of its command
list_after_cqe_ar_hold   24 Reads of 1 KiB on SQ 1, one at a time, on
                         the lists of list_after_cqe_read. Every list
                         line comes back within 60 cycles, and once the
                         line that holds the last data descriptor and
                         the pointer past the transfer is back, the
                         host holds AR ready low for 800 to 2,000
                         cycles. Every list read of a command must be
                         taken before its CQE address, at least half
                         the Reads must have a list read on AR through
                         the hold, and every Read must complete
cqe_meeting              four pairs, a vector for each CQ and
                         coalescing off. A 512-byte Read on SQ 1 has
                         its data response held while two Flushes on
                         SQ 2 and SQ 3 get their dones from 14 cycles
                         before to 4 after that response, at host
                         write latencies of 1, 3 and 6 cycles (1,083
                         meetings). Every CQE address of the Read must
                         come within 8 cycles of its data response and
                         every MSI-X within its bound. The worst count
                         and the meetings at 9 are printed
cqe_meeting_three        five pairs, a vector for each CQ and
                         coalescing off. Three 512-byte Reads, on SQ 1
                         or on SQs 1, 4 and 5, have their data
                         responses held and then released in
                         consecutive cycles, while two Flushes on SQ 2
                         and SQ 3 get their dones from 14 cycles
                         before to 4 after the first release, at host
                         write latencies of 1 and 3 cycles (1,444
                         meetings). Every CQE address must come within
                         8 cycles of the last data response of its
                         Read. The meetings, the worst count and the
                         Reads at 9 are printed
cqe_sweep                six pairs, the same Reads on SQs 1 to 3 and
                         the Flushes on SQs 4 and 5, whose dones come
                         from 14 cycles before to 4 after the first
                         release, at most 4 cycles apart and either
                         first, at host write latencies of 1 and 3
                         cycles (302 meetings). Every CQE address must
                         come within 8 cycles of its Read's last data
                         response, and every MSI-X within the bound
                         that the CQE responses before it call for.
                         The worst figures and the counts over bound
                         are printed
list_release_meeting     five pairs, a vector for each CQ and
                         coalescing off, host read latency 8 cycles.
                         An SGL Read on SQ 1 has its read of the
                         segment past its transfer held on AR for
                         about 300 cycles while its data writes get
                         their responses. The host takes that read in
                         cycle T and gives the held data responses of
                         two 512-byte Reads on SQs 2 and 3 in T and
                         T + 1, and two Flushes on SQs 4 and 5 get
                         their dones at T - 7 and T - 6. The SGL
                         Read's CQE address must come by T + 9, the
                         other two within 8 cycles of their responses
                         and every MSI-X within its bound (a known
                         failure)
list_release_sweep       the same with the two responses in
                         consecutive cycles from T, T + 1, T + 2 or
                         T + 3, the Flush dones from T - 17 to T + 5
                         and host write latencies of 1 and 3 cycles
                         (184 meetings), every meeting on its planned
                         cycles. The worst figures and the counts over
                         bound are printed (a known failure)
bucket_cqe_pair          two pairs with interrupts off and a 1 KiB
                         Read on each SQ whose Last Segment holds a
                         512-byte data block on a 512-byte boundary
                         and a 512-byte bit bucket. The data responses
                         are held until both data writes are out, both
                         dones are in and both Reads have their pass
                         points, and then come in consecutive cycles,
                         at host write latencies of 1 and 3 cycles (8
                         meetings). Every CQE address must come within
                         8 cycles of its own data response, and the
                         model must time every Read
bucket_cqe_mix           the same on four SQs, for every mix of such
                         Reads and 1 KiB Reads without a bucket that
                         holds at least one bucket Read (30 meetings,
                         120 Reads). The worst count is printed
bucket_cqe_hold          a bucket Read on SQ 1 and a Read of one 1 KiB
                         data block on SQ 2, whose D2H packets of 512
                         bytes take turns, the bucket Read's first, so
                         the address of the second data write of SQ 2
                         is the bucket Read's pass point. The host
                         answers the first data write at once and
                         holds every later write response for 1,000
                         cycles. The bucket Read's CQE address must
                         meet its bound before the held responses are
                         given
bucket_cqe_random        eight pairs with interrupts on or off at
                         random, PRP and SGL Reads and Writes with bit
                         buckets and Flushes, four deep on each SQ
                         (seeds 1 to 3). Every Read that ends in a
                         bucket and that the model times must meet its
                         bound, and at least 20 must be timed
bucket_cqe_ar_hold       a 1 KiB Read whose SGL1 is a Segment with a
                         512-byte data block and a Last Segment on
                         another page with a 512-byte bit bucket, and
                         a 512-byte PRP Read on SQ 2 whose D2H data the
                         back end holds until the first Read's last
                         beat. The host answers the first list line
                         after 300 cycles. Just before that a Flush on
                         SQ 2 puts an SQE fetch on AR, and the host
                         holds every read address until 600 cycles
                         after the first Read's last D2H beat, so the
                         read of the bucket's line waits behind it off
                         the port. The held address makes the window
                         not quiet, so the pass point must be the
                         address of the second Read's first data
                         write. The CQE address must follow the
                         host's acceptance of the bucket's list read
                         and meet its bound from that pass point
fw_xfer_same_tag         firmware holds an Identify and starts a 1 KiB
                         device-to-host transfer on its tag, whose
                         write responses the host gives 1,000 cycles
                         late, and at once a second one on the same
                         tag whose SGL is one 1 KiB Bit Bucket, so it
                         writes nothing. FW_XFER_STATUS must count two
                         ends without ERR, none before the first
                         transfer's last data response, and the CQE
                         must follow the post
coal_threshold,          coalescing by threshold and timer, on many
coal_timer, coal_mix,    vectors, with masks and across a controller
coal_mask, coal_disable  reset
wrr_shares, rr_shares,   arbitration shares and urgent grants
wrr_urgent
wrr_shares_single        two full SQs per class at AB = 0 and weights
                         7/3/1: shares within 10% and no idle cycle
                         of the arbiter
wrr_shares_one           one SQ of 256 entries per class kept full of
                         512-byte Reads, AB = 0, weights 7/3/1 and
                         host reads in 20 to 40 cycles: shares within
                         5% over at least 1,000 SQEs
turn_flush_rr            round robin at AB = 2 with the PF at its I/O
                         tag limit, three SQs of 1,024 entries kept
                         full of Flushes whose dones take 1,500 to
                         2,500 cycles, an AER kept by firmware
msix_flush_rr            the setup of turn_flush_rr with interrupts on,
                         CQ q on vector q, coalescing off and host
                         write responses at once: every message within
                         its bound of the interface specification
                         (section Interrupts). The worst latency of
                         each class is printed
msix_flush_rr_two,       the same on two and on four vectors
msix_flush_rr_four
msix_flush_rr_short      the same with dones after 100 to 400 cycles
msix_flush_rr_slow_b     the same with host write responses after 3
                         cycles
msix_flush_rr_two_b20    two vectors with host write responses after
                         20 cycles, as in turn_flush_rr
turn_quota_rr,           TAG_QUOTA 200 for the PF and three SQs of
turn_quota_wrr           256 entries kept full of 512-byte Reads,
                         under round robin and with every SQ medium
turn_quota_vf            32 VFs at TAG_QUOTA 20, each with two SQs of
                         8 entries kept full of Flushes
turn_vf_reads            CC.AMS = 0, AB = 2, the PF's pair of 64
                         entries kept full of Flushes, VF 1 at
                         TAG_QUOTA 200 with three SQs of 16 entries kept
                         full of 512-byte Reads and two admin commands
                         in flight
turn_vf_reads_ab0        the same at AB = 0 without admin commands
urgent_quota_latency     CC.AMS = 1, AB = 3, weights 7 and the PF's
                         TAG_QUOTA at reset, six weighted SQs kept full of Flushes whose
                         dones take 3,000 to 5,000 cycles, an admin
                         command every fourth ring, and 200 rings of
                         the urgent SQ with one Flush each, 150 to 400
                         cycles apart: every urgent doorbell reaches
                         its SQE read within 24 cycles, with the
                         distribution printed. The PF must hold at
                         least NUM_TAGS - 80 tags (SQEs fetched less
                         CQEs written) at half of the rings or more
wrr_ab3_trickle          AB = 3 and weights 0, a high SQ rung one entry
                         at a time against a full low SQ: each entry
                         fetched within 2,000 cycles, the low SQ at
                         least its share, no idle cycle
wrr_ab0_weights,         weights 0, 1, 3 and 255 in five combinations
wrr_ab7_weights          at AB = 0 and AB = 7, eight full SQs per class
wrr_drain_midround       the medium class runs dry two commands into a
                         round at AB = 0 and AB = 3
wrr_no_idle              idle cycles of the arbiter under full SQs,
                         a trickled SQ, urgent and admin commands
wrr_latency              AB = 3 and weights 0, a low SQ rung again once
                         the controller is idle after 8 entries
fw_write_rate            back-to-back firmware register writes
======================== ===============================================

The random mix keeps three queues six deep with 40 commands each, drawn from
Reads, Writes and Flushes with every PRP and SGL shape. In ``random_coal``
every queue gets 1 to 7 commands more, so the last count of a vector is often
left to its timer. Interrupt Coalescing (a threshold of 0 to 7 and a time of
0 to 2) and Interrupt Vector Configuration go through the admin queue. Vector
1 always coalesces, one other vector has CD set and the rest draw it, and
vector 0 is written with CD clear, which it must ignore. Firmware then gives
about half of the coalescing vectors a threshold and time of their own
through FW_COAL_CFG and FW_COAL_VEC. The model checks every MSI-X write of a
coalescing vector against its count and timer, and the test fails when no
message was coalesced.

The coalescing check works from the CQE write responses of each vector. A
message is backed when it follows as many responses as the threshold asks,
or when its first response came more than the vector's time less one period
earlier, because the prescaler may tick anywhere in the first period. A timer
message is due within the vector's time of the first response that no
message has followed, plus a cycle per vector for the sweep and 8 cycles for
the message path (137 cycles at the default build). A response that arrives
up to 48 cycles before a message may be counted by nd_irq for that message
or for the next one, so it also backs the next message, but the timer bound
never counts from it. For example, the response that fires a threshold
message arrives about 4 cycles before it, and the next timer message is
timed from the first response after that message.

The back end model fails any test in which ``h2d_tvalid`` is high for a tag
that has no Write taken on the command port with data still to come. A beat in
the cycle of the command handshake counts as after it.

Held SGL Reads are checked at the ports. The testbench notes when each list
line first returns on the host R channel, and every Read whose SGL1 is a
Segment or Last Segment descriptor must reach the back end command port after
the lines of its first descriptor (two lines when it starts in the last qword
of a line). Once such a Read has had its lines for 32 cycles, the back end may
take at most two other commands before it, one that was ahead of it in
dispatch and one for the turn. A held Read that has already completed, such as
one of a deleted SQ that ended with 08h, no longer counts as waiting. Lists
can be given a read latency of their own in the host memory model, so that
Reads wait on their first lines.

No list read of a command may be issued after its CQE, and the testbench
checks this in every top-level run. When a command is submitted, the host
driver finds every line of its list in host memory. For a PRP command these
are the lines that its transfer reads. For an SGL command the walk follows
the last descriptor of every segment, so it also covers segments past the
transfer length, which the block may read ahead. A list read (``arid[7:6]``
= 1) that the host takes in or after the first cycle of the CQE address of a
command fails the run if it touches a line of that command's list, whenever
it was presented. The one exception is a line that a newer open command has
been given for its own list, because then the read cannot be told apart from
one of the new command. A read taken before the CQE may still return after
it. For example, a Read that completes at cycle 1,292 may have a read of its
next segment outstanding, but a read of the segment after that, issued at
cycle 2,718 when the first one came back, fails. So does a read presented at
cycle 1,273 whose CQE address comes at 1,343 while the host holds AR ready
low until 2,182.

The model also times the CQE address of every command whose last event was
a data write response, and fails any that comes more than 8 cycles after it
(Requirements, Targets). A command is left out when the host held back an
address or a data beat of any write from 128 cycles before the response to
the CQE address, because eight bursts of 16 beats may still be queued ahead
of the CQE. For a Read whose transfer ends in a bit bucket, the 8 cycles
count from the later of its last data response and the first cycle without
a data response at or after its pass point (interface specification,
section Data pointers). At the last D2H beat of such a Read the back end
model records how many bytes of every Read still sending it has given, so
the model knows a data write of later data when its address comes. The 400
quiet cycles are ``BUCKET_QUIET`` of the model. The model learns that a
firmware transfer has finished only when firmware reads FW_XFER_STATUS, and
it cannot tell the directions apart in that count, so it takes every
transfer as in progress until then. It takes no data write of a firmware
transfer as a pass point, because the port does not show which transfer of
a tag a write belongs to. Such a Read, also one with no data write, is timed
when its pass point came before its CQE address and its back end done came
before the start of its bound.
When the host takes a list read of the command after its last data response
and before its CQE address, the 8 cycles count from the cycle after that
read was taken, because the CQE waits for it (interface specification,
section Data pointers). The model finds the command of a list read from the
lines of the lists that the testbench wrote, as for the monitor above, and
the figure then names the read. The latency tests also check the worst
figure against the target.

List waits are counted by ``nd_list_wait_mon`` at the ports of nd_ptrwalk. A
segment request waits when the list line that holds the entry or descriptor
of its answer returns its last beat after the request was first presented. A
request of a held Read that comes before its command's first line is counted
apart, and the throughput tests count only the waits of their window.

Each wait is then sorted by the chain of its list, which the testbench finds
again in host memory when the command is loaded, without looking at the
walker. The pointer of a list line is the line that holds the PRP chain entry
or the Segment or Last Segment descriptor giving the address of the line's
list page or segment. For the first page or segment the pointer is in the
SQE, and it counts as arrived when the command is loaded into the walker. A
wait is chain-limited when its pointer line first arrived less than one host
read latency plus 16 cycles before the request began to wait. No walker could
have had the line by then, because the address of each segment is in the one
before it. The 16 cycles cover the two beats of a line, the registered AR and
R handshakes and the walk stages between a fill and the fetch that it starts.
The latency is the list read latency that the host model is configured with
(480 cycles in the throughput tests). A descriptor that straddles two lines
counts from the later one, and a wait whose pointer line never arrived counts
as outside the limit. For example, at 480 cycles a request that begins to
wait 400 cycles after its Segment descriptor arrived is chain-limited, and one
that begins 600 cycles after it is outside the limit.

The tests print every wait with its SQ, CID, request cycle, line address,
arrival and class. ``tput_rd128k_sgl`` fails on any wait outside the limit
and reports the count of chain-limited waits, which a run of one Read's
packets can cause when it outruns the list of short segments. Every other
test that counts list waits fails on any wait. The testbench self-test
(``top_selftest``) checks the pointers found for a list of three segments and
both sides of the limit.

The weighted round robin tests take the expected share of each class as its
weight + 1 over the sum for the classes that have work, and count SQEs at the
fetch read addresses. A measurement fills every SQ with its part of at least
60 rounds and a quarter more, and takes the shares from the last doorbell
until the first SQ runs dry, which must cover at least 1,000 commands. Each
share must be within 5% of the expected one, and no fetch of a class may read
more than 2 x (weight + 1) SQEs or 2^AB (8 at most). The idle watch of
``wrr_no_idle``, ``wrr_drain_midround``, ``wrr_shares_single`` and
``wrr_ab3_trickle`` reads ``qctx_sq_work``,
``qctx_sq_class``, the grant, done, slot and tag credit channels and the stops
of ``nd_top``. An SQ is grantable once it has had work and no grant in flight
for 3 cycles, or for 2 cycles after the cycle in which its fetch done lifts
its mask, with the stops low for 3 cycles and a fetch slot and a tag open to
its credit class after the admin and urgent reserves. Credit returns count
only 3 cycles after their pulse, because the arbiter registers them first.

A grant is due in a cycle with a grantable admin or urgent SQ. For the
weighted classes the watch keeps the credit of the round itself, from the
weights in FW_ARB. A grant debits its class by ``sqarb_gnt_burst`` and a done
refunds ``sqfetch_done_unused``. A class has commands while one of its SQs has
work, or had it 3 cycles before, and the round is renewed when no class with
commands has credit. Because the interface does not say whether a class
keeps the rest of its round, the watch keeps the credit twice, once without
carry and once with the rest carried up to 2 x (weight + 1). A grant is due
when a class with credit under both rules has a grantable SQ, or when every
class with commands has a grantable SQ, because a new round must then start.
Credit from a renewal or a refund counts 2 cycles after it, and the second
case only from its second cycle, which allows one cycle to start a round.
For example, with weights 7/3/1 and one SQ per class, the arbiter may stay
idle while the high SQ has its fetch in flight and the medium and low classes
have spent their credit, but not once the high class has spent its own. A
cycle in which a grant is due and ``sqarb_gnt_valid`` is low fails the test.
These tests read signals inside nd_top and run on the RTL only.

``wrr_shares_one`` keeps its three SQs full, with one doorbell per refill,
and counts the SQEs of every class from 200 cycles after the first doorbell
until 1,100 have been read. The data path limits these Reads rather than the
fetch, so the tags left after the admin and urgent reserves run out and the
share is decided one freed tag at a time.

The turn tests check round robin within a group of SQs at the host port:
the I/O SQs of the PF under round robin, one weighted class, or the I/O SQs
of one VF. The watch follows each SQ's tail from its doorbell writes on BAR0
and its fetch position from the SQE read addresses. An SQ holds SQEs while
its tail is ahead of its fetch position, counted from 10 cycles after the
doorbell (the idle doorbell target), because a grant made before the doorbell
can still issue its read later. Reads of one SQ that continue at a 512-byte
block within 8 cycles, and stay within 2^AB SQEs together, are one grant.
Every grant that reads SQEs counts against each other SQ of its group that
holds SQEs, and a grant of an SQ clears the counts against it. A second
grant against an SQ breaks its turn and fails the test, once that SQ's last
read is at least 8 cycles old, so that its own fetch no longer holds it out
of the arbiter. The
SQs are kept full for 12,000 cycles (15,000 for the VFs) and then drain, and
every SQE must be fetched and completed within 200,000 cycles. The tests
print the grants, the breaks and the longest wait of an SQ with SQEs.

``turn_vf_reads`` and ``turn_vf_reads_ab0`` watch the three I/O SQs of VF 1
more strictly. An SQ holds SQEs from the handshake of the doorbell that gives
it entries, and only a grant read less than 10 cycles after that doorbell is
left out, for the reason above. An SQ whose own fetch is in flight gets no
allowance. Two reads of one SQ count as one grant only when they carry the
same fetch ID and the first is still unanswered. No other source reads the
host in these tests, so every SQE read follows its grant by the same
pipeline. The SQs are refilled from SQHD as in the other turn tests, so VF 1
runs close to its quota (about 190 commands fetched and not yet completed)
and an SQ can wait long without a grant. The starvation check therefore
counts grants rather than cycles, and no SQ with SQEs may see more than four
grants of the other two before its own. Each SQ must have at least 50
grants, and the model must check a CQE for every SQE read. The PF's Flush
completions and the VF's data fill the host W channel, so these two tests
turn off the model's CQE address bound.

The corner cases of the statement of work are pinned by these tests:

=============================================== =========================
Corner case                                     Test
=============================================== =========================
2-entry CQ shared by three SQs, head doorbell   ``cq_shared``,
withheld through 200 completions                ``cq_shared_stretches``
CC.EN cleared with 1,024 commands and 48 reads  ``cc_disable_full``, and
in flight                                       with held SGL Reads
                                                ``sgl_read_cc_disable``
PRP list with a nonzero PRP1 offset whose last  ``prp_list_chain``
entry chains to a new page
SLVERR on a PRP list fetch, 04h Data Transfer   ``prp_list_slverr``, and
Error                                           on the first SGL list
                                                line
                                                ``sgl_read_list_slverr``
tail doorbell written past the queue size       ``db_past_size``
=============================================== =========================

Virtual functions
~~~~~~~~~~~~~~~~~

The top-level testbench drives every function through the same models. The
BAR0 master puts the function on ``bar_awuser`` and ``bar_aruser``, and the
host driver takes a function with every call: it keeps its queues by global
pair, rings doorbells with the local QID of the function, reaps CQEs by the
local SQID they carry and programs the MSI-X entries of the function, each with
the address and data of its global vector. The firmware model places the
queues of a function's admin commands at QBASE + QID with the vector at
VBASE + vector, writes FW_QC_OWNER before a creation whenever the owner is a
VF or follows one, and posts the I/O commands it gets with status 01h,
counting those of namespaces not attached to the function. The host memory
model counts the transactions of every function by source, and the sideband
model ``nd_pcie_sb`` drives MSI-X Enable and Function Mask of each function and
the FLR request of each VF.

The reference model keeps the function table from the firmware writes it sees,
with the rules of the register map: it refuses the same writes as the block
and counts them, moves vector owners on VBASE and VCOUNT writes (a moved vector
is masked and loses its pending message), and predicts the enable of each
function from its registers and table entry. It maps doorbells, MSI-X table
writes and CQE SQIDs through the owner and local QID of every pair. At the
falling edge of each cycle it names the function that the transaction on each
host channel and on the back end command port must carry: the SQ owner for an
SQE fetch, the command's function for a list fetch, a data transfer or a back
end command, the CQ owner for a CQE and the vector owner for an MSI-X write (or
the owner before a move, for a message that may already be in the write path).
``nd_func_chk``, bound into nd_top, asserts ``host_aruser``, ``host_awuser``
and ``be_cmd_func`` against these names as concurrent assertions. A list line
that no command's walk reads, such as an SGL line read ahead past the
transfer, has no name and is not checked. ``nd_top_inv_chk`` follows the
admin CQ and head doorbells of every function through QBASE and the CQ owner.
At the clear step of a VF's reset it forgets every CQ of the VF, and if the
VF wrote CC.EN = 1 during the reset, it loads the admin CQ afresh there
(unless the reset took the VF offline), because the kept enable reloads it
with no BAR write of its own.

The tests use VF n with pairs and vectors 32 + 4 (n - 1) to 35 + 4 (n - 1) and
NSIDs 1 to 4, while the PF keeps the pairs and vectors below 32. The quotas of
the online functions share NUM_TAGS less both reserves equally. All run at the
default build, and ``sriov_smoke`` also at NUM_VF = 0.

======================== ===============================================
Test                     Stimulus and what it checks beyond the model
======================== ===============================================
sriov_smoke              a Read and a Write on the PF and on VF 1 (the
                         PF only at NUM_VF = 0), every transaction with
                         its function, the CAP of a VF, and a function
                         above NUM_VF that reads 0, drops its writes and
                         posts no event
sriov_mixed              the random mix on three I/O pairs of the PF and
                         of 8 VFs under back-pressure, with Identify on
                         every admin SQ, media errors, a data write
                         SLVERR per function and Reads and Writes of
                         unattached namespaces, which reach firmware
sriov_db_drop            doorbells past QCOUNT, to a pair of the PF in
                         the range of VF 1, past the queue size and of a
                         disabled VF, each dropped with exactly one event
                         naming the function and local QID, and none for
                         a function above NUM_VF
sriov_msix               MSI-X disabled for VF 1 and VF 2 masked, their
                         PBA bits, no message until the release and
                         exactly one after it, while the others signal
sriov_vector_move        a pending vector of VF 1 given to VF 2, no
                         message before and after VF 2 unmasks it
sriov_shares             8 functions with full SQs and AB = 0, each
                         1/8 of the SQEs within 5% over at least 1,000,
                         no cycle without an SQE read while an SQ has
                         been free of fetches for 12 cycles (seen at the
                         host port), and an admin SQE of a VF read ahead
                         of its I/O SQEs
sriov_latency            the idle latencies on a VF queue, and the PF's
                         urgent SQ while every pair of the PF and of 32
                         VFs with three pairs each rings
sriov_cq_withheld        VF 1 withholds the head of its 2-entry CQ
                         through 200 commands of three SQs while the PF
                         runs 4 KiB Reads as ``tput_rd4k`` does
sriov_ns_detach          NSID 6 of VF 1 to firmware, then NSID 2
                         detached with 24 commands in the back end and
                         an AER held: the barrier sets only after the
                         older commands and later ones go to firmware
sriov_table_write        refused range, ONLINE and out-of-range writes
                         with FW_FUNC_REJECT, and TAG_QUOTA and
                         NS_ATTACH taken while the VF runs
sriov_range_guard        a VF enabled on a PF pair gets CFS and leaves
                         the pair alone, a vector range over a bound
                         vector is refused, CFS clears with CC.EN = 0
sriov_vf_reload          CC.EN of a VF written 1, 0, 1 with commands in
                         flight: a controller reset of the VF, whose
                         open commands may end without a CQE, RDY 1
                         until it ends, and the kept enable loading the
                         admin pair afresh
sriov_vf_admin           opcodes 00h, 01h and 02h on a VF's admin SQ,
                         all to firmware
sriov_urgent_quota       the PF's normal SQs stop at TAG_QUOTA - 2R
                         commands behind a slow back end, and its
                         urgent SQ is still fetched within 24 cycles
sriov_host_err           an SQE fetch of VF 1 and a CQE write of VF 2
                         fail: CFS and events of those functions only
======================== ===============================================

Function reset
~~~~~~~~~~~~~~

The reference model takes a function reset of VF f from any of its three
causes: the rise of the FLR request, a VF's CC.EN written to 0 while the model
has the VF ready (cycle x is the first cycle of that write's B, when the CC.EN
flop reads 0), and a FW_FUNC_RESET write (x is again the first cycle of its B,
the cycle after the write fires, when it reaches nd_ctl). From then on every command of the VF that is still open may end
without a CQE, and its vectors count as masked. Any SQE, list or data read, data
write, CQE or MSI-X write that belongs to the VF (by SQ, list line, buffer, CQ
or vector owner) and is first presented after x + 6 fails the run, as does a
CQE of the VF after x + 6. Data writes are the exception. Up to nine data
write bursts of the VF may be first presented after that bound in each
reset (``STOP_DATA_BURSTS``), the eight queued for their address and the one
closed at the stop, and the tenth fails the run. Every cycle since x in which
the host held the address channel back (an address presented and not taken)
moves the bound of the channel by one, because the addresses queued behind a
held one may still come out. The reset ends for the model when FLR done rises, or
when the test has seen RIP of the VF clear. The model then deletes every pair
of the VF, clears the vector state (and sets the masks after an FLR or
FW_FUNC_RESET), clears CC, AQA, ASQ and ACQ after an FLR and ONLINE after a
FW_FUNC_RESET, sets CFS as the interface gives, and serves an enable that rose
during the reset. BAR0 writes to a VF are dropped from x + 3 of its FLR until
done falls.

``nd_flr_chk``, bound into nd_top, checks the same port rule by the
function on ``host_aruser`` and ``host_awuser``, and counts the data write
bursts (AW ID 03h) in the same way. It takes x of an FLR from the
request port itself and x of the other causes from the model. It also checks
the handshake (done rises only with the request high, holds until it falls and
then falls within 16 cycles, and stays 0 at NUM_VF = 0), and that no read or
write of the VF is still open at the host port when done rises.

The firmware model enables FRST. When it sees a bit of FW_FUNC_RST it posts
every AER and deletion of that VF that it holds, clears the bit, and posts at
once every command of the VF that reaches the mailbox while RIP of the VF
reads 1. The back end model records the function of every command and fails a
Write of a stopped VF whose H2D packet ends in full without ``h2d_tuser`` when
more than the 24 KiB of the reorder buffer was still to come at x + 6.

======================== ===============================================
Test                     Stimulus and what it checks beyond the model
======================== ===============================================
flr_mid_traffic          FLR of VF 1 while the PF, VF 1 and VF 2 run the
                         random mix under back-pressure: the registers
                         of VF 1 read 0 and drop writes until done
                         falls, a write in the first cycle after the
                         fall is taken, CC, AQA, ASQ and ACQ read 0,
                         every vector is masked, the vector of a CQ
                         without an SQ can leave the range, and VF 1
                         runs commands when enabled again
flr_all_vfs              every FLR request rises in one cycle while the
                         PF and 8 VFs run the random mix: each done
                         comes within the slowest drain (the last host
                         response, back end done or firmware post of a
                         VF after x, plus 16 cycles) and 7 cycles per
                         VF of clear steps
vf_ccen_clear            CC.EN of VF 1 cleared in mid-traffic: RDY
                         falls, AQA, ASQ, ACQ and the vector masks are
                         kept, VF 1 is enabled again; then CC.EN
                         cleared and set while the reset waits on a
                         slow back end, a doorbell rung meanwhile is
                         dropped without an event, and the kept enable
                         loads the admin pair afresh once the reset has
                         ended
fw_func_reset            FW_FUNC_RESET with a vector pending: PBA 0, all
                         masked, no message after the vector goes to VF
                         2 until it completes a command; CFS and ONLINE
                         0 after a reset with CC.EN 1, a guest enable
                         that fails until ONLINE is set; ``fw_irq`` with
                         only FRST enabled; a reset of the PF refused
flr_parked               an FLR of VF 1 with 23 of 24 Reads parked
                         behind its 2-entry CQ whose head the host
                         withholds
flr_unfetched            an FLR with SQEs of VF 1 rung but not fetched,
                         at its quota behind a slow back end (done after
                         the last back end done of VF 1), then below it
                         with the host holding AR
flr_mailbox              an FLR with 4 AERs of VF 1 held by firmware and
                         40 admin SQEs behind a full mailbox, firmware
                         asleep: done only after firmware posts them
flr_writes               an FLR under 128 KiB Writes of VF 1 with the
                         host at 1 us, an H2D packet cut with
                         ``h2d_tuser``
flr_lists                an FLR with SGL list reads of VF 1 held 3,000
                         cycles by the host
flr_qdel                 an FLR while firmware runs the deletion of an
                         SQ of VF 1 with slow Reads on it
flr_fw_held              a FW_FUNC_RESET while firmware holds 3 AERs and
                         runs an Identify of VF 1: the reset ends only
                         after the posts
flr_rst_n                ``rst_n`` in mid-traffic of the PF and 2 VFs
                         with an FLR under way, a BAR0 write in the first
                         cycle after the release, and traffic again
======================== ===============================================

Walker unit test
~~~~~~~~~~~~~~~~

The testbench of nd_ptrwalk in ``dv/unit/ptrwalk`` checks every segment
against a reference walker written from the PRP and SGL rules, and every
segment address against the buffer its command was built with. Its host
memory answers list reads out of order with random latency, and it can hold
the R data of walk reads (IDs 0 to 31) until the test releases them, which is
how a test takes every list read ID. The test knows the list lines of the
walks it builds, so it knows which line a walk wants next. It stops a walk
two entries before a line boundary with every list read back, takes all IDs
with the refills of 32 other walks, and then lets the walk cross the
boundary, so that its refill is refused.

A refused line must be read with no further request of its tag, within the
bound of the design description (Pointer walker, Refused refills), 8 x
NUM_TAGS + 2 cycles with a free read ID (``REFILL_BOUND``). The test counts
the cycles in which its host memory holds fewer than 32 walk reads. It frees
an ID at the last beat and takes it at the AR handshake, so its count runs a
few cycles per refill ahead of the walker's. Every list line of these walks
may be read only once, and none later than 16 cycles after its walk has
ended by its last segment, an abort mark or the finish of nd_rdma. A held
load whose first segment goes on past its single first line may read the
next line only once the first is in.

A look of the list prefetch writes the pending bit of its tag like any other
operation, and it must leave a refused refill pending. To steer a look onto a
refused walk from the ports, the test first loads four chained SGL walks that
take the four streams and then get no requests. It refuses the refill of a
fifth SGL walk, loaded after them, and frees a stream with the abort mark of
one of the four. The host memory notes the first line that the prefetch reads
for each walk. The fifth walk's stream must start at the refused line,
because a refusal does not advance the list position. While the stream holds
that line it would serve the walk's fetch without a host read, and the test
therefore waits 32,768 cycles with every ID still held, until the stream is
dropped for lack of a match. One freed ID must then read the refused line
within the bound, with no request of the walk in between.

The bound checker of the walker also asserts the bounds of the design
description on the first lines of held loads (Pointer walker, Refused
refills), for every held load in every unit and top-level run. It counts the
cycles with a free read ID and fewer than 16 first-line reads out, and the
first lines issued, and checks the wait of each first line against the number
of lines issued since its push, and the wait of a second line from the first.
It also asserts that no tag's first-line bit is set while its last first lines
still wait. At the end of a run it prints the number of held loads watched,
the longest wait, the most lines ahead of one load and the longest second
line.

The refused refill scenarios run alone, as the registration
``ptrwalk_refill`` (testbench parameter ``REFILL`` = 1), and ``ptrwalk`` runs
all the others. The refused Writes of ``lists_after_end`` use the same holders
but run in ``ptrwalk``, beside the other ends of a walk.

Every load of the walker test gets a random function. Each answer on the
write side must carry the function of its command, and each list read must
carry a function that some load was given. The bound checker
``nd_ptrwalk_func_chk`` checks each walk read exactly, against the function
its tag was loaded with.

The stop of a function runs in ``stop_phase``, with every other command on a
function that is never stopped. Each stopped command has a VF of its own,
whose stop bit rises before a given segment, before the load (PRP and SGL
walks, held Reads), in the cycle in which a list read of the walk is
decided, or in the cycle in which a prefetch read of its stream is taken,
and falls when the command has ended. The reference walker gives bucket
segments from the stop on, as for an abort mark. Every list read must leave
the AR channel no later than a cycle after the stop bit of its function
rose, and the function's bit of ``ptrwalk_func_busy`` must be set while the
read is on AR. A held Read of a stopped function must be reported once,
whether or not its first lines were read. The bound checker
``nd_ptrwalk_stop_chk`` asserts the same two rules in every run, and the
busy bit for every read until its last beat. The parameter set with
NUM_VF = 0 runs beside the default ones.

Functions in the tags unit test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench of nd_tags in ``dv/unit/tags`` gives each SQE on a pair other
than 0 a random function, and some SQEs of a VF the admin class. Every VF
attaches a random set of namespaces and has a random TAG_QUOTA, some below
the reserves. The model decodes by the class and the attached set, and the
testbench checks the function on the pointer load, the H2D job, the back end
command, the mailbox entry and the error event, and the local SQID on the
mailbox entry and the record. Random function queries of live tags are
answered from the queue table in the next cycle.

The model keeps the count of every function with the timing of the design
description (Command table) and checks ``tags_func_count`` and the three room
flags in every cycle. For the barrier it keeps the tags and dropped SQEs of
each function that were held at the last write. The barrier bit must be
clear from the second cycle after the write while a back end command held at
the write is out, and must set within eight cycles once nothing held at the
write is left (for a second write before the barrier set, once the function
holds nothing). The directed cases are:

* tags of a VF held at a write with an Asynchronous Event Request kept by
  firmware, and tags fetched after the write: the barrier sets once the held
  tags are freed, with the AER still held;
* the same with a second write before the barrier sets;
* a namespace detached from a VF, after which its commands to that namespace
  go to the mailbox;
* traffic with writes aimed at the cycle in which a free or a fetch of the
  same function reaches the counts, each of which must occur at least once.

The bound checker ``nd_tags_func_chk`` asserts in every run that each count,
firmware count and old count equals a shadow kept from the events that
nd_tags_func takes, the old count being the tags and SQEs of the function
that carry the old epoch outside firmware. Parameter sets with NUM_VF = 0 run
beside the default.

In ``stop_phase`` the testbench first keeps one VF stopped while every
function sends commands, and then raises and lowers the stop bits of random
VFs, so that several are stopped at once, and raises the bit of the next
SQE's function in the cycle it may be decoded. The model drops an SQE taken
in a cycle after the stop bit of its function was high: it must reach
neither the mailbox, the walker nor the back end, and its tag must be freed
without a record, a fresh tag in allocation order, with its class on
``tags_free`` and its queue and function counts lowered with the timing of
a free. An SQE decoded in the cycle its stop bit rose must be dispatched.
The bound checker ``nd_tags_chk`` asserts that no dropped SQE is
dispatched and that the drop free never meets a free of nd_cq.

======================== ======================================================
Scenario                 Stimulus and what it checks
======================== ======================================================
``directed_prp``,        every PRP and SGL shape and fault, with its status
``directed_sgl``
``stale_lines``          a tag freed with its second line still on the bus and
                         loaded again with a list walk at once
``held_directed``,       held SGL Reads, each reported once after its first
``held_on_full_ids``,    lines, with failed lines and loads, at most 16
``held_against_refill``  first-line reads out, and a paced Write whose segments
                         never wait on its list behind bursts of held loads
``held_first_errors``    held loads at qword 7 with SLVERR on the line that
                         returns first, in both orders, with and without a new
                         held Read on the tag before the late line is in, each
                         reported once
``held_looked_at``       a look of the list prefetch at a held walk whose first
                         line is out starts no stream, and the walk's stream
                         starts after its report
``held_below_pointer``   tags of group 0 fill the 16 first-line reads, and tag
                         4, loaded again below the group's pointer, has its
                         first line read after those of tags 28 and 30, which
                         were pushed after it above the pointer
``refill_one_tag``       one Write refused while every ID is held, whose line
                         is read once a single ID frees, and two Reads whose
                         transfers end in the line whose refill was refused,
                         for which nothing is read afterwards
``refill_many_tags``     16 refused walks (96 at NUM_TAGS = 1024) and 8 held
                         loads (24) behind them, every other one at an odd
                         qword, IDs freed one at a time, then eight at once,
                         then all, every refused line read once within the
                         bound, and the freed IDs split between refused lines
                         and first lines in turns as a model of the turns
                         predicts, while refused lines keep waiting
``refill_ended_walks``   refused walks ended by one abort mark and by the marks
                         of a queue deletion in one cycle, bucket segments to
                         their end, their tags loaded again at once (two
                         without a list, two with one) while every ID is
                         still held, and two refused walks left to be read
``refill_after_clear``   every walk marked as in a controller reset, reads
                         drained, ``ctl_clear``, and the tags loaded again
                         with list walks
``refill_looked_at``     a refused SGL walk looked at by the list prefetch
                         once an abort mark frees a stream, its stream
                         started at the refused line and dropped, and the line
                         read on the next freed ID
``refill_first_late``    a held load's first line against refused refills
                         while a burst of loads keeps their retries from w0,
                         IDs freed one at a time, and at least one line that
                         takes its ID late, off its turn
``refill_held_crowd``    64 held loads (and 1,024 at NUM_TAGS = 1024) against
                         refused refills, every ID held and the host giving
                         back one read at a time
``interleaved_lists``,   large transfers taking a page each in turn, and one
``paced_stream``         Read at the full data rate, with no segment waiting
                         more than 40 cycles on its list
``prefetched_lists``     short SGL segments behind 400-cycle reads, read ahead
                         by the list prefetch
``lists_after_end``      SGL lists that run on past their transfers behind a
                         slow line, Writes that stop asking and are finished
                         by nd_rdma (four of them while their refills are
                         refused with every ID held), and AR stalls as a
                         walk ends, with no list line of a command on AR
                         later than a cycle after the end of its walk
``small_commands``       512-byte commands at one per 48 cycles
``random_mix``           random commands, faults and aborts, with back
                         pressure and tags reused at once
``reset_under_traffic``  reset in mid-traffic, and a load and request in the
                         first cycle after it
======================== ======================================================

Arbiter and fetch unit tests with functions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench of nd_sqarb in ``dv/unit/sqarb`` predicts every grant from a
cycle model of the two stages, written from Nanded-NVMe microarchitecture,
section Arbitration and credits. The model keeps the served and debt bits,
the PF's turn, the VF and fallback candidates and the flag of a round in
which every VF with work is in debt, and it takes the quota room flags into
the work it sees. Its phases with functions are the shares of 8 functions
with full SQs at AB = 0, each of which must get 119 to 131 of 1,000 grants
(SQs of each function together, interleaved, and interleaved under weighted
round robin), the admin SQs of every function rung while every I/O SQ is
full, the PF's urgent SQ against full admin SQs, a function and the PF's
urgent SQ without quota room, and random traffic with random owners, admin
SQs and room flags. The random owners leave every admin SQ with its own
function, as the interface gives one admin SQ to each function. A cycle in which an SQ could be granted and none is
fails the test, except in the one case given in ``dv/known_issues.rst``.
The sets NUM_VF = 0 and NUM_IOQ = 1 with NUM_VF = 1 run the same phases as
far as their SQs and functions allow.

The model also keeps the turns inside every group (the ahead bits of the VF
SQs, the marks of passed SQs and the waits of the groups and VFs). Apart from
the model, every grant that reads SQEs, in every phase, is checked against
the rule of :doc:`interface` (Arbitration between functions). An SQ counts
as holding SQEs from three cycles after its entries were rung, the time the
arbiter takes to see them, and no other SQ of its class of its function may
read twice before it reads. Four phases aim at the rule. Two ring three SQs
of one PF group a few entries at a time, with AB = 1 and the fetch ready in
30% of the cycles, once in round robin and once as one weighted class. Two
give VF 1 and VF 2 three I/O SQs each beside a full SQ of the PF, which sits
near its quota, so that the turns of the VFs come from both the VF group and
the fallback, at AB = 2 and at AB = 0. The SQs of VF 2 are full and those of
VF 1 are rung a few entries at a time. A fifth phase (``vf_turn_wrap``)
gives a VF three SQs and rings the one past the pointer 0 to 11 cycles after
each grant that wrapped round the VF, so that it gets work in the cycle of
such a grant, and it fails unless the hold after a wrapping grant acts. The
bound checker asserts that no grant goes past an SQ of its group, or of its
VF, whose fetch is in flight (``no_pass_in_flight``), and that no VF grant
passes an SQ of its VF that its search could have taken in the cycle before
(``no_pass_eligible``).

The testbench of nd_sqfetch in ``dv/unit/sqfetch`` gives every SQ an owner
and a local QID, models the tag count of every function as nd_tags keeps it,
with frees some cycles after each SQE is taken, and sets quotas of NUM_TAGS or
small ones, some below the reserve. It expects each burst cut to the quota
less the reserve of its class, the count and every earlier fetch of the
function not yet counted, and checks the owner on AR, the function, local
QID and epoch of every SQE, the function of every count raise and fall, and
the function of the CFS set and the event of a failed read. A zero burst must
issue no read and return its slot and credits whole.

Both testbenches drive ``ctl_func_stop`` in stop episodes of one VF or of
several at once, while the other functions keep running, and the stop is
often raised for the function being granted or in the fetch pipeline. The
arbiter model takes a stopped function's SQs out of the work it sees, passes
over a candidate whose function was stopped in the cycle before, and predicts
``sqarb_func_busy`` of every function in every cycle from its work,
candidates and grants in flight. A directed phase stops two VFs whose SQs
still hold rung SQEs: no grant of them may follow, their busy bits must fall
within 100 cycles, the other functions must still be granted, and after the
stop the first VF must be granted again. In the fetch model a grant whose
function is stopped in its FS cycle reads nothing and returns its whole
burst, a queued AR not yet shown is dropped once its function has been
stopped, and a read whose function stopped before retire reached it is
dropped with a count fall and no CFS or event. A phase with AR acceptance
at 15% and short stops fills the AR queue. NUM_VF = 0 runs without stops.

Command table unit test
~~~~~~~~~~~~~~~~~~~~~~~

The testbench of nd_tags in ``dv/unit/tags`` drives nd_tags through models
of its neighbours and checks it against a reference model of the decode, the
join and the status priority. It checks every pointer load, H2D job, back
end command and mailbox entry against the SQE it came from, and every record
against the events of its command. The walker model reports each load with
``hold`` once, in the cycle of the load or some cycles later, and a held Read
that reaches the back end before its report fails the test. The held Read
phases run at NUM_TAGS = 64 and 1,024, after random traffic, aborts and a
full table, and the run ends with ``ctl_clear`` followed by held Reads and
with ``rst_n`` while Reads are held. Alongside, the checkers of nd_tags assert
the held Read bound from the report, one report per hold load, that no park
finds its held bit set, that no held Read goes ahead of a command that is not
held at an idle, ready back end, and that ``ctl_clear`` finds the hold empty.

========================= =====================================================
Phase                     Stimulus and what it checks
========================= =====================================================
``all_held_phase``        a held Read on every tag with its report withheld,
                          one of them failing at load and reported about five
                          cycles after its load, which must pass the others
``tags_free_phase``       Reads held on all tags but four while 40 Flushes,
                          Writes and PRP Reads go through the free ones
``group_phase``           ready Reads in several groups with S2 able to load only
                          every second or third cycle, so takes are blocked in
                          between: no two takes in a row from one group while
                          another is ready, no group taken twice between two
                          takes of another, and tags in rising order in each
                          group with at most one wrap
``slow_backend_phase``    a back end that takes a command in about four cycles,
                          or in exactly four, with held Reads among fresh
                          commands: a held Read waits for at most four other
                          commands once it is ready
``held_abort_phase``      a held Read marked by a firmware abort before its
                          report, which ends with 07h
``held_delete_phase``     held Reads on an SQ that is deleted before their
                          reports, which are marked, not dispatched early, and
                          end with 08h, and the SQ count returns to zero
``reset_phase``           ``rst_n`` with six Reads held and their reports
                          withheld: the held vector and the busy flag clear,
                          and nothing reaches the back end
========================= =====================================================

Function reset in the register unit test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench of nd_regs in ``dv/unit/regs`` drives the reset inputs as
nd_ctl would and predicts every outcome from a model written from the
register map and the function reset rules. Each phase runs in every
parameter set, and with NUM_VF = 0 it checks that nothing changes.

============================= =================================================
Phase                         Stimulus and what it checks
============================= =================================================
``test_func_reset_regs``      FW_FUNC_RESET of the PF, of every VF and of
                              functions past NUM_VF, with random bits 31:6:
                              one request with its function for a VF, REJ with
                              function and offset 0x28 otherwise. Takes set
                              FW_FUNC_RST (never bit 0), W1C clears, a take in
                              the cycle of a clear of its bit, FRST alone
                              raising ``fw_irq`` a cycle after the set, FRST
                              untouched by a W1C of FW_IRQ_STATUS, and RIP of
                              the selected function only
``test_stop_doorbells``       random doorbells of every function while a random
                              set of VFs is stopped: a stopped function's
                              doorbells give no commit and no event, the others
                              are checked as before
``test_stop_meets_doorbell``  the stop rising before, in and after the
                              handshake, lookup and check cycles of one
                              doorbell, and falling in its lookup or check
                              cycle; a commit comes two cycles after the
                              handshake
``test_stop_mask``            the stop of one and of two VFs masks their
                              vectors a cycle after it rises and releases them
                              a cycle after it falls, other vectors and Vector
                              Control unchanged
``test_flr_bar``              FLR rising and falling in a stream of one write
                              per cycle (the write in the rise cycle is taken,
                              later ones dropped), then a held FLR: every write
                              dropped, every read 0, another function served
``test_clear_step``           the clear step with each of the eight flag sets,
                              with the VF stopped and RDY 1, twice: vectors
                              cleared for two cycles, masks, ONLINE, CC, AQA,
                              ASQ and ACQ, the nd_ctl read in the next cycle, a
                              neighbouring VF untouched, and a strobed write
                              after the clear
============================= =================================================

Deadlines in the write multiplexer and nd_irq
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four unit testbenches check the slack hints of the write path against
references written from the Interrupts table of :doc:`interface` and the
8-cycle CQE target.

============================ ==================================================
Testbench and case           Stimulus and what it checks
============================ ==================================================
``common_axi_mux``, random   source 0 draws a slack of 0 to 7 for each address
                             and counts it down while it waits, source 1 is due
                             or late at random and turns late once it waits:
                             every grant between them follows the earlier
                             deadline with ties to source 0, and each of a
                             late, a due and a tied meeting occurs
``common_axi_mux``, meetings on a second multiplexer with the host always
                             ready, three CQE addresses shown in consecutive
                             cycles against two messages, the first from 4
                             cycles before to 4 after them, the second 1 to 5
                             behind, each of the kinds its spacing allows
                             (idle 0, paced 2, burst 7): every CQE address
                             taken within a cycle of its nominal cycle and
                             every message within its slack, 135 meetings
``irq``, ``phase_yield``     the write multiplexer model holds every message
                             back while its slack is not zero: a lone event
                             answered in 2 cycles at the port of nd_irq, the
                             second of two events 2 cycles apart in 4, then
                             200 rounds of random spacing with every event
                             within its class bound
``cq``, every phase          a random half of the fresh records is due, and
                             30% of those are marked late by nd_tags: a due
                             record on AW shows ``cq_aw_due``, and
                             ``cq_aw_late`` from its first cycle if it was
                             marked late and otherwise once its address comes
                             later than 4 cycles after nd_tags first showed
                             it, and no hint shows without a due record in
                             nd_cq
``tags``, order phase        the records of two Reads read on their data
                             responses are due and not late, the Flush record
                             taken from the pending vector is neither, and no
                             replay is
``tags``, list timing phase  a Write's list read held on AR until cycle h,
                             with data responses of other Reads in h and
                             h + 1, a record held at the port, a second list
                             wait and a third one that pushes the second out:
                             each released record shows in its expected cycle,
                             due, and late if it lost two cycles or more at
                             the read port and not otherwise. The same rule
                             is checked for every released record of the
                             random list phase, from the cycle in which the
                             host model took its list read
============================ ==================================================

The meetings case fails on the multiplexer of the earlier rule (9 of the
135, the third CQE address a cycle late), even when that rule is given a
spare cycle for every message that has slack.

Coverage
--------

``make coverage`` repeats the registered runs in Verilator with line, branch
and user coverage, using the same seeds (``+verilator+seed+N``), parameter
sets and plusargs. Registers start from random values in these runs. Each
testbench is built once per parameter set in ``build/cov``, and every seed and
top-level test of that set runs from the one binary. All builds run first, the
top-level one ahead of the rest, and then the runs, the longest top-level runs
first (``COV_LONG``). Builds and runs share ``JOBS`` processes.

Every top-level test runs at the default build. Its registrations at other
parameter sets are left out, because the unit runs cover the code that depends
on the parameters and a second top-level build would cost as much as the
first. A registration that differs from an earlier one only in ``NAME_INIT``
(``random_init``, ``reset_traffic_init``) is left out too, because here it
would repeat that run exactly. No top-level run needed a reduced build or a
shorter run to fit the time of CI. The report lists every run left out with
its reason.

Verilator inlines a module task into every caller. When the tests were module
tasks called from one ``initial`` block, that block became one C++ function
of about 1.27 million lines (85 MB), which gcc did not compile within the
time of a CI run. With the tests as class methods (Top-level tests) the
top-level build generates 41 MB of C++ where it generated 125 MB, and its
largest function has about 7,000 lines. We chose this over one compile per
group of tests, which would compile the design once for each group, and over
Verilator's function split alone, which had left that one function whole.
Testbench classes run little, so they are compiled at ``-O0`` with a
precompiled header of the same flags, and the rest at ``-O1``.
``dv/coverage.vlt`` turns line coverage off for the testbench, whose lines
are not counted anyway. Verilator's runtime library is compiled once and
copied into every build, and a build whose compiler options have changed is
compiled again from scratch. A compile that runs past 30 minutes
(``COV_BUILD_TIMEOUT``) fails its build, so that CI always ends.

Only files under ``rtl/`` are counted. A source line is covered when any
instance of it, in any run, executed it. Each arm of an ``if``, a ``case`` or
a conditional operator is a branch. The target asks for 90% of lines and of
branches, both for the whole design and for each unit (the common library and
nd_top count as units of their own). Points that cannot be reached are listed
in ``dv/coverage_exclusions.txt``, one a line, each with its reason. A rule
names a function (all of its lines, wherever the function has moved), a
cover point by name, or a line by number together with its text. A line rule
whose text is no longer at its number, and any rule that matches nothing, is
reported and fails the target, so a moved line is never excluded by accident.

The cover points of the test plan are ``cover property`` statements in
``dv/sva/nd_cover.sv``, bound into the units. They are counted from the
top-level runs, with hits added over every instance and run, and the report
lists every point with its top-level count and, beside it, its count in the
unit runs. A point that no top-level run hits fails the target, unless it is
excluded by name with a reason or a ``unit`` rule, also with a reason, counts
it from the unit runs, where it must then be hit. The report notes a ``unit``
rule whose point a top-level run has since hit. Where the plan's event is
visible at a port, the point uses the port. The others use internal signals
of the unit, and a renamed signal stops the build rather than the count.

============================== ================================================
Test plan item                 Cover points
============================== ================================================
SQE burst split at the ring    ``c_sqfetch_wrap_split``
wrap
burst cut by the 8-entry cap   ``c_sqfetch_burst_cap``, ``c_sqarb_burst_8``
CQ full, completions parked    ``c_cq_park``, ``c_cq_replay_post``
and replayed
head doorbell in the cycle of  ``c_cq_park_head_doorbell``
the full decision
Phase Tag inverted at the wrap ``c_cq_wrap_phase``
coalescing fired by threshold  ``c_irq_coal_threshold``, ``c_irq_coal_timer``
and by timer
masked vector left pending and ``c_irq_pending_unmask``
sent on unmask
event queue overflow           ``c_regs_event_overflow``
shutdown with a tag held by    ``c_ctl_shutdown_fw_tag``
firmware
PRP list chained through its   ``c_walk_prp_chain``
last entry
SGL segment chain              ``c_walk_sgl_chain``
bit bucket in a Read and in a  ``c_walk_bucket_read``, ``c_walk_bucket_write``
Write
abort in each command state    ``c_tags_abort_on_entry`` (tag being written),
                               ``c_tags_abort_data_moving``,
                               ``c_tags_abort_backend_only``,
                               ``c_tags_abort_firmware_held``,
                               ``c_tags_abort_firmware_transfer``,
                               ``c_tags_abort_completing`` (join done, CQE not
                               yet freed), ``c_tags_abort_all`` (controller
                               reset), ``c_tags_abort_command``,
                               ``c_tags_clear_in_use``
every SLVERR source            ``c_sqfetch_slverr`` (SQE read),
                               ``c_walk_list_slverr`` (PRP or SGL list read),
                               ``c_rdma_slverr`` (Write data read),
                               ``c_wdma_slverr`` (Read data write),
                               ``c_cq_slverr`` (CQE write), ``c_irq_slverr``
                               (MSI-X write)
walker status codes            ``c_walk_data_xfer_err``,
                               ``c_walk_sgl_num_desc``, ``c_walk_sgl_data_len``,
                               ``c_walk_sgl_type``, ``c_walk_prp_offset``
first list line of a held Read ``c_walk_first_on_error`` (reported on a failed
                               read), ``c_walk_first_qword7`` (held load at
                               qword 7), ``c_walk_first_ids_cap`` (first-line
                               reads at their cap of 16 IDs),
                               ``c_walk_first_many_pending`` (more than 32
                               first-line bits set),
                               ``c_walk_first_pick_wrap`` (a take at or below
                               the last take of its group),
                               ``c_walk_first_late`` (a late line takes an ID
                               off its turn)
refused list refill tried      ``c_walk_refill_retry_fetch`` (a retry starts
again                          its fetch), ``c_walk_refill_retry_refused`` (a
                               retry finds no free ID again),
                               ``c_walk_refill_abort_clear`` (an abort mark
                               clears a pending bit),
                               ``c_walk_refill_first_turn`` (a first line
                               takes an ID on its turn while refused refills
                               wait)
held SGL Reads                 ``c_tags_hold_all_but_one`` (all tags but
                               one or every tag held),
                               ``c_tags_hold_report_at_park`` (report in the
                               cycle of the park),
                               ``c_tags_hold_pointer_wrap`` (a take below the
                               last take of its group), ``c_tags_hold_turn``
                               (S1 and a read-back held Read both wait for
                               S2), ``c_tags_hold_aborted`` (report of a Read
                               aborted while held)
tag pool empty with the admin  ``c_sqarb_pool_empty_reserves``
and urgent reserves in use
arbitration                    ``c_sqarb_burst_1``, ``c_sqarb_urgent_grant``
weighted round robin round     ``c_sqarb_round_start_in_flight``
start while a class has a
grant in flight
refund of unused SQEs in the   ``c_sqarb_refund_at_grant``
cycle of a grant to its class
VF enable passed, failed, a    ``c_ctl_vf_load``, ``c_ctl_vf_fail``,
rise while ready, and the PF   ``c_ctl_vf_rise_while_ready``,
drain meeting an enable        ``c_ctl_vf_pending_at_drain_end``,
                               ``c_ctl_vf_check_in_drain``
function reset of a VF by each ``c_ctl_fr_level``, ``c_ctl_fr_flr``,
cause, a second cause merged   ``c_ctl_fr_firmware``, ``c_ctl_fr_merge``,
or kept for a new reset,       ``c_ctl_fr_keep``, ``c_ctl_fr_kept_start``,
several VFs waiting and ready  ``c_ctl_fr_waiting_several``,
at once, a wait held by an     ``c_ctl_fr_pick_of_several``,
enable or a deletion, and CFS  ``c_ctl_fr_enable_held``,
set at the end                 ``c_ctl_fr_delete_held``, ``c_ctl_fr_cfs_set``
doorbell of another function,  ``c_qctx_doorbell_other_owner``,
VF admin pair load meeting     ``c_qctx_vf_load_meets_create``,
firmware creations             ``c_qctx_create_hold_two``
turns between functions        ``c_sqarb_round_end``, ``c_sqarb_fresh_round``
                               (round end with every VF with work in debt),
                               ``c_sqarb_vf_debt``
admin SQ after an admin grant  ``c_sqarb_admin_yields_to_urgent``
while the PF's urgent SQ waits
SQE burst cut to the quota     ``c_sqfetch_room_cut``, ``c_sqfetch_room_zero``
room of its function
stop of a function in the      ``c_cq_stop_free_c2``, ``c_cq_stop_free_c3``
completion engine, its parked  (address withdrawn before it showed),
CQEs freed, and an address     ``c_cq_stop_aw_shown``, ``c_cq_stop_replay``,
shown before the stop          ``c_cq_func_busy_two``
message answer dropped under   ``c_irq_func_answer_dropped``,
a mask, busy functions         ``c_irq_func_busy_two``
clear step of a function: CQ   ``c_qctx_clear_lone_cq``,
without its SQ, a creation in  ``c_qctx_clear_meets_create``,
the same cycle, bound vectors  ``c_qctx_clear_unbind``
function stop in the arbiter   ``c_sqarb_stop_rung_sq`` (rung SQ of a stopped
                               function), ``c_sqarb_stop_candidate_passed``
                               (candidate registered as its stop rose),
                               ``c_sqarb_stop_busy_fall``
function stop in the fetch     ``c_sqfetch_stop_f2`` (grant retired in F2),
                               ``c_sqfetch_stop_queued_ar`` (queued AR
                               dropped), ``c_sqfetch_stop_read_dropped``
function reset in nd_regs      ``c_regs_db_stopped``,
                               ``c_regs_db_commit_at_stop`` (a commit in the
                               cycle its function's stop rises),
                               ``c_regs_rst_take_meets_clear``,
                               ``c_regs_func_reset_request``,
                               ``c_regs_func_reset_rejected``,
                               ``c_regs_flr_write_dropped``,
                               ``c_regs_clear_flr``, ``c_regs_clear_regs``,
                               ``c_regs_clear_offline``
SQE of a stopped function      ``c_tags_stop_drop``, ``c_tags_stop_drop_waits``
dropped at decode              (its free waits for a free of nd_cq),
                               ``c_tags_stop_rise_at_take`` (stop rising in
                               the cycle of a decode)
read of a stopped function     ``c_walk_stop_read_ended`` (a list read ended
ended without the bus          without the bus), ``c_walk_stop_first_line``
                               (a first line), ``c_walk_stop_prefetch_read``
                               (a prefetch read),
                               ``c_walk_stop_read_at_rise`` (a read decided
                               in the cycle its stop rose)
============================== ================================================

The target fails when a build or a run fails, when lines or branches are
under 90% in total or in any unit, when a cover point is not hit in the
top-level runs (or there is none), or when an exclusion matches nothing. A
failing run whose test or run name is listed in ``KNOWN_FAIL`` or
``COV_KNOWN_FAIL`` (``dv/known_issues.mk``), and whose log holds only its
listed message, is reported as a known failure, gives no data and does not
fail the target. The coverage runs go on past an error, as in ``make test``,
so that the whole log is checked. The coverage simulator then still ends the
run with status 0, and the closing line of a top-level test does not count
the messages of the bound checkers, so a run passes only when its log has
the closing line and no error message. Tests left out with ``COV_SKIP``
are listed in the report with the reason in ``COV_SKIP_WHY``. The report is
written to ``build/cov/report.txt``.

Mutants
-------

The mutants are deliberate test bugs. Each is a one-line fault planted in a
copy of the tree under ``build/mutants``, never in the product, to show that
the unit tests notice a broken line.

``scripts/mutant_draw.py`` lists the statement lines of ``rtl/<unit>/*.v``
(assignments and conditions, not comments, plain declarations or reset
branches) and sorts each into control (conditions, state, handshakes,
counters) or data. It shuffles the units and each unit's lines with
``shuf --random-source=dv/mutants/seed.hex`` and takes 15 control and 15 data
lines, alternating over the shuffled units, so every unit gets at least one
of each. The fault of a line is taken from the fixed operator list in
``dv/mutants/operators.txt``. Of the operators that apply to the line, the
one at the line number modulo their count is used, and the next one if that
fault does not pass Verilator's lint. The draw was made once, when
``make lint`` first passed on nd_top. The rows are in
``dv/mutants/mutants.csv`` and the log of every draw and removal in
``dv/mutants/drawn.txt``.

========= =================================================================
Column    Content
========= =================================================================
old       the line as drawn, without its indentation
new       the line with the fault
context   the nearest non-blank line above the drawn line
line      where the fault was last planted, a hint only
test      the unit test whose runs must catch the fault
caught_by the first failing run of the last recorded ``make mutants`` and
          the first error it printed
status    ``drawn``, or ``waived:`` or ``equivalent:`` with the reason
========= =================================================================

A row leaves the table only if its fault does not build or its line is gone,
and a later draw only adds rows. Both are done by the script, from the
repository root, and the draw is deterministic for a given tree, because the
shuffle reads its random bytes from ``seed.hex`` and row numbers are never
reused. For example, when the drain settle line of nd_ctl (M16) is removed::

    scripts/mutant_draw.py --remove M16 "its line is gone from rtl/ctl/nd_ctl.v"
    scripts/mutant_draw.py --add ctl --control 0 --data 1

The first command refuses while the row's line can still be placed. The
second draws one data line of nd_ctl that no row holds yet, with the next
free number, and appends the draw to ``drawn.txt``. Commit the table before
its first run, then run ``scripts/mutant_run.py --record`` (below) and
commit the ``caught_by`` column.

``make mutants`` runs ``scripts/mutant_run.py`` on every row of the units
listed in ``dv/mutants/joined.txt``, which holds all eleven units. The runner
first runs every named test on an unchanged copy, because a kill means
nothing if the test already fails. Then it plants each fault in its own copy
and runs every seed and parameter set of the test, in the order of its
``tests.mk``. The old text is searched in the file as it is now, with
whitespace runs compared as one space and reset branches skipped. A match
must follow the row's context line. Of several matches, the one nearest to
the row's line number is taken. A line of the same text elsewhere in the file
is therefore never taken for a line that is gone.
``scripts/mutant_run.py --record`` writes the catching run into the table.

============== ==============================================================
Verdict        Meaning
============== ==============================================================
killed         a run failed, by a check, an assertion or the watchdog
survived       every run passed
build          the fault does not compile, so the row must leave the table
timeout        a run hit the wall-clock limit (``MUTANT_TIMEOUT``), no kill
gone           the old text is no longer in the file
moved          the old text is in the file, but not after its context line,
               so the row must be checked by hand and its context updated
============== ==============================================================

The target fails unless every row is killed or its status starts with
``waived:`` or ``equivalent:``, so a row that is gone, moved, timed out or
does not build fails it too. A survivor gets a new test, or is proved
equivalent with eqy or mcy, and at most two are waived, each with its reason
in the status column.

Formal
------

The SymbiYosys proofs, their harnesses, depths and planted faults are
described in formal/README.rst. ``make formal`` runs every task and fails on
any task that does not end in PASS.

The proofs run at two queue pairs, CQs of four entries and eight tags. The
table gives the kind of each invariant's tasks and their time in a run of
``make formal JOBS=8`` (291 s for all 23 tasks on a quiet 8-core machine).
In the CI run below the target took 263 s. Each task fails on its planted faults, which
``formal/planted_faults.py`` applies to a copy of the RTL. The nd_tags times
are from the hold entries of the earlier design. On the per-tag hold the
proofs of the changed units passed every task, nd_tags in 737 s, nd_buffer in
1,252 s and nd_ptrwalk in 137 s (``make formal FORMAL_PROOFS=NAME JOBS=2`` on
a machine with a load average of 30 to 40, formal/README.rst).

=========================== ==================================== =============== ========
Invariant                   Task                                 Kind            Time (s)
=========================== ==================================== =============== ========
no CQ slot overwritten      ``ring_slots`` (nd_cq)               4-induction     23
before its release, phase
equals wrap parity
each fetched SQE yields     ``record_once``,                     1-induction     46, 56
exactly one CQE             ``dispatch_of_open_sqe``
                            (nd_tags)
\                           ``tag_ownership``, ``tag_lists``     1-induction     142, 41
                            (nd_cq: ``cqe_of_queued_record``,
                            ``free_after_response``)
no CQE precedes its data    ``finish_after_data``,               1-induction     78, 76
                            ``write_of_open_command``
                            (nd_wdma)
\                           ``record_after_events`` (nd_tags)    1-induction     62
no host write outside its   ``direct_in_buffer``, PRP up to      6-induction     81
buffer                      4 KiB, one command
\                           ``lists_in_buffer``                  BMC, depth 26   257
\                           ``chain_in_buffer``                  BMC, depth 36   289
\                           ``segment_in_buffer``, two           BMC, depth 16   64
                            commands
\                           ``write_in_buffer``                  BMC, depth 21   85
completion within a bound   ``posted_within_bound`` (nd_cq),     1-induction     11
once the host advances its  12 cycles with room per CQE
head                        ahead, fair models
=========================== ==================================== =============== ========

Results
-------

Test runs
~~~~~~~~~

The CI entry point (``.ci/run``, the test command of the README) ran on a
fresh clone of the design before the per-tag hold, with an empty HOME, on an 8-core
machine with no other work, and passed in 28 minutes. It ended with ``289
passed, 0 failed``: the 266 unit and top-level runs of ``make test`` that
passed and the 23 tasks of ``make formal`` (307 seconds). The two known
failures of ``dv/known_issues.mk``, ``sgl_write_cold`` and
``sgl_hold_dispatch``, failed as listed and are counted apart. ``make lint``
was clean on the four builds and ``make elab`` clean with the warnings that
the log names, and ``make mutants`` killed 30 of 30 rows. A run of the entry
point just before had failed at its coverage step, because the cover point of
the first-line turn included a walker header that the unit builds of the
other units do not find. The fix compares the retry stages in the bind and
touches only ``dv/sva/nd_cover.sv``.

The entry point has not been run on the per-tag hold. On it, ``make
top-sgl_hold_ccen`` passed at both builds and ``make top-sgl_hold_sqdel``
failed at both, on the time of the deletion alone (dv/known_issues.rst, SQ
deletion with many held Reads).

Coverage
~~~~~~~~

``make coverage`` ran in the same CI run, after the other targets. It took
587 seconds for 90 top-level and 151 unit runs in 55 builds, of which the
top-level build took 261 seconds. Of the 90 top-level runs, 88 passed and the two known failures
of ``make test`` failed in Verilator too. Every unit run passed. The report
lists the top-level registrations left out, those at other parameter sets
and those that would repeat a run exactly.

A run that had failed only in Verilator with the walker's earlier refill
retry queue, seed 1 of ``tput_wr128k_sgl`` with three list waits in its
window, passes with the pending refills, with no list wait
(``dv/known_issues.rst``, The refill retry queue that was taken out).

========== ============ ======= ============ ========
Unit       Lines        Lines % Branches     Branch %
========== ============ ======= ============ ========
common     206 of 206   100.0   106 of 106   100.0
nd_cq      305 of 305   100.0   138 of 138   100.0
nd_ctl     91 of 91     100.0   30 of 30     100.0
nd_irq     127 of 127   100.0   47 of 48     97.9
nd_ptrwalk 876 of 888   98.6    349 of 354   98.6
nd_qctx    126 of 126   100.0   76 of 76     100.0
nd_rdma    325 of 325   100.0   128 of 130   98.5
nd_regs    490 of 490   100.0   142 of 142   100.0
nd_sqarb   280 of 280   100.0   84 of 84     100.0
nd_sqfetch 225 of 225   100.0   72 of 72     100.0
nd_tags    466 of 468   99.6    114 of 114   100.0
nd_top     no points            no points
nd_wdma    198 of 198   100.0   110 of 112   98.2
Total      3715 of 3729 99.6    1396 of 1406 99.3
========== ============ ======= ============ ========

The table merges the unit and the top-level runs. How much the top-level
runs add to the unit runs was not counted for this run. Verilator counts lines only in
procedural blocks, so continuous assignments appear only through the
branches of their conditional operators, and nd_top itself (instances and
wiring) has no points. The exclusions are the constant functions of the RAM
wrappers, which run only at elaboration, and the cover point
``c_tags_clear_in_use``, because nd_ctl raises ``ctl_clear`` only after every
tag is free.

Of the 52 cover points, 43 were hit in the top-level runs. Eight are hit
only in the unit runs and are counted from there through ``unit`` rules, each
with its reason, and ``dv/known_issues.rst`` lists the stimulus that each
would need at the top level. They are the pending-unmask point of nd_irq, the
SLVERR points of nd_cq and nd_irq, the tag pool empty under weighted round
robin, two of the abort states of nd_tags, the report of a held Read in the
cycle of parking and the abort mark that clears a pending refill. The four
points of the pending refills are hit in the top-level runs 2,329 times (a
retry that starts its fetch), 1,791 (a retry refused again) and 1,417 (a
first line on its turn while refills wait), the abort clear only in the unit
runs of ``ptrwalk_refill`` (17 times).

These figures are from the RTL before the per-tag hold. The per-tag hold has
56 cover points: ``c_tags_hold_all_taken`` of the hold entries is gone, and
``c_tags_hold_all_but_one``, ``c_tags_hold_pointer_wrap``,
``c_walk_first_many_pending``, ``c_walk_first_pick_wrap`` and
``c_walk_first_late`` are new. ``c_tags_hold_all_but_one`` and
``c_tags_hold_report_at_park`` cannot be reached by the top-level runs of
coverage and have ``unit`` rules, and so do ``c_walk_first_late`` and
``c_walk_first_pick_wrap``, which the first three top-level runs did not
hit. A run of ``make coverage JOBS=3`` on the
per-tag hold, on a machine with a load average of 25 to 45, took 29 minutes
for its top-level build alone and did not reach the end of its runs in the
time it had, so the per-tag hold has no coverage figures yet.

Mutants
~~~~~~~

In the last run of the CI entry point ``make mutants`` ran all 48 rows of
the eleven units and killed 45. M40 is equivalent and M47 and M53 are
waived, each with the reason in its status. M48 left the table with its
line when the work register of nd_sqarb took the hold of the quota rule,
and M51 was drawn in its place. M52 to M57 were drawn with ``--since`` on
the lines changed for the abort snapshot, the H2D gate, the quota hold, the
end of a walk and the MSI-X merge. M52 and M55 survived their first run and
are killed by cases added for them (an abort taken while an SQE is in
dispatch stage 1, and a Write finished by nd_rdma while its list refill
waits for a read ID). The rest of this section is about earlier runs, when
the table had 30 rows, all killed and none waived. The ``caught_by`` column of
``dv/mutants/mutants.csv`` holds the run and check that caught each row in
the last run with ``MUTANT_FLAGS=--record``, which for M33 to M35 was a run
of those three rows alone (``scripts/mutant_run.py --record M33 M34 M35``).

Rows have left the table only with their lines. M16 (the drain settle count
of nd_ctl) went with the exact drain state, M06 with the credit counters of
nd_sqarb, and M07 when the doorbell checks of nd_qctx moved to the
registered queue ID. The draws that replaced them kept each unit's share and
the balance of control and data rows: M33 (nd_ctl, data), M34 (nd_sqarb,
data) and M35 (nd_qctx, control). Earlier, the lines of M19 and M30 in nd_cq
were rewritten, and M31 and M32 replaced them.
