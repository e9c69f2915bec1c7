// BAR0 and firmware register offsets (byte addresses) and field positions

// BAR0 controller registers
localparam BAR_CAP_LO = 14'h0000;
localparam BAR_CAP_HI = 14'h0004;
localparam BAR_VS = 14'h0008;
localparam BAR_INTMS = 14'h000C;
localparam BAR_INTMC = 14'h0010;
localparam BAR_CC = 14'h0014;
localparam BAR_CSTS = 14'h001C;
localparam BAR_AQA = 14'h0024;
localparam BAR_ASQ_LO = 14'h0028;
localparam BAR_ASQ_HI = 14'h002C;
localparam BAR_ACQ_LO = 14'h0030;
localparam BAR_ACQ_HI = 14'h0034;

// BAR0 windows
localparam BAR_DB_BASE = 14'h1000;
localparam BAR_MSIX_BASE = 14'h2000;
localparam BAR_PBA_BASE = 14'h3000;

// BAR0 window select, address [13:12]
localparam BAR_WIN_LSB = 12;
localparam BAR_WIN_W = 2;
localparam BAR_WIN_CTRL = 2'd0;
localparam BAR_WIN_DB = 2'd1;
localparam BAR_WIN_MSIX = 2'd2;
localparam BAR_WIN_PBA = 2'd3;

// doorbells: SQ y tail at 0x1000 + 8y, CQ y head at 0x1004 + 8y
localparam BAR_DB_STRIDE = 8;
localparam BAR_DB_CQ_BIT = 2;
localparam BAR_DB_QID_LSB = 3;
localparam BAR_DB_QID_W = 9;

// MSI-X table entry, 16 bytes
localparam MSIX_ENTRY_SHIFT = 4;
localparam MSIX_DW_ADDR_LO = 2'd0;
localparam MSIX_DW_ADDR_HI = 2'd1;
localparam MSIX_DW_DATA = 2'd2;
localparam MSIX_DW_CTRL = 2'd3;
localparam MSIX_CTRL_MASK_BIT = 0;

// CAP fields and value
localparam CAP_MQES_LSB = 0;
localparam CAP_MQES_W = 16;
localparam CAP_CQR_BIT = 16;
localparam CAP_AMS_LSB = 17;
localparam CAP_AMS_W = 2;
localparam CAP_TO_LSB = 24;
localparam CAP_TO_W = 8;
localparam CAP_DSTRD_LSB = 32;
localparam CAP_DSTRD_W = 4;
localparam CAP_NSSRS_BIT = 36;
localparam CAP_CSS_LSB = 37;
localparam CAP_CSS_W = 8;
localparam CAP_MPSMIN_LSB = 48;
localparam CAP_MPSMIN_W = 4;
localparam CAP_MPSMAX_LSB = 52;
localparam CAP_MPSMAX_W = 4;
localparam CAP_MQES_VAL = 16'hFFFF;
localparam CAP_AMS_VAL = 2'b01;
localparam CAP_TO_VAL = 8'd20;
localparam CAP_CSS_VAL = 8'h01;
localparam CAP_VALUE = 64'h0000_0020_1403_FFFF;

// CAP of a VF: round robin only
localparam CAP_AMS_VF_VAL = 2'b00;
localparam CAP_VF_VALUE = 64'h0000_0020_1401_FFFF;

// VS, NVMe 1.4
localparam VS_VALUE = 32'h0001_0400;

// CC fields
localparam CC_EN_BIT = 0;
localparam CC_CSS_LSB = 4;
localparam CC_CSS_W = 3;
localparam CC_MPS_LSB = 7;
localparam CC_MPS_W = 4;
localparam CC_AMS_LSB = 11;
localparam CC_AMS_W = 3;
localparam CC_SHN_LSB = 14;
localparam CC_SHN_W = 2;
localparam CC_IOSQES_LSB = 16;
localparam CC_IOSQES_W = 4;
localparam CC_IOCQES_LSB = 20;
localparam CC_IOCQES_W = 4;
localparam CC_WR_MASK = 32'h00FF_FFF1;
localparam CC_AMS_RR = 3'd0;
localparam CC_AMS_WRR = 3'd1;
localparam CC_IOSQES_VAL = 4'd6;
localparam CC_IOCQES_VAL = 4'd4;

