-f rtl/common/common.f
-f rtl/rdma/rdma.f
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_rdma_chk.sv
dv/unit/rdma/tb.sv
