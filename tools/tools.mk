# Command lines of the team tools, included by the Makefile

# simulator
SIM := poppy
SIM_VERSION := $(SIM) --version

# $(call SIM_RUN,top,seed,parameters,file lists,plusargs)
SIM_RUN = $(SIM) sim --timescale 1ns/1ps --top $(1) --seed $(2) $(foreach p,$(3),-G $(p)) \
	$(foreach f,$(4),-f $(f)) $(5)

# $(call SIM_RANDOM_INIT,seed,module): every register of the module starts
# from random two-state values drawn from the seed
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# $(call SIM_ELAB,top,parameters,file lists): compile only, no run
SIM_ELAB = $(SIM) elab --timescale 1ns/1ps --top $(1) $(foreach p,$(2),-G $(p)) $(foreach f,$(3),-f $(f))

# synthesis
SYN := gatesyn
SYN_VERSION := $(SYN) --version

# $(call SYN_LINT,top,parameters,file lists,black-box views)
# Latches, combinational loops, undriven and multiply driven nets are refused.
SYN_LINT = tools/syn_lint.sh $(1) "$(strip $(2))" "$(strip $(3))" "$(strip $(4))"

# router and equivalence checker, for the layout steps
PNR := laypnr
PNR_VERSION := $(PNR) -version
EQCHECK := eqcheck
EQCHECK_VERSION := $(EQCHECK) --version

TOOL_COMMANDS := $(SIM) $(SYN) $(PNR) $(EQCHECK)
