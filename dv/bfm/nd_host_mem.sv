// Host memory behind the PCIe endpoint, an AXI4 slave

module nd_host_mem
  import nd_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  7:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  5:0] awuser,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  7:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  7:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  5:0] aruser,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  7:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  // settings, changed by tests between phases
  int unsigned read_latency = 20;
  int unsigned read_jitter = 0;  // each read takes up to this many cycles more
  int list_read_latency = -1;  // PRP and SGL list reads, read_latency when negative
  int unsigned list_read_jitter = 0;  // up to this many cycles more on each list read
  int unsigned list_line_latency[u64];  // list reads that touch one of these lines
  bit hold_data_b = 0;  // data write responses wait until a test sets their due cycle
  int priority_b_id = -1;  // a due response of this write ID goes ahead of the other IDs
  int unsigned write_latency = 20;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  bit reorder = 1;
  bit interleave = 1;
  bit log_writes = 1;
  int unsigned max_reads = 256;
  // the Nth read (1-based) whose ID source matches gets SLVERR
  int unsigned fail_read_nth = 0;
  bit [1:0] fail_read_source = 0;
  int unsigned fail_write_nth = 0;
  bit [7:0] fail_write_id = 0;

  localparam bit [1:0] SRC_LIST = 2'd1;  // arid[7:6] of list reads
  localparam bit [7:0] ID_DATA_WRITE = 8'h03;

  class nd_rd_burst;
    bit [7:0] id;
    bit [5:0] func;
    u64 addr;
    int len;
    int size;
    int beat;
    u64 due;
    bit [1:0] resp;
  endclass

  class nd_wr_burst;
    bit [7:0] id;
    bit [5:0] func;
    u64 addr;
    int len;
    int size;
    u64 aw_cycle;
  endclass

  class nd_wr_record;
    u64 cycle;
    bit [7:0] id;
    bit [5:0] func;
    u64 addr;
    int len;
    bit [255:0] data[$];
    bit [31:0] strb[$];
    bit [1:0] resp;
  endclass

  class nd_b_entry;
    bit [7:0] id;
    bit [1:0] resp;
    u64 due;
  endclass

  nd_rd_burst reads[$];
  nd_rd_burst current;
  nd_wr_burst aw_queue[$];
  bit [255:0] w_data[$];
  bit [31:0] w_strb[$];
  bit w_last[$];
  nd_b_entry b_queue[$];
  nd_b_entry b_current;
  nd_wr_record write_log[$];
  int unsigned reads_seen_by_source[4];
  int unsigned writes_seen_by_id[256];
  u64 write_bytes;
  u64 read_beats;
  // transactions by the function they carry, and reads by source and function
  int unsigned reads_by_func[int];
  int unsigned writes_by_func[int];
  int unsigned reads_by_source_func[int][int];
  int unsigned writes_by_id_func[int][int];

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic void clear_state();
    reads.delete();
    current = null;
    aw_queue.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    b_queue.delete();
    b_current = null;
  endfunction

  // oldest-per-ID bursts that are due
  function automatic nd_rd_burst pick_read();
    nd_rd_burst eligible[$];
    bit [255:0] seen_id;
    seen_id = '0;
    foreach (reads[i]) begin
      if (seen_id[reads[i].id]) continue;
      seen_id[reads[i].id] = 1;
      if (reads[i].due <= cycle) eligible.push_back(reads[i]);
      if (!reorder) break;
    end
    if (eligible.size() == 0) return null;
    return eligible[$urandom_range(eligible.size()-1, 0)];
  endfunction

  function automatic nd_b_entry pick_b();
    nd_b_entry eligible[$];
    bit [255:0] seen_id;
    int index[$];
    seen_id = '0;
    foreach (b_queue[i]) begin
      if (seen_id[b_queue[i].id]) continue;
      seen_id[b_queue[i].id] = 1;
      if (b_queue[i].due <= cycle) begin
        eligible.push_back(b_queue[i]);
        index.push_back(i);
      end
      if (!reorder) break;
    end
    if (eligible.size() == 0) return null;
    begin
      int pick = $urandom_range(eligible.size() - 1, 0);
      foreach (eligible[i]) if (eligible[i].id == priority_b_id) pick = i;
      b_queue.delete(index[pick]);
      return eligible[pick];
    end
  endfunction

  function automatic void remove_read(nd_rd_burst burst);
    foreach (reads[i])
    if (reads[i] == burst) begin
      reads.delete(i);
      return;
    end
  endfunction

  // complete every write burst whose beats have all arrived
  function automatic void retire_writes();
    while (aw_queue.size() > 0 && w_data.size() >= aw_queue[0].len + 1) begin
      nd_wr_burst burst = aw_queue.pop_front();
      nd_wr_record record = new();
      nd_b_entry response = new();
      u64 aligned = burst.addr & ~u64'((1 << burst.size) - 1);
      u64 bytes = u64'(burst.len + 1) << burst.size;
      bit [1:0] resp;
      writes_seen_by_id[burst.id]++;
      resp = err_take(burst.addr, bytes - (burst.addr - aligned), 1);
      if (fail_write_nth != 0 && burst.id == fail_write_id &&
          writes_seen_by_id[burst.id] == fail_write_nth)
        resp = 2'b10;
      record.cycle = cycle;
      record.id = burst.id;
      record.func = burst.func;
      record.addr = burst.addr;
      record.len = burst.len;
      record.resp = resp;
      for (int beat = 0; beat <= burst.len; beat++) begin
        bit [255:0] data = w_data.pop_front();
        bit [31:0] strb = w_strb.pop_front();
        bit last = w_last.pop_front();
        if (last != (beat == burst.len))
          fail($sformatf(
               "host W: WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h",
               last,
               beat,
               burst.len + 1,
               burst.addr
               ));
        if (resp == 2'b00) mem_wr_beat(aligned + (u64'(beat) << burst.size), data, strb);
        write_bytes += $countones(strb);
        if (log_writes) begin
          record.data.push_back(data);
          record.strb.push_back(strb);
        end
      end
      if (log_writes) write_log.push_back(record);
      response.id   = burst.id;
      response.resp = resp;
      response.due  = (hold_data_b && burst.id == ID_DATA_WRITE) ? '1 : cycle + write_latency;
      b_queue.push_back(response);
    end
  endfunction

  initial begin
    awready = 0;
    wready = 0;
    arready = 0;
    bvalid = 0;
    rvalid = 0;
    bid = 0;
    bresp = 0;
    rid = 0;
    rdata = 0;
    rresp = 0;
    rlast = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      bvalid  <= 0;
      rvalid  <= 0;
      rlast   <= 0;
    end else begin
      // address and data intake
      if (arvalid && arready) begin
        automatic nd_rd_burst burst = new();
        u64 bytes;
        burst.id   = arid;
        burst.func = aruser;
        burst.addr = araddr;
        burst.len  = arlen;
        burst.size = arsize;
        burst.beat = 0;
        burst.due  = cycle + read_latency;
        if (read_jitter > 0) burst.due += $urandom_range(read_jitter, 0);
        if (arid[7:6] == SRC_LIST && list_read_latency >= 0) burst.due = cycle + list_read_latency;
        if (arid[7:6] == SRC_LIST && list_read_jitter > 0)
          burst.due += $urandom_range(list_read_jitter, 0);
        if (arid[7:6] == SRC_LIST && list_line_latency.num() > 0)
          for (u64 line = araddr & ~u64'(63); line < araddr + 32 * (arlen + 1); line += 64)
          if (list_line_latency.exists(line) && cycle + list_line_latency[line] > burst.due)
            burst.due = cycle + list_line_latency[line];
        bytes = u64'(arlen + 1) << arsize;
        burst.resp = err_take(araddr, bytes - (araddr & ((1 << arsize) - 1)), 0);
        reads_seen_by_source[arid[7:6]]++;
        reads_by_func[aruser]++;
        reads_by_source_func[arid[7:6]][aruser]++;
        if (fail_read_nth != 0 && arid[7:6] == fail_read_source &&
            reads_seen_by_source[arid[7:6]] == fail_read_nth)
          burst.resp = 2'b10;
        reads.push_back(burst);
      end
      if (awvalid && awready) begin
        automatic nd_wr_burst burst = new();
        burst.id   = awid;
        burst.func = awuser;
        burst.addr = awaddr;
        writes_by_func[awuser]++;
        writes_by_id_func[awid][awuser]++;
        burst.len = awlen;
        burst.size = awsize;
        burst.aw_cycle = cycle;
        aw_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_last.push_back(wlast);
      end
      retire_writes();

      // read data
      if (rvalid && rready) begin
        read_beats++;
        current.beat++;
        if (current.beat > current.len) begin
          remove_read(current);
          current = null;
        end else if (interleave) begin
          current = null;
        end
      end
      if (!(rvalid && !rready)) begin
        if (current == null || !interleave) begin
          if (current == null) current = pick_read();
        end
        if (current != null && chance(r_valid_pct)) begin
          automatic
          u64
          beat_addr = (current.addr & ~u64'((1 << current.size) - 1)) +
              (u64'(current.beat) << current.size);
          rvalid <= 1;
          rid <= current.id;
          rdata <= mem_rd_beat(beat_addr);
          rresp <= current.resp;
          rlast <= (current.beat == current.len);
        end else begin
          rvalid <= 0;
          rlast  <= 0;
        end
      end

      // write responses
      if (bvalid && bready) b_current = null;
      if (!(bvalid && !bready)) begin
        if (b_current == null) b_current = pick_b();
        if (b_current != null && chance(b_valid_pct)) begin
          bvalid <= 1;
          bid <= b_current.id;
          bresp <= b_current.resp;
        end else begin
          bvalid <= 0;
        end
      end

      arready <= chance(ar_ready_pct) && (reads.size() < max_reads);
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);
    end
  end

endmodule
