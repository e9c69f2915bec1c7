-f rtl/common/common.f
-f rtl/wdma/wdma.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_wdma_chk.sv
dv/sva/nd_fv_props_chk.sv
dv/unit/wdma/tb.sv
