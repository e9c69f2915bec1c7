rtl/sqarb/nd_sqarb_pick.v
rtl/sqarb/nd_sqarb_turn.v
rtl/sqarb/nd_sqarb.v
