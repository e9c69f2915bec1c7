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
BUILDS := default ioq1 tags64 rd4
default_BUILD_PARAMS :=
ioq1_BUILD_PARAMS := NUM_IOQ=1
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
	@echo "make model         protocol models, outside CI"
	@echo "builds: $(BUILDS)"

# ---------------------------------------------------------------------------
# lint

LINT_TARGETS := $(addprefix lint-build-,$(BUILDS))
.PHONY: $(LINT_TARGETS)

# the common library alone, with sizes that reach every macro path
COMMON_LINT := nd_rst_sync nd_skid nd_fifo nd_fifo_ram nd_find_first nd_ffs nd_rr_arb \
	nd_rr_pick nd_ram_1r1w nd_ram_sp nd_axi_rd_mux nd_axi_wr_mux \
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
# seed runs with every set.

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
run_args = $(if $(filter top,$(RUN_KIND_$(1))),+TEST=$(RUN_TEST_$(1)))
result_files = $(addprefix $(BUILD)/test/,$(addsuffix .result,$(1)))

# A run passes on exit 0 with a TEST PASSED line. The result file holds
# pass or fail, so the summary can list every run in order.
$(BUILD)/test/%.result: FORCE
	@mkdir -p $(@D)
	@log=$(BUILD)/test/$*.log; \
	echo "# params: $(RUN_PARAMS_$*) seed: $(RUN_SEED_$*)" > $$log; \
	if timeout $(TEST_TIMEOUT) $(call SIM_RUN,tb,$(RUN_SEED_$*),$(RUN_PARAMS_$*),$(call run_files,$*),$(call run_args,$*)) >> $$log 2>&1 \
	  && grep -q '^TEST PASSED' $$log; then \
	  echo pass > $@; \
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
	  elif [ $$listed = known ]; then \
	    known=$$((known + 1)); echo "KNOWN FAIL  $$run  $(BUILD)/test/$$run.log"; \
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

coverage formal mutants synth pnr:
	@echo "make $@: this step is not set up yet, so it fails rather than pass unrun" >&2
	@exit 1

clean:
	rm -rf $(BUILD)
