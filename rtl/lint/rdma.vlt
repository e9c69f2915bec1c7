`verilator_config

// nd_ctl clears the controller only once every mover is idle, and an idle
// nd_rdma holds no state that outlives a job
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/nd_rdma.v" -match "*ctl_clear*"

// firmware-buffer offsets are 32-byte aligned
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/nd_rdma_req.v" -match "*regs_rjob_off*"

// the read mux has already steered the beat by its source bits, and SLVERR
// and DECERR both set bit 1 of the response
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/nd_rdma_reorder.v" -match "*rd_rid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/nd_rdma_reorder.v" -match "*rd_rresp*"

// queue fill levels that nothing needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/nd_rdma_req.v" -match "*job_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/nd_rdma_req.v" -match "*seg_count*"

// the reader issues a beat only with room for it in the prefetch queue
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdma/nd_rdma_pack.v" -match "*pf_in_ready*"
