rtl/rdma/nd_rdma_req.v
rtl/rdma/nd_rdma_issue.v
rtl/rdma/nd_rdma_reorder.v
rtl/rdma/nd_rdma_pack.v
rtl/rdma/nd_rdma.v
