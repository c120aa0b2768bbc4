#ifndef EJ_REGS_H
#define EJ_REGS_H

#include <stdint.h>

/* register offsets */
#define EJ_REG_ID 0x000u
#define EJ_REG_CTRL 0x004u
#define EJ_REG_STATUS 0x008u
#define EJ_REG_IRQ_STATUS 0x00Cu
#define EJ_REG_IRQ_ENABLE 0x010u
#define EJ_REG_COAL_COUNT 0x014u
#define EJ_REG_COAL_TIMEOUT 0x018u
#define EJ_REG_FAULT 0x01Cu
#define EJ_REG_JOB_CFG 0x020u
#define EJ_REG_STARVE_LIMIT 0x024u
#define EJ_REG_AXI_ATTR 0x028u
#define EJ_REG_STORE_FAULT 0x02Cu
#define EJ_REG_STORE_COUNT 0x030u
#define EJ_REG_STORE_INJECT 0x034u
#define EJ_REG_Y_ARM 0x038u

#define EJ_REG_URG_BASE_LO 0x040u
#define EJ_REG_URG_BASE_HI 0x044u
#define EJ_REG_URG_SIZE 0x048u
#define EJ_REG_URG_PROD 0x04Cu
#define EJ_REG_URG_CONS 0x050u

#define EJ_REG_NRM_BASE_LO 0x060u
#define EJ_REG_NRM_BASE_HI 0x064u
#define EJ_REG_NRM_SIZE 0x068u
#define EJ_REG_NRM_PROD 0x06Cu
#define EJ_REG_NRM_CONS 0x070u

#define EJ_REG_RES_BASE_LO 0x080u
#define EJ_REG_RES_BASE_HI 0x084u
#define EJ_REG_RES_SIZE 0x088u
#define EJ_REG_RES_PROD 0x08Cu
#define EJ_REG_RES_CONS 0x090u

/* windows */
#define EJ_REG_CHMAP(m) (0x100u + 4u * (uint32_t)(m))
#define EJ_REG_CAL(set, m) (0x200u + 128u * (uint32_t)(set) + 4u * (uint32_t)(m))

#define EJ_ID_VALUE 0x454A0102u
#define EJ_ID_BLOCK(v) (((uint32_t)(v) >> 16) & 0xFFFFu)
#define EJ_ID_MAJOR(v) (((uint32_t)(v) >> 8) & 0xFFu)
#define EJ_ID_MINOR(v) ((uint32_t)(v) & 0xFFu)

/* CTRL */
#define EJ_CTRL_ENABLE (1u << 0)
#define EJ_CTRL_ABORT (1u << 1)

/* STATUS */
#define EJ_STATUS_BUSY (1u << 0)
#define EJ_STATUS_ABORTING (1u << 1)
#define EJ_STATUS_STOPPED (1u << 2)
#define EJ_STATUS_PENDING_SHIFT 16
#define EJ_STATUS_PENDING_MASK (0x3FFu << EJ_STATUS_PENDING_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define EJ_IRQ_DONE (1u << 0)
#define EJ_IRQ_ERROR (1u << 1)
#define EJ_IRQ_ABORT_DONE (1u << 2)
#define EJ_IRQ_STORE_FAULT (1u << 3)

/* COAL_COUNT, COAL_TIMEOUT, FAULT */
#define EJ_COAL_COUNT_MASK 0x7FFu
#define EJ_COAL_TIMEOUT_MASK 0xFFFFFFu
#define EJ_FAULT_INDEX_MASK 0x3FFu

/* JOB_CFG */
#define EJ_JOB_CFG_THRESH_SHIFT 0
#define EJ_JOB_CFG_THRESH_MASK (0x1Fu << EJ_JOB_CFG_THRESH_SHIFT)
#define EJ_JOB_CFG_LOAD_SHIFT 8
#define EJ_JOB_CFG_LOAD_MASK (0x3Fu << EJ_JOB_CFG_LOAD_SHIFT)
#define EJ_JOB_CFG_THRESH_RESET 16u

/* STARVE_LIMIT */
#define EJ_STARVE_LIMIT_MASK 0xFFu

