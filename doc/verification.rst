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
a reason in ``dv/known_issues.mk``, where it is reported apart and does not
fail the target.

Coverage
--------

``make coverage`` repeats every registered run in Verilator with line, branch
and user coverage, using the same seeds (``+verilator+seed+N``), parameter
sets and plusargs. Registers start from random values in these runs. Each
testbench is built once per parameter set in ``build/cov``, and every seed and
top-level test runs from that binary. We also build nd_top alone, with no
stimulus, so that a file that no test reaches still counts in the total. The
top-level builds start first because they take longest, and the builds and
runs use ``JOBS`` processes (all cores by default).

Verilator starts every variable at 0 or 1, so a reset that is low from time
zero gives asynchronously reset flops no falling edge before the first clock.
The testbenches therefore start ``rst_n`` high and drop it a quarter of a
nanosecond later, and their drivers wait for the rising edge of ``rst_n``
rather than its level.

Only files under ``rtl/`` are counted. A source line is covered when any
instance of it, in any run, executed it. Each arm of an ``if``, a ``case`` or
a conditional operator is a branch. Points that cannot be reached are listed in
``dv/coverage_exclusions.txt``, one a line, each with its reason, and the
report names any exclusion that no longer matches a point.

The cover points of the test plan are ``cover property`` statements in
``dv/sva/nd_cover.sv``, bound into the units, so they count in the unit and
the top-level runs alike. Hits of one point are added over every instance and
run, and the report lists every point with its count. A point that is never
hit fails the target unless its line is in the exclusion list with a reason.

The target fails when a build or a run fails, when lines or branches are
under 90%, or when a cover point is never hit (or there is none). The report
is written to ``build/cov/report.txt``.

Mutants
-------

The mutants are deliberate test bugs. Each is a one-line fault planted in a
copy of the tree under ``build/mutants``, never in the product, to show that
the unit tests notice a broken line.

