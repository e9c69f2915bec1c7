// nd_rdma against a walker model, a host memory slave that returns reads
// out of order and interleaved, a back end with its command port and a
// firmware-buffer model

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 64;
  parameter int NUM_RD = 48;
  parameter int NUM_JOBS = 300;
  parameter int PERF_JOBS = 64;
  parameter int NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam int BIG_JOB = NUM_JOBS;
  localparam int FILL_FIRST = BIG_JOB + 1;
  localparam int PERF_FIRST = FILL_FIRST + NUM_TAGS;
  localparam int STOP_FIRST = PERF_FIRST + PERF_JOBS - 1;
  localparam int STOP_BATCH = 40;
  localparam int HOLD_FIRST = STOP_FIRST + 2 * STOP_BATCH + 1;
  localparam int ALL_JOBS = HOLD_FIRST + 2;
  localparam int MAX_ACTIVE = 12;
  localparam int REGION_SHIFT = 24;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic tags_rjob_valid = 1'b0;
  logic tags_rjob_ready;
  logic [TAG_W-1:0] tags_rjob_tag = '0;
  logic [LEN_W-1:0] tags_rjob_len = '0;
  logic [FUNC_W-1:0] tags_rjob_func = '0;
  logic regs_rjob_valid = 1'b0;
  logic regs_rjob_ready;
  logic [TAG_W-1:0] regs_rjob_tag = '0;
  logic [LEN_W-1:0] regs_rjob_len = '0;
  logic [FWB_OFF_W-1:0] regs_rjob_off = '0;
  logic [FUNC_W-1:0] regs_rjob_func = '0;
  logic [NUM_TAGS-1:0] abort_vec = '0;
  logic [NUM_FUNC-1:0] func_stop = '0;
  logic seg_req_valid;
  logic seg_req_ready = 1'b0;
  logic [TAG_W-1:0] seg_req_tag;
  logic [SEG_W-1:0] seg_req_max;
  logic seg_rsp_valid = 1'b0;
  logic seg_rsp_ready;
  logic [ADDR_W-1:0] seg_rsp_addr = '0;
  logic [SEG_W-1:0] seg_rsp_len = '0;
  logic seg_rsp_last = 1'b0;
  logic seg_rsp_bucket = 1'b0;
  logic seg_rsp_err = 1'b0;
  logic [SC_W-1:0] seg_rsp_sc = '0;
  logic arvalid;
  logic arready = 1'b0;
  logic [AXI_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [AXI_USER_W-1:0] aruser;
  logic rvalid = 1'b0;
  logic [AXI_ID_W-1:0] rid = '0;
  logic [DATA_W-1:0] rdata = '0;
  logic [1:0] rresp = 2'b00;
  logic rlast = 1'b0;
  logic be_cmd_valid = 1'b0;
  logic be_cmd_ready = 1'b0;
  logic be_cmd_write = 1'b0;
  logic h2d_tvalid;
  logic h2d_tready = 1'b0;
  logic [DATA_W-1:0] h2d_tdata;
  logic [STRB_W-1:0] h2d_tkeep;
  logic h2d_tlast;
  logic [BE_TAG_W-1:0] h2d_tid;
  logic h2d_tuser;
  logic fwb_wr_valid;
  logic [FWB_ADDR_W-1:0] fwb_wr_addr;
  logic [DATA_W-1:0] fwb_wr_data;
  logic [STRB_W-1:0] fwb_wr_strb;
  logic fin_valid;
  logic [TAG_W-1:0] fin_tag;
  logic fin_fw;
  logic fin_err;
  logic [SC_W-1:0] fin_sc;
  logic idle;

  nd_rdma #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (1'b0),
      .tags_rjob_valid    (tags_rjob_valid),
      .tags_rjob_ready    (tags_rjob_ready),
      .tags_rjob_tag      (tags_rjob_tag),
      .tags_rjob_len      (tags_rjob_len),
      .tags_rjob_func     (tags_rjob_func),
      .regs_rjob_valid    (regs_rjob_valid),
      .regs_rjob_ready    (regs_rjob_ready),
      .regs_rjob_tag      (regs_rjob_tag),
      .regs_rjob_len      (regs_rjob_len),
      .regs_rjob_off      (regs_rjob_off),
      .regs_rjob_func     (regs_rjob_func),
      .tags_abort_vec     (abort_vec),
      .ctl_func_stop      (func_stop),
      .rdma_seg_req_valid (seg_req_valid),
      .rdma_seg_req_ready (seg_req_ready),
      .rdma_seg_req_tag   (seg_req_tag),
      .rdma_seg_req_max   (seg_req_max),
      .rdma_seg_rsp_valid (seg_rsp_valid),
      .rdma_seg_rsp_ready (seg_rsp_ready),
      .rdma_seg_rsp_addr  (seg_rsp_addr),
      .rdma_seg_rsp_len   (seg_rsp_len),
      .rdma_seg_rsp_last  (seg_rsp_last),
      .rdma_seg_rsp_bucket(seg_rsp_bucket),
      .rdma_seg_rsp_err   (seg_rsp_err),
      .rdma_seg_rsp_sc    (seg_rsp_sc),
      .rdma_arvalid       (arvalid),
      .rdma_arready       (arready),
      .rdma_arid          (arid),
      .rdma_araddr        (araddr),
      .rdma_arlen         (arlen),
      .rdma_aruser        (aruser),
      .rdma_rvalid        (rvalid),
      .rd_rid             (rid),
      .rd_rdata           (rdata),
      .rd_rresp           (rresp),
      .rd_rlast           (rlast),
      .be_cmd_valid       (be_cmd_valid),
      .be_cmd_ready       (be_cmd_ready),
      .be_cmd_write       (be_cmd_write),
      .h2d_tvalid         (h2d_tvalid),
      .h2d_tready         (h2d_tready),
      .h2d_tdata          (h2d_tdata),
      .h2d_tkeep          (h2d_tkeep),
      .h2d_tlast          (h2d_tlast),
      .h2d_tid            (h2d_tid),
      .h2d_tuser          (h2d_tuser),
      .rdma_fwb_wr_valid  (fwb_wr_valid),
      .rdma_fwb_wr_addr   (fwb_wr_addr),
      .rdma_fwb_wr_data   (fwb_wr_data),
      .rdma_fwb_wr_strb   (fwb_wr_strb),
      .rdma_fin_valid     (fin_valid),
      .rdma_fin_tag       (fin_tag),
      .rdma_fin_fw        (fin_fw),
      .rdma_fin_err       (fin_err),
      .rdma_fin_sc        (fin_sc),
      .rdma_idle          (idle)
  );

  // ---------------------------------------------------------------------
  // jobs: a transfer laid out in pieces of host memory, in stream order

  typedef struct {
    longint addr;
    int len;
    int off;
  } piece_t;

  piece_t pieces[ALL_JOBS][$];
  int job_tag[ALL_JOBS];
  logic [FUNC_W-1:0] job_func[ALL_JOBS];
  int job_len[ALL_JOBS];
  bit job_fw[ALL_JOBS];
  int job_off[ALL_JOBS];
  int job_err_at[ALL_JOBS];
  logic [7:0] job_err_sc[ALL_JOBS];
  bit job_abort[ALL_JOBS];
  int job_abort_delay[ALL_JOBS];
  bit job_rerr_ok[ALL_JOBS];
  longint job_start[ALL_JOBS];
  longint cmd_taken_at[ALL_JOBS];

  int walk_pos[ALL_JOBS];
  bit walk_err_given[ALL_JOBS];
  bit walk_done[ALL_JOBS];
  bit aborted[ALL_JOBS];
  longint abort_at[ALL_JOBS];
  int rerr_off[ALL_JOBS];
  longint rerr_at[ALL_JOBS];
  int reads_open[ALL_JOBS];
  bit pkt_done[ALL_JOBS];
  int pkt_bytes[ALL_JOBS];
  bit pkt_user[ALL_JOBS];
  bit fin_seen[ALL_JOBS];
  bit stop_hit[ALL_JOBS];
  longint stop_hit_at[ALL_JOBS];
  int reads_of[ALL_JOBS];

  int tag_owner[NUM_TAGS];
  int accept_order[$];
  int be_order[$];
  int active_jobs = 0;
  int fins = 0;
  int errors = 0;
  longint cycle = 0;
  bit perf = 1'b0;
  bit hold_h2d = 1'b0;
  bit hold_cmd = 1'b0;
  bit big_job = 1'b0;
  bit short_job = 1'b0;
  bit hold_walk = 1'b0;
  bit fw_busy = 1'b0;
  int issued = 0;
  int dropped = 0;
  int func_lo = 0;
  int func_hi = NUM_VF;

  // test knobs
  int ar_stall_pct = 20;
  int h2d_stall_pct = 25;
  int walk_stall_pct = 20;
  int walk_lat_max = 6;
  int r_lat_min = 5;
  int r_lat_max = 200;
  int r_gap_pct = 15;
  int rerr_pct = 20;
  int cmd_stall_pct = 30;

  function automatic logic [7:0] mem_byte(longint addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 16) * 3 ^ 8'hc3);
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // host address of a stream byte
  function automatic longint stream_addr(int job, int off);
    for (int i = 0; i < pieces[job].size(); i++) begin
      if (off >= pieces[job][i].off && off < pieces[job][i].off + pieces[job][i].len) begin
        return pieces[job][i].addr + (off - pieces[job][i].off);
      end
    end
    return -1;
  endfunction

  // stream offset of a host byte, or -1
  function automatic int stream_off(int job, longint addr);
    for (int i = 0; i < pieces[job].size(); i++) begin
      if (addr >= pieces[job][i].addr && addr < pieces[job][i].addr + pieces[job][i].len) begin
        return pieces[job][i].off + int'(addr - pieces[job][i].addr);
      end
    end
    return -1;
  endfunction

  function automatic int owner_of(longint addr);
    longint region = (addr >> REGION_SHIFT) - 1;
    if (region < 0 || region >= ALL_JOBS) return -1;
    return int'(region);
  endfunction

  // a function in the range of the test phase whose stop is low
  function automatic logic [FUNC_W-1:0] pick_func();
    int func;
    do func = $urandom_range(func_hi, func_lo); while (func_stop[func]);
    return FUNC_W'(func);
  endfunction

  task automatic gen_job(int job, bit fw, bit aligned);
    longint cursor;
    int pos;
    int len;
    piece_t piece;

    pieces[job].delete();
    job_fw[job]  = fw;
    job_off[job] = 0;
    if (fw) begin
      job_off[job] = 32 * $urandom_range(0, 127);
      job_len[job] = $urandom_range(1, 4096 - job_off[job]);
      if ($urandom_range(49) == 0) job_len[job] = 0;
    end else if (aligned) job_len[job] = 4096;
    else job_len[job] = 512 * $urandom_range(1, 16);
    if (!fw && !aligned && $urandom_range(19) == 0) job_len[job] = 512 * $urandom_range(17, 64);
    if (big_job) job_len[job] = 65536;
    if (short_job && !fw) job_len[job] = 4 * $urandom_range(1, 128);
    cursor = (longint'(job) + 1) << REGION_SHIFT;
    cursor += longint'($urandom_range(0, 3071)) << 12;
    pos = 0;
    if (aligned || $urandom_range(1)) begin
      // PRP: PRP1 with a dword offset, then whole pages
      if (!aligned && $urandom_range(1)) cursor += 4 * $urandom_range(0, 1023);
      while (pos < job_len[job]) begin
        len   = min2(job_len[job] - pos, 4096 - int'(cursor % 4096));
        piece = '{addr: cursor, len: len, off: pos};
        pieces[job].push_back(piece);
        pos += len;
        cursor = ((cursor >> 12) + 1 + $urandom_range(0, 3)) << 12;
      end
    end else begin
      // SGL data blocks of random dword lengths
      while (pos < job_len[job]) begin
        len = 4 * $urandom_range(1, 700);
        if ($urandom_range(3) == 0) len = 4 * $urandom_range(1, 8);
        len = min2(len, job_len[job] - pos);
        cursor += 4 * $urandom_range(0, 64);
        piece = '{addr: cursor, len: len, off: pos};
        pieces[job].push_back(piece);
        pos += len;
        cursor += len;
      end
    end

    job_err_at[job]  = -1;
    job_abort[job]   = 1'b0;
    job_rerr_ok[job] = 1'b0;
    if (!perf && !big_job) begin
      case ($urandom_range(
          0, 19
      ))
        0, 1: begin
          job_err_at[job] = 4 * $urandom_range(0, (job_len[job] - 1) / 4);
          job_err_sc[job] = ($urandom_range(1)) ? SC_PRP_OFFSET : SC_SGL_TYPE;
        end
        2, 3: job_rerr_ok[job] = 1'b1;
        4: begin
          job_abort[job] = 1'b1;
          job_abort_delay[job] = $urandom_range(0, 800);
        end
        default: ;
      endcase
    end

    walk_pos[job] = 0;
    walk_err_given[job] = 1'b0;
    walk_done[job] = 1'b0;
    aborted[job] = 1'b0;
    rerr_off[job] = -1;
    reads_open[job] = 0;
    pkt_done[job] = 1'b0;
    pkt_bytes[job] = 0;
    pkt_user[job] = 1'b0;
    fin_seen[job] = 1'b0;
    stop_hit[job] = 1'b0;
    reads_of[job] = 0;
    job_start[job] = cycle;
    cmd_taken_at[job] = -1;
  endtask

  // ---------------------------------------------------------------------
  // job issue, one firmware transfer at a time

  int be_pend[$];
  int cmd_wait[$];
  int fw_job = -1;
  int fw_pend[$];

  task automatic queue_job(int job, int tag, logic [FUNC_W-1:0] func, bit fw, bit aligned);
    tag_owner[tag] = job;
    job_tag[job]   = tag;
    job_func[job]  = func;
    gen_job(job, fw, aligned);
    active_jobs++;
    issued++;
    if (fw) begin
      fw_busy = 1'b1;
      fw_pend.push_back(job);
    end else begin
      be_pend.push_back(job);
    end
  endtask

  task automatic issue_job(int job, bit fw, bit aligned);
    int tag;
    while (active_jobs >= MAX_ACTIVE) @(posedge clk);
    if (fw) while (fw_busy) @(posedge clk);
    do tag = $urandom_range(0, NUM_TAGS - 1); while (tag_owner[tag] >= 0);
    queue_job(job, tag, pick_func(), fw, aligned);
  endtask

  task automatic issue_jobs(int first, int count, bit aligned);
    for (int job = first; job < first + count; job++) begin
      issue_job(job, !aligned && ($urandom_range(99) < 20), aligned);
      if (!perf && $urandom_range(3) == 0) repeat ($urandom_range(1, 30)) @(posedge clk);
    end
  endtask

  // A Write for every tag but one and a firmware transfer on the last, all
  // offered while the walker answers nothing.
  task automatic fill_jobs(int first);
    int fw_at = $urandom_range(0, NUM_TAGS - 1);
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      queue_job(first + tag, tag, FUNC_W'($urandom_range(NUM_VF, 0)), tag == fw_at, 1'b0);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (tags_rjob_valid && tags_rjob_ready) begin
        accept_order.push_back(be_pend[0]);
        be_order.push_back(be_pend[0]);
        cmd_wait.push_back(be_pend[0]);
        void'(be_pend.pop_front());
      end
      if (regs_rjob_valid && regs_rjob_ready) begin
        accept_order.push_back(fw_pend[0]);
        fw_job = fw_pend[0];
        void'(fw_pend.pop_front());
      end
      if (be_pend.size() > 0) begin
        tags_rjob_valid <= 1'b1;
        tags_rjob_tag   <= TAG_W'(job_tag[be_pend[0]]);
        tags_rjob_len   <= LEN_W'(job_len[be_pend[0]]);
        tags_rjob_func  <= job_func[be_pend[0]];
      end else begin
        tags_rjob_valid <= 1'b0;
      end
      if (fw_pend.size() > 0) begin
        regs_rjob_valid <= 1'b1;
        regs_rjob_tag   <= TAG_W'(job_tag[fw_pend[0]]);
        regs_rjob_len   <= LEN_W'(job_len[fw_pend[0]]);
        regs_rjob_off   <= FWB_OFF_W'(job_off[fw_pend[0]]);
        regs_rjob_func  <= job_func[fw_pend[0]];
      end else begin
        regs_rjob_valid <= 1'b0;
      end
    end else begin
      tags_rjob_valid <= 1'b0;
      regs_rjob_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // walker: in-order segments with random latency

  typedef struct {
    longint ready_at;
    logic [ADDR_W-1:0] addr;
    int len;
    bit last;
    bit bucket;
    bit err;
    logic [7:0] sc;
  } seg_t;

  seg_t seg_q[$];
  bit rsp_showing = 1'b0;

  function automatic seg_t walk(int job, int max);
    seg_t seg;
    int   pos = walk_pos[job];
    int   left = job_len[job] - pos;
    seg = '{ready_at: 0, addr: '0, len: 0, last: 1'b0, bucket: 1'b0, err: 1'b0, sc: 8'h00};
    if (walk_done[job] || left <= 0) begin
      $error("segment request for tag %0d past the end of its transfer", job_tag[job]);
      errors++;
      return seg;
    end
    if (max < 1 || max > 4096 || (max < 4096 && max != left)) begin
      $error("segment request with req_max %0d, %0d bytes left", max, left);
      errors++;
    end
    if (walk_err_given[job] || (job_err_at[job] >= 0 && pos >= job_err_at[job])) begin
      seg.err = 1'b1;
      seg.sc = job_err_sc[job];
      seg.len = min2(max, left);
      walk_err_given[job] = 1'b1;
    end else if (abort_vec[job_tag[job]] || func_stop[job_func[job]]) begin
      seg.bucket = 1'b1;
      seg.len = min2(max, left);
    end else begin
      seg.addr = stream_addr(job, pos);
      for (int i = 0; i < pieces[job].size(); i++) begin
        if (pos >= pieces[job][i].off && pos < pieces[job][i].off + pieces[job][i].len) begin
          seg.len = min2(max, pieces[job][i].off + pieces[job][i].len - pos);
        end
      end
      seg.len = min2(seg.len, 4096 - int'(seg.addr % 4096));
      if (job_err_at[job] >= 0) seg.len = min2(seg.len, job_err_at[job] - pos);
    end
    seg.last = (pos + seg.len == job_len[job]);
    walk_pos[job] = pos + seg.len;
    walk_done[job] = seg.last;
    return seg;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (seg_req_valid && seg_req_ready) begin
        automatic int   job = tag_owner[seg_req_tag];
        automatic seg_t seg;
        if (job < 0) begin
          $error("segment request for free tag %0d", seg_req_tag);
          errors++;
        end else begin
          seg = walk(job, int'(seg_req_max));
          seg.ready_at = cycle + (perf ? 2 : $urandom_range(1, walk_lat_max));
          seg_q.push_back(seg);
        end
      end
      if (seg_rsp_valid && seg_rsp_ready) begin
        void'(seg_q.pop_front());
        rsp_showing = 1'b0;
      end
      seg_req_ready <= !hold_walk && (perf || ($urandom_range(99) >= walk_stall_pct));
      if (!rsp_showing && seg_q.size() > 0 && seg_q[0].ready_at <= cycle) begin
        rsp_showing = 1'b1;
        seg_rsp_valid  <= 1'b1;
        seg_rsp_addr   <= seg_q[0].addr;
        seg_rsp_len    <= SEG_W'(seg_q[0].len);
        seg_rsp_last   <= seg_q[0].last;
        seg_rsp_bucket <= seg_q[0].bucket;
        seg_rsp_err    <= seg_q[0].err;
        seg_rsp_sc     <= seg_q[0].sc;
      end else if (!rsp_showing) begin
        seg_rsp_valid <= 1'b0;
      end
    end else begin
      seg_q.delete();
      rsp_showing = 1'b0;
      seg_rsp_valid <= 1'b0;
      seg_req_ready <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // host memory: reads return after random latency, beats of different
  // reads interleaved in random order

  typedef struct {
    int id;
    longint addr;
    int beats;
    int next;
    longint ready_at;
    int err_beat;
    int job;
  } rd_t;

  rd_t rd_q[$];
  bit id_busy[64];
  longint perf_first_h2d = -1;
  longint perf_last_h2d = -1;
  longint perf_h2d_beats = 0;
  int reads_issued = 0;
  int reads_interleaved = 0;
  int last_rid = -1;

  // First cycle each read address could have been shown, which is when it
  // was decided. A read decided while the one ahead of it waits on AR sits in
  // the spare entry of the AR slice and is shown only in the cycle after that
  // one is taken, so it is counted from the cycle after the one ahead was
  // first shown.
  bit ar_shown = 1'b0;
  longint ar_shown_at = 0;
  longint ar_first_at = 0;
  bit ar_spare = 1'b0;

  task automatic serve_reads();
    if (rst_n) begin
      if (arvalid && !ar_shown) begin
        ar_shown_at = ar_spare ? ar_first_at + 1 : cycle;
        ar_first_at = cycle;
      end
      ar_spare = arvalid && arready && ar_shown;
      ar_shown = arvalid && !arready;
      if (arvalid && arready) begin
        automatic rd_t rd;
        automatic longint start = longint'(araddr);
        rd.id = int'(arid[5:0]);
        rd.addr = start;
        rd.beats = int'(arlen) + 1;
        rd.next = 0;
        rd.ready_at = cycle + (perf ? 480 : $urandom_range(r_lat_min, r_lat_max));
        rd.job = owner_of(start);
        rd.err_beat = -1;
        if (arid[7:6] != RID_SRC_RDMA || rd.id >= NUM_RD || id_busy[rd.id]) begin
          $error("ARID %h: wrong source, slot out of range or already outstanding", arid);
          errors++;
        end
        if (arlen > 15 || ((start & ~longint'(31)) + 32 * rd.beats) > ((start | 511) + 1)) begin
          $error("read at %h of %0d beats crosses a 512-byte boundary", start, rd.beats);
          errors++;
        end
        if (rd.job < 0 || fin_seen[rd.job] || stream_off(rd.job, start) < 0) begin
          $error("read at %h outside every data buffer in flight", start);
          errors++;
        end else begin
          if (aruser !== job_func[rd.job]) begin
            $error("read for job %0d carries function %0d, the job's is %0d", rd.job, aruser,
                   job_func[rd.job]);
            errors++;
          end
          if (aborted[rd.job] && ar_shown_at > abort_at[rd.job] + 2) begin
            $error("read for job %0d issued after its abort mark", rd.job);
            errors++;
          end
          if (stop_hit[rd.job] && ar_shown_at > stop_hit_at[rd.job] + 1) begin
            $error("read for job %0d shown %0d cycles after its function %0d stopped", rd.job,
                   ar_shown_at - stop_hit_at[rd.job], job_func[rd.job]);
            errors++;
          end
          reads_of[rd.job]++;
          if (rerr_off[rd.job] >= 0 && ar_shown_at > rerr_at[rd.job] + 4) begin
            $error("read for job %0d issued after a read error", rd.job);
            errors++;
          end
          if (job_rerr_ok[rd.job] && $urandom_range(99) < rerr_pct) begin
            rd.err_beat = $urandom_range(0, rd.beats - 1);
          end
          reads_open[rd.job]++;
        end
        id_busy[rd.id] = 1'b1;
        rd_q.push_back(rd);
        reads_issued++;
      end
      arready <= perf || ($urandom_range(99) >= ar_stall_pct);

      // one beat per cycle from any read that is due, RREADY is always high
      rvalid  <= 1'b0;
      if (perf || $urandom_range(99) >= r_gap_pct) begin
        automatic int due  [$];
        automatic int pick;
        for (int i = 0; i < rd_q.size(); i++) if (rd_q[i].ready_at <= cycle) due.push_back(i);
        if (due.size() > 0) begin
          pick = perf ? due[0] : due[$urandom_range(0, due.size()-1)];
          begin
            automatic longint base = (rd_q[pick].addr & ~longint'(31)) + 32 * rd_q[pick].next;
            automatic
            bit
            err = (rd_q[pick].err_beat >= 0) && (rd_q[pick].next >= rd_q[pick].err_beat);
            rvalid <= 1'b1;
            rid    <= {RID_SRC_RDMA, 6'(rd_q[pick].id)};
            for (int lane = 0; lane < STRB_W; lane++) rdata[lane*8+:8] <= mem_byte(base + lane);
            rresp <= err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
            rlast <= (rd_q[pick].next == rd_q[pick].beats - 1);
            if (last_rid >= 0 && last_rid != rd_q[pick].id && rd_q[pick].next != 0)
              reads_interleaved++;
            last_rid = rd_q[pick].id;
            if (err && rd_q[pick].job >= 0 && rerr_off[rd_q[pick].job] < 0) begin
              rerr_off[rd_q[pick].job] = stream_off(rd_q[pick].job, rd_q[pick].addr);
              rerr_at[rd_q[pick].job]  = cycle;
            end else if (err && rd_q[pick].job >= 0) begin
              rerr_off[rd_q[pick].job] =
                  min2(rerr_off[rd_q[pick].job], stream_off(rd_q[pick].job, rd_q[pick].addr));
            end
            rd_q[pick].next++;
            if (rd_q[pick].next == rd_q[pick].beats) begin
              if (rd_q[pick].job >= 0) reads_open[rd_q[pick].job]--;
              id_busy[rd_q[pick].id] = 1'b0;
              rd_q.delete(pick);
            end
          end
        end
      end
    end else begin
      rd_q.delete();
      foreach (id_busy[id]) id_busy[id] = 1'b0;
      ar_shown = 1'b0;
      ar_spare = 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------
  // back end command port: the Writes in the order of their jobs, each at
  // least a cycle after its job was taken, with Reads, Flushes, refused
  // Writes and idle cycles in between

  always @(posedge clk) begin
    if (rst_n) begin
      automatic int pick = $urandom_range(99);
      if (be_cmd_valid && be_cmd_ready && be_cmd_write) begin
        cmd_taken_at[cmd_wait[0]] = cycle;
        void'(cmd_wait.pop_front());
      end
      be_cmd_valid <= 1'b0;
      be_cmd_ready <= 1'b0;
      be_cmd_write <= 1'b0;
      if (cmd_wait.size() != 0 && !hold_cmd && (perf || pick >= cmd_stall_pct)) begin
        be_cmd_valid <= 1'b1;
        be_cmd_ready <= 1'b1;
        be_cmd_write <= 1'b1;
      end else if (pick < 3) begin
        be_cmd_valid <= 1'b1;
        be_cmd_write <= 1'b1;
      end else if (pick < 6) begin
        be_cmd_valid <= 1'b1;
        be_cmd_ready <= 1'b1;
      end else if (pick < 9) begin
        be_cmd_ready <= 1'b1;
        be_cmd_write <= 1'b1;
      end
    end else begin
      cmd_wait.delete();
      be_cmd_valid <= 1'b0;
      be_cmd_ready <= 1'b0;
      be_cmd_write <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // back end and firmware buffer

  int h2d_job = -1;
  logic [7:0] fw_buf[4096];

  task automatic take_h2d();
    if (rst_n) begin
      if (h2d_tvalid && h2d_tready) begin
        if (h2d_job < 0) begin
          if (be_order.size() == 0) begin
            $error("H2D beat with no Write job accepted");
            errors++;
          end else begin
            h2d_job = be_order.pop_front();
          end
        end
        if (h2d_job >= 0) begin
          if (cmd_taken_at[h2d_job] < 0 || cmd_taken_at[h2d_job] >= cycle) begin
            $error("H2D beat of job %0d before the back end took its command", h2d_job);
            errors++;
          end
          if (h2d_tid !== BE_TAG_W'(job_tag[h2d_job])) begin
            $error("H2D TID %0d, expected %0d", h2d_tid, job_tag[h2d_job]);
            errors++;
          end
          if (!h2d_tlast && h2d_tkeep !== '1) begin
            $error("partial TKEEP %h ahead of TLAST", h2d_tkeep);
            errors++;
          end
          if (h2d_tuser && !h2d_tlast) begin
            $error("TUSER without TLAST");
            errors++;
          end
          for (int lane = 0; lane < STRB_W; lane++) begin
            if (h2d_tkeep[lane]) begin
              automatic int off = pkt_bytes[h2d_job];
              automatic longint addr = stream_addr(h2d_job, off);
              if (lane > 0 && !h2d_tkeep[lane-1]) begin
                $error("TKEEP %h has a hole", h2d_tkeep);
                errors++;
              end
              if (off >= job_len[h2d_job]) begin
                $error("job %0d packet longer than its %0d bytes", h2d_job, job_len[h2d_job]);
                errors++;
              end else if (h2d_tdata[lane*8+:8] !== mem_byte(addr)) begin
                $error("job %0d byte %0d is %h, expected %h", h2d_job, off, h2d_tdata[lane*8+:8],
                       mem_byte(addr));
                errors++;
              end
              pkt_bytes[h2d_job]++;
            end
          end
          if (h2d_tlast) begin
            pkt_done[h2d_job] = 1'b1;
            pkt_user[h2d_job] = h2d_tuser;
            h2d_job = -1;
          end
        end
        if (perf) begin
          if (perf_first_h2d < 0) perf_first_h2d = cycle;
          perf_last_h2d = cycle;
          perf_h2d_beats++;
        end
      end
      h2d_tready <= !hold_h2d && (perf || ($urandom_range(99) >= h2d_stall_pct));

      if (fwb_wr_valid) begin
        automatic int job = fw_job;
        if (job < 0 || fin_seen[job]) begin
          $error("firmware-buffer write with no firmware job at the head");
          errors++;
        end else begin
          for (int lane = 0; lane < STRB_W; lane++) begin
            if (fwb_wr_strb[lane]) begin
              automatic int off = int'(fwb_wr_addr) * 32 + lane - job_off[job];
              if (off < 0 || off >= job_len[job]) begin
                $error("firmware-buffer write at byte %0d outside job %0d", off + job_off[job],
                       job);
                errors++;
              end else begin
                if (fwb_wr_data[lane*8+:8] !== mem_byte(stream_addr(job, off))) begin
                  $error("firmware job %0d byte %0d is %h, expected %h", job, off,
                         fwb_wr_data[lane*8+:8], mem_byte(stream_addr(job, off)));
                  errors++;
                end
                fw_buf[off+job_off[job]] = fwb_wr_data[lane*8+:8];
              end
            end
          end
        end
      end
    end else begin
      h2d_tready <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------
  // finishes, in acceptance order, and abort marks until then

  int count_fw = 0;
  int count_walk_err = 0;
  int count_rerr = 0;
  int count_abort = 0;
  int count_cut = 0;
  int count_stopped = 0;
  int count_stop_cut = 0;

  task automatic check_fin(int job);
    bit exp_err;
    logic [7:0] exp_sc;
    bit clean;

    if (rerr_off[job] >= 0) begin
      exp_err = 1'b1;
      exp_sc  = SC_DATA_XFER_ERR;
    end else if (walk_err_given[job]) begin
      exp_err = 1'b1;
      exp_sc  = job_err_sc[job];
    end else begin
      exp_err = 1'b0;
      exp_sc  = SC_SUCCESS;
    end
    clean = !exp_err && !aborted[job] && !stop_hit[job];
    // A stopped job drops its later segments unread, an error segment
    // among them, so its finish may report no error.
    if (stop_hit[job] && !fin_err) exp_err = 1'b0;
    if (fin_tag !== TAG_W'(job_tag[job]) || fin_fw !== job_fw[job] || fin_err !== exp_err ||
        (exp_err && fin_sc !== exp_sc)) begin
      $error("finish tag %0d fw %b err %b sc %h, expected job %0d tag %0d fw %b err %b sc %h",
             fin_tag, fin_fw, fin_err, fin_sc, job, job_tag[job], job_fw[job], exp_err, exp_sc);
      errors++;
    end
    if (reads_open[job] != 0) begin
      $error("job %0d finished with %0d reads outstanding", job, reads_open[job]);
      errors++;
    end
    if (!job_fw[job]) begin
      if (!pkt_done[job]) begin
        $error("job %0d finished before its packet ended", job);
        errors++;
      end else if (clean && (pkt_user[job] || pkt_bytes[job] != job_len[job])) begin
        $error("job %0d packet of %0d bytes, TUSER %b, expected %0d bytes", job, pkt_bytes[job],
               pkt_user[job], job_len[job]);
        errors++;
      end else if (exp_err && !pkt_user[job]) begin
        $error("job %0d failed but its packet ended without TUSER", job);
        errors++;
      end else if (!pkt_user[job] && pkt_bytes[job] != job_len[job]) begin
        $error("job %0d packet ended short without TUSER", job);
        errors++;
      end
      if (rerr_off[job] >= 0 && pkt_bytes[job] > rerr_off[job]) begin
        $error("job %0d passed %0d bytes, read error at byte %0d", job, pkt_bytes[job],
               rerr_off[job]);
        errors++;
      end
      if (walk_err_given[job] && pkt_bytes[job] > job_err_at[job]) begin
        $error("job %0d passed %0d bytes, walk failed at byte %0d", job, pkt_bytes[job],
               job_err_at[job]);
        errors++;
      end
      count_cut += pkt_user[job];
    end else if (clean) begin
      for (int off = 0; off < job_len[job]; off++) begin
        if (fw_buf[off+job_off[job]] !== mem_byte(stream_addr(job, off))) begin
          $error("firmware job %0d byte %0d missing", job, off);
          errors++;
          break;
        end
      end
    end
    count_fw += job_fw[job];
    count_walk_err += walk_err_given[job];
    count_rerr += (rerr_off[job] >= 0);
    count_abort += aborted[job];
    count_stopped += stop_hit[job];
    count_stop_cut += stop_hit[job] && !job_fw[job] && pkt_user[job];
  endtask

  task automatic take_finishes();
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        automatic int job = tag_owner[tag];
        if (job >= 0 && job_abort[job] && !fin_seen[job] &&
            cycle >= job_start[job] + job_abort_delay[job]) begin
          abort_vec[tag] <= 1'b1;
          if (!aborted[job]) abort_at[job] = cycle;
          aborted[job] = 1'b1;
        end
      end
      if (fin_valid) begin
        if (accept_order.size() == 0) begin
          $error("finish for tag %0d with no job accepted", fin_tag);
          errors++;
        end else begin
          automatic int job = accept_order.pop_front();
          check_fin(job);
          fin_seen[job] = 1'b1;
          tag_owner[job_tag[job]] = -1;
          abort_vec[job_tag[job]] <= 1'b0;
          if (job_fw[job]) begin
            fw_busy = 1'b0;
            foreach (fw_buf[i]) fw_buf[i] = 8'hxx;
          end
          active_jobs--;
          fins++;
        end
        if (errors > 20) $fatal(1, "too many errors");
      end
    end else begin
      abort_vec <= '0;
    end
  endtask

  // One process for the finishes, the host memory and the back end, the
  // finishes first, so that they see the reads, read errors and packets as
  // they stood before the edge and the other two see the finishes of this
  // edge.
  always @(posedge clk) begin
    take_finishes();
    serve_reads();
    take_h2d();
  end

  // Function stops. Every job of a stopped function that has not finished,
  // including jobs still offered, runs on as an aborted one: no read shown
  // later than the cycle after the stop, and its packet either whole or cut
  // with TUSER.
  int stop_same_cycle = 0;

  task automatic stop_funcs(logic [63:0] mask);
    for (int func = 0; func < NUM_FUNC; func++) if (mask[func]) func_stop[func] = 1'b1;
    foreach (tag_owner[tag]) begin
      automatic int job = tag_owner[tag];
      if (job >= 0 && mask[job_func[job]] && !stop_hit[job]) begin
        stop_hit[job] = 1'b1;
        stop_hit_at[job] = cycle;
      end
    end
  endtask

  // raise the stops in a cycle in which a read of func is decided
  task automatic stop_at_read(int func, logic [63:0] mask);
    int waited = 0;
    @(negedge clk);
    while (!(dut.u_issue.fire_read && dut.u_issue.sg_func_q == FUNC_W'(func)) && waited < 200000)
    begin
      @(negedge clk);
      waited++;
    end
    if (waited < 200000) stop_same_cycle++;
    stop_funcs(mask);
  endtask

  task automatic release_stops(logic [63:0] mask);
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      foreach (tag_owner[tag]) begin
        if (tag_owner[tag] >= 0 && mask[job_func[tag_owner[tag]]]) busy = 1'b1;
      end
    end while (busy);
    @(negedge clk);
    for (int func = 0; func < NUM_FUNC; func++) if (mask[func]) func_stop[func] = 1'b0;
  endtask

  task automatic stop_batch(int first, int func, logic [63:0] mask);
    func_lo = 0;
    func_hi = 4;
    fork
      issue_jobs(first, STOP_BATCH, 1'b0);
      begin
        repeat (150) @(posedge clk);
        stop_at_read(func, mask);
      end
    join
    while (fins + dropped < first + STOP_BATCH) @(posedge clk);
    release_stops(mask);
  endtask

  // Reset in mid-traffic: every job in flight is dropped, and no job may be
  // taken while the reset is on or in the cycle after it.
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    for (int job = 0; job < issued; job++) begin
      if (!fin_seen[job]) begin
        fin_seen[job] = 1'b1;
        dropped++;
      end
    end
    foreach (tag_owner[tag]) tag_owner[tag] = -1;
    be_pend.delete();
    fw_pend.delete();
    accept_order.delete();
    be_order.delete();
    cmd_wait.delete();
    fw_job = -1;
    fw_busy = 1'b0;
    h2d_job = -1;
    active_jobs = 0;
    repeat (4) begin
      @(negedge clk);
      if (tags_rjob_ready || regs_rjob_ready || seg_rsp_ready || arvalid || h2d_tvalid ||
          fwb_wr_valid || fin_valid || seg_req_valid) begin
        $error("rdma takes or starts a transfer in reset");
        errors++;
      end
    end
    rst_n = 1'b1;
    if (tags_rjob_ready || regs_rjob_ready) begin
      $error("rdma takes a job in the first cycle after reset");
      errors++;
    end
  endtask

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d of %0d jobs finished", fins, issued);
  end

  initial begin
    longint perf_cycles;
    foreach (tag_owner[tag]) tag_owner[tag] = -1;
    foreach (id_busy[id]) id_busy[id] = 1'b0;
    foreach (fw_buf[i]) fw_buf[i] = 8'hxx;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // random traffic, with a reset somewhere in the first third
    issue_jobs(0, NUM_JOBS / 3, 1'b0);
    repeat ($urandom_range(0, 20)) @(posedge clk);
    reset_in_traffic();
    issue_jobs(NUM_JOBS / 3, NUM_JOBS - NUM_JOBS / 3, 1'b0);
    while (fins + dropped < NUM_JOBS) @(posedge clk);
    repeat (50) @(posedge clk);
    if (!idle) begin
      $error("rdma_idle low after every job finished");
      errors++;
    end

    // Reads run ahead of a stalled back end until every slot is taken, so a
    // 64 KiB Write must see NUM_RD reads issued while H2D takes nothing.
    hold_h2d = 1'b1;
    big_job  = 1'b1;
    begin
      int reads_before;
      reads_before = reads_issued;
      issue_jobs(BIG_JOB, 1, 1'b1);
      big_job = 1'b0;
      repeat (1500) @(posedge clk);
      if (reads_issued - reads_before < NUM_RD) begin
        $error("%0d reads issued ahead of a stalled back end, expected %0d",
               reads_issued - reads_before, NUM_RD);
        errors++;
      end
    end
    hold_h2d = 1'b0;
    while (fins + dropped < FILL_FIRST) @(posedge clk);

    // The job queue holds a job for every tag, so with the walker held
    // every job offered must still be taken.
    hold_walk = 1'b1;
    short_job = 1'b1;
    fill_jobs(FILL_FIRST);
    short_job = 1'b0;
    repeat (2 * NUM_TAGS + 20) @(posedge clk);
    if (be_pend.size() + fw_pend.size() != 0) begin
      $error("%0d of %0d jobs taken while the walker was held",
             NUM_TAGS - be_pend.size() - fw_pend.size(), NUM_TAGS);
      errors++;
    end
    hold_walk = 1'b0;
    while (fins + dropped < PERF_FIRST) @(posedge clk);

    // full rate: 4 KiB page-aligned Writes, 1 us reads in order
    perf = 1'b1;
    issue_jobs(PERF_FIRST, PERF_JOBS - 1, 1'b1);
    while (fins + dropped < STOP_FIRST) @(posedge clk);
    repeat (50) @(posedge clk);
    perf_cycles = perf_last_h2d - perf_first_h2d + 1;
    $display("full rate: %0d H2D beats in %0d cycles (%0d%%)", perf_h2d_beats, perf_cycles,
             perf_h2d_beats * 100 / perf_cycles);
    // the rate is a target of the default build's 48 outstanding reads
    if (NUM_RD >= 48 && perf_h2d_beats * 1000 < 846 * perf_cycles) begin
      $error("H2D below 13.0 GB/s");
      errors++;
    end
    perf = 1'b0;

    // Stops, with every read address taken at once so that the cycle a
    // read is shown is the cycle after it was decided: function 2 alone
    // while 0, 1, 3 and 4 run, then 1, 3 and 4 together in one cycle.
    if (NUM_VF >= 4) begin
      ar_stall_pct = 0;
      stop_batch(STOP_FIRST, 2, 64'h04);
      stop_batch(STOP_FIRST + STOP_BATCH, 1, 64'h1a);

      // A 64 KiB Write of function 1 whose reads fill every slot behind a
      // held back end is stopped, so its packet is the data of those reads
      // cut with TUSER.
      begin
        automatic int job = STOP_FIRST + 2 * STOP_BATCH;
        func_lo  = 1;
        func_hi  = 1;
        hold_h2d = 1'b1;
        big_job  = 1'b1;
        issue_jobs(job, 1, 1'b1);
        big_job = 1'b0;
        repeat (1500) @(posedge clk);
        @(negedge clk);
        stop_funcs(64'h02);
        hold_h2d = 1'b0;
        while (fins + dropped < HOLD_FIRST) @(posedge clk);
        if (!pkt_user[job] || reads_of[job] != NUM_RD || pkt_bytes[job] != 512 * NUM_RD) begin
          $error(
              "stopped 64 KiB Write: %0d reads, packet of %0d bytes with TUSER %b, expected %0d reads, %0d bytes with TUSER",
              reads_of[job], pkt_bytes[job], pkt_user[job], NUM_RD, 512 * NUM_RD);
          errors++;
        end
        release_stops(64'h02);
      end
      repeat (50) @(posedge clk);
      $display("stops: %0d jobs of stopped functions, %0d packets cut, %0d stops in a read cycle",
               count_stopped, count_stop_cut, stop_same_cycle);
      if (stop_same_cycle != 2 || count_stop_cut < 2) begin
        $error("stop cases not reached");
        errors++;
      end
    end
    // The back end holds back the command of a Write. Its reads run ahead, a
    // firmware transfer taken before it finishes, and its packet waits for
    // the command.
    begin
      automatic int fw = HOLD_FIRST;
      automatic int write = HOLD_FIRST + 1;
      func_lo  = 0;
      func_hi  = 0;
      hold_cmd = 1'b1;
      issue_job(fw, 1'b1, 1'b0);
      while (fw_pend.size() != 0) @(posedge clk);
      issue_job(write, 1'b0, 1'b1);
      job_err_at[write]  = -1;
      job_abort[write]   = 1'b0;
      job_rerr_ok[write] = 1'b0;
      repeat (1500) @(posedge clk);
      if (!fin_seen[fw] || reads_of[write] == 0 || pkt_bytes[write] != 0) begin
        $error(
            "held Write command: firmware job finished %0b, %0d reads of the Write, %0d H2D bytes",
            fin_seen[fw], reads_of[write], pkt_bytes[write]);
        errors++;
      end
      hold_cmd = 1'b0;
      while (fins + dropped < issued) @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (!idle) begin
      $error("rdma_idle low at the end");
      errors++;
    end

    $display(
        "jobs: %0d firmware, %0d walk errors, %0d read errors, %0d aborted, %0d cut short, %0d dropped by reset",
        count_fw, count_walk_err, count_rerr, count_abort, count_cut, dropped);
    $display("reads: %0d, %0d beats interleaved with another read", reads_issued,
             reads_interleaved);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
