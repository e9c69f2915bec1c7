rtl/ctl/nd_ctl.v
rtl/ctl/nd_ctl_func.v