/* AXI_ATTR */
#define EJ_AXI_ATTR_CACHE_SHIFT 0
#define EJ_AXI_ATTR_CACHE_MASK (0xFu << EJ_AXI_ATTR_CACHE_SHIFT)
#define EJ_AXI_ATTR_PROT_SHIFT 4
#define EJ_AXI_ATTR_PROT_MASK (0x7u << EJ_AXI_ATTR_PROT_SHIFT)

/* STORE_FAULT */
#define EJ_STORE_FAULT_VALID (1u << 0)
#define EJ_STORE_FAULT_FIELD (1u << 1)
#define EJ_STORE_FAULT_BANK_SHIFT 2
#define EJ_STORE_FAULT_BANK_MASK (0x7u << EJ_STORE_FAULT_BANK_SHIFT)
#define EJ_STORE_FAULT_WORD_SHIFT 5
#define EJ_STORE_FAULT_WORD_MASK (0x1Fu << EJ_STORE_FAULT_WORD_SHIFT)
#define EJ_STORE_FAULT_PHASE_SHIFT 12
#define EJ_STORE_FAULT_PHASE_MASK (0x7u << EJ_STORE_FAULT_PHASE_SHIFT)

/* FIELD values */
#define EJ_STORE_FIELD_A 0u
#define EJ_STORE_FIELD_V 1u

/* PHASE values */
#define EJ_STORE_PHASE_A_PASS 0u
#define EJ_STORE_PHASE_V_PASS 1u
#define EJ_STORE_PHASE_OFF_NORM 2u
#define EJ_STORE_PHASE_SPECTRUM 3u
#define EJ_STORE_PHASE_ESP_SUBSPACE 4u
#define EJ_STORE_PHASE_ESP_PENCIL 5u

/* STORE_COUNT, STORE_INJECT */
#define EJ_STORE_COUNT_MASK 0xFFu
#define EJ_STORE_INJECT_A (1u << 0)
#define EJ_STORE_INJECT_V (1u << 1)

/* Y_ARM */
#define EJ_Y_ARM_LY_MASK 0x3Fu
#define EJ_LY_MAX 29u

/* rings */
#define EJ_DESC_RING_ALIGN 32u
#define EJ_RES_RING_ALIGN 64u
#define EJ_RING_SIZE_MIN 2u
#define EJ_RING_SIZE_MAX 1024u
#define EJ_RING_INDEX_MASK 0x3FFu

/* channel map and calibration */
#define EJ_CHANNELS 32u
#define EJ_CAL_SETS 4u
#define EJ_CHMAP_MASK 0x1Fu
#define EJ_CAL_UNITY 0x00004000u
#define EJ_CAL_WORD(re, im) \
  ((uint32_t)(uint16_t)(int16_t)(re) | ((uint32_t)(uint16_t)(int16_t)(im) << 16))

/* job limits */
#define EJ_M_MIN 4u
#define EJ_M_MAX 16u
#define EJ_L_MAX 32u
#define EJ_K_MAX 4u
#define EJ_BIN_MAX 512u
#define EJ_SPAN_LIMIT 65536u
#define EJ_ADDR_BITS 40u

/* descriptor, 32 bytes, little-endian */
#define EJ_DESC_BYTES 32u
#define EJ_DESC_ADDR 0u
#define EJ_DESC_TAG 8u
#define EJ_DESC_L 12u
#define EJ_DESC_M 13u
#define EJ_DESC_K 14u
#define EJ_DESC_CALSET 15u
#define EJ_DESC_METHOD 15u
#define EJ_DESC_START 16u
#define EJ_DESC_STEP 18u
#define EJ_DESC_COUNT 20u
#define EJ_DESC_NX 22u
#define EJ_DESC_MY 23u
#define EJ_DESC_STRIDE 24u
#define EJ_DESC_START_Y 28u
#define EJ_DESC_STEP_Y 30u
#define EJ_NX_MAX 7u