// CSTS fields
localparam CSTS_RDY_BIT = 0;
localparam CSTS_CFS_BIT = 1;
localparam CSTS_SHST_LSB = 2;
localparam CSTS_SHST_W = 2;
localparam SHST_NORMAL = 2'b00;
localparam SHST_BUSY = 2'b01;
localparam SHST_DONE = 2'b10;

// AQA fields
localparam AQA_ASQS_LSB = 0;
localparam AQA_ACQS_LSB = 16;
localparam AQA_QS_W = 12;
localparam AQA_WR_MASK = 32'h0FFF_0FFF;

// ASQ and ACQ base alignment (4 KiB)
localparam ASQ_ALIGN_W = 12;

// firmware map: interrupt, control and status
localparam FW_IRQ_STATUS = 16'h0000;
localparam FW_IRQ_ENABLE = 16'h0004;
localparam FW_CTL_STATUS = 16'h0008;
localparam FW_SHN_ACK = 16'h000C;

// firmware interrupt bits
localparam FW_IRQ_MB_BIT = 0;
localparam FW_IRQ_EV_BIT = 1;
localparam FW_IRQ_XFER_BIT = 2;
localparam FW_IRQ_QDEL_BIT = 3;
localparam FW_IRQ_SHN_BIT = 4;
localparam FW_IRQ_RST_BIT = 5;
localparam FW_IRQ_W = 9;
localparam FW_IRQ_FUNC_BIT = 6;
localparam FW_IRQ_BARRIER_BIT = 7;
localparam FW_IRQ_FRST_BIT = 8;

// FW_CTL_STATUS fields
localparam FW_CTL_RDY_BIT = 0;
localparam FW_CTL_CFS_BIT = 1;
localparam FW_CTL_SHST_LSB = 2;
localparam FW_CTL_RIP_BIT = 4;
localparam FW_CTL_EN_BIT = 8;
localparam FW_CTL_SHN_LSB = 9;

// mailbox
localparam FW_MB_STATUS = 16'h0100;
localparam FW_MB_ENTRY = 16'h0104;
localparam FW_MB_POP = 16'h0108;
localparam FW_MB_SQE = 16'h0140;
localparam FW_MB_DEPTH = 32;
localparam FW_MB_COUNT_LSB = 0;
localparam FW_MB_COUNT_W = 6;
localparam FW_MB_TAG_LSB = 0;
localparam FW_MB_FUNC_LSB = 10;
localparam FW_MB_SQID_LSB = 16;
localparam FW_MB_LOCAL_SQID_LSB = 24;

// completion post
localparam FW_POST_TAG = 16'h0200;
localparam FW_POST_DW0 = 16'h0204;
localparam FW_POST_DW1 = 16'h0208;
localparam FW_POST_STATUS = 16'h020C;

// firmware transfers
localparam FW_XFER_TAG = 16'h0300;
localparam FW_XFER_CTRL = 16'h0304;
localparam FW_XFER_LEN = 16'h0308;
localparam FW_XFER_OFF = 16'h030C;
localparam FW_XFER_DPTR0 = 16'h0310;
localparam FW_XFER_DPTR1 = 16'h0314;
localparam FW_XFER_DPTR2 = 16'h0318;
localparam FW_XFER_DPTR3 = 16'h031C;
localparam FW_XFER_START = 16'h0320;
localparam FW_XFER_STATUS = 16'h0324;
localparam FW_XFER_LAST = 16'h0328;
localparam FW_XFER_D2H_BIT = 0;
localparam FW_XFER_PSDT_LSB = 4;
localparam FW_XFER_LEN_W = 13;
localparam FW_XFER_MAX = 4096;
localparam FW_XFER_OFF_LSB = 5;
localparam FW_XFER_DONE_LSB = 0;
localparam FW_XFER_DONE_W = 16;
localparam FW_XFER_SC_LSB = 16;
localparam FW_XFER_ERR_BIT = 24;
localparam FW_XFER_BUSY_BIT = 31;
localparam FW_XFER_LAST_TAG_LSB = 0;
localparam FW_XFER_LAST_ERR_BIT = 16;
localparam FW_XFER_LAST_D2H_BIT = 17;

// event queue
localparam FW_EV_STATUS = 16'h0400;
localparam FW_EV_LO = 16'h0404;
localparam FW_EV_HI = 16'h0408;
localparam FW_EV_POP = 16'h040C;
localparam FW_EV_DEPTH = 32;
localparam FW_EV_COUNT_LSB = 0;
localparam FW_EV_COUNT_W = 6;
localparam FW_EV_OVF_BIT = 31;

