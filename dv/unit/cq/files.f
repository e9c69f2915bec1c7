-f rtl/common/common.f
-f rtl/cq/cq.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_cq_chk.sv
dv/sva/nd_fv_props_chk.sv
dv/unit/cq/tb.sv
