-f rtl/common/common.f
-f rtl/sqfetch/sqfetch.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_sqfetch_chk.sv
dv/unit/sqfetch/tb.sv
