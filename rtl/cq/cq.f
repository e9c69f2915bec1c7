rtl/cq/nd_cq_hold.v
rtl/cq/nd_cq.v
