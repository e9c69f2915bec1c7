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
sets and plusargs. Registers start from random values in these runs. Runs of
one test and parameter set share a build in ``build/cov``, and all top-level
tests share theirs. We also build nd_top alone, with no stimulus, so that a
file that no test reaches still counts in the total.

Only files under ``rtl/`` are counted. A source line is covered when any
instance of it, in any run, executed it. Each arm of an ``if``, a ``case`` or
a conditional operator is a branch. Points that cannot be reached are listed in
``dv/coverage_exclusions.txt``, one a line, each with its reason, and the
report names any exclusion that no longer matches a point.

The target fails when a build or a run fails, when lines or branches are
under 90%, or when a cover point of the testbenches is never hit (or there is
none). The report is written to ``build/cov/report.txt``.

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

The figures below come from the runs of ``make coverage``. The RTL was still
being edited while they were taken, so the unit runs and the top-level runs
were built from slightly different versions and are given apart rather than
merged. The target as a whole failed, for the reasons listed after the
tables.

========== ============== ======== ================ ========
Unit tests Lines          Lines %  Branches         Branch %
========== ============== ======== ================ ========
common     155 of 155     100.0    92 of 92         100.0
nd_cq      248 of 248     100.0    104 of 104       100.0
nd_ctl     100 of 100     100.0    34 of 34         100.0
nd_irq     98 of 98       100.0    33 of 34         97.1
nd_ptrwalk 400 of 405     98.8     157 of 158       99.4
nd_qctx    108 of 108     100.0    70 of 70         100.0
nd_rdma    312 of 312     100.0    116 of 118       98.3
nd_regs    464 of 464     100.0    140 of 140       100.0
nd_sqarb   142 of 142     100.0    50 of 50         100.0
nd_sqfetch 203 of 203     100.0    68 of 68         100.0
nd_tags    260 of 262     99.2     82 of 82         100.0
nd_wdma    204 of 206     99.0     112 of 114       98.2
Total      2685 of 2694   99.7     1058 of 1064     99.4
========== ============== ======== ================ ========

The top-level figures come from 33 runs of the default and smallest builds,
measured with ``make coverage COV_INIT=+verilator+rand+reset+0`` (registers
starting at zero), because with random start values every top-level run fails
in its first cycle, as listed below.

========== ============== ======== ================ ========
Top level  Lines          Lines %  Branches         Branch %
========== ============== ======== ================ ========
common     153 of 153     100.0    86 of 86         100.0
nd_cq      248 of 248     100.0    103 of 104       99.0
nd_ctl     97 of 100      97.0     31 of 34         91.2
nd_irq     87 of 98       88.8     27 of 34         79.4
nd_ptrwalk 365 of 405     90.1     151 of 158       95.6
nd_qctx    108 of 108     100.0    70 of 70         100.0
nd_rdma    288 of 312     92.3     112 of 118       94.9
nd_regs    374 of 464     80.6     118 of 140       84.3
nd_sqarb   135 of 142     95.1     47 of 50         94.0
nd_sqfetch 202 of 203     99.5     67 of 68         98.5
nd_tags    253 of 262     96.6     81 of 82         98.8
nd_wdma    198 of 206     96.1     108 of 114       94.7
Total      2508 of 2701   92.9     1001 of 1058     94.6
========== ============== ======== ================ ========

Verilator counts lines only in procedural blocks, so continuous assignments
appear only through the branches of their conditional operators, and nd_top
itself (instances and wiring) has no points. The exclusions are the constant
functions of the RAM wrappers, which run only at elaboration.

The target failed for these reasons:

* With random start values, every top-level run stops in its first cycle on
  ``a_reset_bar_quiet``. The testbench holds ``rst_n`` low from time zero, so
  the asynchronously reset flops see no falling edge and keep their random
  values until the first clock edge, where the assertion samples them. With
  registers starting at zero, all 33 runs passed. Two tests registered after
  the build (``msix_mask`` and ``fw_abort``) were not in it and were not run.
* The common AXI mux test fails in Verilator with seed 3 under all three
  parameter sets (a read beat with no read outstanding), and the qctx test
  fails in five of its six runs (the class of an SQ reads back as 0). Both
  pass in the simulator. The data of a failing run is left out of the tables.
* The testbenches hold no cover points yet, so the test plan's cover points
  are not measured.

The mutant results below were measured by ``make mutants`` with all eleven
units joined, since every unit's own tests passed when the table was drawn.
The table was drawn once and run three times while the RTL was still being
edited. The figures are from the last run.

========== ======= ====== ======== ====
Unit       Mutants Killed Survived Gone
========== ======= ====== ======== ====
nd_cq      3       1      0        2
nd_ctl     3       2      1        0
nd_irq     3       2      1        0
nd_ptrwalk 2       2      0        0
nd_qctx    3       3      0        0
nd_rdma    3       3      0        0
nd_regs    3       3      0        0
nd_sqarb   3       3      0        0
nd_sqfetch 2       2      0        0
nd_tags    2       2      0        0
nd_wdma    3       3      0        0
Total      30      26     2        2
========== ======= ====== ======== ====

Every kill came from a check of the testbench or a bound assertion that
names the broken behaviour, and no row hit the time limit or failed to build.
The lines of M19 and M30 in nd_cq were rewritten after the draw, so those two
rows left the table, and a later draw added one control and one data row of
nd_cq (M31 and M32). Both removed rows had survived the earlier runs. M31 and
M32 have not been run, because a row is committed before its first run. No
survivor is waived yet.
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
