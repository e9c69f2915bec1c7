rtl/qctx/nd_qctx_ptrs.v
rtl/qctx/nd_qctx_create.v
rtl/qctx/nd_qctx.v
