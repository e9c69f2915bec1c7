rtl/sqfetch/nd_sqfetch.v
