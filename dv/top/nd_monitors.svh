// Port monitors of the top-level testbench, at module scope

int unsigned mon_be_open;
bit mon_be_tags[int];
int unsigned mon_rd_open[4];  // by read source
int unsigned mon_wr_open;
int unsigned mon_cqe_aws;
int unsigned mon_msix_aws;
int unsigned mon_host_handshakes;  // AR and AW
int unsigned mon_sqes_fetched;  // a fetch read is issued only with a tag for each SQE

// SQE fetches by SQ, for the arbitration tests
bit fetch_watch;
int fetch_sqes[int];
int fetch_ars[int];
int fetch_max_burst[int];
int fetch_order[$];  // SQ of every fetch, in AR order
int fetch_size[$];
u64 fetch_cycle[$];

// data transactions that must not start after a given cycle
nd_cmd late_watch[$];
u64 late_after;
int unsigned late_faults;

function automatic int sq_of_fetch(u64 addr);
  foreach (sq_table[q])
  if (addr >= sq_table[q].base && addr < sq_table[q].base + u64'(sq_table[q].entries) * 64)
    return q;
  return -1;
endfunction

function automatic bit in_buffer(nd_cmd c, u64 lo, u64 bytes);
  foreach (c.segs[i])
  if (!c.segs[i].bucket && lo < c.segs[i].addr + c.segs[i].len && lo + bytes > c.segs[i].addr)
    return 1;
  return 0;
endfunction

function automatic void check_late(string what, u64 addr, int beats);
  if (cycle <= late_after) return;
  foreach (late_watch[i])
  if (in_buffer(late_watch[i], addr, 32 * beats)) begin
    late_faults++;
    fail($sformatf(
         "%s of SQ %0d CID %0d at 0x%0h at %0d, after its abort took effect at %0d",
         what,
         late_watch[i].sqid,
         late_watch[i].cid,
         addr,
         cycle,
         late_after
         ));
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    mon_be_open = 0;
    mon_be_tags.delete();
    mon_rd_open = '{default: 0};
    mon_wr_open = 0;
    mon_sqes_fetched = 0;
    mon_cqe_aws = 0;
  end else begin
    if (be_cmd_valid && be_cmd_ready) begin
      mon_be_open++;
      mon_be_tags[be_cmd_tag] = 1;
    end
    if (be_done_valid && be_done_ready) begin
      mon_be_open--;
      mon_be_tags.delete(be_done_tag);
    end
    if (host_arvalid && host_arready) begin
      if (host_arid[7:6] == RID_SRC_SQFETCH) mon_sqes_fetched += (host_arlen + 1) / 2;
      mon_rd_open[host_arid[7:6]]++;
      mon_host_handshakes++;
      if (host_arid[7:6] == RID_SRC_RDMA) check_late("data read", host_araddr, host_arlen + 1);
      if (fetch_watch && host_arid[7:6] == RID_SRC_SQFETCH) begin
        int sq;
        int sqes;
        sq   = sq_of_fetch(host_araddr);
        sqes = (host_arlen + 1) / 2;
        if (!fetch_sqes.exists(sq)) begin
          fetch_sqes[sq] = 0;
          fetch_ars[sq] = 0;
          fetch_max_burst[sq] = 0;
        end
        fetch_sqes[sq] += sqes;
        fetch_ars[sq]++;
        if (sqes > fetch_max_burst[sq]) fetch_max_burst[sq] = sqes;
        fetch_order.push_back(sq);
        fetch_size.push_back(sqes);
        fetch_cycle.push_back(cycle);
      end
    end
    if (host_rvalid && host_rready && host_rlast) mon_rd_open[host_rid[7:6]]--;
    if (host_awvalid && host_awready) begin
      mon_wr_open++;
      mon_host_handshakes++;
      if (host_awid == WID_CQ) mon_cqe_aws++;
      if (host_awid == WID_IRQ) mon_msix_aws++;
      if (host_awid == WID_WDMA) check_late("data write", host_awaddr, host_awlen + 1);
    end
    if (host_bvalid && host_bready) mon_wr_open--;
  end
end

// Flushes taken by the back end, by NSID
int unsigned mon_be_flush_by_nsid[bit [31:0]];
always @(posedge clk)
  if (rst_n && be_cmd_valid && be_cmd_ready && be_cmd_flush) begin
    if (!mon_be_flush_by_nsid.exists(be_cmd_nsid)) mon_be_flush_by_nsid[be_cmd_nsid] = 0;
    mon_be_flush_by_nsid[be_cmd_nsid]++;
  end
