// Nanded-NVMe top level. The eleven units meet here, together with the
// host read and write multiplexers and the reset synchronizer. Every channel
// between units is named after the unit that starts it, ready included.

module nd_top (
    clk,
    rst_n,
    // BAR0
    bar_awvalid,
    bar_awready,
    bar_awaddr,
    bar_awuser,
    bar_wvalid,
    bar_wready,
    bar_wdata,
    bar_wstrb,
    bar_bvalid,
    bar_bready,
    bar_bresp,
    bar_arvalid,
    bar_arready,
    bar_araddr,
    bar_aruser,
    bar_rvalid,
    bar_rready,
    bar_rdata,
    bar_rresp,
    // host memory
    host_awvalid,
    host_awready,
    host_awid,
    host_awaddr,
    host_awlen,
    host_awsize,
    host_awburst,
    host_awuser,
    host_wvalid,
    host_wready,
    host_wdata,
    host_wstrb,
    host_wlast,
    host_bvalid,
    host_bready,
    host_bid,
    host_bresp,
    host_arvalid,
    host_arready,
    host_arid,
    host_araddr,
    host_arlen,
    host_arsize,
    host_arburst,
    host_aruser,
    host_rvalid,
    host_rready,
    host_rid,
    host_rdata,
    host_rresp,
    host_rlast,
    // PCIe sideband
    pcie_msix_enable,
    pcie_msix_func_mask,
    pcie_vf_flr_req,
    pcie_vf_flr_done,
    // back end command
    be_cmd_valid,
    be_cmd_ready,
    be_cmd_tag,
    be_cmd_func,
    be_cmd_read,
    be_cmd_write,
    be_cmd_flush,
    be_cmd_nsid,
    be_cmd_slba,
    be_cmd_nlb,
    be_cmd_fua,
    be_cmd_bytes,
    // host to device data
    h2d_tvalid,
    h2d_tready,
    h2d_tdata,
    h2d_tkeep,
    h2d_tlast,
    h2d_tid,
    h2d_tuser,
    // device to host data
    d2h_tvalid,
    d2h_tready,
    d2h_tdata,
    d2h_tlast,
    d2h_tid,
    // back end done
    be_done_valid,
    be_done_ready,
    be_done_tag,
    be_done_status,
    // firmware
    fw_awvalid,
    fw_awready,
    fw_awaddr,
    fw_wvalid,
    fw_wready,
    fw_wdata,
    fw_wstrb,
    fw_bvalid,
    fw_bready,
    fw_bresp,
    fw_arvalid,
    fw_arready,
    fw_araddr,
    fw_rvalid,
    fw_rready,
    fw_rdata,
    fw_rresp,
    fw_irq
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam VF_PORT_W = (NUM_VF > 0) ? NUM_VF : 1;

  input wire clk;
  input wire rst_n;

  input wire bar_awvalid;
  output wire bar_awready;
  input wire [REG_ADDR_W-1:0] bar_awaddr;
  input wire [AXI_USER_W-1:0] bar_awuser;
  input wire bar_wvalid;
  output wire bar_wready;
  input wire [REG_DATA_W-1:0] bar_wdata;
  input wire [3:0] bar_wstrb;
  output wire bar_bvalid;
  input wire bar_bready;
  output wire [1:0] bar_bresp;
  input wire bar_arvalid;
  output wire bar_arready;
  input wire [REG_ADDR_W-1:0] bar_araddr;
  input wire [AXI_USER_W-1:0] bar_aruser;
  output wire bar_rvalid;
  input wire bar_rready;
  output wire [REG_DATA_W-1:0] bar_rdata;
  output wire [1:0] bar_rresp;

  output wire host_awvalid;
  input wire host_awready;
  output wire [AXI_ID_W-1:0] host_awid;
  output wire [ADDR_W-1:0] host_awaddr;
  output wire [AXI_LEN_W-1:0] host_awlen;
  output wire [2:0] host_awsize;
  output wire [1:0] host_awburst;
  output wire [AXI_USER_W-1:0] host_awuser;
  output wire host_wvalid;
  input wire host_wready;
  output wire [DATA_W-1:0] host_wdata;
  output wire [STRB_W-1:0] host_wstrb;
  output wire host_wlast;
  input wire host_bvalid;
  output wire host_bready;
  input wire [AXI_ID_W-1:0] host_bid;
  input wire [1:0] host_bresp;
  output wire host_arvalid;
  input wire host_arready;
  output wire [AXI_ID_W-1:0] host_arid;
  output wire [ADDR_W-1:0] host_araddr;
  output wire [AXI_LEN_W-1:0] host_arlen;
  output wire [2:0] host_arsize;
  output wire [1:0] host_arburst;
  output wire [AXI_USER_W-1:0] host_aruser;
  input wire host_rvalid;
  output wire host_rready;
  input wire [AXI_ID_W-1:0] host_rid;
  input wire [DATA_W-1:0] host_rdata;
  input wire [1:0] host_rresp;
  input wire host_rlast;

  input wire [NUM_FUNC-1:0] pcie_msix_enable;
  input wire [NUM_FUNC-1:0] pcie_msix_func_mask;
  input wire [VF_PORT_W-1:0] pcie_vf_flr_req;
  output wire [VF_PORT_W-1:0] pcie_vf_flr_done;

  output wire be_cmd_valid;
  input wire be_cmd_ready;
  output wire [BE_TAG_W-1:0] be_cmd_tag;
  output wire [FUNC_W-1:0] be_cmd_func;
  output wire be_cmd_read;
  output wire be_cmd_write;
  output wire be_cmd_flush;
  output wire [NSID_W-1:0] be_cmd_nsid;
  output wire [LBA_W-1:0] be_cmd_slba;
  output wire [NLB_W-1:0] be_cmd_nlb;
  output wire be_cmd_fua;
  output wire [LEN_W-1:0] be_cmd_bytes;

  output wire h2d_tvalid;
  input wire h2d_tready;
  output wire [DATA_W-1:0] h2d_tdata;
  output wire [STRB_W-1:0] h2d_tkeep;
  output wire h2d_tlast;
  output wire [BE_TAG_W-1:0] h2d_tid;
  output wire h2d_tuser;

  input wire d2h_tvalid;
  output wire d2h_tready;
  input wire [DATA_W-1:0] d2h_tdata;
  input wire d2h_tlast;
  input wire [BE_TAG_W-1:0] d2h_tid;

  input wire be_done_valid;
  output wire be_done_ready;
  input wire [BE_TAG_W-1:0] be_done_tag;
  input wire [STATUS_W-1:0] be_done_status;

  input wire fw_awvalid;
  output wire fw_awready;
  input wire [FW_ADDR_W-1:0] fw_awaddr;
  input wire fw_wvalid;
  output wire fw_wready;
  input wire [REG_DATA_W-1:0] fw_wdata;
  input wire [3:0] fw_wstrb;
  output wire fw_bvalid;
  input wire fw_bready;
  output wire [1:0] fw_bresp;
  input wire fw_arvalid;
  output wire fw_arready;
  input wire [FW_ADDR_W-1:0] fw_araddr;
  output wire fw_rvalid;
  input wire fw_rready;
  output wire [REG_DATA_W-1:0] fw_rdata;
  output wire [1:0] fw_rresp;
  output wire fw_irq;

  // reset
  wire rst_sync_n;

  // controller state from nd_regs
  wire [31:0] regs_cc;
  wire [31:0] regs_aqa;
  wire [ADDR_W-1:0] regs_asq;
  wire [ADDR_W-1:0] regs_acq;
  wire regs_shn_ack;

  // doorbell lookup and commit
  wire regs_db_lk_valid;
  wire regs_db_lk_cq;
  wire [QID_W-1:0] regs_db_lk_qid;
  wire qctx_db_exists;
  wire [QPTR_W-1:0] regs_db_lk_value;
  wire qctx_db_value_ok;
  wire regs_db_sq_wr;
  wire regs_db_cq_wr;
  wire [QID_W-1:0] regs_db_wr_qid;
  wire [QPTR_W-1:0] regs_db_wr_value;

  // queue creation
  wire regs_qc_valid;
  wire regs_qc_cq;
  wire [QID_W-1:0] regs_qc_qid;
  wire [ADDR_W-1:0] regs_qc_base;
  wire [QPTR_W-1:0] regs_qc_size;
  wire [QID_W-1:0] regs_qc_cqid;
  wire [CLS_W-1:0] regs_qc_class;
  wire [VEC_W-1:0] regs_qc_vec;
  wire regs_qc_ien;

  // queue deletion
  wire regs_qdel_valid;
  wire regs_qdel_ready;
  wire regs_qdel_cq;
  wire [QID_W-1:0] regs_qdel_qid;
  wire ctl_qdel_done_valid;
  wire ctl_qdel_done_cq;
  wire [QID_W-1:0] ctl_qdel_done_qid;

  // firmware configuration
  wire [2:0] regs_arb_ab;
  wire [7:0] regs_arb_hpw;
  wire [7:0] regs_arb_mpw;
  wire [7:0] regs_arb_lpw;
  wire [NS_MAX-1:0] regs_ns_active;
  wire regs_coal_wr_valid;
  wire [VEC_W-1:0] regs_coal_vec;
  wire [7:0] regs_coal_thr;
  wire [7:0] regs_coal_time;
  wire regs_coal_cd;

  // firmware abort
  wire regs_abort_valid;
  wire regs_abort_ready;
  wire regs_abort_by_cid;
  wire [QID_W-1:0] regs_abort_sqid;
  wire [15:0] regs_abort_cid;

  // mailbox
  wire tags_mb_valid;
  wire tags_mb_ready;
  wire [TAG_W-1:0] tags_mb_tag;
  wire [QID_W-1:0] tags_mb_sqid;
  wire [SQE_W-1:0] tags_mb_sqe;

  // firmware completion post
  wire regs_post_valid;
  wire regs_post_ready;
  wire [TAG_W-1:0] regs_post_tag;
  wire [31:0] regs_post_dw0;
  wire [31:0] regs_post_dw1;
  wire [STATUS_W-1:0] regs_post_status;

  // firmware transfers
  wire regs_xfer_start_valid;
  wire [TAG_W-1:0] regs_xfer_start_tag;
  wire regs_xfer_start_d2h;
  wire regs_pwl_valid;
  wire regs_pwl_ready;
  wire [TAG_W-1:0] regs_pwl_tag;
  wire [DPTR_W-1:0] regs_pwl_dptr;
  wire regs_pwl_sgl;
  wire [LEN_W-1:0] regs_pwl_len;
  wire regs_rjob_valid;
  wire regs_rjob_ready;
  wire [TAG_W-1:0] regs_rjob_tag;
  wire [LEN_W-1:0] regs_rjob_len;
  wire [FWB_OFF_W-1:0] regs_rjob_off;
  wire regs_fws_tvalid;
  wire regs_fws_tready;
  wire [DATA_W-1:0] regs_fws_tdata;
  wire regs_fws_tlast;
  wire [TAG_W-1:0] regs_fws_tid;
  wire rdma_fwb_wr_valid;
  wire [FWB_ADDR_W-1:0] rdma_fwb_wr_addr;
  wire [DATA_W-1:0] rdma_fwb_wr_data;
  wire [STRB_W-1:0] rdma_fwb_wr_strb;

  // MSI-X table and pending bits
  wire irq_tbl_rd_valid;
  wire [VEC_W-1:0] irq_tbl_rd_vec;
  wire [ADDR_W-1:0] regs_tbl_rd_addr;
  wire [31:0] regs_tbl_rd_data;
  wire [NUM_Q-1:0] regs_msix_mask;
  wire [NUM_Q-1:0] irq_pba;

  // events and fatal status
  wire sqfetch_ev_valid;
  wire [EV_W-1:0] sqfetch_ev_data;
  wire tags_ev_valid;
  wire [EV_W-1:0] tags_ev_data;
  wire cq_ev_valid;
  wire [EV_W-1:0] cq_ev_data;
  wire irq_ev_valid;
  wire [EV_W-1:0] irq_ev_data;
  wire sqfetch_cfs_set;
  wire cq_cfs_set;
  wire irq_cfs_set;

  // controller sequencing
  wire ctl_csts_rdy;
  wire ctl_csts_cfs;
  wire [1:0] ctl_csts_shst;
  wire ctl_fw_shn_req;
  wire ctl_fw_rst_req;
  wire ctl_stop_all;
  wire ctl_stop_io;
  wire ctl_abort_all;
  wire ctl_discard;
  wire ctl_clear;
  wire ctl_load_admin;
  wire ctl_qdis_valid;
  wire ctl_qdis_cq;
  wire [QID_W-1:0] ctl_qdis_qid;
  wire ctl_sq_abort_valid;
  wire [QID_W-1:0] ctl_sq_abort_qid;
  wire ctl_sq_abort_clear;

  // unit idle and per-queue state for the drain
  wire sqfetch_idle;
  wire ptrwalk_idle;
  wire rdma_idle;
  wire wdma_idle;
  wire cq_idle;
  wire irq_idle;
  wire tags_idle;
  wire tags_hw_idle;
  wire [NUM_Q-1:0] tags_qidle;
  wire [NUM_Q-1:0] cq_busy;

  // SQ work and classes
  wire [NUM_Q-1:0] qctx_sq_work;
  wire [NUM_Q-1:0] sqarb_sq_busy;
  wire [1:0] sqarb_gnt_busy;
  wire [CLS_W*NUM_Q-1:0] qctx_sq_class;

  // arbitration grant and credit returns
  wire sqarb_gnt_valid;
  wire sqarb_gnt_ready;
  wire [QID_W-1:0] sqarb_gnt_qid;
  wire [BURST_W-1:0] sqarb_gnt_burst;
  wire [CREDIT_CLS_W-1:0] sqarb_gnt_cls;
  wire sqfetch_done_valid;
  wire [QID_W-1:0] sqfetch_done_qid;
  wire [BURST_W-1:0] sqfetch_done_unused;
  wire sqfetch_rfd_valid;
  wire [CREDIT_CLS_W-1:0] sqfetch_rfd_cls;
  wire [BURST_W-1:0] sqfetch_rfd_cnt;
  wire sqfetch_slot_free_valid;
  wire [CREDIT_CLS_W-1:0] sqfetch_slot_free_cls;
  wire tags_free_valid;
  wire [CREDIT_CLS_W-1:0] tags_free_cls;

  // SQ context port of nd_sqfetch
  wire sqfetch_ctx_rd_valid;
  wire [QID_W-1:0] sqfetch_ctx_rd_qid;
  wire [ADDR_W-1:0] qctx_sf_base;
  wire [QPTR_W-1:0] qctx_sf_size;
  wire [QPTR_W-1:0] qctx_sf_tail;
  wire [QPTR_W-1:0] qctx_sf_fhead;
  wire [QID_W-1:0] qctx_sf_cqid;
  wire qctx_sf_valid;
  wire sqfetch_fhead_wr_valid;
  wire [QID_W-1:0] sqfetch_fhead_wr_qid;
  wire [QPTR_W-1:0] sqfetch_fhead_wr_value;
  wire sqfetch_chead_wr_valid;
  wire [QID_W-1:0] sqfetch_chead_wr_qid;
  wire [QPTR_W-1:0] sqfetch_chead_wr_value;

  // SQEs to nd_tags and per-queue counts
  wire sqfetch_sqe_valid;
  wire sqfetch_sqe_ready;
  wire [QID_W-1:0] sqfetch_sqe_qid;
  wire [QID_W-1:0] sqfetch_sqe_cqid;
  wire [CREDIT_CLS_W-1:0] sqfetch_sqe_cls;
  wire [SQE_W-1:0] sqfetch_sqe_data;
  wire sqfetch_cnt_inc_valid;
  wire [QID_W-1:0] sqfetch_cnt_inc_qid;
  wire [BURST_W-1:0] sqfetch_cnt_inc_cnt;
  wire sqfetch_cnt_dec_valid;
  wire [QID_W-1:0] sqfetch_cnt_dec_qid;
  wire [BURST_W-1:0] sqfetch_cnt_dec_cnt;

  // nd_tags dispatch
  wire tags_pwl_valid;
  wire tags_pwl_ready;
  wire [TAG_W-1:0] tags_pwl_tag;
  wire [DPTR_W-1:0] tags_pwl_dptr;
  wire tags_pwl_sgl;
  wire [LEN_W-1:0] tags_pwl_len;
  wire tags_pwl_hold;
  wire ptrwalk_first_valid;
  wire [TAG_W-1:0] ptrwalk_first_tag;
  wire tags_rjob_valid;
  wire tags_rjob_ready;
  wire [TAG_W-1:0] tags_rjob_tag;
  wire [LEN_W-1:0] tags_rjob_len;
  wire [NUM_TAGS-1:0] tags_abort_vec;

  // mover segments from nd_ptrwalk
  wire rdma_seg_req_valid;
  wire rdma_seg_req_ready;
  wire [TAG_W-1:0] rdma_seg_req_tag;
  wire [SEG_W-1:0] rdma_seg_req_max;
  wire rdma_seg_rsp_valid;
  wire rdma_seg_rsp_ready;
  wire [ADDR_W-1:0] rdma_seg_rsp_addr;
  wire [SEG_W-1:0] rdma_seg_rsp_len;
  wire rdma_seg_rsp_last;
  wire rdma_seg_rsp_bucket;
  wire rdma_seg_rsp_err;
  wire [SC_W-1:0] rdma_seg_rsp_sc;
  wire wdma_seg_req_valid;
  wire wdma_seg_req_ready;
  wire [TAG_W-1:0] wdma_seg_req_tag;
  wire [SEG_W-1:0] wdma_seg_req_max;
  wire wdma_seg_rsp_valid;
  wire wdma_seg_rsp_ready;
  wire [ADDR_W-1:0] wdma_seg_rsp_addr;
  wire [SEG_W-1:0] wdma_seg_rsp_len;
  wire wdma_seg_rsp_last;
  wire wdma_seg_rsp_bucket;
  wire wdma_seg_rsp_err;
  wire [SC_W-1:0] wdma_seg_rsp_sc;

  // mover completions
  wire rdma_fin_valid;
  wire [TAG_W-1:0] rdma_fin_tag;
  wire rdma_fin_fw;
  wire rdma_fin_err;
  wire [SC_W-1:0] rdma_fin_sc;
  wire wdma_fin_valid;
  wire [TAG_W-1:0] wdma_fin_tag;
  wire wdma_fin_fw;
  wire wdma_fin_err;
  wire [SC_W-1:0] wdma_fin_sc;

  // completion records, replays and tag release
  wire tags_rec_valid;
  wire tags_rec_ready;
  wire tags_rec_replay;
  wire tags_rec_due;
  wire tags_rec_late;
  wire [TAG_W-1:0] tags_rec_tag;
  wire [QID_W-1:0] tags_rec_sqid;
  wire [QID_W-1:0] tags_rec_cqid;
  wire [15:0] tags_rec_cid;
  wire [STATUS_W-1:0] tags_rec_status;
  wire [31:0] tags_rec_dw0;
  wire [31:0] tags_rec_dw1;
  wire cq_rpl_valid;
  wire cq_rpl_ready;
  wire [TAG_W-1:0] cq_rpl_tag;
  wire cq_free_valid;
  wire [TAG_W-1:0] cq_free_tag;

  // CQ context port of nd_cq
  wire cq_ctx_rd_valid;
  wire [QID_W-1:0] cq_ctx_rd_cqid;
  wire [QID_W-1:0] cq_ctx_rd_sqid;
  wire [ADDR_W-1:0] qctx_cq_base;
  wire [QPTR_W-1:0] qctx_cq_size;
  wire [QPTR_W-1:0] qctx_cq_head;
  wire [QPTR_W-1:0] qctx_cq_tail;
  wire qctx_cq_phase;
  wire [VEC_W-1:0] qctx_cq_vec;
  wire qctx_cq_ien;
  wire [QPTR_W-1:0] qctx_cq_sq_chead;
  wire cq_tail_wr_valid;
  wire [QID_W-1:0] cq_tail_wr_cqid;
  wire [QPTR_W-1:0] cq_tail_wr_tail;
  wire cq_tail_wr_phase;

  // interrupt request from nd_cq
  wire cq_irq_valid;
  wire [VEC_W-1:0] cq_irq_vec;

  // host read masters
  wire sqfetch_arvalid;
  wire sqfetch_arready;
  wire [AXI_ID_W-1:0] sqfetch_arid;
  wire [ADDR_W-1:0] sqfetch_araddr;
  wire [AXI_LEN_W-1:0] sqfetch_arlen;
  wire sqfetch_rvalid;
  wire ptrwalk_arvalid;
  wire ptrwalk_arready;
  wire [AXI_ID_W-1:0] ptrwalk_arid;
  wire [ADDR_W-1:0] ptrwalk_araddr;
  wire [AXI_LEN_W-1:0] ptrwalk_arlen;
  wire [TAG_W-1:0] ptrwalk_artag;
  wire ptrwalk_rvalid;
  wire rdma_arvalid;
  wire rdma_arready;
  wire [AXI_ID_W-1:0] rdma_arid;
  wire [ADDR_W-1:0] rdma_araddr;
  wire [AXI_LEN_W-1:0] rdma_arlen;
  wire rdma_rvalid;
  wire [AXI_ID_W-1:0] rd_rid;
  wire [DATA_W-1:0] rd_rdata;
  wire [1:0] rd_rresp;
  wire rd_rlast;

  // walker read on the host port in the next cycle, for the join of nd_tags
  wire rd_list_next_valid;
  wire [TAG_W-1:0] rd_list_next_tag;

  // host write masters
  wire irq_awvalid;
  wire irq_awready;
  wire [ADDR_W-1:0] irq_awaddr;
  wire [AXI_LEN_W-1:0] irq_awlen;
  wire irq_wvalid;
  wire irq_wready;
  wire [DATA_W-1:0] irq_wdata;
  wire [STRB_W-1:0] irq_wstrb;
  wire irq_wlast;
  wire irq_bvalid;
  wire [1:0] irq_bresp;
  wire cq_awvalid;
  wire cq_awready;
  wire [ADDR_W-1:0] cq_awaddr;
  wire [AXI_LEN_W-1:0] cq_awlen;
  wire cq_wvalid;
  wire cq_wready;
  wire [DATA_W-1:0] cq_wdata;
  wire [STRB_W-1:0] cq_wstrb;
  wire cq_wlast;
  wire cq_bvalid;
  wire [1:0] cq_bresp;
  wire wdma_awvalid;
  wire wdma_awready;
  wire [ADDR_W-1:0] wdma_awaddr;
  wire [AXI_LEN_W-1:0] wdma_awlen;
  wire wdma_wvalid;
  wire wdma_wready;
  wire [DATA_W-1:0] wdma_wdata;
  wire [STRB_W-1:0] wdma_wstrb;
  wire wdma_wlast;
  wire wdma_bvalid;
  wire [1:0] wdma_bresp;

  // function table and VF enables
  wire [NUM_FUNC*QID_W-1:0] regs_func_qbase;
  wire [NUM_FUNC*QID_W-1:0] regs_func_qcount;
  wire [NUM_FUNC*VEC_W-1:0] regs_func_vbase;
  wire [NUM_FUNC*VEC_W-1:0] regs_func_vcount;
  wire [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  wire [NUM_FUNC*NS_ATTACH_W-1:0] regs_func_ns_attach;
  wire [NUM_FUNC-1:0] regs_func_online;
  wire [NUM_FUNC-1:0] regs_func_cc_en;
  wire regs_func_barrier_valid;
  wire [FUNC_W-1:0] regs_func_barrier_func;
  wire [NUM_FUNC-1:0] tags_func_barrier;
  wire ctl_vf_cfg_rd_valid;
  wire [FUNC_W-1:0] ctl_vf_cfg_rd_func;
  wire [REG_DATA_W-1:0] regs_vf_cfg_cc;
  wire [REG_DATA_W-1:0] regs_vf_cfg_aqa;
  wire [ADDR_W-1:0] regs_vf_cfg_asq;
  wire [ADDR_W-1:0] regs_vf_cfg_acq;
  wire [NUM_FUNC-1:0] ctl_func_rdy;
  wire [NUM_FUNC-1:0] ctl_func_cfs;
  wire [NUM_FUNC*2-1:0] ctl_func_shst;
  wire ctl_drain_busy;
  wire ctl_vf_load_valid;
  wire [FUNC_W-1:0] ctl_vf_load_func;
  wire [QID_W-1:0] ctl_vf_load_qid;
  wire [VEC_W-1:0] ctl_vf_load_vec;
  wire [REG_DATA_W-1:0] ctl_vf_load_aqa;
  wire [ADDR_W-1:0] ctl_vf_load_asq;
  wire [ADDR_W-1:0] ctl_vf_load_acq;
  wire [FUNC_W-1:0] sqfetch_cfs_func;
  wire [FUNC_W-1:0] cq_cfs_func;
  wire [FUNC_W-1:0] irq_cfs_func;

  // owners and local QIDs of pairs and vectors
  wire [FUNC_W-1:0] regs_db_lk_func;
  wire [FUNC_W-1:0] regs_qc_owner;
  wire [QID_W-1:0] regs_qc_local_qid;
  wire [FUNC_W*NUM_Q-1:0] qctx_sq_owner;
  wire [NUM_Q-1:0] qctx_sq_admin;
  wire [FUNC_W-1:0] qctx_sf_owner;
  wire [QID_W-1:0] qctx_sf_local_qid;
  wire [FUNC_W-1:0] qctx_cq_owner;
  wire [NUM_Q-1:0] qctx_vec_bound;
  wire [NUM_Q-1:0] qctx_pair_valid;

  // tag quotas, counts and the function of every SQE
  wire [NUM_FUNC-1:0] tags_func_room_io;
  wire [NUM_FUNC-1:0] tags_func_room_admin;
  wire tags_pf_room_urgent;
  wire [NUM_FUNC-1:0] tags_func_ample_io;
  wire [NUM_FUNC-1:0] tags_func_ample_admin;
  wire tags_pf_ample_urgent;
  wire [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  wire [NUM_FUNC-1:0] tags_func_epoch;
  wire [FUNC_W-1:0] sqfetch_sqe_func;
  wire [QID_W-1:0] sqfetch_sqe_local_qid;
  wire sqfetch_sqe_epoch;
  wire [FUNC_W-1:0] sqfetch_cnt_inc_func;
  wire [FUNC_W-1:0] sqfetch_cnt_dec_func;
  wire sqfetch_cnt_dec_epoch;

  // function of tags, walks, jobs and firmware transfers
  wire [FUNC_W-1:0] tags_pwl_func;
  wire [FUNC_W-1:0] regs_pwl_func;
  wire [FUNC_W-1:0] wdma_seg_rsp_func;
  wire [FUNC_W-1:0] tags_rjob_func;
  wire [FUNC_W-1:0] regs_rjob_func;
  wire regs_xfer_func_rd_valid;
  wire regs_xfer_func_rd_ready;
  wire [TAG_W-1:0] regs_xfer_func_rd_tag;
  wire tags_xfer_func_valid;
  wire [FUNC_W-1:0] tags_xfer_func;
  wire [FUNC_W-1:0] tags_mb_func;
  wire [QID_W-1:0] tags_mb_local_sqid;
  wire [QID_W-1:0] tags_rec_local_sqid;

  // function of every host transaction and of MSI-X table reads
  wire [AXI_USER_W-1:0] sqfetch_aruser;
  wire [AXI_USER_W-1:0] ptrwalk_aruser;
  wire [AXI_USER_W-1:0] rdma_aruser;
  wire [AXI_USER_W-1:0] irq_awuser;
  wire [SLACK_W-1:0] irq_aw_slack;
  wire [AXI_USER_W-1:0] cq_awuser;
  wire cq_aw_due;
  wire cq_aw_late;
  wire [AXI_USER_W-1:0] wdma_awuser;
  wire [FUNC_W-1:0] regs_tbl_rd_func;
  wire [NUM_Q-1:0] regs_vec_clear;

  // function reset of a VF
  wire [NUM_FUNC-1:0] ctl_func_stop;
  wire [NUM_FUNC-1:0] ctl_func_rst_take;
  wire [NUM_FUNC-1:0] ctl_func_rip;
  wire [NUM_FUNC-1:0] ctl_func_flr;
  wire ctl_func_clear_valid;
  wire [FUNC_W-1:0] ctl_func_clear_func;
  wire ctl_func_clear_flr;
  wire ctl_func_clear_regs;
  wire ctl_func_clear_offline;
  wire regs_func_rst_valid;
  wire [FUNC_W-1:0] regs_func_rst_func;
  wire [NUM_FUNC-1:0] sqarb_func_busy;
  wire [NUM_FUNC-1:0] ptrwalk_func_busy;
  wire [NUM_FUNC-1:0] cq_func_busy;
  wire [NUM_FUNC-1:0] irq_func_busy;
  wire [FUNC_W*NUM_Q-1:0] qctx_cq_owner_vec;

  nd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  nd_regs #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_regs (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .bar_awvalid            (bar_awvalid),
      .bar_awready            (bar_awready),
      .bar_awaddr             (bar_awaddr),
      .bar_awuser             (bar_awuser),
      .bar_wvalid             (bar_wvalid),
      .bar_wready             (bar_wready),
      .bar_wdata              (bar_wdata),
      .bar_wstrb              (bar_wstrb),
      .bar_bvalid             (bar_bvalid),
      .bar_bready             (bar_bready),
      .bar_bresp              (bar_bresp),
      .bar_arvalid            (bar_arvalid),
      .bar_arready            (bar_arready),
      .bar_araddr             (bar_araddr),
      .bar_aruser             (bar_aruser),
      .bar_rvalid             (bar_rvalid),
      .bar_rready             (bar_rready),
      .bar_rdata              (bar_rdata),
      .bar_rresp              (bar_rresp),
      .fw_awvalid             (fw_awvalid),
      .fw_awready             (fw_awready),
      .fw_awaddr              (fw_awaddr),
      .fw_wvalid              (fw_wvalid),
      .fw_wready              (fw_wready),
      .fw_wdata               (fw_wdata),
      .fw_wstrb               (fw_wstrb),
      .fw_bvalid              (fw_bvalid),
      .fw_bready              (fw_bready),
      .fw_bresp               (fw_bresp),
      .fw_arvalid             (fw_arvalid),
      .fw_arready             (fw_arready),
      .fw_araddr              (fw_araddr),
      .fw_rvalid              (fw_rvalid),
      .fw_rready              (fw_rready),
      .fw_rdata               (fw_rdata),
      .fw_rresp               (fw_rresp),
      .fw_irq                 (fw_irq),
      .regs_cc                (regs_cc),
      .regs_aqa               (regs_aqa),
      .regs_asq               (regs_asq),
      .regs_acq               (regs_acq),
      .regs_shn_ack           (regs_shn_ack),
      .ctl_csts_rdy           (ctl_csts_rdy),
      .ctl_csts_cfs           (ctl_csts_cfs),
      .ctl_csts_shst          (ctl_csts_shst),
      .ctl_fw_shn_req         (ctl_fw_shn_req),
      .ctl_fw_rst_req         (ctl_fw_rst_req),
      .ctl_func_rdy           (ctl_func_rdy),
      .ctl_func_cfs           (ctl_func_cfs),
      .ctl_func_shst          (ctl_func_shst),
      .ctl_drain_busy         (ctl_drain_busy),
      .ctl_vf_cfg_rd_valid    (ctl_vf_cfg_rd_valid),
      .ctl_vf_cfg_rd_func     (ctl_vf_cfg_rd_func),
      .regs_vf_cfg_cc         (regs_vf_cfg_cc),
      .regs_vf_cfg_aqa        (regs_vf_cfg_aqa),
      .regs_vf_cfg_asq        (regs_vf_cfg_asq),
      .regs_vf_cfg_acq        (regs_vf_cfg_acq),
      .regs_func_qbase        (regs_func_qbase),
      .regs_func_qcount       (regs_func_qcount),
      .regs_func_vbase        (regs_func_vbase),
      .regs_func_vcount       (regs_func_vcount),
      .regs_func_tag_quota    (regs_func_tag_quota),
      .regs_func_ns_attach    (regs_func_ns_attach),
      .regs_func_online       (regs_func_online),
      .regs_func_cc_en        (regs_func_cc_en),
      .regs_func_barrier_valid(regs_func_barrier_valid),
      .regs_func_barrier_func (regs_func_barrier_func),
      .tags_func_barrier      (tags_func_barrier),
      .regs_db_lk_valid       (regs_db_lk_valid),
      .regs_db_lk_func        (regs_db_lk_func),
      .regs_db_lk_cq          (regs_db_lk_cq),
      .regs_db_lk_qid         (regs_db_lk_qid),
      .regs_db_lk_value       (regs_db_lk_value),
      .qctx_db_exists         (qctx_db_exists),
      .qctx_db_value_ok       (qctx_db_value_ok),
      .regs_db_sq_wr          (regs_db_sq_wr),
      .regs_db_cq_wr          (regs_db_cq_wr),
      .regs_db_wr_qid         (regs_db_wr_qid),
      .regs_db_wr_value       (regs_db_wr_value),
      .regs_qc_valid          (regs_qc_valid),
      .regs_qc_cq             (regs_qc_cq),
      .regs_qc_qid            (regs_qc_qid),
      .regs_qc_base           (regs_qc_base),
      .regs_qc_size           (regs_qc_size),
      .regs_qc_cqid           (regs_qc_cqid),
      .regs_qc_class          (regs_qc_class),
      .regs_qc_vec            (regs_qc_vec),
      .regs_qc_ien            (regs_qc_ien),
      .regs_qc_owner          (regs_qc_owner),
      .regs_qc_local_qid      (regs_qc_local_qid),
      .qctx_vec_bound         (qctx_vec_bound),
      .regs_qdel_valid        (regs_qdel_valid),
      .regs_qdel_ready        (regs_qdel_ready),
      .regs_qdel_cq           (regs_qdel_cq),
      .regs_qdel_qid          (regs_qdel_qid),
      .ctl_qdel_done_valid    (ctl_qdel_done_valid),
      .ctl_qdel_done_cq       (ctl_qdel_done_cq),
      .ctl_qdel_done_qid      (ctl_qdel_done_qid),
      .regs_arb_ab            (regs_arb_ab),
      .regs_arb_hpw           (regs_arb_hpw),
      .regs_arb_mpw           (regs_arb_mpw),
      .regs_arb_lpw           (regs_arb_lpw),
      .regs_ns_active         (regs_ns_active),
      .regs_coal_wr_valid     (regs_coal_wr_valid),
      .regs_coal_vec          (regs_coal_vec),
      .regs_coal_thr          (regs_coal_thr),
      .regs_coal_time         (regs_coal_time),
      .regs_coal_cd           (regs_coal_cd),
      .regs_abort_valid       (regs_abort_valid),
      .regs_abort_ready       (regs_abort_ready),
      .regs_abort_by_cid      (regs_abort_by_cid),
      .regs_abort_sqid        (regs_abort_sqid),
      .regs_abort_cid         (regs_abort_cid),
      .tags_mb_valid          (tags_mb_valid),
      .tags_mb_ready          (tags_mb_ready),
      .tags_mb_tag            (tags_mb_tag),
      .tags_mb_sqid           (tags_mb_sqid),
      .tags_mb_sqe            (tags_mb_sqe),
      .tags_mb_func           (tags_mb_func),
      .tags_mb_local_sqid     (tags_mb_local_sqid),
      .regs_post_valid        (regs_post_valid),
      .regs_post_ready        (regs_post_ready),
      .regs_post_tag          (regs_post_tag),
      .regs_post_dw0          (regs_post_dw0),
      .regs_post_dw1          (regs_post_dw1),
      .regs_post_status       (regs_post_status),
      .regs_xfer_start_valid  (regs_xfer_start_valid),
      .regs_xfer_start_tag    (regs_xfer_start_tag),
      .regs_xfer_start_d2h    (regs_xfer_start_d2h),
      .regs_xfer_func_rd_valid(regs_xfer_func_rd_valid),
      .regs_xfer_func_rd_ready(regs_xfer_func_rd_ready),
      .regs_xfer_func_rd_tag  (regs_xfer_func_rd_tag),
      .tags_xfer_func_valid   (tags_xfer_func_valid),
      .tags_xfer_func         (tags_xfer_func),
      .regs_pwl_valid         (regs_pwl_valid),
      .regs_pwl_ready         (regs_pwl_ready),
      .regs_pwl_tag           (regs_pwl_tag),
      .regs_pwl_dptr          (regs_pwl_dptr),
      .regs_pwl_sgl           (regs_pwl_sgl),
      .regs_pwl_len           (regs_pwl_len),
      .regs_pwl_func          (regs_pwl_func),
      .regs_rjob_valid        (regs_rjob_valid),
      .regs_rjob_ready        (regs_rjob_ready),
      .regs_rjob_tag          (regs_rjob_tag),
      .regs_rjob_len          (regs_rjob_len),
      .regs_rjob_off          (regs_rjob_off),
      .regs_rjob_func         (regs_rjob_func),
      .regs_fws_tvalid        (regs_fws_tvalid),
      .regs_fws_tready        (regs_fws_tready),
      .regs_fws_tdata         (regs_fws_tdata),
      .regs_fws_tlast         (regs_fws_tlast),
      .regs_fws_tid           (regs_fws_tid),
      .rdma_fwb_wr_valid      (rdma_fwb_wr_valid),
      .rdma_fwb_wr_addr       (rdma_fwb_wr_addr),
      .rdma_fwb_wr_data       (rdma_fwb_wr_data),
      .rdma_fwb_wr_strb       (rdma_fwb_wr_strb),
      .rdma_fin_valid         (rdma_fin_valid),
      .rdma_fin_tag           (rdma_fin_tag),
      .rdma_fin_fw            (rdma_fin_fw),
      .rdma_fin_err           (rdma_fin_err),
      .rdma_fin_sc            (rdma_fin_sc),
      .wdma_fin_valid         (wdma_fin_valid),
      .wdma_fin_tag           (wdma_fin_tag),
      .wdma_fin_fw            (wdma_fin_fw),
      .wdma_fin_err           (wdma_fin_err),
      .wdma_fin_sc            (wdma_fin_sc),
      .irq_tbl_rd_valid       (irq_tbl_rd_valid),
      .irq_tbl_rd_vec         (irq_tbl_rd_vec),
      .regs_tbl_rd_addr       (regs_tbl_rd_addr),
      .regs_tbl_rd_data       (regs_tbl_rd_data),
      .regs_tbl_rd_func       (regs_tbl_rd_func),
      .regs_msix_mask         (regs_msix_mask),
      .irq_pba                (irq_pba),
      .regs_vec_clear         (regs_vec_clear),
      .pcie_msix_enable       (pcie_msix_enable),
      .pcie_msix_func_mask    (pcie_msix_func_mask),
      .sqfetch_ev_valid       (sqfetch_ev_valid),
      .sqfetch_ev_data        (sqfetch_ev_data),
      .tags_ev_valid          (tags_ev_valid),
      .tags_ev_data           (tags_ev_data),
      .cq_ev_valid            (cq_ev_valid),
      .cq_ev_data             (cq_ev_data),
      .irq_ev_valid           (irq_ev_valid),
      .irq_ev_data            (irq_ev_data),
      .ctl_func_stop          (ctl_func_stop),
      .ctl_func_rst_take      (ctl_func_rst_take),
      .ctl_func_rip           (ctl_func_rip),
      .ctl_func_flr           (ctl_func_flr),
      .ctl_func_clear_valid   (ctl_func_clear_valid),
      .ctl_func_clear_func    (ctl_func_clear_func),
      .ctl_func_clear_flr     (ctl_func_clear_flr),
      .ctl_func_clear_regs    (ctl_func_clear_regs),
      .ctl_func_clear_offline (ctl_func_clear_offline),
      .regs_func_rst_valid    (regs_func_rst_valid),
      .regs_func_rst_func     (regs_func_rst_func)
  );

  nd_ctl #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_ctl (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .regs_cc               (regs_cc),
      .regs_aqa              (regs_aqa),
      .regs_asq              (regs_asq),
      .regs_acq              (regs_acq),
      .regs_func_qbase       (regs_func_qbase),
      .regs_func_qcount      (regs_func_qcount),
      .regs_func_vbase       (regs_func_vbase),
      .regs_func_vcount      (regs_func_vcount),
      .regs_func_tag_quota   (regs_func_tag_quota),
      .regs_func_online      (regs_func_online),
      .regs_func_cc_en       (regs_func_cc_en),
      .ctl_vf_cfg_rd_valid   (ctl_vf_cfg_rd_valid),
      .ctl_vf_cfg_rd_func    (ctl_vf_cfg_rd_func),
      .regs_vf_cfg_cc        (regs_vf_cfg_cc),
      .regs_vf_cfg_aqa       (regs_vf_cfg_aqa),
      .regs_vf_cfg_asq       (regs_vf_cfg_asq),
      .regs_vf_cfg_acq       (regs_vf_cfg_acq),
      .qctx_pair_valid       (qctx_pair_valid),
      .sqfetch_cfs_func      (sqfetch_cfs_func),
      .cq_cfs_func           (cq_cfs_func),
      .irq_cfs_func          (irq_cfs_func),
      .ctl_func_rdy          (ctl_func_rdy),
      .ctl_func_cfs          (ctl_func_cfs),
      .ctl_func_shst         (ctl_func_shst),
      .ctl_drain_busy        (ctl_drain_busy),
      .ctl_vf_load_valid     (ctl_vf_load_valid),
      .ctl_vf_load_func      (ctl_vf_load_func),
      .ctl_vf_load_qid       (ctl_vf_load_qid),
      .ctl_vf_load_vec       (ctl_vf_load_vec),
      .ctl_vf_load_aqa       (ctl_vf_load_aqa),
      .ctl_vf_load_asq       (ctl_vf_load_asq),
      .ctl_vf_load_acq       (ctl_vf_load_acq),
      .regs_shn_ack          (regs_shn_ack),
      .regs_qdel_valid       (regs_qdel_valid),
      .regs_qdel_ready       (regs_qdel_ready),
      .regs_qdel_cq          (regs_qdel_cq),
      .regs_qdel_qid         (regs_qdel_qid),
      .sqfetch_cfs_set       (sqfetch_cfs_set),
      .cq_cfs_set            (cq_cfs_set),
      .irq_cfs_set           (irq_cfs_set),
      .sqfetch_idle          (sqfetch_idle),
      .ptrwalk_idle          (ptrwalk_idle),
      .rdma_idle             (rdma_idle),
      .wdma_idle             (wdma_idle),
      .cq_idle               (cq_idle),
      .irq_idle              (irq_idle),
      .tags_idle             (tags_idle),
      .tags_hw_idle          (tags_hw_idle),
      .tags_qidle            (tags_qidle),
      .cq_busy               (cq_busy),
      .qctx_sq_work          (qctx_sq_work),
      .sqarb_sq_busy         (sqarb_sq_busy),
      .sqarb_gnt_busy        (sqarb_gnt_busy),
      .ctl_csts_rdy          (ctl_csts_rdy),
      .ctl_csts_cfs          (ctl_csts_cfs),
      .ctl_csts_shst         (ctl_csts_shst),
      .ctl_fw_shn_req        (ctl_fw_shn_req),
      .ctl_fw_rst_req        (ctl_fw_rst_req),
      .ctl_stop_all          (ctl_stop_all),
      .ctl_stop_io           (ctl_stop_io),
      .ctl_abort_all         (ctl_abort_all),
      .ctl_discard           (ctl_discard),
      .ctl_clear             (ctl_clear),
      .ctl_load_admin        (ctl_load_admin),
      .ctl_qdis_valid        (ctl_qdis_valid),
      .ctl_qdis_cq           (ctl_qdis_cq),
      .ctl_qdis_qid          (ctl_qdis_qid),
      .ctl_sq_abort_valid    (ctl_sq_abort_valid),
      .ctl_sq_abort_qid      (ctl_sq_abort_qid),
      .ctl_sq_abort_clear    (ctl_sq_abort_clear),
      .ctl_qdel_done_valid   (ctl_qdel_done_valid),
      .ctl_qdel_done_cq      (ctl_qdel_done_cq),
      .ctl_qdel_done_qid     (ctl_qdel_done_qid),
      .pcie_vf_flr_req       (pcie_vf_flr_req),
      .pcie_vf_flr_done      (pcie_vf_flr_done),
      .regs_func_rst_valid   (regs_func_rst_valid),
      .regs_func_rst_func    (regs_func_rst_func),
      .sqarb_func_busy       (sqarb_func_busy),
      .ptrwalk_func_busy     (ptrwalk_func_busy),
      .cq_func_busy          (cq_func_busy),
      .irq_func_busy         (irq_func_busy),
      .qctx_cq_owner_vec     (qctx_cq_owner_vec),
      .ctl_func_stop         (ctl_func_stop),
      .ctl_func_rst_take     (ctl_func_rst_take),
      .ctl_func_rip          (ctl_func_rip),
      .ctl_func_flr          (ctl_func_flr),
      .ctl_func_clear_valid  (ctl_func_clear_valid),
      .ctl_func_clear_func   (ctl_func_clear_func),
      .ctl_func_clear_flr    (ctl_func_clear_flr),
      .ctl_func_clear_regs   (ctl_func_clear_regs),
      .ctl_func_clear_offline(ctl_func_clear_offline),
      .tags_func_count       (tags_func_count),
      .qctx_sq_owner         (qctx_sq_owner)
  );

  nd_qctx #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_qctx (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctl_clear             (ctl_clear),
      .ctl_load_admin        (ctl_load_admin),
      .regs_aqa              (regs_aqa),
      .regs_asq              (regs_asq),
      .regs_acq              (regs_acq),
      .ctl_qdis_valid        (ctl_qdis_valid),
      .ctl_qdis_cq           (ctl_qdis_cq),
      .ctl_qdis_qid          (ctl_qdis_qid),
      .regs_qc_valid         (regs_qc_valid),
      .regs_qc_cq            (regs_qc_cq),
      .regs_qc_qid           (regs_qc_qid),
      .regs_qc_base          (regs_qc_base),
      .regs_qc_size          (regs_qc_size),
      .regs_qc_cqid          (regs_qc_cqid),
      .regs_qc_class         (regs_qc_class),
      .regs_qc_vec           (regs_qc_vec),
      .regs_qc_ien           (regs_qc_ien),
      .regs_qc_owner         (regs_qc_owner),
      .regs_qc_local_qid     (regs_qc_local_qid),
      .ctl_vf_load_valid     (ctl_vf_load_valid),
      .ctl_vf_load_func      (ctl_vf_load_func),
      .ctl_vf_load_qid       (ctl_vf_load_qid),
      .ctl_vf_load_vec       (ctl_vf_load_vec),
      .ctl_vf_load_aqa       (ctl_vf_load_aqa),
      .ctl_vf_load_asq       (ctl_vf_load_asq),
      .ctl_vf_load_acq       (ctl_vf_load_acq),
      .regs_db_lk_func       (regs_db_lk_func),
      .regs_db_lk_valid      (regs_db_lk_valid),
      .regs_db_lk_cq         (regs_db_lk_cq),
      .regs_db_lk_qid        (regs_db_lk_qid),
      .regs_db_lk_value      (regs_db_lk_value),
      .qctx_db_exists        (qctx_db_exists),
      .qctx_db_value_ok      (qctx_db_value_ok),
      .regs_db_sq_wr         (regs_db_sq_wr),
      .regs_db_cq_wr         (regs_db_cq_wr),
      .regs_db_wr_qid        (regs_db_wr_qid),
      .regs_db_wr_value      (regs_db_wr_value),
      .sqfetch_ctx_rd_valid  (sqfetch_ctx_rd_valid),
      .sqfetch_ctx_rd_qid    (sqfetch_ctx_rd_qid),
      .qctx_sf_base          (qctx_sf_base),
      .qctx_sf_size          (qctx_sf_size),
      .qctx_sf_tail          (qctx_sf_tail),
      .qctx_sf_fhead         (qctx_sf_fhead),
      .qctx_sf_cqid          (qctx_sf_cqid),
      .qctx_sf_valid         (qctx_sf_valid),
      .qctx_sf_owner         (qctx_sf_owner),
      .qctx_sf_local_qid     (qctx_sf_local_qid),
      .sqfetch_fhead_wr_valid(sqfetch_fhead_wr_valid),
      .sqfetch_fhead_wr_qid  (sqfetch_fhead_wr_qid),
      .sqfetch_fhead_wr_value(sqfetch_fhead_wr_value),
      .sqfetch_chead_wr_valid(sqfetch_chead_wr_valid),
      .sqfetch_chead_wr_qid  (sqfetch_chead_wr_qid),
      .sqfetch_chead_wr_value(sqfetch_chead_wr_value),
      .cq_ctx_rd_valid       (cq_ctx_rd_valid),
      .cq_ctx_rd_cqid        (cq_ctx_rd_cqid),
      .cq_ctx_rd_sqid        (cq_ctx_rd_sqid),
      .qctx_cq_base          (qctx_cq_base),
      .qctx_cq_size          (qctx_cq_size),
      .qctx_cq_head          (qctx_cq_head),
      .qctx_cq_tail          (qctx_cq_tail),
      .qctx_cq_phase         (qctx_cq_phase),
      .qctx_cq_vec           (qctx_cq_vec),
      .qctx_cq_ien           (qctx_cq_ien),
      .qctx_cq_sq_chead      (qctx_cq_sq_chead),
      .qctx_cq_owner         (qctx_cq_owner),
      .cq_tail_wr_valid      (cq_tail_wr_valid),
      .cq_tail_wr_cqid       (cq_tail_wr_cqid),
      .cq_tail_wr_tail       (cq_tail_wr_tail),
      .cq_tail_wr_phase      (cq_tail_wr_phase),
      .qctx_sq_work          (qctx_sq_work),
      .qctx_sq_class         (qctx_sq_class),
      .qctx_sq_owner         (qctx_sq_owner),
      .qctx_sq_admin         (qctx_sq_admin),
      .qctx_vec_bound        (qctx_vec_bound),
      .qctx_pair_valid       (qctx_pair_valid),
      .ctl_func_clear_valid  (ctl_func_clear_valid),
      .ctl_func_clear_func   (ctl_func_clear_func),
      .ctl_func_clear_flr    (ctl_func_clear_flr),
      .ctl_func_clear_regs   (ctl_func_clear_regs),
      .ctl_func_clear_offline(ctl_func_clear_offline),
      .qctx_cq_owner_vec     (qctx_cq_owner_vec)
  );

  nd_sqarb #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_sqarb (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctl_clear              (ctl_clear),
      .ctl_stop_all           (ctl_stop_all),
      .ctl_stop_io            (ctl_stop_io),
      .regs_cc                (regs_cc),
      .regs_arb_ab            (regs_arb_ab),
      .regs_arb_hpw           (regs_arb_hpw),
      .regs_arb_mpw           (regs_arb_mpw),
      .regs_arb_lpw           (regs_arb_lpw),
      .qctx_sq_work           (qctx_sq_work),
      .qctx_sq_class          (qctx_sq_class),
      .qctx_sq_owner          (qctx_sq_owner),
      .qctx_sq_admin          (qctx_sq_admin),
      .tags_func_room_io      (tags_func_room_io),
      .tags_func_room_admin   (tags_func_room_admin),
      .tags_pf_room_urgent    (tags_pf_room_urgent),
      .tags_func_ample_io     (tags_func_ample_io),
      .tags_func_ample_admin  (tags_func_ample_admin),
      .tags_pf_ample_urgent   (tags_pf_ample_urgent),
      .sqarb_gnt_valid        (sqarb_gnt_valid),
      .sqarb_gnt_ready        (sqarb_gnt_ready),
      .sqarb_gnt_qid          (sqarb_gnt_qid),
      .sqarb_gnt_burst        (sqarb_gnt_burst),
      .sqarb_gnt_cls          (sqarb_gnt_cls),
      .sqfetch_done_valid     (sqfetch_done_valid),
      .sqfetch_done_qid       (sqfetch_done_qid),
      .sqfetch_done_unused    (sqfetch_done_unused),
      .sqfetch_rfd_valid      (sqfetch_rfd_valid),
      .sqfetch_rfd_cls        (sqfetch_rfd_cls),
      .sqfetch_rfd_cnt        (sqfetch_rfd_cnt),
      .sqfetch_slot_free_valid(sqfetch_slot_free_valid),
      .sqfetch_slot_free_cls  (sqfetch_slot_free_cls),
      .tags_free_valid        (tags_free_valid),
      .tags_free_cls          (tags_free_cls),
      .sqarb_sq_busy          (sqarb_sq_busy),
      .sqarb_gnt_busy         (sqarb_gnt_busy),
      .ctl_func_stop          (ctl_func_stop),
      .sqarb_func_busy        (sqarb_func_busy)
  );

  nd_sqfetch #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_sqfetch (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctl_clear              (ctl_clear),
      .regs_cc                (regs_cc),
      .sqarb_gnt_valid        (sqarb_gnt_valid),
      .sqarb_gnt_ready        (sqarb_gnt_ready),
      .sqarb_gnt_qid          (sqarb_gnt_qid),
      .sqarb_gnt_burst        (sqarb_gnt_burst),
      .sqarb_gnt_cls          (sqarb_gnt_cls),
      .sqfetch_done_valid     (sqfetch_done_valid),
      .sqfetch_done_qid       (sqfetch_done_qid),
      .sqfetch_done_unused    (sqfetch_done_unused),
      .sqfetch_rfd_valid      (sqfetch_rfd_valid),
      .sqfetch_rfd_cls        (sqfetch_rfd_cls),
      .sqfetch_rfd_cnt        (sqfetch_rfd_cnt),
      .sqfetch_slot_free_valid(sqfetch_slot_free_valid),
      .sqfetch_slot_free_cls  (sqfetch_slot_free_cls),
      .sqfetch_ctx_rd_valid   (sqfetch_ctx_rd_valid),
      .sqfetch_ctx_rd_qid     (sqfetch_ctx_rd_qid),
      .qctx_sf_base           (qctx_sf_base),
      .qctx_sf_size           (qctx_sf_size),
      .qctx_sf_tail           (qctx_sf_tail),
      .qctx_sf_fhead          (qctx_sf_fhead),
      .qctx_sf_cqid           (qctx_sf_cqid),
      .qctx_sf_valid          (qctx_sf_valid),
      .qctx_sf_owner          (qctx_sf_owner),
      .qctx_sf_local_qid      (qctx_sf_local_qid),
      .tags_func_count        (tags_func_count),
      .tags_func_epoch        (tags_func_epoch),
      .regs_func_tag_quota    (regs_func_tag_quota),
      .sqfetch_fhead_wr_valid (sqfetch_fhead_wr_valid),
      .sqfetch_fhead_wr_qid   (sqfetch_fhead_wr_qid),
      .sqfetch_fhead_wr_value (sqfetch_fhead_wr_value),
      .sqfetch_chead_wr_valid (sqfetch_chead_wr_valid),
      .sqfetch_chead_wr_qid   (sqfetch_chead_wr_qid),
      .sqfetch_chead_wr_value (sqfetch_chead_wr_value),
      .sqfetch_arvalid        (sqfetch_arvalid),
      .sqfetch_arready        (sqfetch_arready),
      .sqfetch_arid           (sqfetch_arid),
      .sqfetch_araddr         (sqfetch_araddr),
      .sqfetch_arlen          (sqfetch_arlen),
      .sqfetch_aruser         (sqfetch_aruser),
      .sqfetch_rvalid         (sqfetch_rvalid),
      .rd_rid                 (rd_rid),
      .rd_rdata               (rd_rdata),
      .rd_rresp               (rd_rresp),
      .rd_rlast               (rd_rlast),
      .sqfetch_sqe_valid      (sqfetch_sqe_valid),
      .sqfetch_sqe_ready      (sqfetch_sqe_ready),
      .sqfetch_sqe_qid        (sqfetch_sqe_qid),
      .sqfetch_sqe_cqid       (sqfetch_sqe_cqid),
      .sqfetch_sqe_cls        (sqfetch_sqe_cls),
      .sqfetch_sqe_data       (sqfetch_sqe_data),
      .sqfetch_sqe_func       (sqfetch_sqe_func),
      .sqfetch_sqe_local_qid  (sqfetch_sqe_local_qid),
      .sqfetch_sqe_epoch      (sqfetch_sqe_epoch),
      .sqfetch_cnt_inc_valid  (sqfetch_cnt_inc_valid),
      .sqfetch_cnt_inc_qid    (sqfetch_cnt_inc_qid),
      .sqfetch_cnt_inc_cnt    (sqfetch_cnt_inc_cnt),
      .sqfetch_cnt_inc_func   (sqfetch_cnt_inc_func),
      .sqfetch_cnt_dec_valid  (sqfetch_cnt_dec_valid),
      .sqfetch_cnt_dec_qid    (sqfetch_cnt_dec_qid),
      .sqfetch_cnt_dec_cnt    (sqfetch_cnt_dec_cnt),
      .sqfetch_cnt_dec_func   (sqfetch_cnt_dec_func),
      .sqfetch_cnt_dec_epoch  (sqfetch_cnt_dec_epoch),
      .sqfetch_cfs_set        (sqfetch_cfs_set),
      .sqfetch_cfs_func       (sqfetch_cfs_func),
      .sqfetch_ev_valid       (sqfetch_ev_valid),
      .sqfetch_ev_data        (sqfetch_ev_data),
      .sqfetch_idle           (sqfetch_idle),
      .ctl_func_stop          (ctl_func_stop)
  );

  nd_tags #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_tags (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctl_clear              (ctl_clear),
      .ctl_abort_all          (ctl_abort_all),
      .ctl_sq_abort_valid     (ctl_sq_abort_valid),
      .ctl_sq_abort_qid       (ctl_sq_abort_qid),
      .ctl_sq_abort_clear     (ctl_sq_abort_clear),
      .regs_ns_active         (regs_ns_active),
      .regs_func_ns_attach    (regs_func_ns_attach),
      .regs_func_tag_quota    (regs_func_tag_quota),
      .regs_func_barrier_valid(regs_func_barrier_valid),
      .regs_func_barrier_func (regs_func_barrier_func),
      .tags_func_barrier      (tags_func_barrier),
      .tags_func_room_io      (tags_func_room_io),
      .tags_func_room_admin   (tags_func_room_admin),
      .tags_pf_room_urgent    (tags_pf_room_urgent),
      .tags_func_ample_io     (tags_func_ample_io),
      .tags_func_ample_admin  (tags_func_ample_admin),
      .tags_pf_ample_urgent   (tags_pf_ample_urgent),
      .tags_func_count        (tags_func_count),
      .tags_func_epoch        (tags_func_epoch),
      .sqfetch_sqe_valid      (sqfetch_sqe_valid),
      .sqfetch_sqe_ready      (sqfetch_sqe_ready),
      .sqfetch_sqe_qid        (sqfetch_sqe_qid),
      .sqfetch_sqe_cqid       (sqfetch_sqe_cqid),
      .sqfetch_sqe_cls        (sqfetch_sqe_cls),
      .sqfetch_sqe_data       (sqfetch_sqe_data),
      .sqfetch_sqe_func       (sqfetch_sqe_func),
      .sqfetch_sqe_local_qid  (sqfetch_sqe_local_qid),
      .sqfetch_sqe_epoch      (sqfetch_sqe_epoch),
      .sqfetch_cnt_inc_valid  (sqfetch_cnt_inc_valid),
      .sqfetch_cnt_inc_qid    (sqfetch_cnt_inc_qid),
      .sqfetch_cnt_inc_cnt    (sqfetch_cnt_inc_cnt),
      .sqfetch_cnt_inc_func   (sqfetch_cnt_inc_func),
      .sqfetch_cnt_dec_valid  (sqfetch_cnt_dec_valid),
      .sqfetch_cnt_dec_qid    (sqfetch_cnt_dec_qid),
      .sqfetch_cnt_dec_cnt    (sqfetch_cnt_dec_cnt),
      .sqfetch_cnt_dec_func   (sqfetch_cnt_dec_func),
      .sqfetch_cnt_dec_epoch  (sqfetch_cnt_dec_epoch),
      .be_cmd_valid           (be_cmd_valid),
      .be_cmd_ready           (be_cmd_ready),
      .be_cmd_tag             (be_cmd_tag),
      .be_cmd_func            (be_cmd_func),
      .be_cmd_read            (be_cmd_read),
      .be_cmd_write           (be_cmd_write),
      .be_cmd_flush           (be_cmd_flush),
      .be_cmd_nsid            (be_cmd_nsid),
      .be_cmd_slba            (be_cmd_slba),
      .be_cmd_nlb             (be_cmd_nlb),
      .be_cmd_fua             (be_cmd_fua),
      .be_cmd_bytes           (be_cmd_bytes),
      .be_done_valid          (be_done_valid),
      .be_done_ready          (be_done_ready),
      .be_done_tag            (be_done_tag),
      .be_done_status         (be_done_status),
      .tags_pwl_valid         (tags_pwl_valid),
      .tags_pwl_ready         (tags_pwl_ready),
      .tags_pwl_tag           (tags_pwl_tag),
      .tags_pwl_dptr          (tags_pwl_dptr),
      .tags_pwl_sgl           (tags_pwl_sgl),
      .tags_pwl_len           (tags_pwl_len),
      .tags_pwl_hold          (tags_pwl_hold),
      .tags_pwl_func          (tags_pwl_func),
      .ptrwalk_first_valid    (ptrwalk_first_valid),
      .ptrwalk_first_tag      (ptrwalk_first_tag),
      .tags_rjob_valid        (tags_rjob_valid),
      .tags_rjob_ready        (tags_rjob_ready),
      .tags_rjob_tag          (tags_rjob_tag),
      .tags_rjob_len          (tags_rjob_len),
      .tags_rjob_func         (tags_rjob_func),
      .tags_abort_vec         (tags_abort_vec),
      .tags_mb_valid          (tags_mb_valid),
      .tags_mb_ready          (tags_mb_ready),
      .tags_mb_tag            (tags_mb_tag),
      .tags_mb_sqid           (tags_mb_sqid),
      .tags_mb_sqe            (tags_mb_sqe),
      .tags_mb_func           (tags_mb_func),
      .tags_mb_local_sqid     (tags_mb_local_sqid),
      .regs_post_valid        (regs_post_valid),
      .regs_post_ready        (regs_post_ready),
      .regs_post_tag          (regs_post_tag),
      .regs_post_dw0          (regs_post_dw0),
      .regs_post_dw1          (regs_post_dw1),
      .regs_post_status       (regs_post_status),
      .regs_xfer_start_valid  (regs_xfer_start_valid),
      .regs_xfer_start_tag    (regs_xfer_start_tag),
      .regs_xfer_start_d2h    (regs_xfer_start_d2h),
      .regs_xfer_func_rd_valid(regs_xfer_func_rd_valid),
      .regs_xfer_func_rd_ready(regs_xfer_func_rd_ready),
      .regs_xfer_func_rd_tag  (regs_xfer_func_rd_tag),
      .tags_xfer_func_valid   (tags_xfer_func_valid),
      .tags_xfer_func         (tags_xfer_func),
      .regs_abort_valid       (regs_abort_valid),
      .regs_abort_ready       (regs_abort_ready),
      .regs_abort_by_cid      (regs_abort_by_cid),
      .regs_abort_sqid        (regs_abort_sqid),
      .regs_abort_cid         (regs_abort_cid),
      .rdma_fin_valid         (rdma_fin_valid),
      .rdma_fin_tag           (rdma_fin_tag),
      .rdma_fin_fw            (rdma_fin_fw),
      .rdma_fin_err           (rdma_fin_err),
      .rdma_fin_sc            (rdma_fin_sc),
      .wdma_fin_valid         (wdma_fin_valid),
      .wdma_fin_tag           (wdma_fin_tag),
      .wdma_fin_fw            (wdma_fin_fw),
      .wdma_fin_err           (wdma_fin_err),
      .wdma_fin_sc            (wdma_fin_sc),
      .rd_list_next_valid     (rd_list_next_valid),
      .rd_list_next_tag       (rd_list_next_tag),
      .tags_rec_valid         (tags_rec_valid),
      .tags_rec_ready         (tags_rec_ready),
      .tags_rec_replay        (tags_rec_replay),
      .tags_rec_due           (tags_rec_due),
      .tags_rec_late          (tags_rec_late),
      .tags_rec_tag           (tags_rec_tag),
      .tags_rec_sqid          (tags_rec_sqid),
      .tags_rec_cqid          (tags_rec_cqid),
      .tags_rec_cid           (tags_rec_cid),
      .tags_rec_status        (tags_rec_status),
      .tags_rec_dw0           (tags_rec_dw0),
      .tags_rec_dw1           (tags_rec_dw1),
      .tags_rec_local_sqid    (tags_rec_local_sqid),
      .cq_rpl_valid           (cq_rpl_valid),
      .cq_rpl_ready           (cq_rpl_ready),
      .cq_rpl_tag             (cq_rpl_tag),
      .cq_free_valid          (cq_free_valid),
      .cq_free_tag            (cq_free_tag),
      .tags_free_valid        (tags_free_valid),
      .tags_free_cls          (tags_free_cls),
      .tags_idle              (tags_idle),
      .tags_hw_idle           (tags_hw_idle),
      .tags_qidle             (tags_qidle),
      .tags_ev_valid          (tags_ev_valid),
      .tags_ev_data           (tags_ev_data),
      .ctl_func_stop          (ctl_func_stop)
  );

  nd_ptrwalk #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_ptrwalk (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_clear          (ctl_clear),
      .tags_pwl_valid     (tags_pwl_valid),
      .tags_pwl_ready     (tags_pwl_ready),
      .tags_pwl_tag       (tags_pwl_tag),
      .tags_pwl_dptr      (tags_pwl_dptr),
      .tags_pwl_sgl       (tags_pwl_sgl),
      .tags_pwl_len       (tags_pwl_len),
      .tags_pwl_hold      (tags_pwl_hold),
      .tags_pwl_func      (tags_pwl_func),
      .ptrwalk_first_valid(ptrwalk_first_valid),
      .ptrwalk_first_tag  (ptrwalk_first_tag),
      .regs_pwl_valid     (regs_pwl_valid),
      .regs_pwl_ready     (regs_pwl_ready),
      .regs_pwl_tag       (regs_pwl_tag),
      .regs_pwl_dptr      (regs_pwl_dptr),
      .regs_pwl_sgl       (regs_pwl_sgl),
      .regs_pwl_len       (regs_pwl_len),
      .regs_pwl_func      (regs_pwl_func),
      .tags_abort_vec     (tags_abort_vec),
      .rdma_fin_valid     (rdma_fin_valid),
      .rdma_fin_tag       (rdma_fin_tag),
      .rdma_seg_req_valid (rdma_seg_req_valid),
      .rdma_seg_req_ready (rdma_seg_req_ready),
      .rdma_seg_req_tag   (rdma_seg_req_tag),
      .rdma_seg_req_max   (rdma_seg_req_max),
      .rdma_seg_rsp_valid (rdma_seg_rsp_valid),
      .rdma_seg_rsp_ready (rdma_seg_rsp_ready),
      .rdma_seg_rsp_addr  (rdma_seg_rsp_addr),
      .rdma_seg_rsp_len   (rdma_seg_rsp_len),
      .rdma_seg_rsp_last  (rdma_seg_rsp_last),
      .rdma_seg_rsp_bucket(rdma_seg_rsp_bucket),
      .rdma_seg_rsp_err   (rdma_seg_rsp_err),
      .rdma_seg_rsp_sc    (rdma_seg_rsp_sc),
      .wdma_seg_req_valid (wdma_seg_req_valid),
      .wdma_seg_req_ready (wdma_seg_req_ready),
      .wdma_seg_req_tag   (wdma_seg_req_tag),
      .wdma_seg_req_max   (wdma_seg_req_max),
      .wdma_seg_rsp_valid (wdma_seg_rsp_valid),
      .wdma_seg_rsp_ready (wdma_seg_rsp_ready),
      .wdma_seg_rsp_addr  (wdma_seg_rsp_addr),
      .wdma_seg_rsp_len   (wdma_seg_rsp_len),
      .wdma_seg_rsp_last  (wdma_seg_rsp_last),
      .wdma_seg_rsp_bucket(wdma_seg_rsp_bucket),
      .wdma_seg_rsp_err   (wdma_seg_rsp_err),
      .wdma_seg_rsp_sc    (wdma_seg_rsp_sc),
      .wdma_seg_rsp_func  (wdma_seg_rsp_func),
      .ptrwalk_arvalid    (ptrwalk_arvalid),
      .ptrwalk_arready    (ptrwalk_arready),
      .ptrwalk_arid       (ptrwalk_arid),
      .ptrwalk_araddr     (ptrwalk_araddr),
      .ptrwalk_arlen      (ptrwalk_arlen),
      .ptrwalk_aruser     (ptrwalk_aruser),
      .ptrwalk_artag      (ptrwalk_artag),
      .ptrwalk_rvalid     (ptrwalk_rvalid),
      .rd_rid             (rd_rid),
      .rd_rdata           (rd_rdata),
      .rd_rresp           (rd_rresp),
      .rd_rlast           (rd_rlast),
      .ptrwalk_idle       (ptrwalk_idle),
      .ctl_func_stop      (ctl_func_stop),
      .ptrwalk_func_busy  (ptrwalk_func_busy)
  );

  nd_rdma #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_rdma (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_clear          (ctl_clear),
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
      .tags_abort_vec     (tags_abort_vec),
      .rdma_seg_req_valid (rdma_seg_req_valid),
      .rdma_seg_req_ready (rdma_seg_req_ready),
      .rdma_seg_req_tag   (rdma_seg_req_tag),
      .rdma_seg_req_max   (rdma_seg_req_max),
      .rdma_seg_rsp_valid (rdma_seg_rsp_valid),
      .rdma_seg_rsp_ready (rdma_seg_rsp_ready),
      .rdma_seg_rsp_addr  (rdma_seg_rsp_addr),
      .rdma_seg_rsp_len   (rdma_seg_rsp_len),
      .rdma_seg_rsp_last  (rdma_seg_rsp_last),
      .rdma_seg_rsp_bucket(rdma_seg_rsp_bucket),
      .rdma_seg_rsp_err   (rdma_seg_rsp_err),
      .rdma_seg_rsp_sc    (rdma_seg_rsp_sc),
      .rdma_arvalid       (rdma_arvalid),
      .rdma_arready       (rdma_arready),
      .rdma_arid          (rdma_arid),
      .rdma_araddr        (rdma_araddr),
      .rdma_arlen         (rdma_arlen),
      .rdma_aruser        (rdma_aruser),
      .rdma_rvalid        (rdma_rvalid),
      .rd_rid             (rd_rid),
      .rd_rdata           (rd_rdata),
      .rd_rresp           (rd_rresp),
      .rd_rlast           (rd_rlast),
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
      .rdma_fwb_wr_valid  (rdma_fwb_wr_valid),
      .rdma_fwb_wr_addr   (rdma_fwb_wr_addr),
      .rdma_fwb_wr_data   (rdma_fwb_wr_data),
      .rdma_fwb_wr_strb   (rdma_fwb_wr_strb),
      .rdma_fin_valid     (rdma_fin_valid),
      .rdma_fin_tag       (rdma_fin_tag),
      .rdma_fin_fw        (rdma_fin_fw),
      .rdma_fin_err       (rdma_fin_err),
      .rdma_fin_sc        (rdma_fin_sc),
      .rdma_idle          (rdma_idle),
      .ctl_func_stop      (ctl_func_stop)
  );

  nd_wdma #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_wdma (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_clear          (ctl_clear),
      .d2h_tvalid         (d2h_tvalid),
      .d2h_tready         (d2h_tready),
      .d2h_tdata          (d2h_tdata),
      .d2h_tlast          (d2h_tlast),
      .d2h_tid            (d2h_tid),
      .regs_fws_tvalid    (regs_fws_tvalid),
      .regs_fws_tready    (regs_fws_tready),
      .regs_fws_tdata     (regs_fws_tdata),
      .regs_fws_tlast     (regs_fws_tlast),
      .regs_fws_tid       (regs_fws_tid),
      .tags_abort_vec     (tags_abort_vec),
      .wdma_seg_req_valid (wdma_seg_req_valid),
      .wdma_seg_req_ready (wdma_seg_req_ready),
      .wdma_seg_req_tag   (wdma_seg_req_tag),
      .wdma_seg_req_max   (wdma_seg_req_max),
      .wdma_seg_rsp_valid (wdma_seg_rsp_valid),
      .wdma_seg_rsp_ready (wdma_seg_rsp_ready),
      .wdma_seg_rsp_addr  (wdma_seg_rsp_addr),
      .wdma_seg_rsp_len   (wdma_seg_rsp_len),
      .wdma_seg_rsp_last  (wdma_seg_rsp_last),
      .wdma_seg_rsp_bucket(wdma_seg_rsp_bucket),
      .wdma_seg_rsp_err   (wdma_seg_rsp_err),
      .wdma_seg_rsp_sc    (wdma_seg_rsp_sc),
      .wdma_seg_rsp_func  (wdma_seg_rsp_func),
      .wdma_awvalid       (wdma_awvalid),
      .wdma_awready       (wdma_awready),
      .wdma_awaddr        (wdma_awaddr),
      .wdma_awlen         (wdma_awlen),
      .wdma_awuser        (wdma_awuser),
      .wdma_wvalid        (wdma_wvalid),
      .wdma_wready        (wdma_wready),
      .wdma_wdata         (wdma_wdata),
      .wdma_wstrb         (wdma_wstrb),
      .wdma_wlast         (wdma_wlast),
      .wdma_bvalid        (wdma_bvalid),
      .wdma_bresp         (wdma_bresp),
      .wdma_fin_valid     (wdma_fin_valid),
      .wdma_fin_tag       (wdma_fin_tag),
      .wdma_fin_fw        (wdma_fin_fw),
      .wdma_fin_err       (wdma_fin_err),
      .wdma_fin_sc        (wdma_fin_sc),
      .wdma_idle          (wdma_idle),
      .ctl_func_stop      (ctl_func_stop)
  );

  nd_cq #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_cq (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .ctl_clear          (ctl_clear),
      .ctl_discard        (ctl_discard),
      .tags_rec_valid     (tags_rec_valid),
      .tags_rec_ready     (tags_rec_ready),
      .tags_rec_replay    (tags_rec_replay),
      .tags_rec_due       (tags_rec_due),
      .tags_rec_late      (tags_rec_late),
      .tags_rec_tag       (tags_rec_tag),
      .tags_rec_sqid      (tags_rec_sqid),
      .tags_rec_cqid      (tags_rec_cqid),
      .tags_rec_cid       (tags_rec_cid),
      .tags_rec_status    (tags_rec_status),
      .tags_rec_dw0       (tags_rec_dw0),
      .tags_rec_dw1       (tags_rec_dw1),
      .tags_rec_local_sqid(tags_rec_local_sqid),
      .cq_rpl_valid       (cq_rpl_valid),
      .cq_rpl_ready       (cq_rpl_ready),
      .cq_rpl_tag         (cq_rpl_tag),
      .cq_free_valid      (cq_free_valid),
      .cq_free_tag        (cq_free_tag),
      .cq_ctx_rd_valid    (cq_ctx_rd_valid),
      .cq_ctx_rd_cqid     (cq_ctx_rd_cqid),
      .cq_ctx_rd_sqid     (cq_ctx_rd_sqid),
      .qctx_cq_base       (qctx_cq_base),
      .qctx_cq_size       (qctx_cq_size),
      .qctx_cq_head       (qctx_cq_head),
      .qctx_cq_tail       (qctx_cq_tail),
      .qctx_cq_phase      (qctx_cq_phase),
      .qctx_cq_vec        (qctx_cq_vec),
      .qctx_cq_ien        (qctx_cq_ien),
      .qctx_cq_sq_chead   (qctx_cq_sq_chead),
      .qctx_cq_owner      (qctx_cq_owner),
      .cq_tail_wr_valid   (cq_tail_wr_valid),
      .cq_tail_wr_cqid    (cq_tail_wr_cqid),
      .cq_tail_wr_tail    (cq_tail_wr_tail),
      .cq_tail_wr_phase   (cq_tail_wr_phase),
      .regs_db_cq_wr      (regs_db_cq_wr),
      .regs_db_wr_qid     (regs_db_wr_qid),
      .regs_db_wr_value   (regs_db_wr_value),
      .cq_awvalid         (cq_awvalid),
      .cq_awready         (cq_awready),
      .cq_awaddr          (cq_awaddr),
      .cq_awlen           (cq_awlen),
      .cq_awuser          (cq_awuser),
      .cq_aw_due          (cq_aw_due),
      .cq_aw_late         (cq_aw_late),
      .cq_wvalid          (cq_wvalid),
      .cq_wready          (cq_wready),
      .cq_wdata           (cq_wdata),
      .cq_wstrb           (cq_wstrb),
      .cq_wlast           (cq_wlast),
      .cq_bvalid          (cq_bvalid),
      .cq_bresp           (cq_bresp),
      .cq_irq_valid       (cq_irq_valid),
      .cq_irq_vec         (cq_irq_vec),
      .cq_cfs_set         (cq_cfs_set),
      .cq_cfs_func        (cq_cfs_func),
      .cq_ev_valid        (cq_ev_valid),
      .cq_ev_data         (cq_ev_data),
      .cq_busy            (cq_busy),
      .cq_idle            (cq_idle),
      .ctl_func_stop      (ctl_func_stop),
      .qctx_cq_owner_vec  (qctx_cq_owner_vec),
      .cq_func_busy       (cq_func_busy)
  );

  nd_irq #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_irq (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctl_clear         (ctl_clear),
      .cq_irq_valid      (cq_irq_valid),
      .cq_irq_vec        (cq_irq_vec),
      .irq_tbl_rd_valid  (irq_tbl_rd_valid),
      .irq_tbl_rd_vec    (irq_tbl_rd_vec),
      .regs_tbl_rd_addr  (regs_tbl_rd_addr),
      .regs_tbl_rd_data  (regs_tbl_rd_data),
      .regs_tbl_rd_func  (regs_tbl_rd_func),
      .regs_msix_mask    (regs_msix_mask),
      .regs_vec_clear    (regs_vec_clear),
      .irq_pba           (irq_pba),
      .regs_coal_wr_valid(regs_coal_wr_valid),
      .regs_coal_vec     (regs_coal_vec),
      .regs_coal_thr     (regs_coal_thr),
      .regs_coal_time    (regs_coal_time),
      .regs_coal_cd      (regs_coal_cd),
      .irq_awvalid       (irq_awvalid),
      .irq_awready       (irq_awready),
      .irq_awaddr        (irq_awaddr),
      .irq_awlen         (irq_awlen),
      .irq_awuser        (irq_awuser),
      .irq_aw_slack      (irq_aw_slack),
      .irq_wvalid        (irq_wvalid),
      .irq_wready        (irq_wready),
      .irq_wdata         (irq_wdata),
      .irq_wstrb         (irq_wstrb),
      .irq_wlast         (irq_wlast),
      .irq_bvalid        (irq_bvalid),
      .irq_bresp         (irq_bresp),
      .irq_cfs_set       (irq_cfs_set),
      .irq_cfs_func      (irq_cfs_func),
      .irq_ev_valid      (irq_ev_valid),
      .irq_ev_data       (irq_ev_data),
      .irq_idle          (irq_idle),
      .irq_func_busy     (irq_func_busy)
  );

  // host read multiplexer: sqfetch, ptrwalk, rdma in fixed priority
  nd_axi_rd_mux #(
      .NUM_TAGS(NUM_TAGS)
  ) u_rd_mux (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .s0_arvalid     (sqfetch_arvalid),
      .s0_arready     (sqfetch_arready),
      .s0_arid        (sqfetch_arid),
      .s0_araddr      (sqfetch_araddr),
      .s0_arlen       (sqfetch_arlen),
      .s0_aruser      (sqfetch_aruser),
      .s1_arvalid     (ptrwalk_arvalid),
      .s1_arready     (ptrwalk_arready),
      .s1_arid        (ptrwalk_arid),
      .s1_araddr      (ptrwalk_araddr),
      .s1_arlen       (ptrwalk_arlen),
      .s1_aruser      (ptrwalk_aruser),
      .s1_artag       (ptrwalk_artag),
      .s2_arvalid     (rdma_arvalid),
      .s2_arready     (rdma_arready),
      .s2_arid        (rdma_arid),
      .s2_araddr      (rdma_araddr),
      .s2_arlen       (rdma_arlen),
      .s2_aruser      (rdma_aruser),
      .s0_rvalid      (sqfetch_rvalid),
      .s1_rvalid      (ptrwalk_rvalid),
      .s2_rvalid      (rdma_rvalid),
      .s_rid          (rd_rid),
      .s_rdata        (rd_rdata),
      .s_rresp        (rd_rresp),
      .s_rlast        (rd_rlast),
      .m_arvalid      (host_arvalid),
      .m_arready      (host_arready),
      .m_arid         (host_arid),
      .m_araddr       (host_araddr),
      .m_arlen        (host_arlen),
      .m_arsize       (host_arsize),
      .m_arburst      (host_arburst),
      .m_aruser       (host_aruser),
      .m_rvalid       (host_rvalid),
      .m_rready       (host_rready),
      .m_rid          (host_rid),
      .m_rdata        (host_rdata),
      .m_rresp        (host_rresp),
      .m_rlast        (host_rlast),
      .list_next_valid(rd_list_next_valid),
      .list_next_tag  (rd_list_next_tag)
  );

  // host write multiplexer: irq, cq, wdma in fixed priority, whole bursts
  nd_axi_wr_mux #(
      .S0_ID(WID_IRQ),
      .S1_ID(WID_CQ),
      .S2_ID(WID_WDMA)
  ) u_wr_mux (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .s0_awvalid(irq_awvalid),
      .s0_awready(irq_awready),
      .s0_awaddr (irq_awaddr),
      .s0_awlen  (irq_awlen),
      .s0_awuser (irq_awuser),
      .s0_awslack(irq_aw_slack),
      .s0_wvalid (irq_wvalid),
      .s0_wready (irq_wready),
      .s0_wdata  (irq_wdata),
      .s0_wstrb  (irq_wstrb),
      .s0_wlast  (irq_wlast),
      .s0_bvalid (irq_bvalid),
      .s0_bresp  (irq_bresp),
      .s1_awvalid(cq_awvalid),
      .s1_awready(cq_awready),
      .s1_awaddr (cq_awaddr),
      .s1_awlen  (cq_awlen),
      .s1_awuser (cq_awuser),
      .s1_awdue  (cq_aw_due),
      .s1_awlate (cq_aw_late),
      .s1_wvalid (cq_wvalid),
      .s1_wready (cq_wready),
      .s1_wdata  (cq_wdata),
      .s1_wstrb  (cq_wstrb),
      .s1_wlast  (cq_wlast),
      .s1_bvalid (cq_bvalid),
      .s1_bresp  (cq_bresp),
      .s2_awvalid(wdma_awvalid),
      .s2_awready(wdma_awready),
      .s2_awaddr (wdma_awaddr),
      .s2_awlen  (wdma_awlen),
      .s2_awuser (wdma_awuser),
      .s2_wvalid (wdma_wvalid),
      .s2_wready (wdma_wready),
      .s2_wdata  (wdma_wdata),
      .s2_wstrb  (wdma_wstrb),
      .s2_wlast  (wdma_wlast),
      .s2_bvalid (wdma_bvalid),
      .s2_bresp  (wdma_bresp),
      .m_awvalid (host_awvalid),
      .m_awready (host_awready),
      .m_awid    (host_awid),
      .m_awaddr  (host_awaddr),
      .m_awlen   (host_awlen),
      .m_awsize  (host_awsize),
      .m_awburst (host_awburst),
      .m_awuser  (host_awuser),
      .m_wvalid  (host_wvalid),
      .m_wready  (host_wready),
      .m_wdata   (host_wdata),
      .m_wstrb   (host_wstrb),
      .m_wlast   (host_wlast),
      .m_bvalid  (host_bvalid),
      .m_bready  (host_bready),
      .m_bid     (host_bid),
      .m_bresp   (host_bresp)
  );

endmodule
