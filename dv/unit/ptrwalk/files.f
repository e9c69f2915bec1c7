-f rtl/common/common.f
-f rtl/ptrwalk/ptrwalk.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_ptrwalk_chk.sv
dv/unit/ptrwalk/ptrwalk_tb_pkg.sv
dv/sva/nd_fv_props_chk.sv
-Idv/unit/ptrwalk
dv/unit/ptrwalk/tb.sv
