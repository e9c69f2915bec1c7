`verilator_config

// SLVERR and DECERR are both errors to the MSI-X engine, so only BRESP[1] is looked at
lint_off -rule UNUSEDSIGNAL -file "*rtl/irq/nd_irq.v" -match "*irq_bresp*"
