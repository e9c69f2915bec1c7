rtl/regs/nd_regs_vfcfg.v
rtl/regs/nd_regs_bar.v
rtl/regs/nd_regs_db.v
rtl/regs/nd_regs_msix.v
rtl/regs/nd_regs_evq.v
rtl/regs/nd_regs_xfer.v
rtl/regs/nd_regs_fw_file.v
rtl/regs/nd_regs_fw.v
rtl/regs/nd_regs_func.v
rtl/regs/nd_regs.v
