-f rtl/common/common.f
-f rtl/irq/irq.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_irq_chk.sv
dv/unit/irq/tb.sv