/* byte 15: CALSET in bits 1:0, METHOD in bits 5:4 */
#define EJ_CALSET_MASK 0x03u
#define EJ_METHOD_SHIFT 4
#define EJ_METHOD_MASK (0x3u << EJ_METHOD_SHIFT)
#define EJ_METHOD_MUSIC 0u
#define EJ_METHOD_ESPRIT 1u
#define EJ_BYTE15(calset, method) \
  ((uint8_t)(((uint32_t)(calset) & EJ_CALSET_MASK) | \
             (((uint32_t)(method) << EJ_METHOD_SHIFT) & EJ_METHOD_MASK)))
#define EJ_STRIDE_ALIGN 16

struct ej_desc {
  uint64_t addr;
  uint32_t tag;
  uint8_t l;
  uint8_t m;
  uint8_t k;
  uint8_t calset_method;
  int16_t start;
  uint16_t step;
  uint16_t count;
  uint8_t nx;
  uint8_t my;
  int32_t stride;
  int16_t start_y;
  uint16_t step_y;
};

/* record, 64 bytes, little-endian */
#define EJ_REC_BYTES 64u
#define EJ_REC_TAG 0u
#define EJ_REC_STATUS 4u
#define EJ_REC_K 5u
#define EJ_REC_SWEEPS 6u
#define EJ_REC_EXP 7u
#define EJ_REC_SAT 8u
#define EJ_REC_NOISE 12u
#define EJ_REC_ANGLE 16u
#define EJ_REC_PEAKM 24u
#define EJ_REC_PEAKE 32u
#define EJ_REC_SWEEPS2 38u
#define EJ_REC_QR2 39u
#define EJ_REC_EIG 40u

/* 2-D record: u in ANGLE, pair powers in PEAKM and PEAKE */
#define EJ_REC_SWEEPS_Y 36u
#define EJ_REC_EXP_Y 37u
#define EJ_REC_ANGLE_Y 40u
#define EJ_REC_NOISE_Y 48u

struct ej_rec {
  uint32_t tag;
  uint8_t status;
  uint8_t k;
  uint8_t sweeps;
  int8_t exp;
  uint32_t sat;
  int32_t noise;
  int16_t angle[4];
  uint16_t peak_mant[4];
  int8_t peak_exp[4];
  uint8_t reserved0[2];
  uint8_t sweeps2;
  uint8_t qr2;
  int32_t eig[4];
  uint8_t reserved1[8];
};

struct ej_rec_2d {
  uint32_t tag;
  uint8_t status;
  uint8_t k;
  uint8_t sweeps;
  int8_t exp;
  uint32_t sat;
  int32_t noise;
  int16_t angle_u[4];
  uint16_t power_mant[4];
  int8_t power_exp[4];
  uint8_t sweeps_y;
  int8_t exp_y;
  uint8_t sweeps2;
  uint8_t qr2;
  int16_t angle_v[4];
  int32_t noise_y;
  uint8_t reserved1[12];
};

#ifdef __cplusplus
static_assert(sizeof(struct ej_desc) == EJ_DESC_BYTES, "descriptor size");
static_assert(sizeof(struct ej_rec) == EJ_REC_BYTES, "record size");
static_assert(sizeof(struct ej_rec_2d) == EJ_REC_BYTES, "2-D record size");
#else
_Static_assert(sizeof(struct ej_desc) == EJ_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct ej_rec) == EJ_REC_BYTES, "record size");
_Static_assert(sizeof(struct ej_rec_2d) == EJ_REC_BYTES, "2-D record size");
#endif

/* record status byte */
#define EJ_ST_CODE_MASK 0x07u
#define EJ_ST_WEAK_PAIR (1u << 3)
#define EJ_ST_SWEEP_CAP (1u << 4)
#define EJ_ST_FEWER_PEAKS (1u << 5)
#define EJ_ST_ZERO_SIGNAL (1u << 6)
#define EJ_ST_TWO_D (1u << 7)

enum ej_code {
  EJ_CODE_OK = 0,
  EJ_CODE_MALFORMED = 1,
  EJ_CODE_DESC_ERROR = 2,
  EJ_CODE_SNAP_ERROR = 3,
  EJ_CODE_ABORTED = 4,
  EJ_CODE_STORE_ERROR = 5
};

/* tag of a DESC_ERROR record */
#define EJ_DESC_ERR_URGENT (1u << 31)
#define EJ_DESC_ERR_INDEX_MASK 0x3FFu

#endif
