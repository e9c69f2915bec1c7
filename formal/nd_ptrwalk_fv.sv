// Segment bounds proof: nd_ptrwalk with eight tags between free models of
// nd_tags, both movers and host memory

module nd_ptrwalk_fv (
    input logic clk,
    input logic any_load,
    input logic [2:0] any_load_tag,
    input logic [127:0] any_dptr,
    input logic any_sgl,
    input logic [8:0] any_blocks,
    input logic any_req,
    input logic [2:0] any_req_tag,
    input logic [11:0] any_req_max,
    input logic any_rsp_ready,
    input logic any_arready,
    input logic any_rvalid,
    input logic [255:0] any_rdata,
    input logic any_rerr,
    input logic any_func
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;
  localparam int TAG_W = 3;

  logic boot = 1'b0;
  always_ff @(posedge clk) boot <= 1'b1;
  wire rst_n = boot;

  // per-tag state of the nd_tags and mover models
  logic [NUM_TAGS-1:0] loaded;
  logic [NUM_TAGS-1:0] asking;
  logic [NUM_TAGS-1:0] finished;
  // function of each walk, PF or VF 1, fixed from its load to its reload
  logic [NUM_TAGS-1:0] func_of_tag;

  // requests in flight per mover (0 = rdma, 1 = wdma), oldest first; tag t
  // belongs to the mover given by its bit 0
  logic [1:0][3:0][12:0] req_max_q;
  logic [1:0][3:0][TAG_W-1:0] req_tag_q;
  logic [1:0][2:0] req_count;

  // list reads in flight, answered in order
  logic [3:0][7:0] ar_id_q;
  logic [2:0] ar_count;
  logic r_second;

  logic pwl_valid;
  logic [TAG_W-1:0] pwl_tag;
  logic [127:0] pwl_dptr;
  logic pwl_sgl;
  logic [18:0] pwl_len;
  logic pwl_ready;
  logic [5:0] pwl_func;
  logic [5:0] wdma_rsp_func;
  logic [1:0] req_valid;
  logic [1:0][TAG_W-1:0] req_tag;
  logic [1:0][12:0] req_max;
  logic [1:0] req_ready;
  logic [1:0] rsp_valid;
  logic [1:0][63:0] rsp_addr;
  logic [1:0][12:0] rsp_len;
  logic [1:0] rsp_last;
  logic [1:0] rsp_bucket;
  logic [1:0] rsp_err;
  logic arvalid;
  logic [7:0] arid;

  wire pwl_fire = pwl_valid && pwl_ready;
  wire [1:0] req_fire = req_valid & req_ready;
  wire [1:0] rsp_fire = rsp_valid & {2{any_rsp_ready}};
  wire arready = any_arready && ar_count != 3'd4;
  wire ar_fire = arvalid && arready;
  wire rvalid = any_rvalid && ar_count != 3'd0;
  wire rlast = r_second;

  nd_ptrwalk #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_ptrwalk (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (1'b0),
      .ctl_func_stop      ('0),
      .tags_pwl_valid     (pwl_valid),
      .tags_pwl_ready     (pwl_ready),
      .tags_pwl_tag       (pwl_tag),
      .tags_pwl_dptr      (pwl_dptr),
      .tags_pwl_sgl       (pwl_sgl),
      .tags_pwl_len       (pwl_len),
      .tags_pwl_hold      (1'b0),
      .tags_pwl_func      (pwl_func),
      .ptrwalk_first_valid(),
      .ptrwalk_first_tag  (),
      .regs_pwl_valid     (1'b0),
      .regs_pwl_ready     (),
      .regs_pwl_tag       (3'd0),
      .regs_pwl_dptr      (128'd0),
      .regs_pwl_sgl       (1'b0),
      .regs_pwl_len       (19'd0),
      .regs_pwl_func      (6'd0),
      .tags_abort_vec     (8'd0),
      .rdma_fin_valid     (1'b0),
      .rdma_fin_tag       (3'd0),
      .rdma_seg_req_valid (req_valid[0]),
      .rdma_seg_req_ready (req_ready[0]),
      .rdma_seg_req_tag   (req_tag[0]),
      .rdma_seg_req_max   (req_max[0]),
      .rdma_seg_rsp_valid (rsp_valid[0]),
      .rdma_seg_rsp_ready (any_rsp_ready),
      .rdma_seg_rsp_addr  (rsp_addr[0]),
      .rdma_seg_rsp_len   (rsp_len[0]),
      .rdma_seg_rsp_last  (rsp_last[0]),
      .rdma_seg_rsp_bucket(rsp_bucket[0]),
      .rdma_seg_rsp_err   (rsp_err[0]),
      .rdma_seg_rsp_sc    (),
      .wdma_seg_req_valid (req_valid[1]),
      .wdma_seg_req_ready (req_ready[1]),
      .wdma_seg_req_tag   (req_tag[1]),
      .wdma_seg_req_max   (req_max[1]),
      .wdma_seg_rsp_valid (rsp_valid[1]),
      .wdma_seg_rsp_ready (any_rsp_ready),
      .wdma_seg_rsp_addr  (rsp_addr[1]),
      .wdma_seg_rsp_len   (rsp_len[1]),
      .wdma_seg_rsp_last  (rsp_last[1]),
      .wdma_seg_rsp_bucket(rsp_bucket[1]),
      .wdma_seg_rsp_err   (rsp_err[1]),
      .wdma_seg_rsp_sc    (),
      .wdma_seg_rsp_func  (wdma_rsp_func),
      .ptrwalk_arvalid    (arvalid),
      .ptrwalk_arready    (arready),
      .ptrwalk_arid       (arid),
      .ptrwalk_araddr     (),
      .ptrwalk_arlen      (),
      .ptrwalk_aruser     (),
      .ptrwalk_artag      (),
      .ptrwalk_rvalid     (rvalid),
      .rd_rid             (ar_id_q[0]),
      .rd_rdata           (any_rdata),
      .rd_rresp           ({any_rerr, 1'b0}),
      .rd_rlast           (rlast),
      .ptrwalk_idle       (),
      .ptrwalk_func_busy  ()
  );

  // A tag is loaded once per allocation and reloaded only when its walk has
  // ended. Lengths are whole blocks up to MDTS, as nd_tags sends them.
  wire load_start = rst_n && !pwl_valid && any_load && (!loaded[any_load_tag] ||
      (finished[any_load_tag] && !asking[any_load_tag]));

  // one request at a time per tag, only between its load and its last segment
  logic [1:0] req_start;
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      req_start[m] = rst_n && !req_valid[m] && any_req && any_req_tag[0] == m &&
          loaded[any_req_tag] && !finished[any_req_tag] && !asking[any_req_tag] &&
          req_count[m] != 3'd4 && !(pwl_valid && pwl_tag == any_req_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwl_valid <= 1'b0;
      req_valid <= '0;
      loaded <= '0;
      func_of_tag <= '0;
      asking <= '0;
      finished <= '0;
      req_count <= '0;
      ar_count <= '0;
      r_second <= 1'b0;
    end else begin
      if (pwl_fire) pwl_valid <= 1'b0;
      if (load_start) begin
        pwl_valid <= 1'b1;
        pwl_tag <= any_load_tag;
        pwl_dptr <= any_dptr;
        pwl_sgl <= any_sgl;
        pwl_len <= {any_blocks + 10'd1, 9'd0};
        loaded[any_load_tag] <= 1'b1;
        func_of_tag[any_load_tag] <= any_func;
        finished[any_load_tag] <= 1'b0;
      end

      for (int m = 0; m < 2; m++) begin
        if (req_fire[m]) req_valid[m] <= 1'b0;
        if (req_start[m]) begin
          req_valid[m] <= 1'b1;
          req_tag[m] <= any_req_tag;
          req_max[m] <= {1'b0, any_req_max} + 13'd1;
          asking[any_req_tag] <= 1'b1;
        end
        if (rsp_fire[m]) begin
          for (int i = 0; i < 3; i++) begin
            req_max_q[m][i] <= req_max_q[m][i+1];
            req_tag_q[m][i] <= req_tag_q[m][i+1];
          end
          asking[req_tag_q[m][0]] <= 1'b0;
          if (rsp_last[m]) finished[req_tag_q[m][0]] <= 1'b1;
        end
        if (req_fire[m]) begin
          req_max_q[m][req_count[m]-(rsp_fire[m]?3'd1 : 3'd0)] <= req_max[m];
          req_tag_q[m][req_count[m]-(rsp_fire[m]?3'd1 : 3'd0)] <= req_tag[m];
        end
        req_count[m] <= req_count[m] + (req_fire[m] ? 3'd1 : 3'd0) - (rsp_fire[m] ? 3'd1 : 3'd0);
      end

      // list lines of two beats, returned in AR order
      if (rvalid) r_second <= !r_second;
      if (rvalid && rlast) begin
        for (int i = 0; i < 3; i++) ar_id_q[i] <= ar_id_q[i+1];
      end
      if (ar_fire) ar_id_q[ar_count-((rvalid&&rlast)?3'd1 : 3'd0)] <= arid;
      ar_count <= ar_count + (ar_fire ? 3'd1 : 3'd0) - ((rvalid && rlast) ? 3'd1 : 3'd0);
    end
  end

  assign pwl_func = {5'd0, func_of_tag[pwl_tag]};

  // A segment for nd_wdma carries the function of its walk.
  segment_func :
  assert property (@(posedge clk) !(rst_n && rsp_valid[1]) ||
      wdma_rsp_func == {5'd0, func_of_tag[req_tag_q[1][0]]});

  // A segment never exceeds the request's req_max, and one with a host
  // address stays inside one 4 KiB page.
  generate
    for (genvar m = 0; m < 2; m++) begin : g_mover
      wire host = !rsp_bucket[m] && !rsp_err[m];
      wire [13:0] page_end = {2'b00, rsp_addr[m][11:0]} + {1'b0, rsp_len[m]};

      segment_within_req_max :
      assert property (@(posedge clk) !(rst_n && rsp_valid[m]) ||
          (req_count[m] != 3'd0 && rsp_len[m] <= req_max_q[m][0]));
      segment_within_page :
      assert property (@(posedge clk) !(rst_n && rsp_valid[m] && host) || page_end <= 14'd4096);
    end
  endgenerate

endmodule
