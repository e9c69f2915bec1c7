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

``make coverage`` repeats the registered runs in Verilator with line, branch
and user coverage, using the same seeds (``+verilator+seed+N``), parameter
sets and plusargs. Registers start from random values in these runs. Each
testbench is built once per parameter set in ``build/cov``, and every seed and
top-level test of that set runs from the one binary. Top-level runs use the
default build only, because the other parameter sets reach the same RTL
lines and the unit runs cover the code that depends on the parameters, so the
target has one top-level build and one build per unit parameter set. All
builds run first, the top-level one ahead of the rest, and then the runs, top
level first. Builds and runs share ``JOBS`` processes.

The top-level testbench calls its tests from one ``initial`` block, and
Verilator inlines every task it calls, so that block becomes one C++ function
of several hundred thousand lines. gcc cannot optimize it in reasonable time,
so the builds split the generated C++ (``--output-split``) and compile any
file larger than 8 MB at ``-O0`` without the precompiled header, which leaves
that one function unoptimized. The rest of a top-level build is compiled at
``-O1``, like the unit builds. Verilator's runtime library is compiled once
and copied into every build, and a build whose compiler options have changed
is compiled again from scratch. A compile that runs past 30 minutes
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
``dv/sva/nd_cover.sv``, bound into the units, so they count in the unit and
the top-level runs alike. Hits of one point are added over every instance and
run, and the report lists every point with its count. A point that is never
hit fails the target unless it is excluded by name with a reason. Where the
plan's event is visible at a port, the point uses the port. The others use
internal signals of the unit, and a renamed signal stops the build rather
than the count.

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
tag pool empty with the admin  ``c_sqarb_pool_empty_reserves``
and urgent reserves in use
arbitration                    ``c_sqarb_burst_1``, ``c_sqarb_urgent_grant``
============================== ================================================

The target fails when a build or a run fails, when lines or branches are
under 90% in total or in any unit, when a cover point is never hit (or there
is none), or when an exclusion matches nothing. Tests left out with
``COV_SKIP`` are listed in the report with the reason in ``COV_SKIP_WHY``.
The report is written to ``build/cov/report.txt``.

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

Results
-------

Coverage
~~~~~~~~

The figures below were measured with the rules of ``make coverage`` (its
builds, its runs and the report it calls), run in parts at ``JOBS=2`` to
``JOBS=4`` on 8 cores that other jobs kept at a load of 17 to 77. The target
has not yet been run as a whole, and none of its wall times on a quiet
machine is known. Most unit builds of this measurement were compiled at
``-O0``, the setting before the present one. At ``-O0`` the three runs of
``ptrwalk`` with NUM_TAGS = 1024 passed the 900-second limit on the loaded
machine, and at ``-O1`` they took 113 to 155 seconds each. The 143 unit runs
took about 9 minutes at ``JOBS=4`` once built, and a unit build took 11 seconds to 13
minutes.

No top-level run is in these figures. The default top-level build did not
finish: after 55 minutes of wall time (7.8 CPU minutes) gcc was still
compiling the one file that holds the testbench's test process, at ``-O0``. With only the
``smoke`` test in the dispatch task of ``dv/top/nd_tests.svh`` the largest
generated file falls from 31 MB to 4.5 MB and the whole build from 58 MB to
25 MB of C++, so the size comes from every test being inlined into the one
process. That reduced build finished in 16.5 minutes at ``-O0``, and
``smoke`` ran in it to ``TEST PASSED`` from random start values, in 5.7 CPU
seconds for 1,886 cycles. The top-level runs do complete in Verilator once
built, and it is the build that does not. The tables therefore hold unit runs
alone, and the runs left out are listed under them.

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

All 143 unit runs passed. 38 of the 39 cover points were hit, each in the
unit runs.