// queue create
localparam FW_QC_QID = 16'h0500;
localparam FW_QC_BASE_LO = 16'h0504;
localparam FW_QC_BASE_HI = 16'h0508;
localparam FW_QC_SIZE = 16'h050C;
localparam FW_QC_SQ_ATTR = 16'h0510;
localparam FW_QC_CQ_ATTR = 16'h0514;
localparam FW_QC_CREATE = 16'h0518;
localparam FW_QC_CQID_LSB = 0;
localparam FW_QC_QPRIO_LSB = 16;
localparam FW_QC_VEC_LSB = 0;
localparam FW_QC_IEN_BIT = 16;
localparam FW_QC_CQ_BIT = 0;
localparam FW_QC_OWNER = 16'h051C;
localparam FW_QC_OWNER_FUNC_LSB = 0;
localparam FW_QC_OWNER_LOCAL_LSB = 8;

// queue delete
localparam FW_QDEL_REQ = 16'h0580;
localparam FW_QDEL_STATUS = 16'h0584;
localparam FW_QDEL_QID_LSB = 0;
localparam FW_QDEL_CQ_BIT = 16;
localparam FW_QDEL_DONE_BIT = 0;
localparam FW_QDEL_BUSY_BIT = 1;
localparam FW_QDEL_DONE_QID_LSB = 8;
localparam FW_QDEL_DONE_CQ_BIT = 16;

// abort
localparam FW_ABORT_CID = 16'h0600;
localparam FW_ABORT_REQ = 16'h0604;
localparam FW_ABORT_STATUS = 16'h0608;
localparam FW_ABORT_SQID_LSB = 0;
localparam FW_ABORT_BY_CID_BIT = 16;
localparam FW_ABORT_BUSY_BIT = 0;

// configuration
localparam FW_NS_ACTIVE = 16'h0700;
localparam FW_ARB = 16'h0704;
localparam FW_COAL_CFG = 16'h0708;
localparam FW_COAL_VEC = 16'h070C;
localparam FW_ARB_AB_LSB = 0;
localparam FW_ARB_LPW_LSB = 8;
localparam FW_ARB_MPW_LSB = 16;
localparam FW_ARB_HPW_LSB = 24;
localparam FW_ARB_RESET = 32'h0000_0003;
localparam FW_ARB_WR_MASK = 32'hFFFF_FF07;
localparam FW_COAL_THR_LSB = 0;
localparam FW_COAL_TIME_LSB = 8;
localparam FW_COAL_VEC_LSB = 0;
localparam FW_COAL_CD_BIT = 16;

// function table, one entry seen through FW_FUNC_SEL
localparam FW_FUNC_SEL = 16'h0800;
localparam FW_FUNC_QUEUES = 16'h0804;
localparam FW_FUNC_VECTORS = 16'h0808;
localparam FW_FUNC_TAG_QUOTA = 16'h080C;
localparam FW_FUNC_NS_ATTACH = 16'h0810;
localparam FW_FUNC_ONLINE = 16'h0814;
localparam FW_FUNC_CTL_STATUS = 16'h0818;
localparam FW_FUNC_REJECT = 16'h081C;
localparam FW_FUNC_BARRIER_LO = 16'h0820;
localparam FW_FUNC_BARRIER_HI = 16'h0824;
localparam FW_FUNC_RESET = 16'h0828;
localparam FW_FUNC_RST_LO = 16'h082C;
localparam FW_FUNC_RST_HI = 16'h0830;
localparam FW_FUNC_SEL_LSB = 0;
localparam FW_FUNC_BASE_LSB = 0;
localparam FW_FUNC_COUNT_LSB = 8;
localparam FW_FUNC_RANGE_W = 8;
localparam FW_FUNC_ONLINE_BIT = 0;
localparam FW_FUNC_REJ_BIT = 0;
localparam FW_FUNC_REJ_FUNC_LSB = 8;
localparam FW_FUNC_REJ_REG_LSB = 16;
localparam FW_FUNC_REJ_REG_W = 8;
localparam FW_FUNC_RESET_LSB = 0;

// data buffer window, 4 KiB
localparam FW_BUF_BASE = 16'h8000;
localparam FW_BUF_BYTES = 4096;
localparam FW_BUF_SEL_BIT = 15;
