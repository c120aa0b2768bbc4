// bus
localparam EJ_ADDR_W = 40;
localparam EJ_AXI_DATA_W = 128;
localparam EJ_AXI_STRB_W = EJ_AXI_DATA_W / 8;
localparam EJ_AXI_ID_W = 4;
localparam EJ_AXI_LEN_W = 8;
localparam EJ_APB_ADDR_W = 12;
localparam EJ_APB_DATA_W = 32;

localparam [EJ_AXI_ID_W-1:0] EJ_AXI_RD_ID = 4'd0;
localparam [EJ_AXI_ID_W-1:0] EJ_AXI_WR_ID = 4'd0;
localparam [1:0] EJ_AXI_BURST_INCR = 2'b01;
localparam [2:0] EJ_AXI_SIZE_16B = 3'd4;
localparam [1:0] EJ_AXI_RESP_OKAY = 2'b00;
localparam [1:0] EJ_AXI_RESP_EXOKAY = 2'b01;
localparam [1:0] EJ_AXI_RESP_SLVERR = 2'b10;
localparam [1:0] EJ_AXI_RESP_DECERR = 2'b11;
localparam EJ_AXI_OUTSTANDING = 8;

// job geometry
localparam EJ_CH_MAX = 32;
localparam EJ_CH_W = 5;
localparam EJ_L_W = 6;
localparam EJ_M_MIN = 4;
localparam EJ_M_MAX = 16;
localparam EJ_M_W = 5;
localparam EJ_IDX_W = 4;
localparam EJ_K_MAX = 4;
localparam EJ_K_W = 3;
localparam EJ_BIN_MAX = 512;
localparam EJ_BIN_W = 10;
localparam EJ_CAL_SETS = 4;
localparam EJ_CALSET_W = 2;
localparam EJ_SWEEP_MAX = 10;
localparam EJ_SWEEP_W = 4;
localparam EJ_SAT_W = 16;

// rings
localparam EJ_RING_IDX_W = 10;
localparam EJ_RING_SIZE_W = 11;
localparam EJ_RING_URGENT = 1'b1;
localparam EJ_RING_CLR_URG = 0;
localparam EJ_RING_CLR_NRM = 1;
localparam EJ_RING_CLR_RES = 2;
localparam EJ_STARVE_W = 8;
localparam EJ_COAL_COUNT_W = EJ_RING_SIZE_W;
localparam EJ_COAL_TIMEOUT_W = 24;
localparam EJ_RING_NORMAL = 1'b0;
localparam EJ_DESC_BYTES = 32;
localparam EJ_REC_BYTES = 64;
localparam EJ_DESC_W = EJ_DESC_BYTES * 8;
localparam EJ_REC_W = EJ_REC_BYTES * 8;
localparam EJ_DESC_BEATS = 2;
localparam EJ_REC_BEATS = 4;
localparam EJ_SNAP_BEATS_MAX = 8;
localparam EJ_SNAP_WORD_W = 3;

// Doppler-neighbour snapshots: up to eight per job, each a burst of up to
// eight beats; a snapshot-buffer word is {buffer, snapshot, beat}
localparam EJ_SNAPS_MAX = 8;
localparam EJ_SNAP_IDX_W = 3;
localparam EJ_STRIDE_W = 32;
localparam EJ_SNAP_BUF_ADDR_W = 1 + EJ_SNAP_IDX_W + EJ_SNAP_WORD_W;

// number formats
localparam EJ_SNAP_W = 16;
localparam EJ_CPLX_W = 2 * EJ_SNAP_W;
localparam EJ_CAL_W = 16;
localparam EJ_Y_W = 17;
localparam EJ_A_W = 24;
localparam EJ_V_W = 21;
localparam EJ_SIN_W = 18;
localparam EJ_OMC_W = 18;
localparam EJ_ANG_W = 24;
localparam EJ_ACC_W = 40;
// covariance summed over every snapshot of a job, and its trace
localparam EJ_COV_ACC_W = 43;
localparam EJ_COV_TRACE_W = 47;
localparam EJ_STEER_W = 18;
localparam EJ_Q15_W = 16;
localparam EJ_EXP_W = 8;
localparam EJ_PEAK_W = 16;
localparam EJ_PEAK_EXP_W = 8;
localparam EJ_NOISE_W = 24;
localparam EJ_THRESH_W = 5;
localparam EJ_LOAD_W = 6;

