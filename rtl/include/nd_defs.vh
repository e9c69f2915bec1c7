// Fixed widths, field positions, codes and IDs

// widths
localparam ADDR_W = 64;
localparam DATA_W = 256;
localparam STRB_W = DATA_W / 8;
localparam AXI_ID_W = 8;
localparam AXI_LEN_W = 8;
localparam QID_W = 8;
localparam QPTR_W = 16;
localparam BE_TAG_W = 10;
localparam LEN_W = 19;
localparam SEG_W = 13;
localparam STATUS_W = 15;
localparam SC_W = 8;
localparam VEC_W = 8;
localparam SQE_W = 512;
localparam CQE_W = 128;
localparam DPTR_W = 128;
localparam NSID_W = 32;
localparam NLB_W = 16;
localparam LBA_W = 64;
localparam CLS_W = 2;
localparam CREDIT_CLS_W = 2;
localparam BURST_W = 4;
localparam EV_W = 64;
localparam EV_CODE_W = 8;
localparam FWB_ADDR_W = 7;
localparam FWB_OFF_W = 12;
localparam NS_MAX = 32;
localparam REG_ADDR_W = 14;
localparam FW_ADDR_W = 16;
localparam REG_DATA_W = 32;
localparam SLACK_W = 3;

// fixed sizes
localparam PAGE_SHIFT = 12;
localparam BLOCK_SHIFT = 9;
localparam MDTS_BYTES = 262144;
localparam SQE_SHIFT = 6;
localparam CQE_SHIFT = 4;
localparam SQ_BURST_MAX = 8;
localparam FETCH_SLOTS = 16;
localparam LBA_SHIFT = 9;

// SQE fields (bit positions in the 512-bit entry, dword n at [32n+31:32n])
localparam SQE_OPC_LSB = 0;
localparam SQE_OPC_W = 8;
localparam SQE_FUSE_LSB = 8;
localparam SQE_FUSE_W = 2;
localparam SQE_PSDT_LSB = 14;
localparam SQE_PSDT_W = 2;
localparam SQE_CID_LSB = 16;
localparam SQE_CID_W = 16;
localparam SQE_NSID_LSB = 32;
localparam SQE_DPTR_LSB = 192;
localparam SQE_PRP1_LSB = 192;
localparam SQE_PRP2_LSB = 256;
localparam SQE_SLBA_LSB = 320;
localparam SQE_NLB_LSB = 384;
localparam SQE_FUA_BIT = 414;

// NVM command set opcodes
localparam OPC_FLUSH = 8'h00;
localparam OPC_WRITE = 8'h01;
localparam OPC_READ = 8'h02;

// PSDT values
localparam PSDT_PRP = 2'b00;
localparam PSDT_SGL_BUF = 2'b01;
localparam PSDT_SGL_SEG = 2'b10;
localparam PSDT_RSVD = 2'b11;

// SGL descriptor (16 bytes): address [63:0], length [95:64], type in byte 15
localparam SGL_ADDR_LSB = 0;
localparam SGL_LEN_LSB = 64;
localparam SGL_LEN_W = 32;
localparam SGL_SUBTYPE_LSB = 120;
localparam SGL_TYPE_LSB = 124;
localparam SGL_TYPE_DATA = 4'h0;
localparam SGL_TYPE_BUCKET = 4'h1;
localparam SGL_TYPE_SEG = 4'h2;
localparam SGL_TYPE_LAST = 4'h3;

// status field {DNR, M, CRD, SCT, SC}, as CQE DW3 [31:17]
localparam ST_SC_LSB = 0;
localparam ST_SCT_LSB = 8;
localparam ST_SCT_W = 3;
localparam ST_CRD_LSB = 11;
localparam ST_M_BIT = 13;
localparam ST_DNR_BIT = 14;

// generic command status codes (SCT 0)
localparam SC_SUCCESS = 8'h00;
localparam SC_INVALID_OPCODE = 8'h01;
localparam SC_INVALID_FIELD = 8'h02;
localparam SC_DATA_XFER_ERR = 8'h04;
localparam SC_ABORT_REQ = 8'h07;
localparam SC_ABORT_SQ_DEL = 8'h08;
localparam SC_SGL_NUM_DESC = 8'h0E;
localparam SC_SGL_DATA_LEN = 8'h0F;
localparam SC_SGL_TYPE = 8'h11;
localparam SC_PRP_OFFSET = 8'h13;

// CQE layout (128 bits)
localparam CQE_DW0_LSB = 0;
localparam CQE_DW1_LSB = 32;
localparam CQE_SQHD_LSB = 64;
localparam CQE_SQID_LSB = 80;
localparam CQE_CID_LSB = 96;
localparam CQE_PHASE_BIT = 112;
localparam CQE_STATUS_LSB = 113;

// credit classes of a fetch grant
localparam CRD_ADMIN = 2'd0;
localparam CRD_URGENT = 2'd1;
localparam CRD_NORMAL = 2'd2;

// SQ priority class (QPRIO of Create I/O SQ)
localparam QPRIO_URGENT = 2'd0;
localparam QPRIO_HIGH = 2'd1;
localparam QPRIO_MEDIUM = 2'd2;
localparam QPRIO_LOW = 2'd3;

// host read IDs: source in [7:6], slot in [5:0]
localparam RID_SRC_LSB = 6;
localparam RID_SRC_SQFETCH = 2'd0;
localparam RID_SRC_PTRWALK = 2'd1;
localparam RID_SRC_RDMA = 2'd2;
localparam RID_SLOT_W = 6;

// host write IDs, one per source
localparam WID_IRQ = 8'h01;
localparam WID_CQ = 8'h02;
localparam WID_WDMA = 8'h03;

// AXI encodings
localparam AXI_BURST_INCR = 2'b01;
localparam AXI_SIZE_32B = 3'd5;
localparam AXI_SIZE_16B = 3'd4;
localparam AXI_SIZE_4B = 3'd2;
localparam AXI_RESP_OKAY = 2'b00;
localparam AXI_RESP_SLVERR = 2'b10;
localparam AXI_RESP_DECERR = 2'b11;

// firmware event codes, event word [63:56]
localparam EV_CODE_LSB = 56;
localparam EV_NONE = 8'h00;
localparam EV_DB_REG = 8'h01;
localparam EV_DB_VALUE = 8'h02;
localparam EV_SQ_FETCH_ERR = 8'h03;
localparam EV_CMD_ERR = 8'h04;
localparam EV_CQE_WR_ERR = 8'h05;
localparam EV_MSIX_WR_ERR = 8'h06;

// functions: PF 0, VF n is n
localparam FUNC_W = 6;
localparam NUM_VF_MAX = 63;
localparam NUM_FUNC_MAX = NUM_VF_MAX + 1;
localparam AXI_USER_W = FUNC_W;
localparam FUNC_PF = 6'd0;
localparam TAG_QUOTA_W = 11;
localparam NS_ATTACH_W = 32;

// function of every event, event word [15:10]
localparam EV_FUNC_LSB = 10;
