# Command lines of the layout, equivalence and gate-level steps, included by
# the Makefile

# $(call PNR_RUN,unit,out folder,platform,cores,config): gatesyn, the stock
# OpenROAD flow with laypnr as OPENROAD_EXE, and eqcheck on the routed netlist
PNR_RUN = tools/pnr.sh $(1) $(2) $(3) $(4) $(5)

# $(call GL_RUN,out folder,platform,cores,parameters,test,seed): gatesyn on
# nd_top, then one top-level test in Poppy on the netlist from X
GL_RUN = tools/gl.sh $(1) $(2) $(3) "$(strip $(4))" $(5) $(6)
