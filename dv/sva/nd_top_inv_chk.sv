// Port rules and completion-ring invariants of nd_top

module nd_top_inv_chk #(
    parameter NUM_IOQ  = 128,
    parameter NUM_TAGS = 1024,
    parameter NUM_RD   = 48,
    parameter NUM_VF   = 32
) (
    input logic         clk,
    input logic         rst_n,
    input logic         bar_awvalid,
    input logic         bar_awready,
    input logic [ 13:0] bar_awaddr,
    input logic [  5:0] bar_awuser,
    input logic         bar_wvalid,
    input logic         bar_wready,
    input logic [ 31:0] bar_wdata,
    input logic         bar_bvalid,
    input logic         bar_bready,
    input logic [  1:0] bar_bresp,
    input logic         bar_arvalid,
    input logic         bar_arready,
    input logic         bar_rvalid,
    input logic         bar_rready,
    input logic [ 31:0] bar_rdata,
    input logic         host_awvalid,
    input logic         host_awready,
    input logic [  7:0] host_awid,
    input logic [ 63:0] host_awaddr,
    input logic [  7:0] host_awlen,
    input logic [  2:0] host_awsize,
    input logic [  1:0] host_awburst,
    input logic         host_wvalid,
    input logic         host_wready,
    input logic [255:0] host_wdata,
    input logic [ 31:0] host_wstrb,
    input logic         host_wlast,
    input logic         host_bvalid,
    input logic         host_bready,
    input logic [  7:0] host_bid,
    input logic [  1:0] host_bresp,
    input logic         host_arvalid,
    input logic         host_arready,
    input logic [  7:0] host_arid,
    input logic [ 63:0] host_araddr,
    input logic [  7:0] host_arlen,
    input logic [  2:0] host_arsize,
    input logic [  1:0] host_arburst,
    input logic         host_rvalid,
    input logic         host_rready,
    input logic         be_cmd_valid,
    input logic         be_cmd_ready,
    input logic [  9:0] be_cmd_tag,
    input logic         be_cmd_read,
    input logic         be_cmd_write,
    input logic         be_cmd_flush,
    input logic [ 63:0] be_cmd_slba,
    input logic [ 18:0] be_cmd_bytes,
    input logic         h2d_tvalid,
    input logic         h2d_tready,
    input logic [255:0] h2d_tdata,
    input logic [ 31:0] h2d_tkeep,
    input logic         h2d_tlast,
    input logic [  9:0] h2d_tid,
    input logic         h2d_tuser,
    input logic         d2h_tvalid,
    input logic         d2h_tready,
    input logic         be_done_valid,
    input logic         be_done_ready,
    input logic         fw_awvalid,
    input logic         fw_awready,
    input logic [ 15:0] fw_awaddr,
    input logic         fw_wvalid,
    input logic         fw_wready,
    input logic [ 31:0] fw_wdata,
    input logic         fw_bvalid,
    input logic         fw_bready,
    input logic         fw_arvalid,
    input logic         fw_arready,
    input logic         fw_rvalid,
    input logic         fw_rready,
    input logic         ctl_func_clear_valid,
    input logic [  5:0] ctl_func_clear_func,
    input logic         ctl_func_clear_regs,
    input logic         ctl_func_clear_offline,
    input logic [ 31:0] fw_rdata
);

  localparam bit [7:0] WID_IRQ = 8'h01;
  localparam bit [7:0] WID_CQ = 8'h02;

  int unsigned faults;

  function automatic void fault(string name);
    faults++;
    $error("%s failed", name);
  endfunction

  // ---------------------------------------------------------------------
  // handshakes: a valid holds its payload until ready
  // ---------------------------------------------------------------------
  property hold(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_host_aw_hold :
  assert property (hold(
      host_awvalid, host_awready, {host_awid, host_awaddr, host_awlen, host_awsize, host_awburst}
  ))
  else fault("a_host_aw_hold");
  a_host_w_hold :
  assert property (hold(host_wvalid, host_wready, {host_wdata, host_wstrb, host_wlast}))
  else fault("a_host_w_hold");
  a_host_ar_hold :
  assert property (hold(
      host_arvalid, host_arready, {host_arid, host_araddr, host_arlen, host_arsize, host_arburst}
  ))
  else fault("a_host_ar_hold");
  a_be_cmd_hold :
  assert property (hold(
      be_cmd_valid,
      be_cmd_ready,
      {
        be_cmd_tag, be_cmd_read, be_cmd_write, be_cmd_flush, be_cmd_slba, be_cmd_bytes
      }
  ))
  else fault("a_be_cmd_hold");
  a_h2d_hold :
  assert property (hold(
      h2d_tvalid, h2d_tready, {h2d_tdata, h2d_tkeep, h2d_tlast, h2d_tid, h2d_tuser}
  ))
  else fault("a_h2d_hold");
  a_bar_b_hold :
  assert property (hold(bar_bvalid, bar_bready, bar_bresp))
  else fault("a_bar_b_hold");
  a_bar_r_hold :
  assert property (hold(bar_rvalid, bar_rready, bar_rdata))
  else fault("a_bar_r_hold");
  a_fw_b_hold :
  assert property (hold(fw_bvalid, fw_bready, 1'b0))
  else fault("a_fw_b_hold");
  a_fw_r_hold :
  assert property (hold(fw_rvalid, fw_rready, fw_rdata))
  else fault("a_fw_r_hold");

  // the block always takes read data, write responses and done
  a_host_rready :
  assert property (@(posedge clk) disable iff (!rst_n) host_rvalid |-> host_rready)
  else fault("a_host_rready");
  a_host_bready :
  assert property (@(posedge clk) disable iff (!rst_n) host_bvalid |-> host_bready)
  else fault("a_host_bready");
  a_done_ready :
  assert property (@(posedge clk) disable iff (!rst_n) be_done_valid |-> be_done_ready)
  else fault("a_done_ready");

  // ready out of reset, counted from the release of the synchronized reset
  logic [2:0] out_of_reset;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) out_of_reset <= '0;
    else out_of_reset <= {out_of_reset[1:0], 1'b1};

  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset[2] |->
                   host_rready && host_bready && be_done_ready)
  else fault("a_ready_out_of_reset");

  // ---------------------------------------------------------------------
  // no transfer taken in reset
  // ---------------------------------------------------------------------
  // From a random start the flops behind the reset synchronizer may see no
  // falling reset edge and only take their reset values at the first clock
  // edge, so these checks start one edge later.
  bit clock_seen;
  always @(posedge clk) clock_seen <= 1'b1;

  a_reset_bar_quiet :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !(bar_awready || bar_wready || bar_arready ||
                                                bar_bvalid || bar_rvalid))
  else fault("a_reset_bar_quiet");
  a_reset_fw_quiet :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !(fw_awready || fw_wready || fw_arready ||
                                               fw_bvalid || fw_rvalid))
  else fault("a_reset_fw_quiet");
  a_reset_host_quiet :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !(host_awvalid || host_wvalid || host_arvalid ||
                                                 host_rready || host_bready))
  else fault("a_reset_host_quiet");
  a_reset_be_quiet :
  assert property (@(posedge clk) clock_seen && !rst_n |-> !(be_cmd_valid || h2d_tvalid || be_done_ready ||
                                               d2h_tready))
  else fault("a_reset_be_quiet");

  // ---------------------------------------------------------------------
  // burst shape: INCR, 32-byte beats, at most 16, inside one 512-byte block
  // ---------------------------------------------------------------------
  function automatic bit in_block(logic [63:0] addr, logic [7:0] len, logic [2:0] size);
    logic [63:0] last = (addr & ~((64'd1 << size) - 1)) + ((64'(len) + 1) << size) - 1;
    return addr[63:9] == last[63:9];
  endfunction

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) host_awvalid |->
      host_awburst == 2'b01 && host_awsize == 3'd5 && host_awlen < 16 &&
      in_block(
      host_awaddr, host_awlen, host_awsize
  ))
  else fault("a_aw_shape");
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) host_arvalid |->
      host_arburst == 2'b01 && host_arsize == 3'd5 && host_arlen < 16 &&
      in_block(
      host_araddr, host_arlen, host_arsize
  ))
  else fault("a_ar_shape");

  // ---------------------------------------------------------------------
  // completion ring, followed from the firmware queue creation and the doorbells
  // ---------------------------------------------------------------------
  logic [63:0] cq_base[NUM_IOQ+1];
  int cq_entries[NUM_IOQ+1];
  int cq_tail[NUM_IOQ+1];
  int cq_head[NUM_IOQ+1];
  bit cq_phase[NUM_IOQ+1];
  bit cq_valid[NUM_IOQ+1];
  logic [63:0] acq_base[64];
  int acq_entries[64];
  // functions: the pair base of each, whether its admin pair is loaded, CQ owners
  int qbase[64];
  bit func_en[64];
  bit func_live[64];
  bit enable_kept[64];
  int cq_owner[NUM_IOQ+1];
  int qc_owner;
  int func_sel;
  logic [63:0] qc_base;
  int qc_qid;
  int qc_size;
  logic [15:0] fw_aw_q[$];
  logic [31:0] fw_w_q[$];
  logic [13:0] bar_aw_q[$];
  logic [5:0] bar_user_q[$];
  logic [31:0] bar_w_q[$];
  int cqe_aw_slot[$];
  int cqe_aw_cq[$];
  int w_beats_owed[$];
  bit w_is_cqe[$];
  logic [255:0] w_data_q[$];
  logic [31:0] w_strb_q[$];
  int msix_owed;
  int unsigned slot_faults;
  int unsigned phase_faults;
  int unsigned msix_faults;

  function automatic int find_cq(logic [63:0] addr);
    for (int q = 0; q <= NUM_IOQ; q++)
    if (cq_valid[q] && addr >= cq_base[q] && addr < cq_base[q] + 64'(cq_entries[q]) * 16) return q;
    return -1;
  endfunction

  function automatic void load_admin(int f);
    automatic int admin = qbase[f];
    cq_base[admin] = acq_base[f];
    cq_entries[admin] = acq_entries[f];
    cq_tail[admin] = 0;
    cq_head[admin] = 0;
    cq_phase[admin] = 1;
    cq_valid[admin] = 1;
    cq_owner[admin] = f;
    func_live[f] = (f != 0);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q <= NUM_IOQ; q++) cq_valid[q] = 0;
      for (int f = 0; f < 64; f++) begin
        qbase[f] = 0;
        func_en[f] = 0;
        func_live[f] = 0;
        enable_kept[f] = 0;
      end
      qc_owner = 0;
      func_sel = 0;
      bar_user_q.delete();
      fw_aw_q.delete();
      fw_w_q.delete();
      bar_aw_q.delete();
      bar_w_q.delete();
      cqe_aw_slot.delete();
      cqe_aw_cq.delete();
      w_beats_owed.delete();
      w_is_cqe.delete();
      w_data_q.delete();
      w_strb_q.delete();
      msix_owed = 0;
    end else begin
      // firmware queue creation
      if (fw_awvalid && fw_awready) fw_aw_q.push_back(fw_awaddr);
      if (fw_wvalid && fw_wready) fw_w_q.push_back(fw_wdata);
      while (fw_aw_q.size() > 0 && fw_w_q.size() > 0) begin
        automatic logic [15:0] a = fw_aw_q.pop_front();
        automatic logic [31:0] d = fw_w_q.pop_front();
        case (a)
          16'h0500: qc_qid = d[7:0];
          16'h0504: qc_base[31:0] = d;
          16'h0508: qc_base[63:32] = d;
          16'h050C: qc_size = d[15:0];
          16'h051C: qc_owner = d[5:0];
          16'h0800: func_sel = d[5:0];
          // QBASE is taken only while the VF is disabled, and never as 0
          16'h0804:
          if (func_sel != 0 && func_sel <= NUM_VF && !func_en[func_sel] && !func_live[func_sel] &&
              d[7:0] != 0)
            qbase[func_sel] = d[7:0];
          16'h0518:
          if (d[0] && qc_qid >= 1 && qc_qid <= NUM_IOQ) begin
            cq_owner[qc_qid] = qc_owner;
            cq_base[qc_qid] = qc_base;
            cq_entries[qc_qid] = qc_size + 1;
            cq_tail[qc_qid] = 0;
            cq_head[qc_qid] = 0;
            cq_phase[qc_qid] = 1;
            cq_valid[qc_qid] = 1;
          end
          default: ;
        endcase
      end

      // admin CQ at enable, head doorbells, each in the map of its function
      if (bar_awvalid && bar_awready) begin
        bar_aw_q.push_back(bar_awaddr);
        bar_user_q.push_back(bar_awuser);
      end
      if (bar_wvalid && bar_wready) bar_w_q.push_back(bar_wdata);
      while (bar_aw_q.size() > 0 && bar_w_q.size() > 0) begin
        automatic logic [13:0] a = bar_aw_q.pop_front();
        automatic logic [31:0] d = bar_w_q.pop_front();
        automatic int f = bar_user_q.pop_front();
        automatic int admin = qbase[f];
        if (f > NUM_VF) begin
        end else if (a == 14'h0024) acq_entries[f] = d[27:16] + 1;
        else if (a == 14'h0030) acq_base[f][31:0] = d;
        else if (a == 14'h0034) acq_base[f][63:32] = d;
        else if (a == 14'h0014 && d[0] && !func_en[f] && !func_live[f] && admin <= NUM_IOQ &&
                 !(f != 0 && cq_valid[admin])) begin
          load_admin(f);
        end else if (a == 14'h0014 && d[0] && !func_en[f] && func_live[f] && f != 0) begin
          // a rise while the reset of the VF runs, served when it ends
          enable_kept[f] = 1;
        end else if (a == 14'h0014 && !d[0] && f == 0) begin
          for (int q = 0; q <= NUM_IOQ; q++) cq_valid[q] = 0;
          for (int g = 0; g < 64; g++) func_live[g] = 0;
        end else if (a[13:12] == 2'd1 && a[2]) begin
          automatic int q = (f == 0) ? a[11:3] : qbase[f] + a[11:3];
          if (q <= NUM_IOQ && cq_valid[q] && cq_owner[q] == f) begin
            automatic int posted = (cq_tail[q] - cq_head[q] + cq_entries[q]) % cq_entries[q];
            automatic int step = (int'(d[15:0]) - cq_head[q] + cq_entries[q]) % cq_entries[q];
            if (d[15:0] < cq_entries[q] && step <= posted) cq_head[q] = d[15:0];
          end
        end
        if (a == 14'h0014 && f <= NUM_VF) func_en[f] = d[0];
      end

      // The clear step of a function reset deletes every CQ of the VF, and an
      // FLR returns its CC to 0. A kept enable then loads the admin CQ afresh
      // without a BAR write, unless the VF went offline.
      if (ctl_func_clear_valid && int'(ctl_func_clear_func) <= NUM_VF) begin
        automatic int f = ctl_func_clear_func;
        for (int q = 1; q <= NUM_IOQ; q++) if (cq_owner[q] == f) cq_valid[q] = 0;
        func_live[f] = 0;
        if (ctl_func_clear_regs) func_en[f] = 0;
        if (enable_kept[f] && func_en[f] && !ctl_func_clear_offline && qbase[f] <= NUM_IOQ)
          load_admin(f);
        enable_kept[f] = 0;
      end

      // CQE address: the next slot, and never the slot before the head
      if (host_awvalid && host_awready) begin
        w_beats_owed.push_back(host_awlen + 1);
        w_is_cqe.push_back(host_awid == WID_CQ);
        if (host_awid == WID_CQ) begin
          automatic int q = find_cq(host_awaddr);
          automatic int slot = (q < 0) ? 0 : (host_awaddr - cq_base[q]) / 16;
          cqe_aw_cq.push_back(q);
          cqe_aw_slot.push_back(slot);
          if (q >= 0) begin
            a_cq_slot_free :
            assert ((cq_tail[q] + 1) % cq_entries[q] != cq_head[q] && slot == cq_tail[q])
            else begin
              slot_faults++;
              faults++;
              $error("CQ %0d slot %0d written with tail %0d head %0d", q, slot, cq_tail[q],
                     cq_head[q]);
            end
            cq_tail[q] = (slot + 1) % cq_entries[q];
          end
        end
        if (host_awid == WID_IRQ) begin
          a_msix_after_cqe :
          assert (msix_owed > 0)
          else begin
            msix_faults++;
            faults++;
            $error("MSI-X write with no CQE response before it");
          end
          msix_owed--;
        end
      end

      // CQE phase is the wrap parity of its slot; W may run ahead of AW
      if (host_wvalid && host_wready) begin
        w_data_q.push_back(host_wdata);
        w_strb_q.push_back(host_wstrb);
      end
      while (w_beats_owed.size() > 0 && w_data_q.size() > 0) begin
        automatic logic [255:0] data = w_data_q.pop_front();
        automatic logic [ 31:0] strb = w_strb_q.pop_front();
        if (w_is_cqe[0] && w_beats_owed[0] > 0 && cqe_aw_cq.size() > 0) begin
          automatic int q = cqe_aw_cq.pop_front();
          automatic int slot = cqe_aw_slot.pop_front();
          automatic logic [127:0] cqe = strb[0] ? data[127:0] : data[255:128];
          if (q >= 0) begin
            a_cqe_phase :
            assert (cqe[112] == cq_phase[q])
            else begin
              phase_faults++;
              faults++;
              $error("CQ %0d slot %0d phase %0d, expected %0d", q, slot, cqe[112], cq_phase[q]);
            end
            if (slot == cq_entries[q] - 1) cq_phase[q] = !cq_phase[q];
          end
        end
        w_beats_owed[0]--;
        if (w_beats_owed[0] == 0) begin
          void'(w_beats_owed.pop_front());
          void'(w_is_cqe.pop_front());
        end
      end

      // every good CQE response allows one message
      if (host_bvalid && host_bready && host_bid == WID_CQ && host_bresp == 2'b00) msix_owed++;
    end
  end

endmodule

bind nd_top nd_top_inv_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_inv_chk (.*);

// List read on the host port and the completion join. The copy in nd_tags
// follows the list read register of the read multiplexer in every cycle, and
// no completion table read starts for the tag of the walker read that the
// multiplexer holds on AR.
module nd_top_list_chk #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic host_arvalid,
    input logic [7:0] host_arid,
    input logic mux_list_valid,
    input logic [$clog2(NUM_TAGS)-1:0] mux_list_tag,
    input logic copy_list_valid,
    input logic [$clog2(NUM_TAGS)-1:0] copy_list_tag,
    input logic tags_read_en,
    input logic [$clog2(NUM_TAGS)-1:0] tags_read_tag
);

  list_copy_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_list_valid == mux_list_valid && (!mux_list_valid || copy_list_tag == mux_list_tag))
  else
    $error(
        "%m: list read copy %b/%0d, multiplexer %b/%0d",
        copy_list_valid,
        copy_list_tag,
        mux_list_valid,
        mux_list_tag
    );

  list_read_on_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
    mux_list_valid |-> host_arvalid && host_arid[7:6] == 2'd1)
  else $error("%m: list read register set with no walker read on AR");

  no_completion_read_of_listed_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_read_en |-> !(mux_list_valid && mux_list_tag == tags_read_tag))
  else $error("%m: completion read of tag %0d while its list read waits on AR", tags_read_tag);

endmodule

bind nd_top nd_top_list_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_list_chk (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .host_arvalid   (host_arvalid),
    .host_arid      (host_arid),
    .mux_list_valid (u_rd_mux.list_valid_q),
    .mux_list_tag   (u_rd_mux.list_tag_q),
    .copy_list_valid(u_tags.u_join.u_event.tags_ev_list_valid_q),
    .copy_list_tag  (u_tags.u_join.u_event.tags_ev_list_tag_q),
    .tags_read_en   (u_tags.u_join.u_record.tags_read_en),
    .tags_read_tag  (u_tags.u_join.u_record.tags_read_tag)
);
