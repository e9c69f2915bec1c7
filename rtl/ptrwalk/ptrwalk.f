+incdir+rtl/ptrwalk
rtl/ptrwalk/nd_ptrwalk_port.v
rtl/ptrwalk/nd_ptrwalk_fetch.v
rtl/ptrwalk/nd_ptrwalk_first.v
rtl/ptrwalk/nd_ptrwalk_ahead.v
rtl/ptrwalk/nd_ptrwalk_decide.v
rtl/ptrwalk/nd_ptrwalk_size.v
rtl/ptrwalk/nd_ptrwalk_refill.v
rtl/ptrwalk/nd_ptrwalk_pipe.v
rtl/ptrwalk/nd_ptrwalk.v
