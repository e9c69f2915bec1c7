// Sizes derived from the build parameters NUM_IOQ, NUM_TAGS and NUM_RD

localparam NUM_Q = NUM_IOQ + 1;
localparam TAG_W = $clog2(NUM_TAGS);
localparam TAGCNT_W = TAG_W + 1;
localparam RD_W = $clog2(NUM_RD);
localparam TAG_RESERVE = (NUM_TAGS / 128 > 1) ? NUM_TAGS / 128 : 1;
localparam NUM_FUNC = NUM_VF + 1;
