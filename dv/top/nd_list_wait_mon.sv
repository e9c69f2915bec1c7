// Segment requests of the movers that wait on a list line, seen at the walker's ports

module nd_list_wait_mon
  import nd_tb_pkg::*;
#(
    parameter int NUM_TAGS = 1024,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tags_pwl_valid,
    input logic             tags_pwl_ready,
    input logic [TAG_W-1:0] tags_pwl_tag,
    input logic [    127:0] tags_pwl_dptr,
    input logic             rdma_seg_req_valid,
    input logic             rdma_seg_req_ready,
    input logic [TAG_W-1:0] rdma_seg_req_tag,
    input logic             rdma_seg_rsp_valid,
    input logic             rdma_seg_rsp_ready,
    input logic [     63:0] rdma_seg_rsp_addr,
    input logic             rdma_seg_rsp_bucket,
    input logic             wdma_seg_req_valid,
    input logic             wdma_seg_req_ready,
    input logic [TAG_W-1:0] wdma_seg_req_tag,
    input logic             wdma_seg_rsp_valid,
    input logic             wdma_seg_rsp_ready,
    input logic [     63:0] wdma_seg_rsp_addr,
    input logic             wdma_seg_rsp_bucket,
    input logic             ptrwalk_arvalid,
    input logic             ptrwalk_arready,
    input logic [      7:0] ptrwalk_arid,
    input logic [     63:0] ptrwalk_araddr,
    input logic             ptrwalk_rvalid,
    input logic [      7:0] rd_rid,
    input logic             rd_rlast
);

  nd_cmd by_tag[int];
  u64 line_of_id[int];
  u64 line_seen[u64];  // cycle in which a list line last arrived
  u64 line_first[u64];  // and first arrived since its command's load
  u64 line_asked[u64];  // cycle of the last read address of a list line
  u64 load_cycle[int];
  u64 rdma_start[$];
  int rdma_tags[$];
  u64 wdma_start[$];
  int wdma_tags[$];
  // a request waits from its first valid cycle, before the walker takes it
  bit rdma_asking;
  bit wdma_asking;
  u64 rdma_first;
  u64 wdma_first;

  function automatic nd_cmd find_cmd(bit [127:0] dptr);
    foreach (commands[k])
    if ({commands[k].prp2, commands[k].prp1} == dptr && !commands[k].cqe_seen) return commands[k];
    return null;
  endfunction

  function automatic void load(int tag, bit [127:0] dptr);
    nd_cmd c = find_cmd(dptr);
    by_tag[tag] = c;
    load_cycle[tag] = cycle;
    if (c == null) return;
    if (list_first_cmd == null) list_first_cmd = c;
    map_list_from(c);
    // list pages are reused once their command has completed
    foreach (c.list_pages[i]) begin
      line_seen.delete(c.list_pages[i]);
      line_first.delete(c.list_pages[i]);
    end
  endfunction

  function automatic nd_list_wait classify(int tag, nd_cmd c, u64 start, u64 line, u64 ready,
                                           string mover);
    nd_list_wait w = new();
    w.mover = mover;
    w.sqid = c.sqid;
    w.cid = c.cid;
    w.start = start;
    w.line = line;
    w.ready = ready;
    w.asked = line_asked.exists(line) ? line_asked[line] : 0;
    w.from = c.list_from.exists(line) ? c.list_from[line] : 0;
    w.known = c.list_from.exists(line);
    w.from_at = 0;
    if (w.known && w.from == '1) begin
      w.from_at = load_cycle[tag];
    end else if (w.known) begin
      u64 from_end = c.list_from_end[line];
      w.known = line_first.exists(w.from) && line_first.exists(from_end);
      if (w.known)
        w.from_at = (line_first[from_end] > line_first[w.from]) ? line_first[from_end] :
            line_first[w.from];
    end

    // a wait whose pointer is unknown counts as outside the limit
    w.chained = w.known && chain_limited(w.from_at, start, list_read_cycles);
    return w;
  endfunction

  // The answer came from the entry in list line seg.line. The request waited on
  // that line if the line arrived after the request was taken.
  function automatic void answer(int tag, u64 start, u64 addr, bit bucket, string mover);
    nd_cmd c;
    nd_seg hit;
    u64 first;
    u64 ready;
    if (!list_watch || !by_tag.exists(tag) || by_tag[tag] == null) return;
    list_answers++;
    list_answer_cycles += cycle - start;
    if (cycle - start > list_answer_max) list_answer_max = cycle - start;
    if (bucket) return;
    c   = by_tag[tag];
    hit = null;
    foreach (c.segs[i])
    if (!c.segs[i].bucket && addr >= c.segs[i].addr && addr < c.segs[i].addr + c.segs[i].len) begin
      hit = c.segs[i];
      break;
    end
    if (hit == null || hit.line == '1 || c.list_pages.size() == 0) return;
    first = c.list_pages[0];
    if (!line_seen.exists(first) || start < line_seen[first]) begin
      list_first_waits++;
      return;
    end
    if (hit.line != first) list_later_lines++;
    ready = line_seen.exists(hit.line) ? line_seen[hit.line] : cycle;
    if (ready > start) begin
      nd_list_wait w = classify(tag, c, start, hit.line, ready, mover);
      string note = list_wait_text(w);
      list_waits++;
      list_wait_cycles += ready - start;
      if (w.chained) list_chain_waits++;
      list_wait_log.push_back(w);
      $display(
          "list wait %0d: %s request of SQ %0d CID %0d at %0d, list line 0x%0h at %0d, %0d cycles, %s",
          list_waits, mover, c.sqid, c.cid, start, hit.line, ready, ready - start, note);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      by_tag.delete();
      load_cycle.delete();
      line_of_id.delete();
      rdma_start.delete();
      rdma_tags.delete();
      wdma_start.delete();
      wdma_tags.delete();
      rdma_asking = 0;
      wdma_asking = 0;
    end else begin
      if (tags_pwl_valid && tags_pwl_ready && list_watch) load(tags_pwl_tag, tags_pwl_dptr);
      if (ptrwalk_arvalid && ptrwalk_arready) begin
        line_of_id[ptrwalk_arid]   = ptrwalk_araddr;
        line_asked[ptrwalk_araddr] = cycle;
      end
      if (ptrwalk_rvalid && rd_rlast && line_of_id.exists(rd_rid)) begin
        line_seen[line_of_id[rd_rid]] = cycle;
        if (!line_first.exists(line_of_id[rd_rid])) line_first[line_of_id[rd_rid]] = cycle;
      end

      if (rdma_seg_rsp_valid && rdma_seg_rsp_ready && rdma_start.size() > 0)
        answer(rdma_tags.pop_front(), rdma_start.pop_front(), rdma_seg_rsp_addr,
               rdma_seg_rsp_bucket, "nd_rdma");
      if (wdma_seg_rsp_valid && wdma_seg_rsp_ready && wdma_start.size() > 0)
        answer(wdma_tags.pop_front(), wdma_start.pop_front(), wdma_seg_rsp_addr,
               wdma_seg_rsp_bucket, "nd_wdma");
      if (rdma_seg_req_valid && !rdma_asking) rdma_first = cycle;
      if (wdma_seg_req_valid && !wdma_asking) wdma_first = cycle;
      rdma_asking = rdma_seg_req_valid && !rdma_seg_req_ready;
      wdma_asking = wdma_seg_req_valid && !wdma_seg_req_ready;
      if (rdma_seg_req_valid && rdma_seg_req_ready) begin
        rdma_start.push_back(rdma_first);
        rdma_tags.push_back(rdma_seg_req_tag);
      end
      if (wdma_seg_req_valid && wdma_seg_req_ready) begin
        wdma_start.push_back(wdma_first);
        wdma_tags.push_back(wdma_seg_req_tag);
      end
    end
  end

endmodule

bind nd_ptrwalk nd_list_wait_mon #(
    .NUM_TAGS(NUM_TAGS)
) u_list_wait_mon (
    .clk                (clk),
    .rst_n              (rst_n),
    .tags_pwl_valid     (tags_pwl_valid),
    .tags_pwl_ready     (tags_pwl_ready),
    .tags_pwl_tag       (tags_pwl_tag),
    .tags_pwl_dptr      (tags_pwl_dptr),
    .rdma_seg_req_valid (rdma_seg_req_valid),
    .rdma_seg_req_ready (rdma_seg_req_ready),
    .rdma_seg_req_tag   (rdma_seg_req_tag),
    .rdma_seg_rsp_valid (rdma_seg_rsp_valid),
    .rdma_seg_rsp_ready (rdma_seg_rsp_ready),
    .rdma_seg_rsp_addr  (rdma_seg_rsp_addr),
    .rdma_seg_rsp_bucket(rdma_seg_rsp_bucket),
    .wdma_seg_req_valid (wdma_seg_req_valid),
    .wdma_seg_req_ready (wdma_seg_req_ready),
    .wdma_seg_req_tag   (wdma_seg_req_tag),
    .wdma_seg_rsp_valid (wdma_seg_rsp_valid),
    .wdma_seg_rsp_ready (wdma_seg_rsp_ready),
    .wdma_seg_rsp_addr  (wdma_seg_rsp_addr),
    .wdma_seg_rsp_bucket(wdma_seg_rsp_bucket),
    .ptrwalk_arvalid    (ptrwalk_arvalid),
    .ptrwalk_arready    (ptrwalk_arready),
    .ptrwalk_arid       (ptrwalk_arid),
    .ptrwalk_araddr     (ptrwalk_araddr),
    .ptrwalk_rvalid     (ptrwalk_rvalid),
    .rd_rid             (rd_rid),
    .rd_rlast           (rd_rlast)
);
