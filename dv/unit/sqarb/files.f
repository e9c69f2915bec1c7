-f rtl/common/common.f
-f rtl/sqarb/sqarb.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_sqarb_chk.sv
dv/unit/sqarb/tb.sv
