// Pointer walker encodings and walk-state layout

// operations in the walk pipeline
localparam OP_W = 3;
localparam [OP_W-1:0] OP_SEG = 3'd0;
localparam [OP_W-1:0] OP_FILL = 3'd1;
localparam [OP_W-1:0] OP_LOAD = 3'd2;
localparam [OP_W-1:0] OP_AHEAD = 3'd3;
localparam [OP_W-1:0] OP_RETRY = 3'd4;

// requesting port
localparam PORT_RDMA = 1'b0;
localparam PORT_WDMA = 1'b1;

// what a segment request does after w4
localparam ACT_W = 2;
localparam [ACT_W-1:0] ACT_DONE = 2'd0;
localparam [ACT_W-1:0] ACT_RETRY = 2'd1;
localparam [ACT_W-1:0] ACT_PARK = 2'd2;

// segment kinds decided in w2
localparam KIND_W = 3;
localparam [KIND_W-1:0] KIND_NONE = 3'd0;
localparam [KIND_W-1:0] KIND_DATA = 3'd1;
localparam [KIND_W-1:0] KIND_BUCKET = 3'd2;
localparam [KIND_W-1:0] KIND_ERR = 3'd3;
localparam [KIND_W-1:0] KIND_ABORT = 3'd4;
localparam [KIND_W-1:0] KIND_SKIP = 3'd5;
localparam [KIND_W-1:0] KIND_WAIT = 3'd6;

// list fetch state of a walk
localparam FST_W = 3;
localparam [FST_W-1:0] FST_DONE = 3'd0;
localparam [FST_W-1:0] FST_ACTIVE = 3'd1;
localparam [FST_W-1:0] FST_WAIT = 3'd2;
localparam [FST_W-1:0] FST_DIRECT = 3'd3;
localparam [FST_W-1:0] FST_ERR = 3'd4;

// line slot of a tag
localparam SLS_W = 2;
localparam [SLS_W-1:0] SLS_EMPTY = 2'd0;
localparam [SLS_W-1:0] SLS_PEND = 2'd1;
localparam [SLS_W-1:0] SLS_FULL = 2'd2;
localparam [SLS_W-1:0] SLS_HELD = 2'd3;
localparam IDX_W = 3;
localparam SL_NODATA = 0;
localparam SL_ERR = 1;
localparam SL_PTR = 2;
localparam SL_END_LSB = 3;
localparam SL_START_LSB = 6;
localparam SL_STATE_LSB = 9;
localparam SL_PHASE = 11;
localparam SL_FIRST = 12;
localparam SL_W = 13;

// Invalid SGL Last Segment Descriptor, which only the walker reports
localparam SC_SGL_LAST_DESC = 8'h0D;

// list geometry
localparam LINE_SHIFT = 6;
localparam LINE_ADDR_W = ADDR_W - LINE_SHIFT;
localparam PRP_W = 64;
localparam DESC_W = 128;
localparam HALF_W = 32;
localparam [SEG_W-1:0] PAGE_BYTES = 13'h1000;

// walk state word, one per tag
localparam WS_FS = 0;
localparam WS_AT_START = 1;
localparam WS_IDX_LSB = 2;
localparam WS_CS = WS_IDX_LSB + IDX_W;
localparam WS_SLOTS_LSB = WS_CS + 1;
localparam WS_FSC_LSB = WS_SLOTS_LSB + 2 * SL_W;
localparam WS_FSTATE_LSB = WS_FSC_LSB + SC_W;
localparam WS_FLAST = WS_FSTATE_LSB + FST_W;
localparam WS_FL_LSB = WS_FLAST + 1;
localparam WS_FA_LSB = WS_FL_LSB + SGL_LEN_W;
localparam WS_CUR_LEFT_LSB = WS_FA_LSB + ADDR_W;
localparam WS_CUR_ADDR_LSB = WS_CUR_LEFT_LSB + SGL_LEN_W;
localparam WS_CUR_BUCKET = WS_CUR_ADDR_LSB + ADDR_W;
localparam WS_CUR_VALID = WS_CUR_BUCKET + 1;
localparam WS_SC_LSB = WS_CUR_VALID + 1;
localparam WS_FAIL = WS_SC_LSB + SC_W;
localparam WS_REM_LSB = WS_FAIL + 1;
localparam WS_SGL = WS_REM_LSB + LEN_W;
localparam WS_FPHASE = WS_SGL + 1;
localparam WS_HOLD = WS_FPHASE + 1;
localparam WS_WANT = WS_HOLD + 1;
localparam WS_FUNC_LSB = WS_WANT + 1;
localparam WS_W = WS_FUNC_LSB + FUNC_W;
