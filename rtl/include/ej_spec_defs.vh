// spectrum widths
localparam SPEC_D_W = 22;
localparam SPEC_ELEM_W = 3;
localparam SPEC_ITEM_W = EJ_K_W;
localparam SPEC_PEND_W = 6;

// lanes 0 and 1 carry the dot products and the refinement, lanes 2 and 3 the squares
localparam SPEC_DOT_LANES = 2;

// cordic tag of spectrum requests, element or peak item in the low bits
localparam COR_TAG_FIRST = 3;
localparam COR_TAG_LAST = 4;
localparam COR_TAG_KIND = 5;
localparam [1:0] COR_KIND_STEER = 2'd0;
localparam [1:0] COR_KIND_RCP = 2'd1;
localparam [1:0] COR_KIND_PEAK = 2'd2;

// lane tag of spectrum requests
localparam ROT_TAG_DOT = 0;
localparam ROT_TAG_FIRST = 1;
localparam ROT_TAG_LAST = 2;
localparam ROT_TAG_SQ = 3;
localparam ROT_TAG_OP = 4;
localparam ROT_TAG_ITEM = 6;
localparam [1:0] ROT_PEAK_DLT = 2'd1;
localparam [1:0] ROT_PEAK_VTX = 2'd2;

// pairing of a 2-D job
localparam PAIR_BEAM_W = 18;
localparam PAIR_SUM_W = 38;
localparam PAIR_SCORE_W = 48;
localparam PAIR_POS_W = 5;
localparam PAIR_LONG_MAX = 4;
localparam PAIR_G_TERMS = 6;

// cordic tag of pairing requests: lane in bits 1:0, first and last element
// in COR_TAG_FIRST and COR_TAG_LAST
localparam [1:0] COR_KIND_PAIR = 2'd3;
localparam COR_TAG_PAIR_ARM = 2;
localparam COR_TAG_PAIR_LANE_LAST = 7;

// lane tag of pairing requests, never with ROT_TAG_DOT or ROT_TAG_SQ set
localparam [1:0] ROT_PAIR = 2'd3;
localparam ROT_TAG_PAIR_LAST = 1;
localparam ROT_TAG_PAIR_ARM = 2;
localparam ROT_TAG_PAIR_KIND = 6;
localparam [1:0] ROT_PAIR_BEAM = 2'd0;
localparam [1:0] ROT_PAIR_P01 = 2'd1;
localparam [1:0] ROT_PAIR_P23 = 2'd2;
localparam [1:0] ROT_PAIR_G = 2'd3;
