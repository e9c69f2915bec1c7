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

Formal
------

The SymbiYosys proofs, their harnesses, depths and planted faults are
described in formal/README.rst. ``make formal`` runs every task and fails on
any task that does not end in PASS.

Results
-------

Coverage
~~~~~~~~

``make coverage JOBS=6`` took 340 seconds for 143 unit runs in 52 builds on
an 8-core machine that was also running layout jobs. Every unit run passed.
The top-level runs are left out: the report lists each one with the reason,
which is that the top-level testbench becomes one C++ function of about
469,000 lines that gcc did not compile within the time of a CI run. With
only ``smoke`` in its dispatch task the same build finished in 16.5 minutes
at ``-O0``, and ``smoke`` passed in it, so the top-level runs themselves do
complete in Verilator. ``COV_TOP=1`` puts them back in for a run outside CI.

========== ============ ======= ============ ========
Unit       Lines        Lines % Branches     Branch %
========== ============ ======= ============ ========
common     176 of 176   100.0   100 of 100   100.0
nd_cq      305 of 305   100.0   138 of 138   100.0
nd_ctl     91 of 91     100.0   30 of 30     100.0
nd_irq     127 of 127   100.0   47 of 48     97.9
nd_ptrwalk 453 of 464   97.6    194 of 198   98.0
nd_qctx    126 of 126   100.0   76 of 76     100.0
nd_rdma    311 of 311   100.0   116 of 118   98.3
nd_regs    488 of 488   100.0   142 of 142   100.0
nd_sqarb   212 of 212   100.0   62 of 62     100.0
nd_sqfetch 222 of 222   100.0   72 of 72     100.0
nd_tags    346 of 348   99.4    90 of 90     100.0
nd_wdma    196 of 198   99.0    110 of 112   98.2
Total      3053 of 3068 99.5    1177 of 1186 99.2
========== ============ ======= ============ ========

Verilator counts lines only in procedural blocks, so continuous assignments
appear only through the branches of their conditional operators, and nd_top
itself (instances and wiring) has no points. The exclusions are the constant
functions of the RAM wrappers, which run only at elaboration, and the cover
point ``c_tags_clear_in_use``, because nd_ctl raises ``ctl_clear`` only after
every tag is free.

In that run 37 of the 38 cover points that are not excluded were hit.
``c_tags_abort_completing`` (an abort mark that finds a command with every
event joined and its CQE still to be written) was not, because the extra
join stage of nd_tags moved the window of the abort scan. Seed 7 of the
nd_tags unit test hits it once at NUM_TAGS = 64, so that seed was added to
the test's seeds. It is a thin hit, by one seed.

Mutants
~~~~~~~

``make mutants`` ran all 30 rows of all eleven units in the CI run and
killed every one. No row is waived. The ``caught_by`` column of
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
