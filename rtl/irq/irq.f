rtl/irq/nd_irq.v
