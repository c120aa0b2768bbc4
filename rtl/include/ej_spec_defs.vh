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
