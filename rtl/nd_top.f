-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/ctl/ctl.f
-f rtl/qctx/qctx.f
-f rtl/sqarb/sqarb.f
-f rtl/sqfetch/sqfetch.f
-f rtl/tags/tags.f
-f rtl/ptrwalk/ptrwalk.f
-f rtl/rdma/rdma.f
-f rtl/wdma/wdma.f
-f rtl/cq/cq.f
-f rtl/irq/irq.f
rtl/top/nd_top.v
