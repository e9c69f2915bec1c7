`verilator_config

// Registers are dwords, so the byte lane bits of an AXI4-Lite address are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_bar.v" -match "*bar_ar_addr_q*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_fw.v" -match "*fw_ar_addr_q*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_fw.v" -match "*fw_wr_addr*"

// Stream reads are issued only with room in the output FIFO, so its in_ready is always high
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_xfer.v" -match "*xfer_out_in_ready*"

// A small build has fewer table entries than the vector field can name
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_msix.v" -match "*irq_tbl_rd_vec*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_msix.v" -match "*bar_msix_wr_vec*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_msix.v" -match "*bar_msix_rd_vec*"

// VF n sits at entry n - 1, and the entry index is wider than the VF RAM needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/nd_regs_vfcfg.v" -match "*vf_*_index*"
