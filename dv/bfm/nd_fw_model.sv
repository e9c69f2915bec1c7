// Firmware CPU on the firmware port: mailbox, admin commands, events

module nd_fw_model
  import nd_tb_pkg::*;
#(
    parameter int NUM_IOQ = 128
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [15:0] awaddr,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [15:0] araddr,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        irq
);

  `include "nd_regmap.vh"

nd_axil_master #(
      .ADDR_W(16)
  ) bus (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awuser (),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .aruser (),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  localparam bit [7:0] ADM_DELETE_SQ = 8'h00;
  localparam bit [7:0] ADM_CREATE_SQ = 8'h01;
  localparam bit [7:0] ADM_DELETE_CQ = 8'h04;
  localparam bit [7:0] ADM_CREATE_CQ = 8'h05;
  localparam bit [7:0] ADM_IDENTIFY = 8'h06;
  localparam bit [7:0] ADM_ABORT = 8'h08;
  localparam bit [7:0] ADM_SET_FEATURES = 8'h09;
  localparam bit [7:0] ADM_AER = 8'h0C;

  bit enabled = 1;
  bit auto_shn_ack = 1;
  bit drain_events_enabled = 1;
  bit configured;
  int unsigned poll_interval = 256;
  bit [63:0] events[$];
  bit event_overflow;
  int unsigned mailbox_seen;
  int unsigned posts;
  int unsigned shn_requests;
  int unsigned rst_requests;
  int unsigned aer_held[$];  // tags of pending Asynchronous Event Requests
  int unsigned xfer_errors;
  int unsigned admin_by_func[int];  // admin commands taken, by function
  int unsigned io_by_func[int];  // I/O commands posted back, by function
  int unsigned ns_missed[int];  // I/O of a namespace not attached, by function
  bit owner_written;  // FW_QC_OWNER holds a VF's owner
  bit [31:0] arb_written = FW_ARB_RESET;  // FW_ARB as last written
  // function resets: owner of each held AER, VFs with RIP set as last seen, and
  // what was posted for them
  int aer_owner[int];
  bit resetting[int];
  int unsigned frst_seen[int];
  int unsigned reset_posts[int];
  u64 reset_posted_at[int];

  class nd_deletion;
    int tag;
    int qid;
    bit cq;
    int func;
    bit posted;  // posted at a reset of its function while the deletion ran
  endclass
  nd_deletion deletions[$];
  bit deletion_running;
  int unsigned deletions_done;

  task automatic write(input bit [15:0] addr, input bit [31:0] data);
    bus.write(addr, data);
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data);
    logic [31:0] value;
    bus.read(addr, value);
    data = value;
  endtask

  task automatic post(input int tag, input bit [14:0] status, input bit [31:0] dw0 = 0,
                      input bit [31:0] dw1 = 0);
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    addrs = '{FW_POST_TAG, FW_POST_DW0, FW_POST_DW1, FW_POST_STATUS};
    datas = '{tag, dw0, dw1, {17'd0, status}};
    bus.write_burst(addrs, datas);
    posts++;
  endtask

  task automatic configure();
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    write(FW_IRQ_ENABLE, 32'h3F | (32'h1 << FW_IRQ_FRST_POS));
    write(FW_NS_ACTIVE, 32'hFFFF_FFFF);
    write(FW_COAL_CFG, 32'h0);
    for (int v = 1; v <= NUM_IOQ; v++) begin
      addrs.push_back(FW_COAL_VEC);
      datas.push_back(32'(v) | (32'h1 << FW_COAL_CD_BIT));
    end
    bus.write_burst(addrs, datas);
    configured = 1;
  endtask

  // Identify data through the buffer and a device-to-host transfer
  task automatic identify(int tag, bit [31:0] sqe[16]);
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    bit [31:0] status;
    bit [31:0] previous;
    int cns = sqe[10][7:0];
    for (int off = 0; off < 4096; off += 4) begin
      bit [31:0] word;
      for (int b = 0; b < 4; b++) word[8*b+:8] = pattern_byte(SALT_IDENT + cns, off + b);
      addrs.push_back(FW_BUF_BASE + off);
      datas.push_back(word);
    end
    bus.write_burst(addrs, datas);
    read(FW_XFER_STATUS, previous);
    addrs = '{
        FW_XFER_TAG,
        FW_XFER_CTRL,
        FW_XFER_LEN,
        FW_XFER_OFF,
        FW_XFER_DPTR0,
        FW_XFER_DPTR1,
        FW_XFER_DPTR2,
        FW_XFER_DPTR3,
        FW_XFER_START
    };
    datas = '{
        tag,
        32'h1 | (32'(sqe[0][15:14]) << FW_XFER_PSDT_LSB),
        4096,
        0,
        sqe[6],
        sqe[7],
        sqe[8],
        sqe[9],
        1
    };
    bus.write_burst(addrs, datas);
    do begin
      repeat (16) @(posedge clk);
      read(FW_XFER_STATUS, status);
    end while (status[15:0] == previous[15:0]);
    if (status[FW_XFER_ERR_BIT]) begin
      xfer_errors++;
      write(FW_XFER_STATUS, 1 << FW_XFER_ERR_BIT);
    end
    write(FW_IRQ_STATUS, 1 << FW_IRQ_XFER_BIT);
  endtask

  // The owner goes first, so that a queue of a VF never takes the owner of
  // the queue created before it. The PF's queues need the register only after
  // a VF's, because an owner of 0 takes the global QID.
  task automatic write_owner(int func, int local_qid, ref logic [15:0] addrs[$],
                             ref logic [31:0] datas[$]);
    if (func == 0 && !owner_written) return;
    addrs.push_back(FW_QC_OWNER);
    datas.push_back(32'(func) | (32'(local_qid) << FW_QC_OWNER_LOCAL_LSB));
    owner_written = (func != 0);
  endtask

  // Queue IDs and vectors of a function's admin commands are local, and the
  // firmware places them in the function's ranges.
  task automatic handle(int tag, int func, int sqid, int local_sqid, bit [31:0] sqe[16]);
    bit [7:0] opcode = sqe[0][7:0];
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    bit admin_sq = (func == 0) ? (sqid == 0) : (local_sqid == 0);
    nd_func range = func_entry(func);
    int qid = range.qbase + sqe[10][15:0];
    mailbox_seen++;
    if (resetting.exists(func) && resetting[func]) begin
      bit [31:0] status;
      func_ctl_status(func, status);
      if (status[FW_FUNC_RIP_POS]) begin
        post_for_reset(tag, func);
        return;
      end
      resetting[func] = 0;
    end
    if (!admin_sq) begin
      // I/O commands the hardware does not execute
      if (opcode <= 8'h02 && (sqe[1] == 0 || sqe[1] > 32 || !range.ns_attach[5'(sqe[1]-1)]))
        ns_missed[func]++;
      io_by_func[func]++;
      post(tag, 15'h0001);
      return;
    end
    admin_by_func[func]++;
    case (opcode)
      ADM_CREATE_CQ: begin
        write_owner(func, sqe[10][15:0], addrs, datas);
        addrs = {addrs, FW_QC_QID, FW_QC_BASE_LO, FW_QC_BASE_HI, FW_QC_SIZE, FW_QC_CQ_ATTR};
        datas = {
          datas,
          32'(qid),
          sqe[6],
          sqe[7],
          32'(sqe[10][31:16]),
          32'(range.vbase + sqe[11][31:16]) | (32'(sqe[11][1]) << FW_QC_IEN_BIT)
        };
        addrs.push_back(FW_QC_CREATE);
        datas.push_back(1);
        bus.write_burst(addrs, datas);
        post(tag, 15'h0000);
      end
      ADM_CREATE_SQ: begin
        write_owner(func, sqe[10][15:0], addrs, datas);
        addrs = {addrs, FW_QC_QID, FW_QC_BASE_LO, FW_QC_BASE_HI, FW_QC_SIZE, FW_QC_SQ_ATTR};
        datas = {
          datas,
          32'(qid),
          sqe[6],
          sqe[7],
          32'(sqe[10][31:16]),
          32'(range.qbase + sqe[11][31:16]) | (32'(sqe[11][2:1]) << FW_QC_QPRIO_LSB)
        };
        addrs.push_back(FW_QC_CREATE);
        datas.push_back(0);
        bus.write_burst(addrs, datas);
        post(tag, 15'h0000);
      end
      ADM_DELETE_SQ, ADM_DELETE_CQ: begin
        nd_deletion d = new();
        d.tag  = tag;
        d.qid  = qid;
        d.cq   = (opcode == ADM_DELETE_CQ);
        d.func = func;
        deletions.push_back(d);
      end
      ADM_IDENTIFY: begin
        identify(tag, sqe);
        post(tag, 15'h0000);
      end
      ADM_AER: begin
        // one that arrives during a controller reset is released at once
        bit [31:0] ctl;
        read(FW_CTL_STATUS, ctl);
        if (ctl[FW_CTL_EN_BIT]) begin
          aer_held.push_back(tag);
          aer_owner[tag] = func;
        end else post(tag, 15'h0007);
      end
      ADM_SET_FEATURES: begin
        set_features(sqe[10][7:0], sqe[11]);
        post(tag, 15'h0000);
      end
      ADM_ABORT: begin
        abort_command(range.qbase + sqe[10][15:0], sqe[10][31:16]);
        post(tag, 15'h0000);
      end
      default: post(tag, 15'h0001);
    endcase
  endtask

  // Set Features: Arbitration, Interrupt Coalescing, Interrupt Vector Configuration
  localparam bit [7:0] FID_ARBITRATION = 8'h01;
  localparam bit [7:0] FID_COALESCING = 8'h08;
  localparam bit [7:0] FID_VECTOR_CONFIG = 8'h09;

  bit [31:0] coal_cfg;
  bit coal_cd[int];
  int unsigned aborts_done;

  function automatic bit coalescing_disabled(int vector);
    return coal_cd.exists(vector) ? coal_cd[vector] : (vector != 0);
  endfunction

  // The vector register copies THR and TIME when it is written, so a new
  // threshold or time is written again to every vector with its own CD.
  task automatic set_features(bit [7:0] fid, bit [31:0] value);
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    case (fid)
      FID_ARBITRATION: begin
        arb_written = value & 32'hFFFF_FF07;
        write(FW_ARB, arb_written);
      end
      FID_COALESCING: begin
        coal_cfg = value & 32'h0000_FFFF;
        addrs.push_back(FW_COAL_CFG);
        datas.push_back(coal_cfg);
        for (int v = 0; v <= NUM_IOQ; v++) begin
          addrs.push_back(FW_COAL_VEC);
          datas.push_back(32'(v) | (32'(coalescing_disabled(v)) << FW_COAL_CD_BIT));
        end
        bus.write_burst(addrs, datas);
      end
      FID_VECTOR_CONFIG: begin
        coal_cd[value[15:0]] = value[16];
        write(FW_COAL_VEC, 32'(value[7:0]) | (32'(value[16]) << FW_COAL_CD_BIT));
      end
      default: ;
    endcase
  endtask

  // Abort of one command: its CID, then the request for its SQ
  task automatic abort_command(int sqid, int cid);
    bit [31:0] status;
    write(FW_ABORT_CID, cid);
    write(FW_ABORT_REQ, 32'(sqid) | (32'h1 << FW_ABORT_BY_CID_BIT));
    do read(FW_ABORT_STATUS, status); while (status[FW_ABORT_BUSY_BIT]);
    aborts_done++;
  endtask

  task automatic drain_mailbox();
    bit [31:0] count;
    bit [31:0] entry;
    bit [31:0] sqe[16];
    read(FW_MB_STATUS, count);
    repeat (count[5:0]) begin
      read(FW_MB_ENTRY, entry);
      for (int i = 0; i < 16; i++) read(FW_MB_SQE + 4 * i, sqe[i]);
      write(FW_MB_POP, 1);
      handle(entry[FW_MB_TAG_LSB+:10], entry[FW_MB_FUNC_LSB+:6], entry[FW_MB_SQID_LSB+:8],
             entry[FW_MB_LOCAL_SQID_LSB+:8], sqe);
    end
  endtask

  task automatic drain_events();
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    read(FW_EV_STATUS, status);
    if (status[FW_EV_OVF_BIT]) begin
      event_overflow = 1;
      write(FW_EV_STATUS, 1 << FW_EV_OVF_BIT);
    end
    repeat (status[5:0]) begin
      read(FW_EV_LO, low);
      read(FW_EV_HI, high);
      write(FW_EV_POP, 1);
      events.push_back({high, low});
    end
  endtask

  task automatic run_deletions();
    bit [31:0] status;
    if (deletions.size() == 0) return;
    if (!deletion_running) begin
      write(FW_QDEL_REQ, deletions[0].qid | (32'(deletions[0].cq) << FW_QDEL_CQ_BIT));
      deletion_running = 1;
      return;
    end
    read(FW_QDEL_STATUS, status);
    if (status[FW_QDEL_DONE_BIT]) begin
      nd_deletion d = deletions.pop_front();
      if (status[15:8] != d.qid[7:0] || status[FW_QDEL_DONE_CQ_BIT] != d.cq)
        fail($sformatf(
             "firmware: deletion done names QID %0d CQ %0d, expected %0d %0d",
             status[15:8],
             status[FW_QDEL_DONE_CQ_BIT],
             d.qid,
             d.cq
             ));
      write(FW_QDEL_STATUS, 1 << FW_QDEL_DONE_BIT);
      deletion_running = 0;
      deletions_done++;
      if (!d.posted) post(d.tag, 15'h0000);
    end
  endtask

  task automatic service();
    bit [31:0] status;
    read(FW_IRQ_STATUS, status);
    if (status[FW_IRQ_SHN_BIT]) begin
      shn_requests++;
      if (auto_shn_ack) begin
        write(FW_IRQ_STATUS, 1 << FW_IRQ_SHN_BIT);
        write(FW_SHN_ACK, 1);
      end
    end
    if (status[FW_IRQ_RST_BIT]) begin
      rst_requests++;
      write(FW_IRQ_STATUS, 1 << FW_IRQ_RST_BIT);
    end
    if (status[FW_IRQ_XFER_BIT]) write(FW_IRQ_STATUS, 1 << FW_IRQ_XFER_BIT);
    if (status[FW_IRQ_FRST_POS]) take_func_resets();
    if (status[FW_IRQ_MB_BIT]) drain_mailbox();
    if (status[FW_IRQ_RST_BIT]) begin
      // release every command held, the completions are discarded
      while (aer_held.size() > 0) post(aer_held.pop_front(), 15'h0007);
      while (deletions.size() > 0) begin
        nd_deletion d = deletions.pop_front();
        if (!d.posted) post(d.tag, 15'h0007);
      end
      deletion_running = 0;
    end
    if (status[FW_IRQ_EV_BIT] && drain_events_enabled) drain_events();
    run_deletions();
  endtask

  // one entry of the function table, in the order the registers sit
  task automatic set_function(int func, int qbase, int qcount, int vbase, int vcount, int tag_quota,
                              bit [31:0] ns_attach, bit online);
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    addrs = '{
        FW_FUNC_SEL,
        FW_FUNC_QUEUES,
        FW_FUNC_VECTORS,
        FW_FUNC_TAG_QUOTA,
        FW_FUNC_NS_ATTACH,
        FW_FUNC_ONLINE
    };
    datas = '{
        func,
        32'(qbase) | (32'(qcount) << FW_FUNC_COUNT_LSB),
        32'(vbase) | (32'(vcount) << FW_FUNC_COUNT_LSB),
        tag_quota,
        ns_attach,
        online
    };
    bus.write_burst(addrs, datas);
  endtask

  task automatic set_function_field(int func, bit [15:0] offset, bit [31:0] value);
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    addrs = '{FW_FUNC_SEL, offset};
    datas = '{func, value};
    bus.write_burst(addrs, datas);
  endtask

  // CSTS and CC of one function, with RIP in bit 4
  task automatic func_ctl_status(input int func, output bit [31:0] value);
    logic [31:0] data;
    bus.acquire();
    @(posedge clk);
    bus.write_raw(FW_FUNC_SEL, func, 4'hF);
    bus.read_raw(FW_FUNC_CTL_STATUS, data);
    bus.release_bus();
    value = data;
  endtask

  // the completion of a command of a VF in reset, which the block discards
  task automatic post_for_reset(int tag, int func);
    post(tag, 15'h0007);
    reset_posts[func]++;
    reset_posted_at[func] = cycle;
  endtask

  // Every command of the VF that firmware holds is posted, then its bit cleared.
  task automatic release_function(int func);
    int unsigned keep[$];
    foreach (aer_held[i])
      if (aer_owner.exists(aer_held[i]) && aer_owner[aer_held[i]] == func)
        post_for_reset(aer_held[i], func);
      else keep.push_back(aer_held[i]);
    aer_held = keep;
    for (int i = deletions.size() - 1; i >= 0; i--) begin
      if (deletions[i].func != func || deletions[i].posted) continue;
      post_for_reset(deletions[i].tag, func);
      // the running deletion is left to finish in the block
      if (i == 0 && deletion_running) deletions[i].posted = 1;
      else deletions.delete(i);
    end
  endtask

  task automatic take_func_resets();
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] bits;
    read(FW_FUNC_RST_LO_ADDR, low);
    read(FW_FUNC_RST_HI_ADDR, high);
    bits = {high, low};
    for (int f = 1; f < 64; f++)
      if (bits[f]) begin
        resetting[f] = 1;
        frst_seen[f]++;
        release_function(f);
      end
    if (low != 0) write(FW_FUNC_RST_LO_ADDR, low);
    if (high != 0) write(FW_FUNC_RST_HI_ADDR, high);
  endtask

  function automatic void forget();
    aer_owner.delete();
    resetting.delete();
    coal_cd.delete();
    owner_written = 0;
    arb_written   = FW_ARB_RESET;
    aer_held.delete();
    deletions.delete();
    deletion_running = 0;
    configured = 0;
    bus.busy = 0;
  endfunction

  initial begin
    forever begin
      if (rst_n !== 1'b1) begin
        forget();
        @(posedge rst_n);
      end
      fork
        begin : service_loop
          @(posedge clk);
          if (!configured) configure();
          forever begin
            if (enabled) service();
            repeat (4) @(posedge clk);
            fork
              wait (irq === 1'b1);
              repeat (poll_interval) @(posedge clk);
              wait (deletion_running);
            join_any
            disable fork;
            @(posedge clk);
          end
        end
        @(negedge rst_n);
      join_any
      disable fork;
      forget();
    end
  end

endmodule
