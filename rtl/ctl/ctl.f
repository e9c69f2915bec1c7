rtl/ctl/nd_ctl.v
