+incdir+rtl/include
rtl/common/nd_rst_sync.v
rtl/common/nd_skid.v
rtl/common/nd_fifo.v
rtl/common/nd_find_first.v
rtl/common/nd_rr_arb.v
rtl/common/nd_ram_rf_tile.v
rtl/common/nd_ram_sp_macro.v
rtl/common/nd_ram_1r1w.v
rtl/common/nd_ram_sp.v
rtl/common/nd_fifo_ram.v
rtl/common/nd_axi_rd_mux.v
rtl/common/nd_axi_wr_mux.v
rtl/common/nd_ffs.v
rtl/common/nd_rr_pick.v
rtl/common/nd_group_pick.v
