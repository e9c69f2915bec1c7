// Buffer bounds proof: nd_ptrwalk between free models of nd_tags, the write
// mover and a host memory that holds the PRP list or SGL segments of each walk

module nd_buffer_fv #(
    parameter int PAIR = 0,
    parameter int COMMANDS = 2,
    parameter int PROMPT = 0,
    parameter int CHAIN = 0,
    parameter int DIRECT = 0,
    parameter int INDUCT = 0
) (
    input logic clk,
    input logic any_load,
    input logic any_load_tag,
    input logic any_sgl,
    input logic [4:0] any_blocks,
    input logic [63:0] any_prp1,
    input logic [3:0][51:0] any_page,
    input logic [39:0] any_list,
    input logic [39:0] any_chain,
    input logic [1:0] any_sgl_kind,
    input logic [1:0] any_count1,
    input logic [1:0] any_count2,
    input logic [5:0][63:0] any_desc_addr,
    input logic [5:0][31:0] any_desc_len,
    input logic [5:0] any_desc_bucket,
    input logic any_req,
    input logic any_req_tag,
    input logic [11:0] any_req_max,
    input logic any_rsp_ready,
    input logic any_arready,
    input logic any_rvalid,
    input logic [255:0] any_rdata,
    input logic any_rerr,
    input logic [1:0] any_beats,
    input logic any_beat,
    input logic any_awready,
    input logic any_wready,
    input logic any_bvalid
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;
  localparam int TAG_W = 3;
  localparam int USERS = 2;

  localparam logic [3:0] TYPE_DATA = 4'h0;
  localparam logic [3:0] TYPE_BUCKET = 4'h1;
  localparam logic [3:0] TYPE_SEG = 4'h2;
  localparam logic [3:0] TYPE_LAST = 4'h3;

  // SGL shapes
  localparam logic [1:0] SGL_BLOCK = 2'd0;
  localparam logic [1:0] SGL_LAST = 2'd1;
  localparam logic [1:0] SGL_CHAIN = 2'd2;

  wire  load_user = COMMANDS > 1 && any_load_tag;
  wire  req_user_in = COMMANDS > 1 && any_req_tag;
  wire  load_go = PROMPT != 0 || any_load;
  wire  req_go = PROMPT != 0 || any_req;

  logic boot = 1'b0;
  always_ff @(posedge clk) boot <= 1'b1;
  wire rst_n = boot;

  // With PAIR = 0 the mover is a free model and transfers are whole blocks
  // up to 16 KiB. With PAIR = 1 nd_wdma moves packets of one to four beats,
  // and each transfer is exactly as long as its packet.

  // Two commands are enough to interleave walks. They use walker tags 2 and
  // 5, so no tag bit is constant. COMMANDS = 1 keeps to the first, and
  // PROMPT = 1 makes every model answer at once, which shortens the search
  // for a deeper run. CHAIN = 1 keeps to PRP transfers of 8.5 to 16 KiB
  // whose list pointer sits in the last qword of its page, so the first list
  // page holds only the chain pointer and every page after PRP1 comes from
  // the second list page. DIRECT = 1 keeps to PRP transfers of at most
  // 4 KiB, which never read a list, and INDUCT = 1 adds the invariants that
  // the induction on those needs.
  function automatic logic [TAG_W-1:0] walker_tag(input logic user);
    return user ? 3'd5 : 3'd2;
  endfunction

  // ---------------------------------------------------------------------
  // shape of each command's buffer

  // A list page or SGL segment of command u lies at bits 63 = u and 62 = the
  // list number, with bits 61 to 40 clear, so a list that crosses a page
  // never reaches the lists of another command.
  function automatic logic [63:0] list_base(input logic user, input logic list,
                                            input logic [39:0] low);
    return {user, list, 22'd0, low};
  endfunction

  logic [USERS-1:0] shape_sgl;
  logic [USERS-1:0][18:0] shape_len;
  logic [USERS-1:0][63:0] shape_prp1;
  logic [USERS-1:0][3:0][51:0] shape_page;
  logic [USERS-1:0][63:0] shape_list;
  logic [USERS-1:0][63:0] shape_chain;
  logic [USERS-1:0][1:0] shape_kind;
  logic [USERS-1:0][1:0] shape_count1;
  logic [USERS-1:0][1:0] shape_count2;
  logic [USERS-1:0][5:0][63:0] shape_addr;
  logic [USERS-1:0][5:0][31:0] shape_dlen;
  logic [USERS-1:0][5:0] shape_bucket;

  // PRP geometry: pages spanned, list entries, entries in the first list page
  logic [USERS-1:0][2:0] prp_pages;
  logic [USERS-1:0][9:0] prp_slots;
  logic [USERS-1:0] prp_chain;
  always_comb begin
    for (int u = 0; u < USERS; u++) begin
      logic [14:0] span;
      span = {3'd0, shape_prp1[u][11:0]} + shape_len[u][14:0] + 15'd4095;
      prp_pages[u] = span[14:12];
      prp_slots[u] = 10'd512 - {1'b0, shape_list[u][11:3]};
      prp_chain[u] = {7'd0, prp_pages[u] - 3'd1} > prp_slots[u];
    end
  end

  function automatic logic [127:0] descriptor(input logic [3:0] kind, input logic [63:0] addr,
                                              input logic [31:0] len);
    return {kind, 4'd0, 24'd0, len, addr};
  endfunction

  // data descriptors: up to three in each list
  function automatic logic [127:0] data_desc(input logic user, input int index);
    return descriptor(
        shape_bucket[user][index] ? TYPE_BUCKET : TYPE_DATA,
        shape_addr[user][index],
        shape_dlen[user][index]
    );
  endfunction

  // SGL1 of the data pointer
  function automatic logic [127:0] sgl1(input logic user);
    case (shape_kind[user])
      SGL_LAST: return descriptor(TYPE_LAST, shape_list[user], {26'd0, shape_count1[user], 4'd0});
      SGL_CHAIN:
      return descriptor(
          TYPE_SEG, shape_list[user], {25'd0, {1'b0, shape_count1[user]} + 3'd1, 4'd0}
      );
      default: return data_desc(user, 0);
    endcase
  endfunction

  function automatic logic [127:0] prp_dptr(input logic user);
    logic [63:0] prp2;
    prp2 = prp_pages[user] == 3'd2 ? {shape_page[user][0], 12'd0} : shape_list[user];
    return {prp2, shape_prp1[user]};
  endfunction

  // ---------------------------------------------------------------------
  // host memory: one qword, free outside the lists

  function automatic logic [63:0] memory(input logic [63:0] addr, input logic [63:0] junk);
    logic user;
    logic list;
    logic [63:0] diff;
    logic [8:0] index;
    logic [9:0] entry;
    user   = addr[63];
    list   = addr[62];
    memory = junk;
    if (!shape_sgl[user]) begin
      if (!list) begin
        index = addr[11:3] - shape_list[user][11:3];
        if (addr[63:12] == shape_list[user][63:12] && addr[11:3] >= shape_list[user][11:3]) begin
          if (prp_chain[user] && {1'b0, index} == prp_slots[user] - 10'd1) begin
            memory = shape_chain[user];
          end else if ({1'b0, index} < prp_slots[user] && {1'b0, index} < prp_pages[user] - 3'd1)
          begin
            memory = {shape_page[user][index[1:0]], 12'd0};
          end
        end
      end else if (prp_chain[user] && addr[63:12] == shape_chain[user][63:12]) begin
        entry = prp_slots[user] - 10'd1 + {1'b0, addr[11:3]};
        if (entry < {7'd0, prp_pages[user] - 3'd1}) memory = {shape_page[user][entry[1:0]], 12'd0};
      end
    end else if (shape_kind[user] != SGL_BLOCK) begin
      logic [127:0] desc;
      diff = addr - (list ? shape_chain[user] : shape_list[user]);
      desc = '0;
      if (!list) begin
        if (diff[63:4] < {62'd0, shape_count1[user]}) begin
          desc = data_desc(user, 32'(diff[5:4]));
        end else if (shape_kind[user] == SGL_CHAIN && diff[63:4] == {62'd0, shape_count1[user]}) begin
          desc = descriptor(TYPE_LAST, shape_chain[user], {26'd0, shape_count2[user], 4'd0});
        end
        if (diff[63:4] <= {62'd0, shape_count1[user]}) memory = desc[64*diff[3]+:64];
      end else if (shape_kind[user] == SGL_CHAIN && diff[63:4] < {62'd0, shape_count2[user]}) begin
        desc   = data_desc(user, 3 + 32'(diff[5:4]));
        memory = desc[64*diff[3]+:64];
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // walker

  logic pwl_valid;
  logic pwl_user;
  logic pwl_ready;
  logic req_valid;
  logic [TAG_W-1:0] req_tag;
  logic [12:0] req_max;
  logic req_ready;
  logic rsp_valid;
  logic rsp_ready;
  logic [63:0] rsp_addr;
  logic [12:0] rsp_len;
  logic rsp_last;
  logic rsp_bucket;
  logic rsp_err;
  logic arvalid;
  logic [7:0] arid;
  logic [63:0] araddr;

  // list reads in flight, answered in order, two beats each
  logic [3:0][7:0] ar_id_q;
  logic [3:0][63:0] ar_addr_q;
  logic [2:0] ar_count;
  logic r_second;

  wire arready = (PROMPT != 0 || any_arready) && ar_count != 3'd4;
  wire ar_fire = arvalid && arready;
  wire rvalid = (PROMPT != 0 || any_rvalid) && ar_count != 3'd0;
  wire rlast = r_second;
  wire r_done = rvalid && rlast;

  logic [255:0] rdata;
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      rdata[64*q+:64] = memory(ar_addr_q[0] + {58'd0, r_second, q[1:0], 3'd0}, any_rdata[64*q+:64]);
    end
  end

  wire [127:0] pwl_dptr = shape_sgl[pwl_user] ? sgl1(pwl_user) : prp_dptr(pwl_user);
  wire rsp_fire = rsp_valid && rsp_ready;

  nd_ptrwalk #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_ptrwalk (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (1'b0),
      .tags_pwl_valid     (pwl_valid),
      .tags_pwl_ready     (pwl_ready),
      .tags_pwl_tag       (walker_tag(pwl_user)),
      .tags_pwl_dptr      (pwl_dptr),
      .tags_pwl_sgl       (shape_sgl[pwl_user]),
      .tags_pwl_len       (shape_len[pwl_user]),
      .tags_pwl_hold      (1'b0),
      .tags_pwl_func      (6'd0),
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
      .rdma_seg_req_valid (1'b0),
      .rdma_seg_req_ready (),
      .rdma_seg_req_tag   (3'd0),
      .rdma_seg_req_max   (13'd0),
      .rdma_seg_rsp_valid (),
      .rdma_seg_rsp_ready (1'b1),
      .rdma_seg_rsp_addr  (),
      .rdma_seg_rsp_len   (),
      .rdma_seg_rsp_last  (),
      .rdma_seg_rsp_bucket(),
      .rdma_seg_rsp_err   (),
      .rdma_seg_rsp_sc    (),
      .wdma_seg_req_valid (req_valid),
      .wdma_seg_req_ready (req_ready),
      .wdma_seg_req_tag   (req_tag),
      .wdma_seg_req_max   (req_max),
      .wdma_seg_rsp_valid (rsp_valid),
      .wdma_seg_rsp_ready (rsp_ready),
      .wdma_seg_rsp_addr  (rsp_addr),
      .wdma_seg_rsp_len   (rsp_len),
      .wdma_seg_rsp_last  (rsp_last),
      .wdma_seg_rsp_bucket(rsp_bucket),
      .wdma_seg_rsp_err   (rsp_err),
      .wdma_seg_rsp_sc    (),
      .wdma_seg_rsp_func  (),
      .ptrwalk_arvalid    (arvalid),
      .ptrwalk_arready    (arready),
      .ptrwalk_arid       (arid),
      .ptrwalk_araddr     (araddr),
      .ptrwalk_arlen      (),
      .ptrwalk_aruser     (),
      .ptrwalk_artag      (),
      .ptrwalk_rvalid     (rvalid),
      .rd_rid             (ar_id_q[0]),
      .rd_rdata           (rdata),
      .rd_rresp           ({any_rerr, 1'b0}),
      .rd_rlast           (rlast),
      .ptrwalk_idle       (),
      .ctl_func_stop      ('0),
      .ptrwalk_func_busy  ()
  );


  // ---------------------------------------------------------------------
  // nd_tags model

  // A command is loaded again only once it has ended, which is its last
  // segment for the mover model and its finish for nd_wdma.
  logic [USERS-1:0] open_cmd;
  logic [USERS-1:0][1:0] loads;
  logic [USERS-1:0] close_cmd;
  wire load_start = rst_n && !pwl_valid && load_go && !open_cmd[load_user];
  wire load_sgl = CHAIN == 0 && DIRECT == 0 && any_sgl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwl_valid <= 1'b0;
      open_cmd  <= '0;
      loads     <= '0;
      ar_count  <= '0;
      r_second  <= 1'b0;
    end else begin
      open_cmd <= open_cmd & ~close_cmd;
      if (pwl_valid && pwl_ready) pwl_valid <= 1'b0;
      if (load_start && loads[load_user] != 2'd3) loads[load_user] <= loads[load_user] + 2'd1;
      if (load_start) begin
        pwl_valid <= 1'b1;
        pwl_user <= load_user;
        open_cmd[load_user] <= 1'b1;
        shape_sgl[load_user] <= load_sgl;
        shape_len[load_user] <= PAIR ? {12'd0, any_beats, 5'd0} + 19'd32 :
            CHAIN ? {6'd0, any_blocks[3:0], 9'd0} + 19'h2200 :
            DIRECT ? {7'd0, any_blocks[2:0], 9'd0} + 19'd512 : {any_blocks, 9'd0} + 19'd512;
        shape_prp1[load_user] <= any_prp1;
        shape_page[load_user] <= any_page;
        shape_list[load_user] <= list_base(
            load_user, 1'b0, {any_list[39:12], CHAIN ? 9'h1FF : any_list[11:3], 3'd0}
        );
        shape_chain[load_user] <= load_sgl ? list_base(
            load_user, 1'b1, {any_chain[39:3], 3'd0}
        ) : list_base(
            load_user, 1'b1, {any_chain[39:12], 12'd0}
        );
        shape_kind[load_user] <= any_sgl_kind == 2'd3 ? SGL_BLOCK : any_sgl_kind;
        shape_count1[load_user] <= any_sgl_kind == SGL_LAST && any_count1 == 2'd0 ? 2'd1 :
            any_count1;
        shape_count2[load_user] <= any_count2 == 2'd0 ? 2'd1 : any_count2;
        shape_addr[load_user] <= any_desc_addr;
        shape_dlen[load_user] <= any_desc_len;
        shape_bucket[load_user] <= any_desc_bucket;
      end

      if (r_done) begin
        for (int i = 0; i < 3; i++) begin
          ar_id_q[i]   <= ar_id_q[i+1];
          ar_addr_q[i] <= ar_addr_q[i+1];
        end
      end
      if (rvalid) r_second <= !r_second;
      if (ar_fire) begin
        ar_id_q[ar_count-(r_done?3'd1 : 3'd0)]   <= arid;
        ar_addr_q[ar_count-(r_done?3'd1 : 3'd0)] <= araddr;
      end
      ar_count <= ar_count + (ar_fire ? 3'd1 : 3'd0) - (r_done ? 3'd1 : 3'd0);
    end
  end

  // The first command loaded a third time, so its walker tag has served two
  // whole walks, which sets the bounded depths.
  two_reuses :
  cover property (@(posedge clk) rst_n && loads[0] == 2'd3);

  // data descriptor d in use
  function automatic logic sgl_used(input logic user, input int d);
    return shape_kind[user] == SGL_BLOCK ? d == 0 :
        d < 3 ? d < 32'(shape_count1[user]) :
        shape_kind[user] == SGL_CHAIN && d - 3 < 32'(shape_count2[user]);
  endfunction

  // Host bytes first to last all lie in the buffer of the command, in one
  // page of a PRP or one data block of an SGL, up to the transfer length.
  function automatic logic bytes_in_buffer(input logic user, input logic [63:0] first,
                                           input logic [63:0] last);
    logic [19:0] length;
    logic [64:0] base;
    logic [35:0] start;
    logic [35:0] size;
    bytes_in_buffer = 1'b0;
    length = {1'b0, shape_len[user]};
    if (!shape_sgl[user]) begin
      for (int k = 0; k < 5; k++) begin
        logic [19:0] page_start;
        logic [19:0] page_end;
        page_start = k == 0 ? 20'd0 : 20'(k * 4096) - {8'd0, shape_prp1[user][11:0]};
        page_end   = 20'((k + 1) * 4096) - {8'd0, shape_prp1[user][11:0]};
        if (page_end > length) page_end = length;
        base = k == 0 ? {1'b0, shape_prp1[user]} : {1'b0, shape_page[user][k-1], 12'd0};
        if (page_start < length && {1'b0, first} >= base &&
            {1'b0, last} < base + {45'd0, page_end - page_start}) begin
          bytes_in_buffer = 1'b1;
        end
      end
    end else begin
      start = '0;
      for (int d = 0; d < 6; d++) begin
        if (sgl_used(user, d)) begin
          size = {4'd0, shape_dlen[user][d]};
          if (start + size > {16'd0, length}) size = {16'd0, length} - start;
          base = {1'b0, shape_addr[user][d]};
          if (!shape_bucket[user][d] && start < {16'd0, length} && {1'b0, first} >= base &&
              {1'b0, last} < base + {29'd0, size}) begin
            bytes_in_buffer = 1'b1;
          end
          start = start + {4'd0, shape_dlen[user][d]};
        end
      end
    end
  endfunction

  generate
    if (PAIR == 0) begin : g_model
      // -------------------------------------------------------------------
      // mover model: one request at a time, between the load and the last
      // segment

      logic asking;
      logic rsp_user;
      logic req_user;
      logic [USERS-1:0][18:0] offset;
      wire req_start = rst_n && !asking && req_go && open_cmd[req_user_in] &&
          !(pwl_valid && pwl_user == req_user_in);

      assign req_tag   = walker_tag(req_user);
      assign rsp_ready = PROMPT != 0 || any_rsp_ready;
      always_comb begin
        close_cmd = '0;
        close_cmd[rsp_user] = rsp_fire && (rsp_last || rsp_err);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          req_valid <= 1'b0;
          asking <= 1'b0;
        end else begin
          if (req_valid && req_ready) req_valid <= 1'b0;
          if (req_start) begin
            req_valid <= 1'b1;
            req_user <= req_user_in;
            req_max <= {1'b0, any_req_max} + 13'd1;
            asking <= 1'b1;
            rsp_user <= req_user_in;
          end
          if (rsp_fire) begin
            asking <= 1'b0;
            offset[rsp_user] <= offset[rsp_user] + {6'd0, rsp_len};
          end
          if (load_start) offset[load_user] <= '0;
        end
      end

      // the buffer at the answer's transfer offset
      wire [18:0] at = offset[rsp_user];
      wire [19:0] at_end = {1'b0, at} + {7'd0, rsp_len};

      // PRP: a page of the buffer, in PRP1 or a list entry
      wire [14:0] prp_first = {3'd0, shape_prp1[rsp_user][11:0]} + at[14:0];
      wire [14:0] prp_final = prp_first + {2'd0, rsp_len} - 15'd1;
      wire [2:0] prp_index = prp_first[14:12];
      wire [51:0] prp_page = prp_index == 3'd0 ? shape_prp1[rsp_user][63:12] :
          shape_page[rsp_user][prp_index[1:0]-2'd1];
      wire prp_ok = !rsp_bucket && rsp_len != 13'd0 && prp_final[14:12] == prp_index &&
          rsp_addr == {prp_page, prp_first[11:0]};

      // SGL: the descriptor in whose bytes the answer starts
      logic sgl_ok;
      always_comb begin
        logic [35:0] start;
        logic [35:0] stop;
        logic found;
        sgl_ok = 1'b0;
        found  = 1'b0;
        start  = '0;
        for (int d = 0; d < 6; d++) begin
          stop = start + {4'd0, shape_dlen[rsp_user][d]};
          if (sgl_used(rsp_user, d) && !found && {17'd0, at} < stop) begin
            found = 1'b1;
            sgl_ok = rsp_len != 13'd0 && {16'd0, at_end} <= stop &&
                rsp_bucket == shape_bucket[rsp_user][d] &&
                (rsp_bucket || rsp_addr == shape_addr[rsp_user][d] + {45'd0, at} - {28'd0, start});
          end
          if (sgl_used(rsp_user, d)) start = stop;
        end
      end

      // Every answer that is not an error lies inside the buffer at the
      // command's transfer offset: a host segment at the address that the
      // PRP or SGL gives for those bytes, a bit bucket inside a bucket
      // descriptor.
      wire in_buffer = at_end <= {1'b0, shape_len[rsp_user]} &&
          (shape_sgl[rsp_user] ? sgl_ok : prp_ok);

      segment_in_buffer :
      assert property (@(posedge clk) !(rst_n && rsp_valid && !rsp_err) || in_buffer);

      if (INDUCT != 0) begin : g_induct
        `include "nd_defs.vh"
        `include "nd_ptrwalk_defs.vh"
        localparam int LOAD_BITS = TAG_W + DPTR_W + 1 + LEN_W + 1;
        localparam logic [1:0] PORT_IDLE = 2'd0;
        localparam logic [1:0] PORT_FLIGHT = 2'd2;

        // ---- RTL state: strengthening invariants of the induction ----
        // These name the walk state RAM entry of tag 2, the stage registers
        // of the walk pipeline, the load slices, both segment ports, the busy
        // bits and the read ID table, and the idle state of the list
        // prefetch and the first-line pick. They must follow any change to
        // those units.
        wire [WS_W-1:0] walk = u_ptrwalk.u_pipe.u_state.g_flops.mem[2];
        wire [3:0] stage_valid = {
          u_ptrwalk.u_pipe.valid_w4,
          u_ptrwalk.u_pipe.valid_w3,
          u_ptrwalk.u_pipe.valid_w2,
          u_ptrwalk.u_pipe.valid_w1
        };
        wire [3:0][2:0] stage_tag = {
          u_ptrwalk.u_pipe.tag_w4,
          u_ptrwalk.u_pipe.tag_w3,
          u_ptrwalk.u_pipe.tag_w2,
          u_ptrwalk.u_pipe.tag_w1
        };
        wire [3:0][OP_W-1:0] stage_type = {
          u_ptrwalk.u_pipe.type_w4,
          u_ptrwalk.u_pipe.type_w3,
          u_ptrwalk.u_pipe.type_w2,
          u_ptrwalk.u_pipe.type_w1
        };
        wire [3:0] stage_port = {
          u_ptrwalk.u_pipe.port_w4,
          u_ptrwalk.u_pipe.port_w3,
          u_ptrwalk.u_pipe.port_w2,
          u_ptrwalk.u_pipe.port_w1
        };
        wire skid_main = u_ptrwalk.u_tags_load.main_valid_q;
        wire skid_spare = u_ptrwalk.u_tags_load.spare_valid_q;
        wire [LOAD_BITS-1:0] skid_data = u_ptrwalk.u_tags_load.main_data_q;
        wire regs_quiet = !u_ptrwalk.u_regs_load.main_valid_q && !u_ptrwalk.u_regs_load.spare_valid_q;
        wire [1:0] port_state = u_ptrwalk.u_wdma_port.state_q;
        wire [2:0] port_tag = u_ptrwalk.u_wdma_port.tag_q;
        wire [12:0] port_max = u_ptrwalk.u_wdma_port.max_q;
        wire port_rsp = u_ptrwalk.u_wdma_port.rsp_valid_q;
        wire other_idle = u_ptrwalk.u_rdma_port.state_q == PORT_IDLE &&
            !u_ptrwalk.u_rdma_port.rsp_valid_q;
        wire busy_none = u_ptrwalk.u_pipe.busy_q == '0;
        wire fetch_quiet = u_ptrwalk.u_fetch.used_q == '0 && u_ptrwalk.u_fetch.done_q == '0 &&
            u_ptrwalk.u_fetch.queued_q == '0 && !u_ptrwalk.u_fetch.ar_valid_q &&
            !u_ptrwalk.u_fetch.ahead_held_q;
        wire ahead_quiet = u_ptrwalk.u_ahead.q_count_q == '0 && !u_ptrwalk.u_ahead.q_read_q &&
            !u_ptrwalk.u_ahead.cand_valid_q && !u_ptrwalk.u_ahead.start_valid_q &&
            u_ptrwalk.u_ahead.live_q == '0 && u_ptrwalk.u_ahead.ent_att_q == '0 &&
            !u_ptrwalk.u_ahead.copy_busy_q && !u_ptrwalk.u_ahead.copy_rd_q;
        wire first_quiet = u_ptrwalk.u_first.pend_q == '0 && !u_ptrwalk.u_first.pend_any_q &&
            !u_ptrwalk.u_first.take_q && !u_ptrwalk.u_first.head_valid_q;
        wire refill_quiet = u_ptrwalk.u_refill.pending_q == '0 && !u_ptrwalk.u_refill.any_q &&
            !u_ptrwalk.u_refill.write_set_q && !u_ptrwalk.u_refill.cand_valid_q &&
            u_ptrwalk.u_refill.flight_q == '0;
        // ---- end of RTL state ----

        // operations in the walk pipeline
        logic [2:0] stage_load;
        logic [2:0] stage_seg;
        logic stage_other;
        always_comb begin
          stage_load  = '0;
          stage_seg   = '0;
          stage_other = 1'b0;
          for (int s = 0; s < 4; s++) begin
            if (stage_valid[s]) begin
              if (stage_type[s] == OP_LOAD) stage_load = stage_load + 3'd1;
              else if (stage_type[s] == OP_SEG && stage_port[s] == PORT_WDMA)
                stage_seg = stage_seg + 3'd1;
              else stage_other = 1'b1;
              if (stage_tag[s] != 3'd2) stage_other = 1'b1;
            end
          end
        end
        wire one_stage = $countones(stage_valid) <= 1;
        wire [LOAD_BITS-1:0] load_word = {3'd2, prp_dptr(1'b0), 1'b0, shape_len[0], 1'b0};
        wire load_waits = pwl_valid || skid_main || stage_load != 3'd0;
        wire loaded = open_cmd[0] && !load_waits;

        // the buffer of the command
        wire [18:0] length = shape_len[0];
        wire [63:0] prp1 = shape_prp1[0];
        wire two_pages = prp_pages[0] == 3'd2;
        wire [12:0] first = 13'h1000 - {1'b0, prp1[11:0]};

        // where the walk stands, counting the answer waiting in the port
        wire [18:0] pending = port_rsp && !rsp_err ? {6'd0, rsp_len} : 19'd0;
        wire [19:0] position = {1'b0, offset[0]} + {1'b0, pending};
        wire [19:0] beyond = position - {7'd0, first};
        wire in_prp1 = position < {7'd0, first};

        wire [FST_W-1:0] fetch_state = walk[WS_FSTATE_LSB+:FST_W];
        wire cur_valid = walk[WS_CUR_VALID];
        wire [63:0] cur_addr = walk[WS_CUR_ADDR_LSB+:ADDR_W];
        wire [31:0] cur_left = walk[WS_CUR_LEFT_LSB+:SGL_LEN_W];
        wire slots_empty = walk[WS_SLOTS_LSB+SL_STATE_LSB+:SLS_W] == SLS_EMPTY &&
            walk[WS_SLOTS_LSB+SL_W+SL_STATE_LSB+:SLS_W] == SLS_EMPTY;
        wire prp1_bad = prp1[1:0] != 2'd0;

        // the source the next segment starts from
        wire cur_ok = in_prp1 ? cur_valid && cur_addr == prp1 + {44'd0, position} &&
            cur_left == {19'd0, first} - {12'd0, position} :
            beyond[11:0] != 12'd0 ? cur_valid && cur_left == 32'h1000 - {20'd0, beyond[11:0]} &&
            cur_addr == {shape_page[0][0], beyond[11:0]} : !cur_valid;
        wire second_ok = position <= {7'd0, first} ?
            fetch_state == FST_DIRECT && walk[WS_FA_LSB+:ADDR_W] == {shape_page[0][0], 12'd0} :
            fetch_state == FST_DONE;

        wire walk_ok = walk[WS_FAIL] ? prp1_bad : offset[0] < length && !walk[WS_SGL] &&
            !walk[WS_WANT] && !walk[WS_HOLD] && !walk[WS_CUR_BUCKET] && slots_empty &&
            position <= {1'b0, length} && walk[WS_REM_LSB+:LEN_W] == length - position[18:0] &&
            (position == {1'b0, length} || cur_ok) &&
            (two_pages ? second_ok : fetch_state == FST_DONE);

        inv_harness :
        assert property (@(posedge clk) !rst_n || !open_cmd[1] && (!pwl_valid || !pwl_user) &&
                         (!asking || !req_user && !rsp_user) && (!asking || open_cmd[0]) &&
                         (loads[0] != 2'd0 || !open_cmd[0]) &&
                         (loads[0] == 2'd0 || !shape_sgl[0] && shape_len[0][8:0] == 9'd0 &&
                          shape_len[0] != 19'd0 && shape_len[0] <= 19'h1000) &&
                         (!pwl_valid || open_cmd[0] && !asking) && ar_count == 3'd0);
        inv_quiet :
        assert property (@(posedge clk) !rst_n || fetch_quiet && ahead_quiet && first_quiet &&
                         refill_quiet && regs_quiet && other_idle && busy_none && !skid_spare && !stage_other &&
                         one_stage);
        inv_load :
        assert property (@(posedge clk) !rst_n ||
                         {2'd0, pwl_valid} + {2'd0, skid_main} + stage_load <= 3'd1 &&
                         (!load_waits || open_cmd[0] && offset[0] == 19'd0 &&
                          stage_seg == 3'd0 && port_state != PORT_FLIGHT) &&
                         (!skid_main || stage_valid == 4'd0 && skid_data == load_word));
        inv_port :
        assert property (@(posedge clk) !rst_n ||
                         (asking || port_state == PORT_IDLE && !port_rsp && !req_valid) &&
                         (!req_valid || port_state == PORT_IDLE && !port_rsp) &&
                         (!asking || req_valid || port_state != PORT_IDLE || port_rsp) &&
                         (!port_rsp || port_state == PORT_IDLE) &&
                         (port_state == PORT_IDLE || port_tag == 3'd2 && port_max != 13'd0) &&
                         (!req_valid || req_max != 13'd0) &&
                         stage_seg == (port_state == PORT_FLIGHT ? 3'd1 : 3'd0));
        inv_walk :
        assert property (@(posedge clk) !rst_n || !loaded || walk_ok &&
                         (!port_rsp || rsp_err || rsp_last == (position == {1'b0, length})));
      end

      // shapes reached
      wire host_answer = rst_n && rsp_fire && !rsp_err && !rsp_bucket;
      cover_prp_second :
      cover property (@(posedge clk) host_answer && !shape_sgl[rsp_user] &&
                      prp_pages[rsp_user] == 3'd2 && prp_index == 3'd1);
      cover_prp_list :
      cover property (@(posedge clk) host_answer && !shape_sgl[rsp_user] &&
                      !prp_chain[rsp_user] && prp_index != 3'd0 && prp_pages[rsp_user] > 3'd2);
      cover_prp_chain :
      cover property (@(posedge clk) host_answer && !shape_sgl[rsp_user] && prp_chain[rsp_user] &&
                      prp_index != 3'd0);
      cover_prp_behind_chain :
      cover property (@(posedge clk) host_answer && !shape_sgl[rsp_user] && prp_chain[rsp_user] &&
                      {7'd0, prp_index} >= prp_slots[rsp_user]);
      cover_sgl_list :
      cover property (@(posedge clk) host_answer && shape_sgl[rsp_user] &&
                      shape_kind[rsp_user] == SGL_LAST);
      cover_sgl_chain :
      cover property (@(posedge clk) host_answer && shape_sgl[rsp_user] &&
                      shape_kind[rsp_user] == SGL_CHAIN && rsp_last);

    end else begin : g_pair
      // -------------------------------------------------------------------
      // nd_wdma with the back end and host memory

      localparam int OUT_MAX = 4;

      logic d2h_tvalid;
      logic d2h_tready;
      logic awvalid;
      logic awready;
      logic [63:0] awaddr;
      logic wvalid;
      logic wready;
      logic [255:0] wdata;
      logic [31:0] wstrb;
      logic wlast;
      logic bvalid;
      logic fin_valid;
      logic [TAG_W-1:0] fin_tag;

      // back end: one packet at a time, of a command whose load was taken,
      // every byte naming the command
      logic [USERS-1:0] sent;
      logic pkt_active;
      logic pkt_user;
      logic [1:0] pkt_left;
      wire pkt_start = rst_n && !pkt_active && req_go && open_cmd[req_user_in] &&
          !sent[req_user_in] && !(pwl_valid && pwl_user == req_user_in);
      assign d2h_tvalid = pkt_active && (PROMPT != 0 || any_beat);
      wire beat_fire = d2h_tvalid && d2h_tready;

      nd_wdma #(
          .NUM_IOQ (NUM_IOQ),
          .NUM_TAGS(NUM_TAGS),
          .NUM_RD  (NUM_RD)
      ) u_wdma (
          .clk                (clk),
          .rst_n              (rst_n),
          .ctl_clear          (1'b0),
          .d2h_tvalid         (d2h_tvalid),
          .d2h_tready         (d2h_tready),
          .d2h_tdata          ({32{7'h58, pkt_user}}),
          .d2h_tlast          (pkt_left == 2'd0),
          .d2h_tid            ({7'd0, walker_tag(pkt_user)}),
          .regs_fws_tvalid    (1'b0),
          .regs_fws_tready    (),
          .regs_fws_tdata     ('0),
          .regs_fws_tlast     (1'b0),
          .regs_fws_tid       ('0),
          .tags_abort_vec     ('0),
          .ctl_func_stop      ('0),
          .wdma_seg_req_valid (req_valid),
          .wdma_seg_req_ready (req_ready),
          .wdma_seg_req_tag   (req_tag),
          .wdma_seg_req_max   (req_max),
          .wdma_seg_rsp_valid (rsp_valid),
          .wdma_seg_rsp_ready (rsp_ready),
          .wdma_seg_rsp_addr  (rsp_addr),
          .wdma_seg_rsp_len   (rsp_len),
          .wdma_seg_rsp_last  (rsp_last),
          .wdma_seg_rsp_bucket(rsp_bucket),
          .wdma_seg_rsp_err   (rsp_err),
          .wdma_seg_rsp_sc    ('0),
          .wdma_seg_rsp_func  (6'd0),
          .wdma_awvalid       (awvalid),
          .wdma_awready       (awready),
          .wdma_awaddr        (awaddr),
          .wdma_awlen         (),
          .wdma_awuser        (),
          .wdma_wvalid        (wvalid),
          .wdma_wready        (wready),
          .wdma_wdata         (wdata),
          .wdma_wstrb         (wstrb),
          .wdma_wlast         (wlast),
          .wdma_bvalid        (bvalid),
          .wdma_bresp         (2'b00),
          .wdma_fin_valid     (fin_valid),
          .wdma_fin_tag       (fin_tag),
          .wdma_fin_fw        (),
          .wdma_fin_err       (),
          .wdma_fin_sc        (),
          .wdma_idle          ()
      );

      always_comb begin
        close_cmd = '0;
        close_cmd[fin_tag==walker_tag(1'b1)] = fin_valid;
      end

      // host memory: W behind its AW, B in order after the last W beat
      logic [OUT_MAX-1:0][63:0] aw_addr_q;
      logic [2:0] b_count;
      logic [2:0] w_owed;
      logic [7:0] w_beat;
      assign awready = b_count != 3'(OUT_MAX) && (PROMPT != 0 || any_awready);
      wire aw_fire = awvalid && awready;
      assign wready = PROMPT != 0 || any_wready;
      wire w_fire = wvalid && wready;
      assign bvalid = b_count != 3'd0 && w_owed < b_count && (PROMPT != 0 || any_bvalid);
      wire [2:0] w_index = b_count - w_owed;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pkt_active <= 1'b0;
          sent <= '0;
          b_count <= '0;
          w_owed <= '0;
          w_beat <= '0;
        end else begin
          sent <= sent & ~close_cmd;
          if (pkt_start) begin
            pkt_active <= 1'b1;
            pkt_user <= req_user_in;
            pkt_left <= shape_len[req_user_in][6:5] - 2'd1;
            sent[req_user_in] <= 1'b1;
          end
          if (beat_fire) begin
            pkt_left <= pkt_left - 2'd1;
            if (pkt_left == 2'd0) pkt_active <= 1'b0;
          end

          if (bvalid) begin
            for (int i = 0; i < OUT_MAX - 1; i++) aw_addr_q[i] <= aw_addr_q[i+1];
          end
          if (aw_fire) aw_addr_q[b_count-(bvalid?3'd1 : 3'd0)] <= awaddr;
          b_count <= b_count + (aw_fire ? 3'd1 : 3'd0) - (bvalid ? 3'd1 : 3'd0);
          w_owed  <= w_owed + (aw_fire ? 3'd1 : 3'd0) - (w_fire && wlast ? 3'd1 : 3'd0);
          if (w_fire) w_beat <= wlast ? 8'd0 : w_beat + 8'd1;
        end
      end

      // the bytes of a W beat, from its lowest to its highest strobe
      logic [4:0] lane_first;
      logic [4:0] lane_last;
      always_comb begin
        lane_first = '0;
        lane_last  = '0;
        for (int i = 31; i >= 0; i--) if (wstrb[i]) lane_first = 5'(i);
        for (int i = 0; i < 32; i++) if (wstrb[i]) lane_last = 5'(i);
      end
      wire [63:0] burst_addr = w_owed != 3'd0 ? aw_addr_q[w_index] : awaddr;
      wire [63:0] beat_addr = {burst_addr[63:5], 5'd0} + {51'd0, w_beat, 5'd0};
      wire write_user = wdata[8*lane_first];
      wire write_ok = (w_owed != 3'd0 || aw_fire) && bytes_in_buffer(
          write_user, beat_addr + {59'd0, lane_first}, beat_addr + {59'd0, lane_last}
      );

      // Every strobed byte of a host write lies inside the buffer that the
      // PRP or SGL of its command describes.
      write_in_buffer :
      assert property (@(posedge clk) !(rst_n && w_fire && wstrb != 32'd0) || write_ok);

      // shapes reached
      cover_write :
      cover property (@(posedge clk) rst_n && w_fire && wstrb != 32'd0);
      cover_prp_two_pages :
      cover property (@(posedge clk) rst_n && w_fire && wstrb != 32'd0 && !shape_sgl[write_user] &&
                      prp_pages[write_user] == 3'd2 && wlast);
      cover_sgl_chain :
      cover property (@(posedge clk) rst_n && w_fire && wstrb != 32'd0 && shape_sgl[write_user] &&
                      shape_kind[write_user] == SGL_CHAIN && wlast);
    end
  endgenerate

endmodule
