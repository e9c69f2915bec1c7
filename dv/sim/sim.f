dv/sim/nd_macro_models.v
