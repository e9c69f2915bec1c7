# One unit of nd_top at 480 MHz, at the slow and fast corners; times in ps

set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# Each connection between units in nd_top has one name at both ends, so one
# table serves every unit. The driver gets the share of the period given
# below, in percent, and the receiver the rest less wire_share, which is kept
# for the wire between the units and the skew between their clock leaves in
# nd_top. A unit's output delay is therefore 100 - share and its input delay
# share + wire_share. A path through a unit gets what its output's share
# leaves above its input's delay. Groups go from the largest share down and
# the first pattern that matches counts.
set wire_share 5
# Every other output leaves a register or a few gates behind one.
set default_share 25
set driver_share {}

# address ready of the write multiplexer, behind the host's AW ready and
# every source's AW valid, that of nd_irq included
lappend driver_share 70 {*_awready}

# transfer end of nd_wdma in the cycle of the host's B response, whose tag
# is that of the tracker head or of a data-less end, picked by the response
lappend driver_share 70 {wdma_fin_valid wdma_fin_err wdma_fin_sc wdma_fin_tag wdma_fin_fw}

# function query ready of nd_tags, behind a tag free of nd_cq that takes the
# same table port
lappend driver_share 60 {regs_xfer_func_rd_ready}

# doorbell commit of nd_regs behind the nd_qctx answer
lappend driver_share 60 {regs_db_sq_wr regs_db_cq_wr}

# vector mask tests of nd_irq, behind the function mask input of nd_top
lappend driver_share 60 {irq_awvalid irq_pba irq_tbl_rd_valid irq_idle}

# address ready of the read multiplexer to the walker, behind the host's AR
# ready, since a walker read is taken only straight to the host port, and the
# next state of the multiplexer's list read register, which nd_tags copies
lappend driver_share 55 {ptrwalk_arready rd_list_next_valid rd_list_next_tag}

# through a unit from the reset or the back end's done valid
lappend driver_share 55 {tags_mb_ready regs_post_ready}

# table read choice of nd_irq
lappend driver_share 55 {irq_tbl_rd_vec}

# write response of the host, routed by BID in the write multiplexer
lappend driver_share 50 {*_bvalid *_bresp}

# through a unit from a valid: job choice of nd_rdma, and the MSI-X address
# and function of nd_irq behind the table read of nd_regs
lappend driver_share 50 {tags_rjob_ready regs_rjob_ready irq_awaddr irq_awuser}

# command record read of nd_tags, CQE data, idle of nd_sqfetch
lappend driver_share 50 {tags_rec_sqid tags_rec_local_sqid tags_rec_cqid tags_rec_cid tags_rec_status}
lappend driver_share 50 {tags_rec_dw0 tags_rec_dw1 cq_wdata cq_wstrb sqfetch_idle}

# doorbell value check of nd_qctx, SQ context read of nd_sqfetch behind the
# grant, busy vector of nd_cq and the MSI-X data lanes
lappend driver_share 45 {qctx_db_value_ok sqfetch_ctx_rd_valid cq_busy irq_wdata irq_wstrb}

# queue context RAM reads, and the function of a transfer from the queue
# table of nd_tags
lappend driver_share 40 {qctx_sf_base qctx_sf_size qctx_sf_cqid}
lappend driver_share 40 {qctx_cq_base qctx_cq_size qctx_cq_vec qctx_cq_ien}
lappend driver_share 40 {tags_xfer_func}

# through a unit from ctl_clear, an abort or the record ready of nd_cq
lappend driver_share 40 {sqarb_gnt_ready sqfetch_sqe_ready regs_abort_ready cq_rpl_ready}

# logic or a RAM read behind the register, and the walker's AR valid behind
# the ended and stopped flags of its read ID
lappend driver_share 40 {regs_fws_tdata regs_fws_tlast sqfetch_arid sqfetch_araddr sqfetch_arlen}
lappend driver_share 40 {ptrwalk_arvalid}
lappend driver_share 40 {wdma_wdata wdma_wstrb wdma_wlast}
lappend driver_share 40 {tags_free_cls sqarb_sq_busy *_idle}

# read multiplexer grant on the three AR valids
lappend driver_share 35 {*_arready}

# MSI-X table read of nd_regs
lappend driver_share 35 {regs_tbl_rd_addr regs_tbl_rd_data regs_tbl_rd_func}

# reset synchronizer of nd_top and its tree to every unit
lappend driver_share 35 {rst_n}

# a few gates behind the register
lappend driver_share 30 {regs_db_lk_valid tags_pwl_tag tags_pwl_len tags_mb_tag}
lappend driver_share 30 {sqfetch_rfd_* sqfetch_sqe_data wdma_awvalid wdma_awaddr wdma_awlen}

# through nd_sqfetch from the grant
lappend driver_share 25 {sqfetch_ctx_rd_qid}

# one register, ahead of paths through nd_sqfetch and nd_tags
lappend driver_share 20 {ctl_clear}

# registers at the port, ahead of a path through the next unit
lappend driver_share 15 {sqarb_gnt_valid sqarb_gnt_qid regs_msix_mask sqfetch_sqe_func}

# Ports of nd_top keep its budget of 40% outside the chip, with wire_share
# added for the wire to the unit.
set chip_ports {bar_* fw_* pcie_* be_cmd_* be_done_* h2d_* d2h_*}
set chip_delay [expr {40 + $wire_share}]

# A register holds its output for 2% of the period past the clock, and an
# input is taken to change no earlier.
set hold_share 2

# Port delays count from the clock at a flip-flop of this unit. After the
# clock tree the neighbour's register then sits on the same tree as ours, as
# it does in nd_top, and no path gains or loses the insertion delay. RAM
# macros are passed over, because the tree reaches them at another depth.
set tree_pin {}
foreach pin [all_registers -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    set tree_pin $pin
    break
  }
}

proc port_share {name table fallback} {
  foreach {share patterns} $table {
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        return $share
      }
    }
  }
  return $fallback
}

proc is_chip_port {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# ports grouped by their delay
set input_groups [dict create]
foreach port [all_inputs -no_clocks] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] {}]
  if {[is_chip_port $name $chip_ports]} {
    set delay $chip_delay
  } else {
    set delay [expr {[port_share $name $driver_share $default_share] + $wire_share}]
  }
  dict lappend input_groups $delay $port
}

set output_groups [dict create]
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] {}]
  if {[is_chip_port $name $chip_ports]} {
    set delay $chip_delay
  } else {
    set delay [expr {100 - [port_share $name $driver_share $default_share]}]
  }
  dict lappend output_groups $delay $port
}

set hold_delay [expr {$hold_share * $clk_period / 100.0}]

dict for {share ports} $input_groups {
  set delay [expr {$share * $clk_period / 100.0}]
  set_input_delay -clock clk -reference_pin $tree_pin -max $delay $ports
  set_input_delay -clock clk -reference_pin $tree_pin -min $hold_delay $ports
}

dict for {share ports} $output_groups {
  set delay [expr {$share * $clk_period / 100.0}]
  set_output_delay -clock clk -reference_pin $tree_pin -max $delay $ports
  set_output_delay -clock clk -reference_pin $tree_pin -min [expr {-$hold_delay}] $ports
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