// lanes
localparam EJ_LANES = 4;
localparam EJ_LANE_A_W = 24;
localparam EJ_LANE_B_W = 18;
localparam EJ_ROT_OP_W = 2;
localparam EJ_ROT_TAG_W = 8;
localparam EJ_ROT_SHIFT_W = 6;
localparam [EJ_ROT_OP_W-1:0] EJ_ROT_OP_ROTATE = 2'd0;
localparam [EJ_ROT_OP_W-1:0] EJ_ROT_OP_CMUL = 2'd1;
localparam [EJ_ROT_OP_W-1:0] EJ_ROT_OP_DOT = 2'd2;
localparam [EJ_ROT_OP_W-1:0] EJ_ROT_OP_DOTACC = 2'd3;

// lane pipeline depth, request to result
localparam EJ_ROT_LAT = 4;

// cordic
localparam EJ_COR_W = 24;
localparam EJ_COR_OP_W = 2;
localparam EJ_COR_TAG_W = 8;
localparam EJ_COR_SHIFT_W = 6;
localparam EJ_COR_STAGES = 12;
localparam EJ_RECIP_SEED_BITS = 8;
localparam [EJ_COR_OP_W-1:0] EJ_COR_OP_ROTATE = 2'd0;
localparam [EJ_COR_OP_W-1:0] EJ_COR_OP_VECTOR = 2'd1;
localparam [EJ_COR_OP_W-1:0] EJ_COR_OP_RECIP = 2'd2;
localparam EJ_COR_LAT = 17;

// matrix store
localparam EJ_BANKS = 8;
localparam EJ_BANK_DEPTH = 32;
localparam EJ_BANK_ADDR_W = 5;
localparam EJ_MS_LAT = 1;

// matrix-store parity: A's bit is word bit 45, V's bits are flip-flops
localparam EJ_MS_WORD_W = EJ_A_W + EJ_V_W + 1;
localparam EJ_MS_APAR_BIT = EJ_A_W + EJ_V_W;
localparam EJ_MS_PHASE_W = 3;
localparam [EJ_MS_PHASE_W-1:0] EJ_MS_PHASE_APASS = 3'd0;
localparam [EJ_MS_PHASE_W-1:0] EJ_MS_PHASE_VPASS = 3'd1;
localparam [EJ_MS_PHASE_W-1:0] EJ_MS_PHASE_OFF = 3'd2;
localparam [EJ_MS_PHASE_W-1:0] EJ_MS_PHASE_SPEC = 3'd3;
localparam [EJ_MS_PHASE_W-1:0] EJ_MS_PHASE_ESP_SUB = 3'd4;
localparam [EJ_MS_PHASE_W-1:0] EJ_MS_PHASE_ESP_PEN = 3'd5;
localparam EJ_MS_FIELD_A = 1'b0;
localparam EJ_MS_FIELD_V = 1'b1;
localparam EJ_INJ_W = 2;
localparam EJ_INJ_A = 0;
localparam EJ_INJ_V = 1;
localparam EJ_STORE_COUNT_W = 8;

// chain owners, one-hot
localparam EJ_OWN_W = 6;
localparam EJ_OWN_PREP = 0;
localparam EJ_OWN_COV = 1;
localparam EJ_OWN_JAC = 2;
localparam EJ_OWN_MDL = 3;
localparam EJ_OWN_SPEC = 4;
localparam EJ_OWN_ESP = 5;

// record status code
localparam EJ_CODE_W = 3;
localparam [EJ_CODE_W-1:0] EJ_CODE_OK = 3'd0;
localparam [EJ_CODE_W-1:0] EJ_CODE_MALFORMED = 3'd1;
localparam [EJ_CODE_W-1:0] EJ_CODE_DESC_ERROR = 3'd2;
localparam [EJ_CODE_W-1:0] EJ_CODE_SNAP_ERROR = 3'd3;
localparam [EJ_CODE_W-1:0] EJ_CODE_ABORTED = 3'd4;
localparam [EJ_CODE_W-1:0] EJ_CODE_STORE_ERROR = 3'd5;

// record status flags
localparam EJ_FLAG_W = 3;
localparam EJ_FLAG_SWEEP_CAP = 0;
localparam EJ_FLAG_FEWER_PEAKS = 1;
localparam EJ_FLAG_ZERO_SIGNAL = 2;

// angle method, descriptor byte 15 bits 5:4
localparam EJ_METHOD_W = 2;
localparam [EJ_METHOD_W-1:0] EJ_METHOD_MUSIC = 2'd0;
localparam [EJ_METHOD_W-1:0] EJ_METHOD_ESPRIT = 2'd1;

// tls-esprit: qr step cap and deflation threshold in units of the scaled pencil
localparam EJ_ESP_QR_CAP = 16;
localparam EJ_ESP_QR_W = 5;
localparam EJ_ESP_DEFLATE = 8;
