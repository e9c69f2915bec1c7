dv/sim/nd_macro_stubs.v