``scripts/mutant_draw.py`` lists the statement lines of ``rtl/<unit>/*.v``
(assignments and conditions, not comments, plain declarations or reset
branches)
and sorts each into control (conditions, state, handshakes, counters) or
data. It shuffles the units and each unit's lines with
``shuf --random-source=dv/mutants/seed.hex`` and takes 15 control and 15 data
lines, alternating over the shuffled units, so every unit gets at least one
of each. The fault of a line is taken from the fixed operator list in
``dv/mutants/operators.txt``. Of the operators that apply to the line, the
one at the line number modulo their count is used, and the next one if that
fault does not pass Verilator's lint. The draw was made once, when
``make lint`` first passed on nd_top. The rows are in
``dv/mutants/mutants.csv`` (old text, new text, the test that must catch it
and a status) and the draw's log in ``dv/mutants/drawn.txt``. A later draw
(``--add``) only adds rows, and a row leaves only if it does not build or its
line is gone.

``make mutants`` runs ``scripts/mutant_run.py`` on the rows of the units
listed in ``dv/mutants/joined.txt``. A unit joins in the landing where its own
tests first pass. The runner first runs every named test on an unchanged copy,
because a kill means nothing if the test already fails. Then it plants each
fault in its own copy and runs every seed and parameter set of the test. The
old text is found at its line number or, if the line has moved, at the exact
match nearest to that number.

============== ==============================================================
Verdict        Meaning
============== ==============================================================
killed         a run failed, by a check, an assertion or the watchdog
survived       every run passed
build          the fault does not compile, so the row must leave the table
timeout        a run hit the wall-clock limit (``MUTANT_TIMEOUT``), no kill
gone           the old text is no longer in the file
============== ==============================================================

The target fails unless every row is killed or its status starts with
``waived:`` or ``equivalent:``. A survivor gets a new test, or is proved
equivalent with eqy or mcy, and at most two are waived, each with its reason
in the status column.

Results
-------

The figures below come from one run of ``make coverage`` in which all 143
unit runs passed and every one of the 39 top-level runs stopped in its first
cycle, so the tables hold the unit tests alone. The run took 23.5 minutes on
8 cores that other jobs were loading at the same time.

========== ============ ======= ============ ========
Unit       Lines        Lines % Branches     Branch %
========== ============ ======= ============ ========
common     176 of 176   100.0   100 of 100   100.0
nd_cq      248 of 248   100.0   104 of 104   100.0
nd_ctl     100 of 100   100.0   34 of 34     100.0
nd_irq     105 of 105   100.0   39 of 40     97.5
nd_ptrwalk 400 of 405   98.8    157 of 158   99.4
nd_qctx    108 of 108   100.0   70 of 70     100.0
nd_rdma    312 of 312   100.0   116 of 118   98.3
nd_regs    470 of 470   100.0   142 of 142   100.0
nd_sqarb   142 of 142   100.0   50 of 50     100.0
nd_sqfetch 206 of 206   100.0   70 of 70     100.0
nd_tags    260 of 262   99.2    82 of 82     100.0
nd_wdma    204 of 206   99.0    112 of 114   98.2
Total      2731 of 2740 99.7    1076 of 1082 99.4
========== ============ ======= ============ ========

Verilator counts lines only in procedural blocks, so continuous assignments
appear only through the branches of their conditional operators, and nd_top
itself (instances and wiring) has no points. The exclusions are the constant
functions of the RAM wrappers, which run only at elaboration.

======================= ======
Cover point             Hits
======================= ======
c_cq_wrap_phase           2347
c_cq_park                 8926
c_cq_replay_post          7209
c_cq_park_head_doorbell    349
c_sqarb_burst_8          13331
c_sqarb_burst_1         100247
c_sqarb_urgent_grant     53921
c_wdma_slverr              208
c_tags_abort_all            18
c_tags_clear_in_use          0
c_tags_abort_command     29626
c_rdma_slverr             2957
c_walk_bucket_read       10714
c_walk_bucket_write      44303
c_walk_data_xfer_err      1438
c_walk_sgl_num_desc       2234
c_walk_sgl_data_len         88
c_walk_sgl_type           3618
c_walk_prp_offset         4160
c_irq_pending_unmask         5
c_walk_prp_chain          1148
c_walk_sgl_chain        513883
======================= ======

The target failed for these reasons:

* Every top-level run stopped at the first clock edge on
  ``a_reset_bar_quiet``. Most flops are reset by the output of the reset
  synchronizer, and where Verilator starts that output at 0 it never falls,
  so those flops kept their random values until the first clock edge. The
  testbench now holds ``rst_n`` high for three clocks with the checkers off
  before the reset, so the synchronizer output falls too. With that change
  ``identify`` and ``smoke`` passed in Verilator with random start values, but
  the full target has not been run again.
* ``c_tags_clear_in_use`` is hit only by the top-level controller reset
  tests, which did not run.
* The test plan's points for the submission fetch (a burst split at the ring
  wrap), the interrupt coalescing threshold and timer, the event queue
  overflow and a shutdown with a firmware-held tag have no cover point yet.

The mutant results below were measured by ``make mutants`` with all eleven
units joined, since every unit's own tests passed when the table was drawn.
The table was drawn once and run several times while the RTL was still being
edited. The figures are from the last run, on the design as it stands.

========== ======= ====== ======== ====== ====
Unit       Mutants Killed Survived Waived Gone
========== ======= ====== ======== ====== ====
nd_cq      3       3      0        0      2
nd_ctl     3       2      0        1      0
nd_irq     3       3      0        0      0
nd_ptrwalk 2       2      0        0      0
nd_qctx    3       3      0        0      0
nd_rdma    3       3      0        0      0
nd_regs    3       3      0        0      0
nd_sqarb   3       3      0        0      0
nd_sqfetch 2       2      0        0      0
nd_tags    2       2      0        0      0
nd_wdma    3       3      0        0      0
Total      30      29     0        1      2
========== ======= ====== ======== ====== ====

Every kill came from a check of the testbench or a bound assertion that
names the broken behaviour, and no row hit the time limit or failed to build.
The lines of M19 and M30 in nd_cq were rewritten after the draw, so those two
rows left the table, and a later draw added one control and one data row of
nd_cq (M31 and M32), committed before their first run. M03 survived until the
irq test gained an exact check of the 100 µs sweep period. M16 is waived: the
longer settle only delays the end of the drain by two cycles, and the
specification bounds neither the drain nor the fall of CSTS.RDY.
Each survivor of any run is listed below with the reason its test missed it.

==== ======================= ================================== ==================================
Row  Line                    Fault                              Why the test missed it
==== ======================= ================================== ==================================
M03  nd_irq.v (prescaler)    the 100 µs prescaler wraps to all  Each tick is one cycle longer. The
                             ones instead of zero               timer check of the irq test allows
                                                                a window wider than that drift.
M16  nd_ctl.v (disable)      the settle counter starts at all   The drain settles for 18 cycles
                             ones when CC.EN is cleared         instead of 16, and no test bounds
                                                                the drain to the cycle.
M19  nd_cq.v (``cq_wvalid``) W no longer waits for space in the The cq test returns B responses
                             outstanding-write FIFO             too soon for 64 CQE writes to be
                                                                outstanding, so the FIFO never
                                                                fills.
M30  nd_cq.v (``cq_wdata``)  the unused half of a CQE beat is   Those bytes have WSTRB low, so the
                             filled with ones                   host model never stores them.
==== ======================= ================================== ==================================
