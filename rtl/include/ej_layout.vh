// descriptor, bit offsets in the 256-bit little-endian image
localparam EJ_D_ADDR_LSB = 0;
localparam EJ_D_ADDR_W = 64;
localparam EJ_D_TAG_LSB = 64;
localparam EJ_D_TAG_W = 32;
localparam EJ_D_L_LSB = 96;
localparam EJ_D_M_LSB = 104;
localparam EJ_D_K_LSB = 112;
localparam EJ_D_CALSET_LSB = 120;
localparam EJ_D_METHOD_LSB = 124;
localparam EJ_D_BYTE_W = 8;
localparam EJ_D_START_LSB = 128;
localparam EJ_D_STEP_LSB = 144;
localparam EJ_D_COUNT_LSB = 160;
localparam EJ_D_HALF_W = 16;
// Doppler-neighbour fields: extra cells in byte 22, signed stride in bytes
// 24 to 27
localparam EJ_D_NX_LSB = 176;
localparam EJ_D_NX_W = 8;
localparam EJ_D_STRIDE_LSB = 192;
// 2-D fields: y-arm subarray size in byte 23 (0 for a 1-D job), y grid start
// and step in bytes 28 to 31, which must be zero in a 1-D job
localparam EJ_D_MY_LSB = 184;
localparam EJ_D_START_Y_LSB = 224;
localparam EJ_D_STEP_Y_LSB = 240;

// record, bit offsets in the 512-bit little-endian image
localparam EJ_R_TAG_LSB = 0;
localparam EJ_R_STATUS_LSB = 32;
localparam EJ_R_K_LSB = 40;
localparam EJ_R_SWEEPS_LSB = 48;
localparam EJ_R_EXP_LSB = 56;
localparam EJ_R_SAT_LSB = 64;
localparam EJ_R_NOISE_LSB = 96;
localparam EJ_R_ANGLE_LSB = 128;
localparam EJ_R_PEAKM_LSB = 192;
localparam EJ_R_PEAKE_LSB = 256;
localparam EJ_R_EIG_LSB = 320;
localparam EJ_R_EIG_W = 32;
// 2-D record: pair powers in the PEAKM and PEAKE bytes, u in ANGLE
localparam EJ_R_SWEEPS_Y_LSB = 288;
localparam EJ_R_EXP_Y_LSB = 296;
localparam EJ_R_ANGLE_Y_LSB = 320;
localparam EJ_R_NOISE_Y_LSB = 384;
// tls-esprit: sweeps of the 2K x 2K solve and qr steps, bytes 38 and 39
localparam EJ_R_SWEEPS2_LSB = 304;
localparam EJ_R_QR2_LSB = 312;

// status byte
localparam EJ_ST_CODE_LSB = 0;
localparam EJ_ST_FLAG_LSB = 4;
localparam EJ_ST_WEAK_PAIR_BIT = 3;
localparam EJ_ST_TWO_D_BIT = 7;

// tag of a record whose descriptor read failed
localparam EJ_DESC_ERR_RING_BIT = 31;

// job context, passed along the chain
localparam EJ_X_TAG_LSB = 0;
localparam EJ_X_L_LSB = EJ_X_TAG_LSB + 32;
localparam EJ_X_M_LSB = EJ_X_L_LSB + EJ_L_W;
localparam EJ_X_KREQ_LSB = EJ_X_M_LSB + EJ_M_W;
localparam EJ_X_START_LSB = EJ_X_KREQ_LSB + EJ_K_W;
localparam EJ_X_STEP_LSB = EJ_X_START_LSB + EJ_Q15_W;
localparam EJ_X_COUNT_LSB = EJ_X_STEP_LSB + EJ_Q15_W;
localparam EJ_X_CALSET_LSB = EJ_X_COUNT_LSB + EJ_BIN_W;
localparam EJ_X_RING_LSB = EJ_X_CALSET_LSB + EJ_CALSET_W;
localparam EJ_X_INDEX_LSB = EJ_X_RING_LSB + 1;
localparam EJ_X_BUF_LSB = EJ_X_INDEX_LSB + EJ_RING_IDX_W;
localparam EJ_X_NX_LSB = EJ_X_BUF_LSB + 1;
localparam EJ_X_CODE_LSB = EJ_X_NX_LSB + EJ_SNAP_IDX_W;
localparam EJ_X_FLAG_LSB = EJ_X_CODE_LSB + EJ_CODE_W;
localparam EJ_X_EXP_LSB = EJ_X_FLAG_LSB + EJ_FLAG_W;
localparam EJ_X_SWEEPS_LSB = EJ_X_EXP_LSB + EJ_EXP_W;
localparam EJ_X_SAT_LSB = EJ_X_SWEEPS_LSB + EJ_SWEEP_W;
localparam EJ_X_TRACE_LSB = EJ_X_SAT_LSB + EJ_SAT_W;
localparam EJ_X_TRACE_W = EJ_A_W + EJ_IDX_W;
localparam EJ_X_K_LSB = EJ_X_TRACE_LSB + EJ_X_TRACE_W;
localparam EJ_X_NOISE_LSB = EJ_X_K_LSB + EJ_K_W;
localparam EJ_X_EIG_LSB = EJ_X_NOISE_LSB + EJ_NOISE_W;
localparam EJ_X_EIGIDX_LSB = EJ_X_EIG_LSB + EJ_K_MAX * EJ_A_W;
localparam EJ_X_ANGLE_LSB = EJ_X_EIGIDX_LSB + EJ_K_MAX * EJ_IDX_W;
localparam EJ_X_PEAKM_LSB = EJ_X_ANGLE_LSB + EJ_K_MAX * EJ_Q15_W;
localparam EJ_X_PEAKE_LSB = EJ_X_PEAKM_LSB + EJ_K_MAX * EJ_PEAK_W;
// 2-D job: arm number, the other arm's geometry (ALT_M is 0 in a 1-D job),
// the job exponent of pairing, the paired v angles and the weak-pair flag
localparam EJ_X_ARM_LSB = EJ_X_PEAKE_LSB + EJ_K_MAX * EJ_PEAK_EXP_W;
localparam EJ_X_ALT_L_LSB = EJ_X_ARM_LSB + 1;
localparam EJ_X_ALT_M_LSB = EJ_X_ALT_L_LSB + EJ_L_W;
localparam EJ_X_ALT_START_LSB = EJ_X_ALT_M_LSB + EJ_M_W;
localparam EJ_X_ALT_STEP_LSB = EJ_X_ALT_START_LSB + EJ_Q15_W;
localparam EJ_X_JOB_EXP_LSB = EJ_X_ALT_STEP_LSB + EJ_Q15_W;
localparam EJ_X_ANGLE_Y_LSB = EJ_X_JOB_EXP_LSB + EJ_EXP_W;
localparam EJ_X_WEAK_PAIR_LSB = EJ_X_ANGLE_Y_LSB + EJ_K_MAX * EJ_Q15_W;
// tls-esprit: method, second-solve pass bit, its sweeps, qr steps and the
// number of angles
localparam EJ_X_METHOD_LSB = EJ_X_WEAK_PAIR_LSB + 1;
localparam EJ_X_PASS_LSB = EJ_X_METHOD_LSB + 1;
localparam EJ_X_SWEEPS2_LSB = EJ_X_PASS_LSB + 1;
localparam EJ_X_QR2_LSB = EJ_X_SWEEPS2_LSB + EJ_SWEEP_W;
localparam EJ_X_NANG_LSB = EJ_X_QR2_LSB + EJ_ESP_QR_W;
localparam EJ_CTX_W = EJ_X_NANG_LSB + EJ_K_W;
