// List reads of a command taken by the host after its CQE, at module scope

// The model logs a CQE when its data beat retires, which can be a while after
// its address, so list reads taken in the last 1,024 cycles are kept and
// checked again against every CQE as it is logged.
localparam int LATE_LIST_RECENT = 1024;
localparam int LATE_LIST_SHOWN = 20;

class nd_list_read;
  u64 start;
  u64 accept;
  u64 addr;
  int beats;
  bit [7:0] id;
endclass

nd_cmd list_closed_by[u64];  // line of the list of a completed command
nd_list_read list_recent[$];
bit list_ar_waiting;
u64 list_ar_start;
int unsigned late_list_reads;
u64 late_list_worst;  // most cycles from a CQE address to the taking of a read of its list

// A line still belongs to the completed command unless a newer open command
// has since been given the memory for its own list.
function automatic bit late_list_line(nd_cmd closed, u64 line);
  return !(list_span_owner.exists(line) && list_span_owner[line] != closed);
endfunction

// The CQE address must come after the host has taken every read of the list,
// so a read taken in the first cycle of the CQE address is late too.
function automatic bit late_list_taken(nd_list_read read, nd_cmd closed);
  return read.accept >= closed.cqe_start;
endfunction

function automatic void late_list_flag(nd_list_read read, nd_cmd closed, u64 line);
  u64 after = read.accept - closed.cqe_start;
  late_list_reads++;
  if (after > late_list_worst) late_list_worst = after;
  if (late_list_reads <= LATE_LIST_SHOWN)
    fail($sformatf(
         "list read 0x%0h (ID %h) presented at %0d and taken at %0d, not before the CQE address of SQ %0d CID %0d at %0d, whose list holds line 0x%0h",
         read.addr,
         read.id,
         read.start,
         read.accept,
         closed.sqid,
         closed.cid,
         closed.cqe_start,
         line
         ));
endfunction

function automatic void late_list_take_read(nd_list_read read);
  u64 last = read.addr + 32 * read.beats - 1;
  for (u64 line = read.addr & ~u64'(63); line <= last; line += 64)
  if (list_closed_by.exists(
          line
      ) && late_list_taken(
          read, list_closed_by[line]
      ) && late_list_line(
          list_closed_by[line], line
      )) begin
    late_list_flag(read, list_closed_by[line], line);
    return;
  end
endfunction

function automatic void late_list_take_cqe(nd_cmd c);
  bit span[u64];
  foreach (c.list_span[i]) begin
    span[c.list_span[i]] = 1;
    list_closed_by[c.list_span[i]] = c;
  end
  foreach (list_recent[r]) begin
    u64 last;
    if (!late_list_taken(list_recent[r], c)) continue;
    last = list_recent[r].addr + 32 * list_recent[r].beats - 1;
    for (u64 line = list_recent[r].addr & ~u64'(63); line <= last; line += 64)
    if (span.exists(line) && late_list_line(c, line)) begin
      late_list_flag(list_recent[r], c, line);
      break;
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    list_closed_by.delete();
    list_recent.delete();
    cqe_log.delete();
    list_ar_waiting = 0;
  end else begin
    if (host_arvalid && !list_ar_waiting) begin
      list_ar_waiting = 1;
      list_ar_start   = cycle;
    end
    if (host_arvalid && host_arready) begin
      list_ar_waiting = 0;
      if (host_arid[7:6] == RID_SRC_PTRWALK) begin
        automatic nd_list_read read = new();
        read.start  = list_ar_start;
        read.accept = cycle;
        read.addr   = host_araddr;
        read.beats  = host_arlen + 1;
        read.id     = host_arid;
        late_list_take_read(read);
        list_recent.push_back(read);
      end
    end
    while (list_recent.size() > 0 && list_recent[0].accept + LATE_LIST_RECENT < cycle)
    void'(list_recent.pop_front());
    while (cqe_log.size() > 0) late_list_take_cqe(cqe_log.pop_front());
  end
end
