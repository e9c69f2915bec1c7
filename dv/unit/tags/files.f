-f rtl/common/common.f
-f dv/sim/sim.f
-f rtl/tags/tags.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_tags_chk.sv
dv/sva/nd_fv_props_chk.sv
dv/unit/tags/tb.sv
