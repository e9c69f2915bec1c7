// List line fetches of the pointer walker. The walk pipeline hands over one
// 64-byte line at a time, already owning the tag's line slot it lands in, so
// the buffer space is reserved before the read goes out. Each fetch holds one
// read ID until its line has been written to the line store and the walk
// pipeline has taken the fill.

module nd_ptrwalk_fetch (
    clk,
    rst_n,
    clear,
    alloc_valid,
    alloc_ready,
    alloc_tag,
    alloc_slot,
    alloc_line,
    fill_valid,
    fill_take,
    fill_tag,
    fill_slot,
    fill_err,
    ptrwalk_arvalid,
    ptrwalk_arready,
    ptrwalk_arid,
    ptrwalk_araddr,
    ptrwalk_arlen,
    ptrwalk_rvalid,
    rd_rid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
    line_wr_en,
    line_wr_addr,
    line_wr_data,
    fetch_idle
);

  parameter NUM_TAGS = 1024;
  parameter NUM_IDS = 32;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam ID_W = (NUM_IDS > 1) ? $clog2(NUM_IDS) : 1;
  localparam LINE_AW = TAG_W + 2;
  localparam [AXI_LEN_W-1:0] LINE_BEATS_M1 = 8'd1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire alloc_valid;
  output wire alloc_ready;
  input wire [TAG_W-1:0] alloc_tag;
  input wire alloc_slot;
  input wire [LINE_ADDR_W-1:0] alloc_line;
  output wire fill_valid;
  input wire fill_take;
  output wire [TAG_W-1:0] fill_tag;
  output wire fill_slot;
  output wire fill_err;
  output wire ptrwalk_arvalid;
  input wire ptrwalk_arready;
  output wire [AXI_ID_W-1:0] ptrwalk_arid;
  output wire [ADDR_W-1:0] ptrwalk_araddr;
  output wire [AXI_LEN_W-1:0] ptrwalk_arlen;
  input wire ptrwalk_rvalid;
  input wire [AXI_ID_W-1:0] rd_rid;
  input wire [DATA_W-1:0] rd_rdata;
  input wire [1:0] rd_rresp;
  input wire rd_rlast;
  output wire line_wr_en;
  output wire [LINE_AW-1:0] line_wr_addr;
  output wire [DATA_W-1:0] line_wr_data;
  output wire fetch_idle;

  // one entry per read ID
  reg [NUM_IDS-1:0] used_q;
  reg [NUM_IDS-1:0] queued_q;
  reg [NUM_IDS-1:0] done_q;
  reg [NUM_IDS-1:0] beat_q;
  reg [NUM_IDS-1:0] err_q;
  reg [NUM_IDS-1:0] slot_q;
  reg [TAG_W-1:0] tag_q[0:NUM_IDS-1];
  reg [LINE_ADDR_W-1:0] line_q[0:NUM_IDS-1];

  reg ar_valid_q;
  reg [ID_W-1:0] ar_id_q;
  reg [LINE_ADDR_W-1:0] ar_line_q;
  reg [ID_W-1:0] ar_ptr_q;

  reg r_valid_q;
  reg [ID_W-1:0] r_id_q;
  reg [DATA_W-1:0] r_data_q;
  reg r_err_q;
  reg r_last_q;

  wire free_found;
  wire [ID_W-1:0] free_id;
  wire pick_found;
  wire [ID_W-1:0] pick_id;
  wire done_found;
  wire [ID_W-1:0] done_id;

  nd_ffs #(
      .WIDTH(NUM_IDS)
  ) u_free (
      .in_vec(~used_q),
      .found (free_found),
      .index (free_id)
  );

  nd_rr_pick #(
      .WIDTH(NUM_IDS)
  ) u_pick (
      .req  (queued_q),
      .ptr  (ar_ptr_q),
      .found(pick_found),
      .index(pick_id)
  );

  nd_ffs #(
      .WIDTH(NUM_IDS)
  ) u_done (
      .in_vec(done_q),
      .found (done_found),
      .index (done_id)
  );

  assign alloc_ready = free_found;

  wire ar_load = pick_found && (!ar_valid_q || ptrwalk_arready);
  wire r_write = r_valid_q && used_q[r_id_q];

  // entry flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q   <= {NUM_IDS{1'b0}};
      queued_q <= {NUM_IDS{1'b0}};
      done_q   <= {NUM_IDS{1'b0}};
    end else if (clear) begin
      used_q   <= {NUM_IDS{1'b0}};
      queued_q <= {NUM_IDS{1'b0}};
      done_q   <= {NUM_IDS{1'b0}};
    end else begin
      if (alloc_valid) begin
        used_q[free_id]   <= 1'b1;
        queued_q[free_id] <= 1'b1;
      end
      if (ar_load) begin
        queued_q[pick_id] <= 1'b0;
      end
      if (r_write && r_last_q) begin
        done_q[r_id_q] <= 1'b1;
      end
      if (fill_take) begin
        used_q[done_id] <= 1'b0;
        done_q[done_id] <= 1'b0;
      end
    end
  end

  // entry payload
  always @(posedge clk) begin
    if (alloc_valid) begin
      tag_q[free_id]  <= alloc_tag;
      line_q[free_id] <= alloc_line;
      slot_q[free_id] <= alloc_slot;
      beat_q[free_id] <= 1'b0;
      err_q[free_id]  <= 1'b0;
    end
    if (r_write) begin
      beat_q[r_id_q] <= 1'b1;
      err_q[r_id_q]  <= err_q[r_id_q] || r_err_q;
    end
  end

  // read address, one line per read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_ptr_q   <= {ID_W{1'b0}};
    end else if (clear) begin
      ar_valid_q <= 1'b0;
      ar_ptr_q   <= {ID_W{1'b0}};
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_ptr_q   <= pick_id + 1'b1;
      end else if (ptrwalk_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_q   <= pick_id;
      ar_line_q <= line_q[pick_id];
    end
  end

  assign ptrwalk_arvalid = ar_valid_q;
  assign ptrwalk_arid = {RID_SRC_PTRWALK, {(RID_SLOT_W - ID_W) {1'b0}}, ar_id_q};
  assign ptrwalk_araddr = {ar_line_q, {LINE_SHIFT{1'b0}}};
  assign ptrwalk_arlen = LINE_BEATS_M1;

  // read data, registered once before the line store
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (clear) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= ptrwalk_rvalid;
    end
  end

  always @(posedge clk) begin
    if (ptrwalk_rvalid) begin
      r_id_q   <= rd_rid[ID_W-1:0];
      r_data_q <= rd_rdata;
      r_err_q  <= rd_rresp[1];
      r_last_q <= rd_rlast;
    end
  end

  assign line_wr_en   = r_write;
  assign line_wr_addr = {tag_q[r_id_q], slot_q[r_id_q], beat_q[r_id_q]};
  assign line_wr_data = r_data_q;

  // finished lines, one fill at a time
  assign fill_valid   = done_found;
  assign fill_tag     = tag_q[done_id];
  assign fill_slot    = slot_q[done_id];
  assign fill_err     = err_q[done_id];

  assign fetch_idle   = !(|used_q) && !ar_valid_q;

endmodule
