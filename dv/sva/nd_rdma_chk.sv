// Host-to-device mover checks

module nd_rdma_chk #(
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD = 48,
    parameter int FW_JOBS = 4,
    parameter int NUM_VF = 32,
    localparam int NUM_FUNC = NUM_VF + 1,
    localparam int TAG_W = $clog2(NUM_TAGS),
    localparam int SLOT_W = (NUM_RD > 1) ? $clog2(NUM_RD) : 1,
    localparam int SLOT_CNT_W = $clog2(NUM_RD + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic tags_rjob_valid,
    input logic tags_rjob_ready,
    input logic [TAG_W-1:0] tags_rjob_tag,
    input logic [18:0] tags_rjob_len,
    input logic [5:0] tags_rjob_func,
    input logic regs_rjob_valid,
    input logic regs_rjob_ready,
    input logic [TAG_W-1:0] regs_rjob_tag,
    input logic [18:0] regs_rjob_len,
    input logic [11:0] regs_rjob_off,
    input logic [5:0] regs_rjob_func,
    input logic rdma_seg_req_valid,
    input logic rdma_seg_req_ready,
    input logic [TAG_W-1:0] rdma_seg_req_tag,
    input logic [12:0] rdma_seg_req_max,
    input logic rdma_seg_rsp_valid,
    input logic rdma_seg_rsp_ready,
    input logic rdma_arvalid,
    input logic rdma_arready,
    input logic [7:0] rdma_arid,
    input logic [63:0] rdma_araddr,
    input logic [7:0] rdma_arlen,
    input logic [5:0] rdma_aruser,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    input logic be_cmd_write,
    input logic h2d_tvalid,
    input logic h2d_tready,
    input logic [255:0] h2d_tdata,
    input logic [31:0] h2d_tkeep,
    input logic h2d_tlast,
    input logic [9:0] h2d_tid,
    input logic h2d_tuser,
    input logic rdma_fwb_wr_valid,
    input logic [31:0] rdma_fwb_wr_strb,
    input logic rdma_fin_valid,
    input logic [TAG_W-1:0] rdma_fin_tag,
    input logic rdma_fin_err,
    input logic [7:0] rdma_fin_sc,
    input logic rdma_idle,
    input logic [NUM_TAGS-1:0] tags_abort_vec,
    input logic [NUM_FUNC-1:0] ctl_func_stop,
    input logic [5:0] sg_func_q,
    input logic ar_spare_valid,
    input logic run_q,
    input logic [$clog2(FW_JOBS+1)-1:0] job_fw_count_q,
    input logic fire_read,
    input logic [TAG_W-1:0] sg_tag_q,
    input logic [SLOT_CNT_W-1:0] slot_count_q,
    input logic [SLOT_W-1:0] drain_ptr_q,
    input logic [SLOT_W-1:0] alloc_ptr_q,
    input logic r_valid_q,
    input logic [SLOT_W-1:0] r_slot_q,
    input logic [3:0] r_beat,
    input logic [3:0] r_beats_m1,
    input logic r_slot_null
);

  // handshakes
  nd_hs_chk #(
      .WIDTH(TAG_W + 19 + 6),
      .CHECK_KNOWN(0)
  ) u_tags_rjob (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tags_rjob_valid),
      .ready(tags_rjob_ready),
      .data ({tags_rjob_tag, tags_rjob_len, tags_rjob_func})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 19 + 12 + 6),
      .CHECK_KNOWN(0)
  ) u_regs_rjob (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_rjob_valid),
      .ready(regs_rjob_ready),
      .data ({regs_rjob_tag, regs_rjob_len, regs_rjob_off, regs_rjob_func})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 13)
  ) u_seg_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rdma_seg_req_valid),
      .ready(rdma_seg_req_ready),
      .data ({rdma_seg_req_tag, rdma_seg_req_max})
  );

  nd_hs_chk #(
      .WIDTH(8 + 64 + 8 + 6)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rdma_arvalid),
      .ready(rdma_arready),
      .data ({rdma_arid, rdma_araddr, rdma_arlen, rdma_aruser})
  );

  // lanes past the end of a partial last beat may be unknown
  nd_hs_chk #(
      .WIDTH(256 + 32 + 1 + 10 + 1),
      .CHECK_KNOWN(0)
  ) u_h2d (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(h2d_tvalid),
      .ready(h2d_tready),
      .data ({h2d_tdata, h2d_tkeep, h2d_tlast, h2d_tid, h2d_tuser})
  );

  fwb_offset_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_rjob_valid |-> regs_rjob_off[4:0] == 5'd0)
  else $error("%m: firmware-buffer offset %h not 32-byte aligned", regs_rjob_off);

  seg_req_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_seg_req_valid |-> (rdma_seg_req_max != 13'd0) && (rdma_seg_req_max <= 13'd4096))
  else $error("%m: segment request of %0d bytes", rdma_seg_req_max);

  // job queue: a Write waits only for the firmware's turn, never for room
  write_job_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_rjob_valid && run_q && !tags_rjob_ready |-> regs_rjob_valid && regs_rjob_ready)
  else $error("%m: Write job for tag %0d refused", tags_rjob_tag);

  fw_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) job_fw_count_q <= FW_JOBS)
  else $error("%m: %0d firmware jobs queued", job_fw_count_q);

  // no read is issued for a tag whose mark was set in the cycle before
  logic [NUM_TAGS-1:0] abort_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_seen_q <= '0;
    else abort_seen_q <= tags_abort_vec;
  end

  no_read_after_mark :
  assert property (@(posedge clk) disable iff (!rst_n) fire_read |-> !abort_seen_q[sg_tag_q])
  else $error("%m: read issued for tag %0d after its abort mark", sg_tag_q);

  // No read is decided for a function whose stop was high in the cycle
  // before. At the port, a read address shown for the first time with a
  // function stopped two cycles back can only be one decided earlier that
  // waited in the spare entry of the AR slice.
  logic [63:0] stop_seen_q;
  logic [63:0] stop_seen2_q;
  logic ar_held_q;
  logic ar_spare_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_seen_q  <= '0;
      stop_seen2_q <= '0;
      ar_held_q    <= 1'b0;
      ar_spare_q   <= 1'b0;
    end else begin
      stop_seen_q  <= 64'(ctl_func_stop);
      stop_seen2_q <= stop_seen_q;
      ar_held_q    <= rdma_arvalid && !rdma_arready;
      ar_spare_q   <= ar_spare_valid;
    end
  end

  no_read_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) fire_read |-> !stop_seen_q[sg_func_q])
  else $error("%m: read issued for function %0d after its stop", sg_func_q);

  wire ar_new = rdma_arvalid && !ar_held_q;

  no_ar_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_new && stop_seen2_q[rdma_aruser] |-> ar_spare_q)
  else $error("%m: read address of function %0d shown after its stop", rdma_aruser);

  // reads
  ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_arvalid |-> (rdma_arid[7:6] == 2'd2) && (rdma_arid[5:0] < NUM_RD))
  else $error("%m: ARID %h", rdma_arid);

  ar_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_arvalid |-> (rdma_arlen <= 8'd15) &&
        (({1'b0, rdma_araddr[8:5]} + {1'b0, rdma_arlen[3:0]}) <= 5'd15))
  else $error("%m: read at %h of %0d beats crosses 512 bytes", rdma_araddr, rdma_arlen + 1);

  // Every data read carries the function its job was queued with. A tag has
  // one job at a time, so the function is kept per tag from the job handshake.
  logic [5:0] job_func[NUM_TAGS];
  logic [5:0] read_func[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_func.delete();
    end else begin
      if (rdma_arvalid && rdma_arready) begin
        aruser_of_job :
        assert (read_func.size() > 0 && rdma_aruser == read_func[0])
        else $error("%m: data read carries function %0d, not its job's", rdma_aruser);
        if (read_func.size() > 0) void'(read_func.pop_front());
      end
      if (fire_read) read_func.push_back(job_func[sg_tag_q]);
      if (tags_rjob_valid && tags_rjob_ready) job_func[tags_rjob_tag] = tags_rjob_func;
      if (regs_rjob_valid && regs_rjob_ready) job_func[regs_rjob_tag] = regs_rjob_func;
    end
  end

  slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (slot_count_q <= NUM_RD) && (drain_ptr_q < NUM_RD) && (alloc_ptr_q < NUM_RD) &&
        (((int'(alloc_ptr_q) - int'(drain_ptr_q) + NUM_RD) % NUM_RD) == (slot_count_q % NUM_RD)))
  else
    $error("%m: slot ring count %0d, pointers %0d and %0d", slot_count_q, drain_ptr_q, alloc_ptr_q);

  // a beat lands in a slot that is in use, holds a read and has room left
  wire [SLOT_W:0] r_slot_age = (r_slot_q >= drain_ptr_q) ? r_slot_q - drain_ptr_q :
      r_slot_q + NUM_RD - drain_ptr_q;

  r_slot_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid_q |-> (r_slot_age < slot_count_q) && !r_slot_null && (r_beat <= r_beats_m1))
  else $error("%m: read beat for slot %0d that expects none", r_slot_q);

  // Every H2D beat belongs to a Write whose command the back end took in an
  // earlier cycle. The Writes are taken in the order of their jobs.
  logic [TAG_W-1:0] writes_waiting[$];
  logic [NUM_TAGS-1:0] commanded;

  always @(posedge clk or negedge rst_n) begin
    logic [TAG_W-1:0] taken_tag;
    if (!rst_n) begin
      writes_waiting.delete();
      commanded <= '0;
    end else begin
      if (tags_rjob_valid && tags_rjob_ready) writes_waiting.push_back(tags_rjob_tag);
      if (h2d_tvalid && h2d_tready && h2d_tlast) commanded[h2d_tid[TAG_W-1:0]] <= 1'b0;
      if (be_cmd_valid && be_cmd_ready && be_cmd_write) begin
        write_has_job :
        assert (writes_waiting.size() != 0)
        else $error("%m: Write command taken with no H2D job waiting for one");
        // the queue is popped into a variable first, because the coverage
        // simulator cannot take a method call in the index of a nonblocking
        // assignment
        if (writes_waiting.size() != 0) begin
          taken_tag = writes_waiting.pop_front();
          commanded[taken_tag] <= 1'b1;
        end
      end
    end
  end

  h2d_after_command :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_tvalid |-> commanded[h2d_tid[TAG_W-1:0]])
  else $error("%m: H2D beat of tag %0d before the back end took its Write", h2d_tid);

  // packets
  keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_tvalid && !h2d_tlast |-> h2d_tkeep == 32'hffff_ffff)
  else $error("%m: TKEEP %h ahead of TLAST", h2d_tkeep);

  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    h2d_tvalid |-> ((h2d_tkeep + 32'd1) & h2d_tkeep) == 32'd0)
  else $error("%m: TKEEP %h is not contiguous from lane 0", h2d_tkeep);

  user_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_tvalid && h2d_tuser |-> h2d_tlast)
  else $error("%m: TUSER away from TLAST");

  fin_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rdma_fin_valid))
  else $error("%m: unknown finish valid");

  fin_known :
  assert property (@(posedge clk) disable iff (!rst_n) rdma_fin_valid |-> !$isunknown(
      {rdma_fin_tag, rdma_fin_err, rdma_fin_sc}
  ))
  else $error("%m: unknown finish");

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_idle |-> !rdma_arvalid && !h2d_tvalid && !rdma_fwb_wr_valid && !rdma_seg_req_valid &&
        (slot_count_q == 0))
  else $error("%m: idle with work pending");

endmodule

bind nd_rdma nd_rdma_chk #(
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .FW_JOBS (FW_JOBS),
    .NUM_VF  (NUM_VF)
) u_nd_rdma_chk (
    .*,
    .sg_func_q     (u_issue.sg_func_q),
    .ar_spare_valid(u_issue.u_ar_slice.spare_valid_q),
    .run_q         (u_req.run_q),
    .job_fw_count_q(u_req.job_fw_count_q),
    .sg_tag_q      (u_issue.sg_tag_q),
    .slot_count_q  (u_reorder.slot_count_q),
    .drain_ptr_q   (u_reorder.drain_ptr_q),
    .alloc_ptr_q   (u_reorder.alloc_ptr_q),
    .r_valid_q     (u_reorder.r_valid_q),
    .r_slot_q      (u_reorder.r_slot_q),
    .r_beat        (u_reorder.r_beat),
    .r_beats_m1    (u_reorder.slot_beats_m1_q[u_reorder.r_slot_q]),
    .r_slot_null   (u_reorder.slot_null_q[u_reorder.r_slot_q])
);
