-f rtl/common/common.f
-f rtl/regs/regs.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_regs_chk.sv
dv/unit/regs/axil_master.sv
dv/unit/regs/tb.sv
