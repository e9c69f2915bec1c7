-f rtl/common/common.f
-f rtl/ctl/ctl.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_ctl_chk.sv
dv/unit/ctl/tb.sv
