// nd_axi_rd_mux and nd_axi_wr_mux between three source models and a host
// model, with random back-pressure and interleaved R beats

module tb;

  parameter int CYCLES = 20000;
  parameter int HOST_READY_PCT = 60;
  parameter int SOURCE_VALID_PCT = 50;
  // chance per cycle that a waiting source 1 address is withdrawn, as the
  // walker does when the walk behind it ends
  parameter int WITHDRAW_PCT = 3;

  localparam logic [7:0] WID[3] = '{8'h01, 8'h02, 8'h03};
  localparam int MAX_READS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a reset edge before the first clock, also where flops start at 0 or 1
  initial #0.25 rst_n = 1'b0;

  // read side
  logic [2:0] s_arvalid;
  logic [2:0] s_arready;
  logic [7:0] s_arid[3];
  logic [63:0] s_araddr[3];
  logic [7:0] s_arlen[3];
  logic [5:0] s_aruser[3];
  logic [5:0] ar_user_q[3][$];
  logic [9:0] s1_artag;
  logic list_next_valid;
  logic [9:0] list_next_tag;
  logic [2:0] s_rvalid;
  logic [7:0] s_rid;
  logic [255:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic m_arvalid;
  logic m_arready;
  logic [7:0] m_arid;
  logic [63:0] m_araddr;
  logic [7:0] m_arlen;
  logic [5:0] m_aruser;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_rvalid;
  logic m_rready;
  logic [7:0] m_rid;
  logic [255:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;

  // write side
  logic [2:0] s_awvalid;
  logic [2:0] s_awready;
  logic [63:0] s_awaddr[3];
  logic [7:0] s_awlen[3];
  logic [5:0] s_awuser[3];
  logic [5:0] aw_user_q[3][$];
  logic [2:0] s_wvalid;
  logic [2:0] s_wready;
  logic [255:0] s_wdata[3];
  logic [31:0] s_wstrb[3];
  logic [2:0] s_wlast;
  logic [2:0] s_bvalid;
  logic [1:0] s_bresp[3];
  logic m_awvalid;
  logic m_awready;
  logic [7:0] m_awid;
  logic [63:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [5:0] m_awuser;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_wvalid;
  logic m_wready;
  logic [255:0] m_wdata;
  logic [31:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [7:0] m_bid;
  logic [1:0] m_bresp;
  // slack hints of the MSI-X and CQE sources
  logic [2:0] s0_slack;
  logic s1_due;
  logic s1_late;

  int errors = 0;
  bit stop_issue = 0;

  always #1 clk = ~clk;

  nd_axi_rd_mux u_rd_mux (
      .clk            (clk),
      .rst_n          (rst_n),
      .s0_arvalid     (s_arvalid[0]),
      .s0_arready     (s_arready[0]),
      .s0_arid        (s_arid[0]),
      .s0_araddr      (s_araddr[0]),
      .s0_arlen       (s_arlen[0]),
      .s0_aruser      (s_aruser[0]),
      .s1_arvalid     (s_arvalid[1]),
      .s1_arready     (s_arready[1]),
      .s1_arid        (s_arid[1]),
      .s1_araddr      (s_araddr[1]),
      .s1_arlen       (s_arlen[1]),
      .s1_aruser      (s_aruser[1]),
      .s1_artag       (s1_artag),
      .s2_arvalid     (s_arvalid[2]),
      .s2_arready     (s_arready[2]),
      .s2_arid        (s_arid[2]),
      .s2_araddr      (s_araddr[2]),
      .s2_arlen       (s_arlen[2]),
      .s2_aruser      (s_aruser[2]),
      .s0_rvalid      (s_rvalid[0]),
      .s1_rvalid      (s_rvalid[1]),
      .s2_rvalid      (s_rvalid[2]),
      .s_rid          (s_rid),
      .s_rdata        (s_rdata),
      .s_rresp        (s_rresp),
      .s_rlast        (s_rlast),
      .m_arvalid      (m_arvalid),
      .m_arready      (m_arready),
      .m_arid         (m_arid),
      .m_araddr       (m_araddr),
      .m_arlen        (m_arlen),
      .m_aruser       (m_aruser),
      .m_arsize       (m_arsize),
      .m_arburst      (m_arburst),
      .m_rvalid       (m_rvalid),
      .m_rready       (m_rready),
      .m_rid          (m_rid),
      .m_rdata        (m_rdata),
      .m_rresp        (m_rresp),
      .m_rlast        (m_rlast),
      .list_next_valid(list_next_valid),
      .list_next_tag  (list_next_tag)
  );

  nd_axi_wr_mux #(
      .S0_ID(WID[0]),
      .S1_ID(WID[1]),
      .S2_ID(WID[2])
  ) u_wr_mux (
      .clk       (clk),
      .rst_n     (rst_n),
      .s0_awvalid(s_awvalid[0]),
      .s0_awready(s_awready[0]),
      .s0_awaddr (s_awaddr[0]),
      .s0_awlen  (s_awlen[0]),
      .s0_awuser (s_awuser[0]),
      .s0_awslack(s0_slack),
      .s0_wvalid (s_wvalid[0]),
      .s0_wready (s_wready[0]),
      .s0_wdata  (s_wdata[0]),
      .s0_wstrb  (s_wstrb[0]),
      .s0_wlast  (s_wlast[0]),
      .s0_bvalid (s_bvalid[0]),
      .s0_bresp  (s_bresp[0]),
      .s1_awvalid(s_awvalid[1]),
      .s1_awready(s_awready[1]),
      .s1_awaddr (s_awaddr[1]),
      .s1_awlen  (s_awlen[1]),
      .s1_awuser (s_awuser[1]),
      .s1_awdue  (s1_due),
      .s1_awlate (s1_late),
      .s1_wvalid (s_wvalid[1]),
      .s1_wready (s_wready[1]),
      .s1_wdata  (s_wdata[1]),
      .s1_wstrb  (s_wstrb[1]),
      .s1_wlast  (s_wlast[1]),
      .s1_bvalid (s_bvalid[1]),
      .s1_bresp  (s_bresp[1]),
      .s2_awvalid(s_awvalid[2]),
      .s2_awready(s_awready[2]),
      .s2_awaddr (s_awaddr[2]),
      .s2_awlen  (s_awlen[2]),
      .s2_awuser (s_awuser[2]),
      .s2_wvalid (s_wvalid[2]),
      .s2_wready (s_wready[2]),
      .s2_wdata  (s_wdata[2]),
      .s2_wstrb  (s_wstrb[2]),
      .s2_wlast  (s_wlast[2]),
      .s2_bvalid (s_bvalid[2]),
      .s2_bresp  (s_bresp[2]),
      .m_awvalid (m_awvalid),
      .m_awready (m_awready),
      .m_awid    (m_awid),
      .m_awaddr  (m_awaddr),
      .m_awlen   (m_awlen),
      .m_awuser  (m_awuser),
      .m_awsize  (m_awsize),
      .m_awburst (m_awburst),
      .m_wvalid  (m_wvalid),
      .m_wready  (m_wready),
      .m_wdata   (m_wdata),
      .m_wstrb   (m_wstrb),
      .m_wlast   (m_wlast),
      .m_bvalid  (m_bvalid),
      .m_bready  (m_bready),
      .m_bid     (m_bid),
      .m_bresp   (m_bresp)
  );

  task automatic fail(string text);
    $error("%s", text);
    errors++;
  endtask

  // beat contents the host returns for a read
  function automatic logic [255:0] read_beat(logic [7:0] id, logic [63:0] addr, int beat);
    return {id, addr, 32'(beat), 152'(addr * 7 + 64'(beat))};
  endfunction

  // beat contents a source writes: source, burst number, beat
  function automatic logic [255:0] write_beat(int src, int burst, int beat);
    return {8'(src), 32'(burst), 32'(beat), 184'(burst * 131 + beat)};
  endfunction

  // ---------------------------------------------------------------------
  // read sources: up to MAX_READS bursts each, one ID per burst

  typedef struct {
    logic [7:0] id;
    logic [63:0] addr;
    int len;
    int beats_seen;
  } read_t;

  read_t reads_out[3][$];
  int reads_issued[3];
  int s1_withdrawn;
  int s1_held_busy;
  int s1_straight;
  logic [2:0] s_arready_q;
  int reads_done[3];
  int read_beats[3];
  bit [63:0] slot_busy[3];

  for (genvar src = 0; src < 3; src++) begin : g_read_src
    initial begin
      s_arvalid[src] = 1'b0;
      s_arid[src] = '0;
      s_araddr[src] = '0;
      s_arlen[src] = '0;
      s_aruser[src] = '0;
      if (src == 1) s1_artag = '0;
      @(posedge rst_n);
      forever begin
        @(negedge clk);
        if (s_arvalid[src] && s_arready_q[src]) begin
          s_arvalid[src] = 1'b0;
        end else if (src == 1 && s_arvalid[src] && $urandom_range(99) < WITHDRAW_PCT) begin
          s_arvalid[src] = 1'b0;
          s1_withdrawn++;
        end
        if (!s_arvalid[src] && !stop_issue && reads_out[src].size() < MAX_READS && $urandom_range(
                99
            ) < SOURCE_VALID_PCT) begin
          int slot;
          do slot = $urandom_range(63); while (slot_busy[src][slot]);
          s_arid[src]   = {2'(src), 6'(slot)};
          s_araddr[src] = {$urandom(), $urandom()} & ~64'h1F;
          s_arlen[src]  = 8'($urandom_range(15));
          s_aruser[src] = 6'($urandom);
          // tag from the address, so the random draws are those of the other sources
          if (src == 1) s1_artag = s_araddr[src][14:5];
          s_arvalid[src] = 1'b1;
        end
      end
    end
  end

  // Source 1 goes only straight into the output register of the slice:
  // with the slice empty, or holding one address that the host takes now.
  int ar_slice_count;
  int s1_taken_id;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_slice_count = 0;
      s1_taken_id = -1;
    end else begin
      automatic bit s1_free = (ar_slice_count == 0) || (ar_slice_count == 1 && m_arready);
      if (s1_taken_id >= 0 && !(m_arvalid && m_arid == 8'(s1_taken_id)))
        fail(
            $sformatf(
            "source 1 AR of RID %h not on the host port a cycle after it was taken", 8'(s1_taken_id)
            ));
      s1_taken_id = -1;
      if (s_arvalid[1] && !s_arvalid[0]) begin
        if (s_arready[1] !== s1_free)
          fail($sformatf(
               "source 1 AR ready %b with %0d addresses in the slice, host ready %b",
               s_arready[1],
               ar_slice_count,
               m_arready
               ));
        if (!s1_free) s1_held_busy++;
      end
      if (s_arvalid[1] && s_arready[1]) begin
        s1_taken_id = s_arid[1];
        s1_straight++;
      end
      ar_slice_count += $countones(s_arvalid & s_arready) - int'(m_arvalid && m_arready);
    end
  end

  always @(posedge clk) begin
    s_arready_q <= s_arvalid & s_arready;
    for (int src = 0; src < 3; src++) begin
      if (s_arvalid[src] && s_arready[src]) begin
        reads_out[src].push_back('{s_arid[src], s_araddr[src], int'(s_arlen[src]), 0});
        slot_busy[src][s_arid[src][5:0]] = 1'b1;
        reads_issued[src]++;
      end
      if (s_rvalid[src]) begin
        automatic int found = -1;
        if (s_rid[7:6] != src) fail($sformatf("source %0d got a beat of RID %h", src, s_rid));
        for (int pos = 0; pos < reads_out[src].size(); pos++)
        if (reads_out[src][pos].id == s_rid) found = pos;
        if (found < 0) begin
          fail($sformatf("source %0d got a beat of RID %h with no read outstanding", src, s_rid));
        end else begin
          automatic read_t rd = reads_out[src][found];
          if (s_rdata !== read_beat(rd.id, rd.addr, rd.beats_seen))
            fail($sformatf("source %0d RID %h beat %0d data wrong", src, s_rid, rd.beats_seen));
          if (s_rlast !== (rd.beats_seen == rd.len))
            fail($sformatf(
                 "source %0d RID %h RLAST on beat %0d of %0d", src, s_rid, rd.beats_seen, rd.len + 1
                 ));
          read_beats[src]++;
          if (rd.beats_seen == rd.len) begin
            reads_out[src].delete(found);
            slot_busy[src][s_rid[5:0]] = 1'b0;
            reads_done[src]++;
          end else begin
            reads_out[src][found].beats_seen++;
          end
        end
      end
    end
  end

  // The list read outputs give the next state of a register that holds the
  // tag of a source 1 read for exactly the cycles it sits on the host port. A
  // copy loaded from them is checked against the host port.
  logic [9:0] s1_tag_of[int];
  logic list_copy_valid;
  logic [9:0] list_copy_tag;
  int list_checks = 0;
  int list_waits = 0;

  // ---------------------------------------------------------------------
  // host read side: random AR back-pressure, beats of random bursts

  read_t host_reads[$];
  int interleaves = 0;
  int last_beat_id = -1;

  initial begin
    m_arready = 1'b0;
    m_rvalid = 1'b0;
    m_rid = '0;
    m_rdata = '0;
    m_rresp = '0;
    m_rlast = 1'b0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      m_arready = ($urandom_range(99) < HOST_READY_PCT);
      m_rvalid  = 1'b0;
      if (host_reads.size() != 0 && $urandom_range(99) < 80) begin
        automatic int pick = $urandom_range(host_reads.size() - 1);
        automatic read_t rd = host_reads[pick];
        m_rvalid = 1'b1;
        m_rid = rd.id;
        m_rdata = read_beat(rd.id, rd.addr, rd.beats_seen);
        m_rresp = 2'b00;
        m_rlast = (rd.beats_seen == rd.len);
        if (last_beat_id >= 0 && last_beat_id != rd.id && host_reads.size() > 1) interleaves++;
        last_beat_id = rd.id;
        if (rd.beats_seen == rd.len) host_reads.delete(pick);
        else host_reads[pick].beats_seen++;
      end
    end
  end

  // The user bits of each source are queued in the block that checks them,
  // ahead of the check, because a read can pass straight through in the cycle
  // its source hands it over.
  always @(posedge clk) begin
    for (int src = 0; src < 3; src++)
    if (s_arvalid[src] && s_arready[src]) ar_user_q[src].push_back(s_aruser[src]);
    if (m_arvalid && m_arready) begin
      host_reads.push_back('{m_arid, m_araddr, int'(m_arlen), 0});
      if (m_arid[7:6] < 3) begin
        if (ar_user_q[m_arid[7:6]].size() == 0 || ar_user_q[m_arid[7:6]][0] !== m_aruser)
          fail($sformatf("AR of RID %h carries user %h, not its source's", m_arid, m_aruser));
        if (ar_user_q[m_arid[7:6]].size() != 0) void'(ar_user_q[m_arid[7:6]].pop_front());
      end
      if (m_arsize !== 3'd5 || m_arburst !== 2'b01) fail("AR size or burst type wrong");
    end
    if (rst_n && m_rvalid && !m_rready) fail("RREADY low");
  end

  // ---------------------------------------------------------------------
  // write sources: AW with the burst ready, W beats in their own AW order

  int writes_issued[3];
  int writes_done[3];
  int w_bursts_sent[3];
  int w_beat[3];
  int w_len[3][$];
  logic [2:0] s_awready_q;
  logic [2:0] s_wready_q;

  for (genvar src = 0; src < 3; src++) begin : g_write_src
    initial begin
      s_awvalid[src] = 1'b0;
      if (src == 0) s0_slack = '0;
      if (src == 1) begin
        s1_due  = 1'b0;
        s1_late = 1'b0;
      end
      s_awaddr[src] = '0;
      s_awlen[src]  = '0;
      s_awuser[src] = '0;
      @(posedge rst_n);
      forever begin
        @(negedge clk);
        if (s_awvalid[src] && s_awready_q[src]) s_awvalid[src] = 1'b0;
        if (s_awvalid[src]) begin
          // an address that waited loses a cycle of its slack
          if (src == 0 && s0_slack != 0) s0_slack = s0_slack - 1'b1;
          if (src == 1 && s1_due) s1_late = 1'b1;
        end else if (!stop_issue && $urandom_range(99) < SOURCE_VALID_PCT / 2) begin
          s_awaddr[src]  = {$urandom(), $urandom()} & ~64'h1F;
          s_awlen[src]   = (src == 2) ? 8'($urandom_range(15)) : 8'd0;
          s_awuser[src]  = 6'($urandom);
          s_awvalid[src] = 1'b1;
          if (src == 0) s0_slack = 3'($urandom_range(7));
          if (src == 1) begin
            s1_due  = $urandom_range(1);
            s1_late = s1_due && $urandom_range(2) == 0;
          end
        end
      end
    end

    initial begin
      s_wvalid[src] = 1'b0;
      s_wdata[src]  = '0;
      s_wstrb[src]  = '0;
      s_wlast[src]  = 1'b0;
      @(posedge rst_n);
      forever begin
        @(negedge clk);
        if (s_wvalid[src] && s_wready_q[src]) s_wvalid[src] = 1'b0;
        if (!s_wvalid[src] && w_len[src].size() != 0 && $urandom_range(99) < 80) begin
          s_wdata[src]  = write_beat(src, w_bursts_sent[src], w_beat[src]);
          s_wstrb[src]  = $urandom();
          s_wlast[src]  = (w_beat[src] == w_len[src][0]);
          s_wvalid[src] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    s_awready_q <= s_awvalid & s_awready;
    s_wready_q  <= s_wvalid & s_wready;
    for (int src = 0; src < 3; src++) begin
      if (s_awvalid[src] && s_awready[src]) begin
        w_len[src].push_back(int'(s_awlen[src]));
        writes_issued[src]++;
      end
      if (s_wvalid[src] && s_wready[src]) begin
        if (s_wlast[src]) begin
          void'(w_len[src].pop_front());
          w_bursts_sent[src]++;
          w_beat[src] = 0;
        end else begin
          w_beat[src]++;
        end
      end
      if (s_bvalid[src]) begin
        writes_done[src]++;
        if (writes_done[src] > writes_issued[src]) fail($sformatf("source %0d got a spare B", src));
      end
    end
  end

  // A single-beat source below its share of the order queue gets AW at once
  // when the address slice has room, whatever W still owes to earlier bursts.
  // Between source 0 (MSI-X) and source 1 (CQE) the address with fewer cycles
  // to spare goes, source 0 on a tie: source 0 gives its slack, and source 1
  // has one cycle while due and none once late, else more than source 0 can
  // have. Source 0 counts its slack down while it waits, and a due source 1
  // address turns late. Source 0 enters only an output register that is empty
  // or being taken, so its address is on the host port the next cycle.
  localparam int SHARE[2] = '{16, 8};
  int ahead[3];
  logic aw_slice_free;
  logic s1_first;
  int late_grants = 0;
  int due_grants = 0;
  int tie_grants = 0;

  assign s1_first = s_awvalid[1] && ahead[1] < SHARE[1] &&
      ((s1_late && s0_slack >= 1) || (s1_due && s0_slack >= 2));
  int ahead_checks = 0;
  int behind_bursts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_slice_free <= 1'b1;
      for (int src = 0; src < 3; src++) ahead[src] <= 0;
    end else begin
      for (int src = 0; src < 2; src++) begin
        if (s_awvalid[src] && (src == 0 ? !s1_first : (!s_awvalid[0] || s1_first)) &&
            ahead[src] < SHARE[src] && aw_slice_free && (src == 1 || !m_awvalid || m_awready)) begin
          ahead_checks++;
          if (ahead[2] != 0) behind_bursts++;
          if (!s_awready[src])
            fail($sformatf("source %0d AW held with %0d bursts of source 2 ahead", src, ahead[2]));
        end
      end
      if (s_awvalid[0] && s_awready[0] && m_awvalid && !m_awready)
        fail("source 0 AW taken behind a stalled host address");
      for (int src = 0; src < 3; src++)
      ahead[src] <= ahead[src] + int'(s_awvalid[src] && s_awready[src]) -
            int'(s_wvalid[src] && s_wready[src] && s_wlast[src]);
      if (s_awvalid[0] && s_awvalid[1] && s_awready[1]) begin
        if (s0_slack == 0) fail("source 1 AW went ahead of a source 0 address with no slack");
        else if (s1_late) late_grants++;
        else if (s1_due && s0_slack >= 2) due_grants++;
        else
          fail($sformatf("source 1 AW went ahead of source 0 with %0d cycles to spare", s0_slack));
      end
      if (s_awvalid[0] && s_awvalid[1] && s_awready[0] && s1_due && !s1_late && s0_slack == 1)
        tie_grants++;
      aw_slice_free <= !m_awvalid || m_awready;
    end
  end

  // ---------------------------------------------------------------------
  // meetings: three CQE addresses in consecutive cycles against two MSI-X
  // addresses, on a second multiplexer with the host always ready

  localparam int MEET_CQES = 3;
  localparam int MEET_MSGS = 2;

  logic meet_s0_awvalid;
  logic meet_s0_awready;
  logic [63:0] meet_s0_awaddr;
  logic [2:0] meet_s0_awslack;
  logic meet_s1_awvalid;
  logic meet_s1_awready;
  logic [63:0] meet_s1_awaddr;
  logic meet_s1_awdue;
  logic meet_s1_awlate;
  logic meet_s0_wready;
  logic meet_s1_wready;
  logic meet_m_awvalid;
  logic [7:0] meet_m_awid;
  logic meet_m_wvalid;
  logic meet_done = 1'b0;
  int meetings = 0;
  int meet_misses = 0;
  int meet_edf = 0;

  nd_axi_wr_mux #(
      .S0_ID(WID[0]),
      .S1_ID(WID[1]),
      .S2_ID(WID[2])
  ) u_meet_mux (
      .clk       (clk),
      .rst_n     (rst_n),
      .s0_awvalid(meet_s0_awvalid),
      .s0_awready(meet_s0_awready),
      .s0_awaddr (meet_s0_awaddr),
      .s0_awlen  (8'd0),
      .s0_awuser (6'd0),
      .s0_awslack(meet_s0_awslack),
      .s0_wvalid (1'b1),
      .s0_wready (meet_s0_wready),
      .s0_wdata  (256'd0),
      .s0_wstrb  (32'hF),
      .s0_wlast  (1'b1),
      .s0_bvalid (),
      .s0_bresp  (),
      .s1_awvalid(meet_s1_awvalid),
      .s1_awready(meet_s1_awready),
      .s1_awaddr (meet_s1_awaddr),
      .s1_awlen  (8'd0),
      .s1_awuser (6'd0),
      .s1_awdue  (meet_s1_awdue),
      .s1_awlate (meet_s1_awlate),
      .s1_wvalid (1'b1),
      .s1_wready (meet_s1_wready),
      .s1_wdata  (256'd1),
      .s1_wstrb  (32'hF0),
      .s1_wlast  (1'b1),
      .s1_bvalid (),
      .s1_bresp  (),
      .s2_awvalid(1'b0),
      .s2_awready(),
      .s2_awaddr (64'd0),
      .s2_awlen  (8'd0),
      .s2_awuser (6'd0),
      .s2_wvalid (1'b0),
      .s2_wready (),
      .s2_wdata  (256'd0),
      .s2_wstrb  (32'd0),
      .s2_wlast  (1'b0),
      .s2_bvalid (),
      .s2_bresp  (),
      .m_awvalid (meet_m_awvalid),
      .m_awready (1'b1),
      .m_awid    (meet_m_awid),
      .m_awaddr  (),
      .m_awlen   (),
      .m_awsize  (),
      .m_awburst (),
      .m_awuser  (),
      .m_wvalid  (meet_m_wvalid),
      .m_wready  (1'b1),
      .m_wdata   (),
      .m_wstrb   (),
      .m_wlast   (),
      .m_bvalid  (1'b0),
      .m_bready  (),
      .m_bid     (8'd0),
      .m_bresp   (2'd0)
  );

  // Slack of a message at its address as the Interrupts table gives it: none
  // at the idle bound, 2 cycles in paced traffic and 7 in a faster burst. A
  // second message less than 4 cycles behind the first is not idle, one a
  // cycle behind is in a burst, and one behind a burst stays in it.
  function automatic int msg_slack(int kind);
    return kind == 0 ? 0 : kind == 1 ? 2 : 7;
  endfunction

  // One meeting. CQE address i shows nominally at cycle i, due, and must be
  // taken by cycle i + 1. The one behind shows the cycle after its
  // predecessor is taken, and every address of the run is late once the
  // head has waited past its nominal cycle. Message j arrives at msg_at[j]
  // and must be taken by msg_at[j] + its slack, behind the one before it.
  task automatic meeting(int msg_at[MEET_MSGS], int msg_kind[MEET_MSGS]);
    int cqe_taken[MEET_CQES];
    int msg_taken[MEET_MSGS];
    int cqe_head = 0;
    int msg_head = 0;
    int cqe_last = -100;
    int msg_last = -100;
    int now;
    string order = "";
    for (now = -4; now <= 20 && (cqe_head < MEET_CQES || msg_head < MEET_MSGS); now++) begin
      @(negedge clk);
      meet_s1_awvalid = cqe_head < MEET_CQES && now >= cqe_head && now > cqe_last;
      meet_s1_awaddr  = 64'(cqe_head);
      meet_s1_awdue   = meet_s1_awvalid;
      meet_s1_awlate  = meet_s1_awvalid && now > cqe_head;
      meet_s0_awvalid = msg_head < MEET_MSGS && now >= msg_at[msg_head] && now > msg_last;
      meet_s0_awaddr  = 64'(msg_head);
      meet_s0_awslack = 3'd0;
      if (meet_s0_awvalid) begin
        int left;
        left = msg_at[msg_head] + msg_slack(msg_kind[msg_head]) - now;
        // a message that has arrived behind takes its distance off the head
        if (msg_head + 1 < MEET_MSGS && now >= msg_at[msg_head+1])
          left = min_int(left, msg_at[msg_head+1] + msg_slack(msg_kind[msg_head+1]) - now - 1);
        meet_s0_awslack = 3'(left < 0 ? 0 : left);
      end
      @(posedge clk);
      if (meet_s1_awvalid && meet_s1_awready) begin
        if (meet_s0_awvalid) meet_edf++;
        cqe_taken[cqe_head] = now;
        order = {order, $sformatf(" C%0d@%0d", cqe_head, now)};
        cqe_head++;
        cqe_last = now;
      end
      if (meet_s0_awvalid && meet_s0_awready) begin
        msg_taken[msg_head] = now;
        order = {order, $sformatf(" M%0d@%0d", msg_head, now)};
        msg_head++;
        msg_last = now;
      end
    end
    @(negedge clk);
    meet_s0_awvalid = 1'b0;
    meet_s1_awvalid = 1'b0;
    meetings++;
    for (int i = 0; i < MEET_CQES; i++) begin
      if (i >= cqe_head || cqe_taken[i] > i + 1) begin
        meet_misses++;
        fail($sformatf(
             "meeting, messages at %0d and %0d of kinds %0d and %0d: CQE address %0d late:%s",
             msg_at[0],
             msg_at[1],
             msg_kind[0],
             msg_kind[1],
             i,
             order
             ));
      end
    end
    for (int j = 0; j < MEET_MSGS; j++) begin
      if (j >= msg_head || msg_taken[j] > msg_at[j] + msg_slack(msg_kind[j])) begin
        meet_misses++;
        fail($sformatf(
             "meeting, messages at %0d and %0d of kinds %0d and %0d: message %0d late:%s",
             msg_at[0],
             msg_at[1],
             msg_kind[0],
             msg_kind[1],
             j,
             order
             ));
      end
    end
    repeat (3) @(negedge clk);
  endtask

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  // Messages from 4 cycles before the first CQE address to 4 after it, the
  // second 1 to 5 cycles behind, each of every kind the spacing allows.
  initial begin
    meet_s0_awvalid = 1'b0;
    meet_s1_awvalid = 1'b0;
    meet_s0_awaddr  = '0;
    meet_s1_awaddr  = '0;
    meet_s0_awslack = '0;
    meet_s1_awdue   = 1'b0;
    meet_s1_awlate  = 1'b0;
    @(posedge rst_n);
    repeat (4) @(negedge clk);
    for (int first = -4; first <= 4; first++) begin
      for (int gap = 1; gap <= 5; gap++) begin
        for (int kind = 0; kind < 3; kind++) begin
          int second_kind;
          second_kind = (kind == 2 || gap == 1) ? 2 : (gap < 4) ? 1 : 0;
          meeting('{first, first + gap}, '{kind, second_kind});
        end
      end
    end
    meet_done = 1'b1;
  end

  // ---------------------------------------------------------------------
  // host write side: AW and W matched in order, B in order per ID

  typedef struct {
    int src;
    int len;
  } aw_t;

  aw_t host_aws[$];
  logic [255:0] host_w[$];
  logic host_wlast[$];
  int host_bursts[3];
  int b_due[3];
  int w_beats_total = 0;

  function automatic int id_source(logic [7:0] id);
    for (int src = 0; src < 3; src++) if (WID[src] == id) return src;
    return -1;
  endfunction

  initial begin
    m_awready = 1'b0;
    m_wready = 1'b0;
    m_bvalid = 1'b0;
    m_bid = '0;
    m_bresp = '0;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      m_awready = ($urandom_range(99) < HOST_READY_PCT);
      m_wready  = ($urandom_range(99) < HOST_READY_PCT);
      m_bvalid  = 1'b0;
      begin
        automatic int src = $urandom_range(2);
        if (b_due[src] != 0 && $urandom_range(99) < 90) begin
          m_bvalid = 1'b1;
          m_bid = WID[src];
          m_bresp = 2'($urandom_range(1) * 2);
          b_due[src]--;
        end
      end
    end
  end

  // match W beats to AWs, whichever comes first at the host
  always @(posedge clk) begin
    for (int src = 0; src < 3; src++)
    if (s_awvalid[src] && s_awready[src]) aw_user_q[src].push_back(s_awuser[src]);
    if (m_awvalid && m_awready) begin
      automatic int src = id_source(m_awid);
      if (src < 0) fail($sformatf("AWID %h names no source", m_awid));
      else begin
        host_aws.push_back('{src, int'(m_awlen)});
        if (aw_user_q[src].size() == 0 || aw_user_q[src][0] !== m_awuser)
          fail($sformatf("AW of source %0d carries user %h, not its own", src, m_awuser));
        if (aw_user_q[src].size() != 0) void'(aw_user_q[src].pop_front());
      end
      if (m_awsize !== 3'd5 || m_awburst !== 2'b01) fail("AW size or burst type wrong");
    end
    if (m_wvalid && m_wready) begin
      host_w.push_back(m_wdata);
      host_wlast.push_back(m_wlast);
      w_beats_total++;
    end
    if (rst_n && m_bvalid && !m_bready) fail("BREADY low");
    while (host_aws.size() != 0 && host_w.size() > host_aws[0].len) begin
      automatic aw_t aw = host_aws.pop_front();
      for (int beat = 0; beat <= aw.len; beat++) begin
        automatic logic [255:0] data = host_w.pop_front();
        automatic logic last = host_wlast.pop_front();
        if (data !== write_beat(aw.src, host_bursts[aw.src], beat))
          fail($sformatf(
               "W beat %0d of burst %0d of source %0d carries %h",
               beat,
               host_bursts[aw.src],
               aw.src,
               data[255:184]
               ));
        if (last !== (beat == aw.len)) fail($sformatf("WLAST wrong on beat %0d", beat));
      end
      host_bursts[aw.src]++;
      b_due[aw.src]++;
    end
  end

  // ---------------------------------------------------------------------

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    stop_issue = 1;
    for (int cycle = 0; cycle < 100000; cycle++) begin
      @(negedge clk);
      if (reads_done == reads_issued && writes_done == writes_issued && cycle > 100) break;
    end

    for (int src = 0; src < 3; src++) begin
      $display("source %0d: %0d reads (%0d beats), %0d writes", src, reads_done[src],
               read_beats[src], writes_done[src]);
      if (reads_done[src] != reads_issued[src] || reads_out[src].size() != 0)
        fail($sformatf(
             "source %0d: %0d of %0d reads finished", src, reads_done[src], reads_issued[src]));
      if (writes_done[src] != writes_issued[src])
        fail($sformatf(
             "source %0d: %0d of %0d writes answered", src, writes_done[src], writes_issued[src]));
      if (reads_done[src] == 0 || writes_done[src] == 0)
        fail($sformatf("source %0d saw no traffic", src));
    end
    $display("%0d R beats of another ID between beats of a burst, %0d W beats", interleaves,
             w_beats_total);
    $display("%0d source 1 AR taken, %0d cycles held by a busy slice, %0d withdrawn", s1_straight,
             s1_held_busy, s1_withdrawn);
    // a host that is always ready leaves source 1 waiting only behind source 0
    if (HOST_READY_PCT < 100 && s1_held_busy == 0) fail("no source 1 AR waited for a busy slice");
    if (HOST_READY_PCT < 100 && s1_withdrawn == 0) fail("no source 1 AR was withdrawn");
    $display("%0d cycles of a source 1 AR on the host port matched the list copy, %0d held",
             list_checks, list_waits);
    if (list_checks == 0) fail("no source 1 AR checked against the list copy");
    if (HOST_READY_PCT < 100 && list_waits == 0) fail("no source 1 AR held on the host port");
    if (interleaves == 0) fail("R beats never interleaved");
    $display("%0d single-beat AWs checked, %0d of them behind bursts of source 2", ahead_checks,
             behind_bursts);
    if (behind_bursts == 0) fail("no single-beat AW met bursts of source 2 ahead of it");
    $display("%0d source 1 AWs went ahead of source 0 late, %0d due, %0d ties went to source 0",
             late_grants, due_grants, tie_grants);
    // the host at 20% ready stalls the slice too often to meet each case
    if (HOST_READY_PCT >= 60 && (late_grants == 0 || due_grants == 0 || tie_grants == 0))
      fail("a late, a due or a tied source 1 AW never met source 0");
    wait (meet_done);
    $display(
        "%0d meetings of three CQE addresses and two messages, %0d CQE addresses ahead of a message, %0d deadlines missed",
        meetings, meet_edf, meet_misses);
    if (host_w.size() != 0 || host_aws.size() != 0) fail("W beats or AWs left unmatched");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // checked after every process that draws, to keep their seeds
  always @(posedge clk) begin
    if (!rst_n) begin
      list_copy_valid <= 1'b0;
    end else begin
      automatic bit on_port = m_arvalid && m_arid[7:6] == 2'd1;
      if (list_copy_valid !== on_port)
        fail($sformatf(
             "list read copy valid %b with AR %h on the host port (valid %b)",
             list_copy_valid,
             m_arid,
             m_arvalid
             ));
      else if (on_port && list_copy_tag !== s1_tag_of[int'(m_arid)])
        fail($sformatf(
             "list read copy tag %0d for RID %h, which came with tag %0d",
             list_copy_tag,
             m_arid,
             s1_tag_of[int'(m_arid)]
             ));
      else if (on_port) list_checks++;
      if (on_port && !m_arready) list_waits++;
      if (s_arvalid[1] && s_arready[1]) s1_tag_of[int'(s_arid[1])] = s1_artag;
      list_copy_valid <= list_next_valid;
      list_copy_tag   <= list_next_tag;
    end
  end

endmodule
