-f rtl/common/common.f
-f rtl/qctx/qctx.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_qctx_chk.sv
dv/unit/qctx/tb.sv
