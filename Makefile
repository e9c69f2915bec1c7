# Nanded-NVMe build and test. Run from the repository root with GNU make.
# The team tools are called through tools/tools.mk.

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

include tools/tools.mk
-include dv/known_issues.mk
include $(sort $(wildcard dv/unit/*/tests.mk))
-include dv/top/tests.mk

BUILD := build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
TEST_TIMEOUT ?= 900

VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

TOP := nd_top
TOP_FILES := rtl/nd_top.f
LINT_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
MACRO_STUBS := dv/sim/nd_macro_stubs.v
STUB_FILES := dv/sim/stubs.f
SIM_MODELS := dv/sim/sim.f

# shipped builds and their parameters
BUILDS := default vf0 ioq1 tags64 rd4
default_BUILD_PARAMS :=
vf0_BUILD_PARAMS := NUM_VF=0
ioq1_BUILD_PARAMS := NUM_IOQ=1 NUM_VF=1
tags64_BUILD_PARAMS := NUM_TAGS=64
rd4_BUILD_PARAMS := NUM_RD=4

comma := ,

.PHONY: all help lint test elab model format-check clean FORCE
.PHONY: coverage formal mutants synth pnr

all: lint test elab

help:
	@echo "make lint          Verilator and slang on every shipped build"
	@echo "make test          every unit and top-level test"
	@echo "make unit-NAME     one unit test, every seed and parameter set"
	@echo "make top-NAME      one top-level test, every seed and parameter set"
	@echo "make elab          synthesis lint of every shipped build"
	@echo "make format-check  Verible formatting of all Verilog sources"
	@echo "make coverage      line, branch and cover point coverage in Verilator"
	@echo "make mutants       planted RTL faults against the tests of the joined units"
	@echo "make synth         synthesis of the default build and of every unit alone"
	@echo "make synth-NAME    synthesis of one unit (or top) alone"
	@echo "make pnr           layout of every unit, with equivalence, outside CI"
	@echo "make pnr-NAME      layout of one unit"
	@echo "make gate-level    top-level smoke test on the synthesized nd_top"
	@echo "make model         protocol models, outside CI"
	@echo "builds: $(BUILDS)"

# ---------------------------------------------------------------------------
# lint

LINT_TARGETS := $(addprefix lint-build-,$(BUILDS))
.PHONY: $(LINT_TARGETS)

# the common library alone, with sizes that reach every macro path
COMMON_LINT := nd_rst_sync nd_skid nd_fifo nd_fifo_ram nd_find_first nd_ffs nd_rr_arb \
	nd_rr_pick nd_group_pick nd_group_pick:NUM_TAGS=64 nd_ram_1r1w nd_ram_sp \
	nd_axi_rd_mux nd_axi_wr_mux \
	nd_ram_1r1w:WIDTH=110,DEPTH=1024 nd_ram_1r1w:WIDTH=256,DEPTH=96 \
	nd_ram_1r1w:WIDTH=200,DEPTH=32 nd_ram_sp:WIDTH=256,DEPTH=128 \
	nd_ram_sp:WIDTH=39,DEPTH=2048 nd_ram_sp:WIDTH=512,DEPTH=32 \
	nd_fifo_ram:WIDTH=10,DEPTH=1024 nd_rr_arb:WIDTH=129 nd_fifo:DEPTH=1

lint: lint-common
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target $(LINT_TARGETS)

.PHONY: lint-common
lint-common:
	@mkdir -p $(BUILD)/lint
	@log=$(BUILD)/lint/common.log; : > $$log; \
	for entry in $(COMMON_LINT); do \
	  top=$${entry%%:*}; params=; \
	  [ "$$top" = "$$entry" ] || params=$$(echo $${entry#*:} | tr , ' '); \
	  echo "== $$entry" >> $$log; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(STUB_FILES) -f rtl/common/common.f \
	    --top-module $$top $$(for p in $$params; do echo -G$$p; done) >> $$log 2>&1 && \
	  $(SLANG) -q -Werror -f $(STUB_FILES) -f rtl/common/common.f --top $$top \
	    $$(for p in $$params; do echo -G $$p; done) >> $$log 2>&1 || \
	  { cat $$log; echo "lint common: FAILED at $$entry ($$log)"; exit 1; }; \
	done; \
	echo "lint common: clean"

$(LINT_TARGETS): lint-build-%:
	@mkdir -p $(BUILD)/lint
	@log=$(BUILD)/lint/$*.log; \
	if $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(STUB_FILES) -f $(TOP_FILES) \
	    --top-module $(TOP) $(addprefix -G,$($*_BUILD_PARAMS)) > $$log 2>&1 && \
	  $(SLANG) -q -Werror -f $(STUB_FILES) -f $(TOP_FILES) --top $(TOP) \
	    $(addprefix -G ,$($*_BUILD_PARAMS)) >> $$log 2>&1; then \
	  echo "lint $*: clean"; \
	else \
	  cat $$log; echo "lint $*: FAILED ($$log)"; exit 1; \
	fi

# one unit alone against the common library: make lint-unit-cq
lint-unit-%:
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(STUB_FILES) -f rtl/common/common.f \
	  -f rtl/$*/$*.f --top-module nd_$*
	@$(SLANG) -q -Werror -f $(STUB_FILES) -f rtl/common/common.f -f rtl/$*/$*.f --top nd_$*
	@echo "lint $*: clean"

# ---------------------------------------------------------------------------
# synthesis lint

ELAB_TARGETS := $(addprefix elab-build-,$(BUILDS))
.PHONY: $(ELAB_TARGETS)

elab:
	@$(MAKE) --no-print-directory -j$(JOBS) --output-sync=target $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-build-%:
	@mkdir -p $(BUILD)/elab
	@log=$(BUILD)/elab/$*.log; \
	if $(call SYN_LINT,$(TOP),$($*_BUILD_PARAMS),$(TOP_FILES),$(MACRO_STUBS)) > $$log 2>&1; then \
	  warnings=$$(grep -c '^Warning' $$log || true); \
	  echo "elab $*: clean, $$warnings warnings ($$log)"; \
	else \
	  cat $$log; echo "elab $*: FAILED ($$log)"; exit 1; \
	fi

# ---------------------------------------------------------------------------
# tests
#
# dv/unit/NAME/tests.mk registers UNIT_TESTS += NAME and dv/top/tests.mk
# TOP_TESTS += NAME. NAME_SEEDS lists seeds (default 1). NAME_PARAMS lists
# parameter sets of the testbench top, each as A=1,B=2 (default: none). Every
# seed runs with every set. NAME_INIT := random starts every register of the
# design under test (nd_top, or nd_NAME for a unit, or NAME_INIT_MODULE) from
# random two-state values drawn from the run's seed. NAME_TEST names the
# top-level test that a registration runs, when it differs from NAME.

sanitize = $(subst =,-,$(subst $(comma),_,$(1)))

run_id = $(1)$(if $(filter -,$(2)),,.$(call sanitize,$(2))).s$(3)

# $(1) kind, $(2) test, $(3) parameter set or -, $(4) run name
define RUN_RULE
ALL_RUNS += $(4)
$(1)_RUNS_$(2) := $$($(1)_RUNS_$(2)) $(4)
RUN_KIND_$(4) := $(1)
RUN_TEST_$(4) := $(2)
RUN_PARAMS_$(4) := $(if $(filter -,$(3)),,$(subst $(comma), ,$(3)))
RUN_SEED_$(4) := $(lastword $(subst .s, ,$(4)))
endef

ALL_RUNS :=
$(foreach t,$(UNIT_TESTS),$(foreach p,$(or $($(t)_PARAMS),-),$(foreach s,$(or $($(t)_SEEDS),1),\
  $(eval $(call RUN_RULE,unit,$(t),$(p),$(call run_id,$(t),$(p),$(s)))))))
$(foreach t,$(TOP_TESTS),$(foreach p,$(or $($(t)_PARAMS),-),$(foreach s,$(or $($(t)_SEEDS),1),\
  $(eval $(call RUN_RULE,top,$(t),$(p),$(call run_id,$(t),$(p),$(s)))))))

run_files = $(SIM_MODELS) $(if $(filter top,$(RUN_KIND_$(1))),dv/top/files.f,dv/unit/$(RUN_TEST_$(1))/files.f)
run_args = $(if $(filter top,$(RUN_KIND_$(1))),+TEST=$(or $($(RUN_TEST_$(1))_TEST),$(RUN_TEST_$(1))))

init_module = $(or $($(RUN_TEST_$(1))_INIT_MODULE),$(if $(filter top,$(RUN_KIND_$(1))),$(TOP),nd_$(RUN_TEST_$(1))))
run_init = $(if $(filter random,$($(RUN_TEST_$(1))_INIT)),$(call SIM_RANDOM_INIT,$(RUN_SEED_$(1)),$(call init_module,$(1))))
result_files = $(addprefix $(BUILD)/test/,$(addsuffix .result,$(1)))

# Every name in KNOWN_FAIL (tests) or COV_KNOWN_FAIL (tests or runs) has its
# failure message as a regular expression in KNOWN_MSG_name, and a unit run
# the closing line of its testbench in KNOWN_CLOSING_name and the messages of
# the bound checkers that it does not count in KNOWN_CHECKER_name.
# $(1) run, $(2) log.
known_var = $(or $($(1)_$(RUN_TEST_$(2))),$($(1)_$(2)))
known_check = { [ -n '$(strip $(call known_var,KNOWN_MSG,$(1)))' ] && \
	scripts/known_failure.py $(2) '$(strip $(call known_var,KNOWN_MSG,$(1)))' \
	  $(if $(call known_var,KNOWN_CLOSING,$(1)),--closing '$(strip $(call known_var,KNOWN_CLOSING,$(1)))') \
	  $(if $(call known_var,KNOWN_CHECKER,$(1)),--checker '$(strip $(call known_var,KNOWN_CHECKER,$(1)))'); }
$(foreach n,$(KNOWN_FAIL) $(COV_KNOWN_FAIL),$(if $(KNOWN_MSG_$(n)),,$(error dv/known_issues.mk: $(n) has no KNOWN_MSG_$(n))))

# A run passes on exit 0 with a TEST PASSED line. A failed run of a test
# listed in KNOWN_FAIL is known only when scripts/known_failure.py finds
# nothing in its log but the listed message. The result file holds pass, known
# or fail, so the summary can list every run in order.
$(BUILD)/test/%.result: FORCE
	@mkdir -p $(@D)
	@log=$(BUILD)/test/$*.log; \
	echo "# params: $(RUN_PARAMS_$*) seed: $(RUN_SEED_$*) init: $(or $($(RUN_TEST_$*)_INIT),default)" > $$log; \
	if timeout $(TEST_TIMEOUT) $(call SIM_RUN,tb,$(RUN_SEED_$*),$(RUN_PARAMS_$*),$(call run_files,$*),$(call run_args,$*) $(call run_init,$*)) >> $$log 2>&1 \
	  && grep -q '^TEST PASSED' $$log; then \
	  echo pass > $@; \
	elif $(call known_check,$*,$$log) >> $$log 2>&1; then \
	  echo known > $@; \
	else \
	  echo fail > $@; \
	fi

# $(1): runs to report. Known failures are reported apart and do not fail.
define SUMMARY
	@passed=0; failed=0; known=0; \
	for entry in $(foreach r,$(1),$(r):$(if $(filter $(RUN_TEST_$(r)),$(KNOWN_FAIL)),known,new)); do \
	  run=$${entry%%:*}; listed=$${entry##*:}; \
	  result=$$(cat $(BUILD)/test/$$run.result 2>/dev/null || echo fail); \
	  if [ $$result = pass ]; then \
	    passed=$$((passed + 1)); \
	    if [ $$listed = known ]; then echo "PASS        $$run (listed as a known failure)"; \
	    else echo "PASS        $$run"; fi; \
	  elif [ $$result = known ]; then \
	    known=$$((known + 1)); echo "KNOWN FAIL  $$run  $(BUILD)/test/$$run.log"; \
	  elif [ $$listed = known ]; then \
	    failed=$$((failed + 1)); echo "FAIL        $$run  not the listed failure, $(BUILD)/test/$$run.log"; \
	  else \
	    failed=$$((failed + 1)); echo "FAIL        $$run  $(BUILD)/test/$$run.log"; \
	  fi; \
	done; \
	[ $$known -eq 0 ] || echo "$$known known failures (dv/known_issues.mk)"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$((passed + known)) -gt 0 ]
endef

test:
	@$(MAKE) --no-print-directory -j$(JOBS) $(call result_files,$(ALL_RUNS))
	$(call SUMMARY,$(ALL_RUNS))

unit-%:
	@$(if $(unit_RUNS_$*),,echo "no unit test $*"; exit 1)
	@$(MAKE) --no-print-directory -j$(JOBS) $(call result_files,$(unit_RUNS_$*))
	$(call SUMMARY,$(unit_RUNS_$*))

top-%:
	@$(if $(top_RUNS_$*),,echo "no top-level test $*"; exit 1)
	@$(MAKE) --no-print-directory -j$(JOBS) $(call result_files,$(top_RUNS_$*))
	$(call SUMMARY,$(top_RUNS_$*))

FORCE:

# the commands that CI calls, which the machine must provide
CI_COMMANDS := $(VERILATOR) $(SLANG) $(VERIBLE_FORMAT) $(SIM) $(SYN) $(SBY) yosys python3 shuf

.PHONY: check-tools
check-tools:
	@for tool in $(CI_COMMANDS); do \
	  command -v $$tool > /dev/null 2>&1 || \
	    { echo "CI: $$tool is not on PATH; this machine kind must provide it" >&2; exit 1; }; \
	done

# ---------------------------------------------------------------------------
# formatting, models, later steps

FORMAT_FILES = $(sort $(shell find rtl dv -name '*.v' -o -name '*.sv' -o -name '*.vh' -o -name '*.svh'))

format-check:
	@bad=0; \
	for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; bad=1; }; \
	done; \
	[ $$bad -eq 0 ] && echo "format: clean"

model:
	$(MAKE) -C model

# ---------------------------------------------------------------------------
# layout
#
# Each unit alone, from the synthesized netlist to a routed layout at the slow
# and fast corners, with the routed netlist checked against the RTL
# (pnr/README.rst). Runs take two cores each and go one at a time unless
# PNR_PARALLEL says otherwise. A unit that is not closed fails the target.

include tools/pnr.mk

PNR := $(BUILD)/pnr
PNR_UNITS := ctl wdma sqarb sqfetch regs irq rdma cq ptrwalk qctx tags
PNR_CORES ?= 2
PNR_PARALLEL ?= 1
PNR_ONE := $(addprefix pnr-,$(PNR_UNITS))
PNR_RUNS := $(addprefix pnr-run-,$(PNR_UNITS))
.PHONY: $(PNR_ONE) $(PNR_RUNS) gate-level

pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(PNR_RUNS) || status=1; \
	pnr/report.py $(PNR) $(PNR_UNITS) || status=1; \
	exit $$status

$(PNR_ONE): pnr-%: pnr-run-%
	@pnr/report.py $(PNR) $*

$(PNR_RUNS): pnr-run-%:
	@test -d "$(ASAP7_DIR)/lib" || { echo "pnr: no ASAP7 platform in '$(ASAP7_DIR)'" >&2; exit 1; }
	@$(call PNR_RUN,$*,$(PNR)/$*,$(ASAP7_DIR),$(PNR_CORES),pnr/config.mk)

# The synthesized nd_top runs one top-level test from unknown register
# values. GL_PARAMS picks the build (the full size by default).
GL := $(BUILD)/gate-level
GL_PARAMS ?= $(SYNTH_PARAMS)
GL_TEST ?= smoke

gate-level:
	@test -d "$(ASAP7_DIR)/lib" || { echo "gate-level: no ASAP7 platform in '$(ASAP7_DIR)'" >&2; exit 1; }
	@$(call GL_RUN,$(GL),$(ASAP7_DIR),$(JOBS),$(GL_PARAMS),$(GL_TEST),1)

# ---------------------------------------------------------------------------
# synthesis
#
# The default build against the top's SDC and every unit alone against the
# port budgets of the layout, at the slow ASAP7 corner, with the RAM macros as
# hard macros. Negative slack is reported in the summary and does not fail
# the target; a run that does not finish, a constraint that is not applied or
# a missing report does.

SYNTH := $(BUILD)/synth
SYNTH_SDC := syn/nd_top.sdc pnr/nd_unit.sdc
SYNTH_PARAMS := NUM_IOQ=128 NUM_TAGS=1024 NUM_RD=48 NUM_VF=32
SYNTH_UNITS := regs ctl qctx sqarb sqfetch tags ptrwalk rdma wdma cq irq
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7

synth:
	@test -d "$(ASAP7_DIR)/lib" || { echo "synth: no ASAP7 platform in '$(ASAP7_DIR)'" >&2; exit 1; }
	@tools/synth.sh $(SYNTH) $(ASAP7_DIR) $(JOBS) $(SYNTH_SDC) "$(SYNTH_PARAMS)" $(TOP):$(TOP_FILES) \
	  $(foreach u,$(SYNTH_UNITS),nd_$(u):rtl/common/common.f$(comma)rtl/$(u)/$(u).f)

# one design alone, in its own folder: make synth-cq, make synth-top
SYNTH_ONE := $(addprefix synth-,$(SYNTH_UNITS) top)
.PHONY: $(SYNTH_ONE)
$(SYNTH_ONE): synth-%:
	@test -d "$(ASAP7_DIR)/lib" || { echo "synth: no ASAP7 platform in '$(ASAP7_DIR)'" >&2; exit 1; }
	@tools/synth.sh $(BUILD)/synth-$* $(ASAP7_DIR) $(JOBS) $(SYNTH_SDC) "$(SYNTH_PARAMS)" \
	  $(if $(filter top,$*),$(TOP):$(TOP_FILES),nd_$*:rtl/common/common.f$(comma)rtl/$*/$*.f)

# ---------------------------------------------------------------------------
# formal
#
# Every task of every proof in formal/ runs in its own folder under
# build/formal, from a file list built here out of the RTL lists. Each task
# keeps its status database in its own folder, because tasks of one proof
# that shared one database failed at random with SQLite I/O errors when they
# ran at the same time. A task passes only when SymbiYosys reports PASS, so a
# failed, undecided or timed-out proof fails the target.

SBY ?= sby
FORMAL := $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 900
# longest tasks first, so that they do not start last
FORMAL_PROOFS := nd_buffer nd_cq nd_wdma nd_tags nd_irq nd_ptrwalk nd_sqfetch nd_cq_func
nd_cq_FORMAL_LISTS := $(STUB_FILES) rtl/cq/cq.f rtl/qctx/qctx.f
nd_tags_FORMAL_LISTS := $(STUB_FILES) rtl/tags/tags.f
nd_irq_FORMAL_LISTS := rtl/irq/irq.f
nd_cq_func_FORMAL_LISTS := $(STUB_FILES) rtl/cq/cq.f rtl/qctx/qctx.f
nd_sqfetch_FORMAL_LISTS := $(STUB_FILES) rtl/sqfetch/sqfetch.f rtl/qctx/qctx.f
# the line store of nd_ptrwalk and the burst buffer of nd_wdma are built from
# register-file macros
nd_ptrwalk_FORMAL_LISTS := $(SIM_MODELS) rtl/ptrwalk/ptrwalk.f
nd_wdma_FORMAL_LISTS := $(SIM_MODELS) rtl/wdma/wdma.f
nd_buffer_FORMAL_LISTS := $(SIM_MODELS) rtl/ptrwalk/ptrwalk.f rtl/wdma/wdma.f

formal_list = printf '%s\n' '--dir-prefix $(CURDIR)/' '-I $(CURDIR)/rtl/include' \
	'-I $(CURDIR)/rtl/ptrwalk' \
	$(foreach f,rtl/common/common.f $($(1)_FORMAL_LISTS),'-f $(CURDIR)/$(f)') \
	'$(CURDIR)/formal/nd_fv_queues.sv' '$(CURDIR)/formal/$(1)_fv.sv' > $(FORMAL)/$(1).f;

formal:
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) is not on PATH" >&2; exit 1; }
	@mkdir -p $(FORMAL)
	@rm -f $(FORMAL)/*.rc $(FORMAL)/*.log
	@$(foreach p,$(FORMAL_PROOFS),$(call formal_list,$(p)))
	@start=$$(date +%s); \
	for proof in $(FORMAL_PROOFS); do \
	  tasks=$$(cd formal && $(SBY) --dumptasks $$proof.sby) || exit 1; \
	  for task in $$tasks; do echo "$$proof $$task"; done; \
	done > $(FORMAL)/tasks.txt || { echo "formal: cannot list the tasks"; exit 1; }; \
	xargs -P $(JOBS) -L 1 sh -c 'cd formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f \
	  -d $(FORMAL)/$$0_$$1 $$0.sby $$1 > $(FORMAL)/$$0_$$1.log 2>&1; \
	  echo $$? > $(FORMAL)/$$0_$$1.rc' < $(FORMAL)/tasks.txt; \
	passed=0; failed=0; \
	while read -r proof task; do \
	  status=$$(cut -d' ' -f1 $(FORMAL)/$${proof}_$$task/status 2>/dev/null); \
	  [ "$$(cat $(FORMAL)/$${proof}_$$task.rc 2>/dev/null)" != 124 ] || status=TIMEOUT; \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL)/$${proof}_$$task.log | head -n 1); \
	  if [ "$$status" = PASS ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	  printf '%-8s %s %s (%s s)\n' "$${status:-ERROR}" "$$proof" "$$task" "$${seconds:-?}"; \
	done < $(FORMAL)/tasks.txt; \
	echo "formal: $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# ---------------------------------------------------------------------------
# coverage
#
# The registered runs are repeated in Verilator, which counts lines, branches
# and the cover points bound in from dv/sva/nd_cover.sv. Each testbench is
# built once per parameter set, and every seed and top-level test of that set
# runs from the one binary. All builds come first, the top level first, and
# then the runs, the longest first. Every run left out is listed in the report
# with its reason.

COV := $(BUILD)/cov
COV_EXCLUDE := dv/coverage_exclusions.txt
COV_MIN := 90
COV_COVER := dv/sva/nd_cover.sv
COV_CONTROL := dv/coverage.vlt

# registers start from random values, seeded by the run's seed
COV_INIT ?= +verilator+rand+reset+2

COV_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	--output-split 20000 --output-split-cfuncs 2000 $(COV_CONTROL)

# The design and the models are compiled at -O1. Testbench classes, the
# top-level tests among them, run little and are compiled at -O0, with the
# precompiled header of the same flags.
COV_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# the simulator runtime library, compiled once and copied into every build
COV_RUNTIME := verilated verilated_cov verilated_covergroup verilated_timing verilated_threads

# A compile that runs past this many seconds fails its build, so that CI ends.
# The arbiter build with function turns took over 500 s on its own, and the
# builds share the job slots, so the limit is an hour.
COV_BUILD_TIMEOUT ?= 3600

# COV_SKIP leaves tests out, with the reason given in COV_SKIP_WHY. The two
# weighted round robin runs of full weights ran past TEST_TIMEOUT in the
# coverage build in two runs of make coverage, and the runs of the back end's
# long command stalls and of the AR stalls under list reads did in one, so
# they run in make test only.
COV_SKIP ?= wrr_ab0_weights wrr_ab7_weights be_cmd_stall_mix list_after_cqe_ar_stall
COV_SKIP_WHY ?= past the run time limit in the coverage build, run by make test only

# Top-level runs take the default build. A run of another parameter set is
# left out, because the same test runs at the default build and the unit runs
# cover the code that depends on the parameters. A registration that differs
# from an earlier one only in its start values (NAME_INIT) is left out as
# well, because every run here starts from random values.
cov_key = $(or $($(RUN_TEST_$(1))_TEST),$(RUN_TEST_$(1))).s$(RUN_SEED_$(1))

define COV_TOP_RULE
ifneq ($$(filter $$(RUN_TEST_$(1)),$$(COV_SKIP)),)
COV_LEFT_$(1) := $$(COV_SKIP_WHY)
else ifneq ($$(RUN_PARAMS_$(1)),)
COV_LEFT_$(1) := top-level run of a parameter set other than the default build
else ifneq ($$(COV_KEY_$$(call cov_key,$(1))),)
COV_LEFT_$(1) := the same run as $$(COV_KEY_$$(call cov_key,$(1))), since every run here starts from random values
else
COV_KEY_$$(call cov_key,$(1)) := $(1)
endif
endef
$(foreach r,$(ALL_RUNS),$(if $(filter top,$(RUN_KIND_$(r))),$(eval $(call COV_TOP_RULE,$(r)))))
$(foreach r,$(ALL_RUNS),$(if $(filter unit,$(RUN_KIND_$(r))),$(if $(filter $(RUN_TEST_$(r)),$(COV_SKIP)),\
  $(eval COV_LEFT_$(r) := $(COV_SKIP_WHY)))))

cov_runs = $(foreach r,$(ALL_RUNS),$(if $(filter $(1),$(RUN_KIND_$(r))),$(if $(COV_LEFT_$(r)),,$(r))))
COV_LEFT_OUT := $(foreach r,$(ALL_RUNS),$(if $(COV_LEFT_$(r)),$(r)))

# The longest top-level tests start first, in this order, so that the runs
# end together. The list only orders the runs.
COV_LONG := tput_rd128k_prp tput_rd128k_sgl tput_wr128k_prp tput_wr128k_sgl tput_wr4k tput_rd4k \
	random coal_disable coal_timer random_coal cc_disable_full prp_list_lengths cc_disable_mixed \
	random_abort_race random_wrr random_known tput_rd512 coal_mix cc_disable abort_data
cov_top_all := $(call cov_runs,top)
COV_TOP_RUNS := $(foreach t,$(COV_LONG),$(foreach r,$(cov_top_all),$(if $(filter $(t),$(RUN_TEST_$(r))),$(r)))) \
	$(foreach r,$(cov_top_all),$(if $(filter $(RUN_TEST_$(r)),$(COV_LONG)),,$(r)))
COV_UNIT_RUNS := $(call cov_runs,unit)
COV_RUNS := $(COV_TOP_RUNS) $(COV_UNIT_RUNS)
COV_DATA := $(addprefix $(COV)/,$(addsuffix .dat,$(COV_RUNS)))

# A failing run whose test or run name is listed in KNOWN_FAIL or
# COV_KNOWN_FAIL (dv/known_issues.mk), and whose log holds no error but the
# listed message, is reported as a known failure and gives no data. The runs
# go on past an error, as in the simulator of make test, so that the check
# sees every message.
COV_KNOWN := $(KNOWN_FAIL) $(COV_KNOWN_FAIL)
COV_ERROR_LIMIT := +verilator+error+limit+100000

# Past an error the simulator still ends the run with status 0, and the
# closing line of a top-level test does not count the messages of the bound
# checkers, so a run passes only if its log holds no error message.
COV_ERROR_LINE := %(Error|Fatal)(-[A-Z0-9_]+)?:

cov_build = $(if $(filter top,$(RUN_KIND_$(1))),top$(patsubst $(RUN_TEST_$(1))%,%,$(basename $(1))),$(basename $(1)))

define COV_RULE
COV_BUILDS += $(2)
COV_FILES_$(2) := $(call run_files,$(1))
COV_PARAMS_$(2) := $(RUN_PARAMS_$(1))
endef
COV_BUILDS :=
$(foreach r,$(COV_RUNS),$(eval $(call COV_RULE,$(r),$(call cov_build,$(r)))))

# the top-level builds take longest, so they start first
COV_BUILD_ORDER = $(filter top top.%,$(sort $(COV_BUILDS))) $(filter-out top top.%,$(sort $(COV_BUILDS)))

cov_data_of = $$(for run in $(1); do [ -f $(COV)/$$run.known ] || echo $(COV)/$$run.dat; done)

# A line that calls $(MAKE) runs even under make -n, so the old data is
# removed on a line of its own.
coverage:
	@rm -f $(COV)/*.dat $(COV)/*.known; mkdir -p $(COV); date +%s > $(COV)/start
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach b,$(COV_BUILD_ORDER),$(COV)/$(b)/sim) || status=1; \
	$(MAKE) --no-print-directory -k -j$(JOBS) COV_BUILT=1 $(COV_DATA) || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$(( $$(date +%s) - $$(cat $(COV)/start) )) s, $(words $(COV_TOP_RUNS)) top-level and $(words $(COV_UNIT_RUNS)) unit runs in $(words $(sort $(COV_BUILDS))) builds"; \
	exit $$status

# the report alone, from the data of the last coverage run
.PHONY: coverage-report
coverage-report:
	@printf '%s\n' $(foreach r,$(COV_LEFT_OUT),'not run: $(r): $(COV_LEFT_$(r))') > $(COV)/notes.txt
	@cat $(COV)/*.known >> $(COV)/notes.txt 2> /dev/null || true
	@scripts/coverage_report.py --exclude $(COV_EXCLUDE) --min $(COV_MIN) --out $(COV) \
	  --notes $(COV)/notes.txt --top $(call cov_data_of,$(COV_TOP_RUNS)) \
	  --unit $(call cov_data_of,$(COV_UNIT_RUNS))

$(COV)/runtime.stamp: FORCE
	@mkdir -p $(COV)/runtime
	@echo 'module tb; initial #1 $$finish; endmodule' > $(COV)/runtime/tb.sv
	@if $(VERILATOR) $(COV_FLAGS) --top-module tb -Mdir $(COV)/runtime -o sim $(COV)/runtime/tb.sv \
	    > $(COV)/runtime/build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(COV)/runtime -f Vtb.mk $(COV_OPT) \
	    $(addsuffix .o,$(COV_RUNTIME)) >> $(COV)/runtime/build.log 2>&1; then \
	  touch $@; \
	else \
	  tail -n 20 $(COV)/runtime/build.log; echo "coverage runtime: FAILED ($(COV)/runtime/build.log)"; exit 1; \
	fi

# One build per testbench and parameter set. The class files get their -O0
# flags and header in opt.mk.
$(COV)/%/sim: $(COV)/runtime.stamp FORCE
	@mkdir -p $(@D)
	@log=$(@D)/build.log; start=$$(date +%s); \
	if $(VERILATOR) $(COV_FLAGS) --top-module tb -Mdir $(@D) -o sim \
	    $(addprefix -G,$(COV_PARAMS_$*)) $(addprefix -f ,$(COV_FILES_$*)) $(COV_COVER) > $$log 2>&1 && \
	  cp $(addprefix $(COV)/runtime/,$(addsuffix .o,$(COV_RUNTIME))) $(@D)/ && \
	  for file in $$(cd $(@D) && find . -maxdepth 1 -name '*__Vclpkg*.cpp' ! -name '*__Slow*' -printf '%f\n'); do \
	    echo "$${file%.cpp}.o: Vtb__pch.h.slow.gch"; \
	    echo "$${file%.cpp}.o: private override OPT_FAST = \$$(OPT_SLOW)"; \
	    echo "$${file%.cpp}.o: private override VK_PCH_I_FAST = \$$(VK_PCH_I_SLOW)"; \
	  done > $(@D)/opt.mk && \
	  { [ "$$(cat $(@D)/opt.flags 2>/dev/null)" = "$(COV_OPT)" ] || rm -f $(@D)/Vtb*.o $(@D)/*.gch; } && \
	  echo "$(COV_OPT)" > $(@D)/opt.flags && \
	  timeout $(COV_BUILD_TIMEOUT) $(MAKE) --no-print-directory -C $(@D) -f Vtb.mk -f opt.mk $(COV_OPT) \
	    >> $$log 2>&1; then \
	  echo "coverage build $* ($$(( $$(date +%s) - start )) s)"; \
	else \
	  tail -n 20 $$log; echo "coverage build $*: FAILED ($$log)"; exit 1; \
	fi

# A run builds its testbench first, unless the coverage target has built them
# all already (COV_BUILT).
.SECONDEXPANSION:
$(COV)/%.dat: $$(if $$(COV_BUILT),,$(COV)/$$(call cov_build,$$*)/sim)
	@log=$(COV)/$*.log; rm -f $@ $(COV)/$*.known; start=$$(date +%s); \
	if timeout $(TEST_TIMEOUT) $(COV)/$(call cov_build,$*)/sim +verilator+seed+$(RUN_SEED_$*) \
	    $(COV_INIT) $(COV_ERROR_LIMIT) +verilator+coverage+file+$@ $(call run_args,$*) > $$log 2>&1 \
	  && grep -q '^TEST PASSED' $$log && ! grep -qE '$(COV_ERROR_LINE)' $$log && [ -f $@ ]; then \
	  echo "coverage run $* ($$(( $$(date +%s) - start )) s)"; \
	elif [ -n "$(filter $(RUN_TEST_$*) $*,$(COV_KNOWN))" ] && $(call known_check,$*,$$log) >> $$log 2>&1; then \
	  rm -f $@; echo "known failure: $* ($$log)" | tee $(COV)/$*.known; \
	else \
	  rm -f $@; echo "coverage run $*: FAILED ($$log)"; exit 1; \
	fi

# ---------------------------------------------------------------------------
# mutants
#
# The faults of dv/mutants/mutants.csv are planted in copies under
# build/mutants, one per fault, for the units listed in dv/mutants/joined.txt.
# The runner calls mutant-check-TEST inside each copy.

MUTANT_TIMEOUT ?= 300

# --record writes the run that caught each row into the table
MUTANT_FLAGS ?=

# A fault can make a testbench report an error every cycle, so each log is
# cut at 20 MB. Only a failing run writes that much.
MUTANT_LOG_LIMIT := 20000000

mutants:
	@scripts/mutant_run.py --jobs $(JOBS) $(MUTANT_FLAGS)

mutant_runs = $(if $(filter top,$(1)),$(foreach t,$(TOP_TESTS),$(top_RUNS_$(t))),$(unit_RUNS_$(1)) $(top_RUNS_$(1)))

# Each run prints its name and its outcome (pass, fail, timeout or build).
# The first failing run ends the check.
define MUTANT_RUN
log=$(BUILD)/mutant/$(1).log; \
if ! $(call SIM_ELAB,tb,$(RUN_PARAMS_$(1)),$(call run_files,$(1))) > $$log 2>&1; then \
  echo "$(1) build"; exit 0; \
fi; \
timeout $(MUTANT_TIMEOUT) $(call SIM_RUN,tb,$(RUN_SEED_$(1)),$(RUN_PARAMS_$(1)),$(call run_files,$(1)),$(call run_args,$(1))) 2>&1 \
  | head -c $(MUTANT_LOG_LIMIT) >> $$log; \
status=$${PIPESTATUS[0]}; \
if [ $$status -eq 124 ]; then echo "$(1) timeout"; \
elif [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$log; then echo "$(1) pass"; \
else echo "$(1) fail"; exit 0; fi;
endef

mutant-check-%:
	@$(if $(strip $(call mutant_runs,$*)),,echo "no test $*"; exit 1)
	@mkdir -p $(BUILD)/mutant
	@$(foreach r,$(call mutant_runs,$*),$(call MUTANT_RUN,$(r)))

clean:
	rm -rf $(BUILD)
