-f rtl/common/common.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/unit/common_axi_mux/tb.sv
