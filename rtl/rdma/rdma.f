rtl/rdma/nd_rdma_pack.v
rtl/rdma/nd_rdma.v