============================== ====== =======
Cover point                      Hits State
============================== ====== =======
c_cq_wrap_phase                  2347 hit
c_cq_park                        8926 hit
c_cq_replay_post                 7209 hit
c_cq_park_head_doorbell           349 hit
c_sqarb_burst_8                 13331 hit
c_sqarb_burst_1                100247 hit
c_sqarb_urgent_grant            53921 hit
c_wdma_slverr                     208 hit
c_tags_abort_all                   18 hit
c_tags_clear_in_use                 0 not hit
c_tags_abort_command            29626 hit
c_rdma_slverr                    2957 hit
c_walk_bucket_read              10582 hit
c_walk_bucket_write             41516 hit
c_walk_data_xfer_err             1431 hit
c_walk_sgl_num_desc              2195 hit
c_walk_sgl_data_len                92 hit
c_walk_sgl_type                  3623 hit
c_walk_prp_offset                4059 hit
c_irq_pending_unmask                5 hit
c_walk_prp_chain                 1148 hit
c_walk_sgl_chain               458816 hit
c_sqfetch_wrap_split             1083 hit
c_sqfetch_burst_cap               659 hit
c_sqfetch_slverr                  124 hit
c_sqarb_pool_empty_reserves      8230 hit
c_tags_abort_on_entry             892 hit
c_tags_abort_data_moving           21 hit
c_tags_abort_backend_only           4 hit
c_tags_abort_firmware_held        103 hit
c_tags_abort_firmware_transfer      6 hit
c_tags_abort_completing             4 hit
c_walk_list_slverr                194 hit
c_cq_slverr                        41 hit
c_irq_coal_threshold            15232 hit
c_irq_coal_timer                   96 hit
c_irq_slverr                      316 hit
c_regs_event_overflow               9 hit
c_ctl_shutdown_fw_tag             744 hit
============================== ====== =======

The runs left out are every top-level run: the 38 runs of the default build,
because its build did not finish, and the 8 runs of the minimum build
(``smoke``, ``random`` and ``random_init`` with three seeds each, ``cq_shared``),
which ``make coverage`` never takes. ``c_tags_clear_in_use`` (controller reset
clearing the table while a tag is in use) is not hit. No unit test drives
``ctl_clear`` with tags in use, and it is not excluded, because it has not
been shown to be unreachable. With these runs in, the target failed only on
that point: lines, branches, every unit and every exclusion passed.

Mutants
~~~~~~~

``make mutants JOBS=2 MUTANT_FLAGS=--record`` ran all 30 rows of all eleven
units in 367 seconds of wall time on the loaded machine. Every baseline
passed. 29 rows were killed, each by the run and check now in the
``caught_by`` column of ``dv/mutants/mutants.csv``, and M16 survived and is
waived. No row timed out, failed to build, was gone or moved.

========== ======= ====== ======== ======
Unit       Mutants Killed Survived Waived
========== ======= ====== ======== ======
nd_cq      3       3      0        0
nd_ctl     3       2      1        1
nd_irq     3       3      0        0
nd_ptrwalk 2       2      0        0
nd_qctx    3       3      0        0
nd_rdma    3       3      0        0
nd_regs    3       3      0        0
nd_sqarb   3       3      0        0
nd_sqfetch 2       2      0        0
nd_tags    2       2      0        0
nd_wdma    3       3      0        0
Total      30      29     1        1
========== ======= ====== ======== ======

The lines of M19 and M30 in nd_cq were rewritten after the draw, so those two
rows left the table, and a later draw added one control and one data row of
nd_cq (M31 and M32), committed before their first run. M03 survived an
earlier run until the irq test gained an exact check of the 100 µs sweep
period. M16 is waived: the longer settle only delays the end of the drain by
two cycles, and the specification bounds neither the drain nor the fall of
CSTS.RDY.

The table was drawn on a tree that was never committed, so the line numbers
of several rows did not match any committed version, and M02 and M12 have
lines of the same text in a reset branch, where the nearest match used to be
taken. Each row now holds the line where this run planted it, outside reset
branches, and the line above it as its context.
