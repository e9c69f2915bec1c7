rtl/sqarb/nd_sqarb.v
