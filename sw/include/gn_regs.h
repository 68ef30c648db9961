/* ============================================================================
 * gn_regs.h : gloucester-nmp registers, command slots and completion records
 * ============================================================================ */

#ifndef GN_REGS_H
#define GN_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Identification
 * ============================================================================ */

#define GN_ID_VALUE               0x474E4D50u
#define GN_VERSION_VALUE          0x00010200u

/* first VERSION of each interface step (interface specification, section 5.1) */
#define GN_VERSION_FIRST          0x00010000u
#define GN_VERSION_STROBED_BYTES  0x00010100u
#define GN_VERSION_GATHER_LAYOUT  0x00010200u

/* ============================================================================
 * Register offsets (APB byte offsets)
 * ============================================================================ */

#define GN_REG_ID                 0x000u
#define GN_REG_VERSION            0x004u
#define GN_REG_CONFIG             0x008u
#define GN_REG_CTRL               0x010u
#define GN_REG_STATUS             0x014u
#define GN_REG_CMD_BASE           0x020u
#define GN_REG_CMD_SIZE           0x024u
#define GN_REG_CMD_TAIL           0x028u
#define GN_REG_CMD_HEAD           0x02Cu
#define GN_REG_CPL_BASE           0x030u
#define GN_REG_CPL_SIZE           0x034u
#define GN_REG_CPL_TAIL           0x038u
#define GN_REG_CPL_HEAD           0x03Cu
#define GN_REG_MSI_ADDR_LO        0x040u
#define GN_REG_MSI_ADDR_HI        0x044u
#define GN_REG_MSI_DATA           0x048u
#define GN_REG_IRQ_STATUS         0x050u
#define GN_REG_IRQ_MASK           0x054u
#define GN_REG_IRQ_COAL_COUNT     0x058u
#define GN_REG_IRQ_COAL_TIMER     0x05Cu
#define GN_REG_WATCHDOG           0x060u
#define GN_REG_ERR_COUNT          0x070u
#define GN_REG_ERR_OVERFLOW       0x074u
#define GN_REG_ERR_POP            0x078u
#define GN_REG_ERR_REC0           0x080u
#define GN_REG_ERR_REC1           0x084u
#define GN_REG_ERR_REC2           0x088u
#define GN_REG_ERR_REC3           0x08Cu
#define GN_REG_ECC_CORRECTED      0x090u
#define GN_REG_THERM_WARN         0x0A0u
#define GN_REG_THERM_THROTTLE     0x0A4u
#define GN_REG_THERM_CRIT         0x0A8u
#define GN_REG_THERM_DUTY         0x0ACu
#define GN_REG_THERM_STATE_WARN   0x0B0u
#define GN_REG_THERM_STATE_THROT  0x0B4u
#define GN_REG_THERM_STATE_CRIT   0x0B8u
#define GN_REG_THERM_CODE_BASE    0x0C0u
#define GN_REG_SEM_BASE           0x100u
#define GN_REG_PERF_BASE          0x400u

#define GN_REG_SEM(i)             (GN_REG_SEM_BASE + 4u * (uint32_t)(i))
#define GN_REG_THERM_CODE(p)      (GN_REG_THERM_CODE_BASE + 4u * (uint32_t)(p))
#define GN_REG_PERF_LO(j)         (GN_REG_PERF_BASE + 8u * (uint32_t)(j))
#define GN_REG_PERF_HI(j)         (GN_REG_PERF_LO(j) + 4u)

/* ============================================================================
 * Register fields
 * ============================================================================ */

/* CONFIG */
#define GN_CONFIG_NUM_PU_SHIFT      0u
#define GN_CONFIG_NUM_PU_MASK       0x000000FFu
#define GN_CONFIG_ARRAY_DIM_SHIFT   8u
#define GN_CONFIG_ARRAY_DIM_MASK    0x0000FF00u
#define GN_CONFIG_VEC_LANES_SHIFT   16u
#define GN_CONFIG_VEC_LANES_MASK    0x00FF0000u
#define GN_CONFIG_MESH_WIDTH_SHIFT  24u
#define GN_CONFIG_MESH_WIDTH_MASK   0xFF000000u

/* CTRL */
#define GN_CTRL_ENABLE              (1u << 0)
#define GN_CTRL_HALT                (1u << 1)
#define GN_CTRL_ENG_RESET           (1u << 2)
#define GN_CTRL_CLEAR_ERROR         (1u << 3)

/* STATUS */
#define GN_STATUS_BUSY              (1u << 0)
#define GN_STATUS_ERR_HALT          (1u << 1)
#define GN_STATUS_ENG_RESET         (1u << 2)
#define GN_STATUS_IDLE              (1u << 3)
#define GN_STATUS_INFLIGHT_SHIFT    8u
#define GN_STATUS_INFLIGHT_MASK     0x0000FF00u
#define GN_STATUS_RESET_VALUE       0x00000008u

/* IRQ_STATUS and IRQ_MASK */
#define GN_IRQ_COMPLETION           (1u << 0)
#define GN_IRQ_ERROR                (1u << 1)
#define GN_IRQ_THERMAL              (1u << 2)
#define GN_IRQ_MSI_ERROR            (1u << 3)
#define GN_IRQ_CPL_FULL             (1u << 4)

/* ERR_REC0 */
#define GN_ERR_REC0_CODE_SHIFT      0u
#define GN_ERR_REC0_CODE_MASK       0x000000FFu
#define GN_ERR_REC0_OPCODE_SHIFT    8u
#define GN_ERR_REC0_OPCODE_MASK     0x0000FF00u
#define GN_ERR_REC0_PU_SHIFT        16u
#define GN_ERR_REC0_PU_MASK         0x00FF0000u
#define GN_ERR_PU_NONE              0xFFu

/* THERM_WARN, THERM_THROTTLE and THERM_CRIT */
#define GN_THERM_SET_SHIFT          0u
#define GN_THERM_SET_MASK           0x000007FFu
#define GN_THERM_RELEASE_SHIFT      16u
#define GN_THERM_RELEASE_MASK       0x03FF0000u
#define GN_THERM_WARN_RESET         0x01E001F4u
#define GN_THERM_THROTTLE_RESET     0x0208021Cu
#define GN_THERM_CRIT_RESET         0x02300244u

/* THERM_DUTY */
#define GN_THERM_DUTY_MASK          0x0000001Fu
#define GN_THERM_DUTY_MIN           1u
#define GN_THERM_DUTY_MAX           16u
#define GN_THERM_DUTY_RESET         8u
#define GN_THERM_WINDOW             16u

/* THERM_CODE[p] */
#define GN_THERM_CODE_MASK          0x000003FFu
#define GN_THERM_CODE_SEEN          (1u << 31)

/* Sensor code c stands for c / 4 - 40 degrees C */
#define GN_THERM_CODE_OF_CELSIUS(t) ((uint32_t)(((t) + 40) * 4))

/* ============================================================================
 * Limits
 * ============================================================================ */

#define GN_RING_BYTES               0x4000u
#define GN_CMD_SLOT_BYTES           128u
#define GN_CMD_SLOT_WORDS           16u
#define GN_CMD_BASE_ALIGN           128u
#define GN_CMD_SIZE_MIN             2u
#define GN_CMD_SIZE_MAX             128u
#define GN_CPL_REC_BYTES            32u
#define GN_CPL_BASE_ALIGN           32u
#define GN_CPL_SIZE_MIN             2u
#define GN_CPL_SIZE_MAX             512u
#define GN_NUM_SEM                  32u
#define GN_ERRLOG_DEPTH             16u
#define GN_MAX_INFLIGHT             16u
#define GN_MAX_PU                   16u
#define GN_GEMM_M_MAX               32u
#define GN_GEMM_K_MAX               16384u
#define GN_GEMM_ADDR_ALIGN          64u
#define GN_GEMM_W_ADDR_ALIGN        256u

/* ============================================================================
 * Performance counters (64-bit, low word latches the high word)
 * ============================================================================ */

#define GN_PERF_CMDS_COMPLETED      0u
#define GN_PERF_BUSY_CYCLES         1u
#define GN_PERF_PU_BUSY(p)          (2u + 4u * (uint32_t)(p))
#define GN_PERF_PU_RD_BYTES(p)      (3u + 4u * (uint32_t)(p))
#define GN_PERF_PU_WR_BYTES(p)      (4u + 4u * (uint32_t)(p))
#define GN_PERF_PU_MACS(p)          (5u + 4u * (uint32_t)(p))
#define GN_PERF_CMDS_FAILED         120u
#define GN_PERF_CMDS_ABORTED        121u
#define GN_PERF_ANY_THROTTLED       122u
#define GN_PERF_ANY_CRITICAL        123u
#define GN_PERF_PU_WEIGHT_STALL(p)  (128u + 4u * (uint32_t)(p))
#define GN_PERF_PU_RESULT_STALL(p)  (129u + 4u * (uint32_t)(p))
#define GN_PERF_PU_THROTTLED(p)     (130u + 4u * (uint32_t)(p))
#define GN_PERF_PU_ITEMS_DONE(p)    (131u + 4u * (uint32_t)(p))

/* ============================================================================
 * Encodings
 * ============================================================================ */

enum gn_opcode {
  GN_OP_NOP       = 0x00,
  GN_OP_GEMM      = 0x01,
  GN_OP_ATTENTION = 0x02,
  GN_OP_VECTOR    = 0x03,
  GN_OP_REDUCE    = 0x04,
  GN_OP_BROADCAST = 0x05,
  GN_OP_SHIFT     = 0x06,
  GN_OP_MOE       = 0x07,
  GN_OP_BARRIER   = 0x08,
  GN_OP_SEMAPHORE = 0x09
};

enum gn_status {
  GN_STATUS_OK          = 0,
  GN_STATUS_FAILED      = 1,
  GN_STATUS_ABORTED     = 2,
  GN_STATUS_UNSUPPORTED = 3
};

enum gn_err {
  GN_ERR_NONE         = 0x00,
  GN_ERR_RD_SLVERR    = 0x01,
  GN_ERR_RD_DECERR    = 0x02,
  GN_ERR_WR_SLVERR    = 0x03,
  GN_ERR_WR_DECERR    = 0x04,
  GN_ERR_ECC_UNCORR   = 0x05,
  GN_ERR_ILLEGAL_CMD  = 0x06,
  GN_ERR_WATCHDOG     = 0x07,
  GN_ERR_THERMAL_CRIT = 0x08,
  GN_ERR_LINK_POISON  = 0x09,
  GN_ERR_MSI_WRITE    = 0x0A
};

enum gn_dtype {
  GN_DTYPE_INT8    = 0,
  GN_DTYPE_FP8E4M3 = 1
};

enum gn_out_fmt {
  GN_OFMT_FP32    = 0,
  GN_OFMT_BF16    = 1,
  GN_OFMT_FP8E4M3 = 2,
  GN_OFMT_INT8    = 3
};

enum gn_dataflow {
  GN_DF_AUTO = 0,
  GN_DF_OS   = 1,
  GN_DF_IS   = 2
};

enum gn_policy {
  GN_POL_AUTO   = 0,
  GN_POL_SINGLE = 1,
  GN_POL_OS_S   = 2,
  GN_POL_IS_S   = 3,
  GN_POL_OS_ST  = 4,
  GN_POL_IS_ST  = 5
};

enum gn_sem_op {
  GN_SEM_ADD  = 0,
  GN_SEM_WAIT = 1
};

/* ============================================================================
 * Command slot (16 little-endian 64-bit words)
 * ============================================================================ */

#define GN_SLOT_WORD_HDR            0u
#define GN_SLOT_WORD_TAG            1u
#define GN_SLOT_WORD_SEM            2u
#define GN_GEMM_WORD_DIMS           3u
#define GN_GEMM_WORD_MODE           4u
#define GN_GEMM_WORD_X_ADDR         5u
#define GN_GEMM_WORD_W_ADDR         6u
#define GN_GEMM_WORD_WS_ADDR        7u
#define GN_GEMM_WORD_R_ADDR         8u
#define GN_GEMM_WORD_Y_ADDR         9u
#define GN_GEMM_WORD_STRIDES        10u
#define GN_GEMM_WORD_R_STRIDE       11u
#define GN_SEM_WORD_BODY            3u

/* field(shift, width) helpers */
#define GN_FIELD_MASK(width)        (((uint64_t)1 << (width)) - 1u)
#define GN_FIELD(value, shift, width) \
  (((uint64_t)(value) & GN_FIELD_MASK(width)) << (shift))
#define GN_FIELD_GET(word, shift, width) \
  (((uint64_t)(word) >> (shift)) & GN_FIELD_MASK(width))

/* word 0, header */
#define GN_HDR_OPCODE_SHIFT         0u
#define GN_HDR_OPCODE_WIDTH         8u
#define GN_HDR_IRQ_SHIFT            8u
#define GN_HDR_SEM_WAIT_EN_SHIFT    9u
#define GN_HDR_SEM_SIGNAL_EN_SHIFT  10u
#define GN_HDR_SEM_WAIT_IDX_SHIFT   16u
#define GN_HDR_SEM_SIGNAL_IDX_SHIFT 24u
#define GN_HDR_SEM_IDX_WIDTH        5u
#define GN_HDR_PU_MASK_SHIFT        32u
#define GN_HDR_PU_MASK_WIDTH        16u
#define GN_HDR_DATAFLOW_SHIFT       48u
#define GN_HDR_DATAFLOW_WIDTH       2u
#define GN_HDR_POLICY_SHIFT         50u
#define GN_HDR_POLICY_WIDTH         3u
#define GN_HDR_RESERVED_MASK        0xFFE00000E0E0F800ull

/* word 2, semaphore fields of every command */
#define GN_SEM_WAIT_VALUE_SHIFT     0u
#define GN_SEM_SIGNAL_AMOUNT_SHIFT  32u

/* GEMM word 3 */
#define GN_GEMM_M_SHIFT             0u
#define GN_GEMM_M_WIDTH             16u
#define GN_GEMM_K_SHIFT             16u
#define GN_GEMM_K_WIDTH             16u
#define GN_GEMM_N_SHIFT             32u
#define GN_GEMM_N_WIDTH             32u

/* GEMM word 4 */
#define GN_GEMM_DTYPE_SHIFT         0u
#define GN_GEMM_DTYPE_WIDTH         2u
#define GN_GEMM_OUT_FMT_SHIFT       4u
#define GN_GEMM_OUT_FMT_WIDTH       2u
#define GN_GEMM_RESIDUAL_EN_SHIFT   8u
#define GN_GEMM_RESIDUAL_BF16_SHIFT 9u
/* X_GATHER from VERSION 0x00010200 on */
#define GN_GEMM_X_GATHER_SHIFT      10u
#define GN_GEMM_X_GATHER            (1ull << GN_GEMM_X_GATHER_SHIFT)
#define GN_GEMM_X_SCALE_SHIFT       32u
#define GN_GEMM_MODE_RESERVED_MASK  0x00000000FFFFF8CCull

/* GEMM word 10 and 11 */
#define GN_GEMM_X_STRIDE_SHIFT      0u
#define GN_GEMM_Y_STRIDE_SHIFT      32u
#define GN_GEMM_R_STRIDE_SHIFT      0u
#define GN_GEMM_OUT_SCALE_SHIFT     32u

/* VECTOR word 3, Y_LAYOUT from VERSION 0x00010200 on */
#define GN_VEC_Y_LAYOUT_SHIFT       24u
#define GN_VEC_Y_LAYOUT_WIDTH       2u
#define GN_VEC_Y_LAYOUT_ROWS        0u
#define GN_VEC_Y_LAYOUT_COLUMN      1u
#define GN_VEC_Y_LAYOUT_PIECES      2u

/* SEMAPHORE word 3 */
#define GN_SEM_VALUE_SHIFT          0u
#define GN_SEM_OP_SHIFT             32u
#define GN_SEM_OP_WIDTH             2u
#define GN_SEM_IDX_SHIFT            38u
#define GN_SEM_IDX_WIDTH            5u
#define GN_SEM_BODY_RESERVED_MASK   0xFFFFF83C00000000ull

typedef struct gn_cmd_slot {
  uint64_t word[GN_CMD_SLOT_WORDS];
} gn_cmd_slot_t;

static inline uint64_t gn_hdr(uint32_t opcode, uint32_t pu_mask,
                              uint32_t dataflow, uint32_t policy) {
  return GN_FIELD(opcode, GN_HDR_OPCODE_SHIFT, GN_HDR_OPCODE_WIDTH) |
         GN_FIELD(pu_mask, GN_HDR_PU_MASK_SHIFT, GN_HDR_PU_MASK_WIDTH) |
         GN_FIELD(dataflow, GN_HDR_DATAFLOW_SHIFT, GN_HDR_DATAFLOW_WIDTH) |
         GN_FIELD(policy, GN_HDR_POLICY_SHIFT, GN_HDR_POLICY_WIDTH);
}

static inline uint64_t gn_hdr_sem_wait(uint32_t index) {
  return GN_FIELD(1u, GN_HDR_SEM_WAIT_EN_SHIFT, 1u) |
         GN_FIELD(index, GN_HDR_SEM_WAIT_IDX_SHIFT, GN_HDR_SEM_IDX_WIDTH);
}

static inline uint64_t gn_hdr_sem_signal(uint32_t index) {
  return GN_FIELD(1u, GN_HDR_SEM_SIGNAL_EN_SHIFT, 1u) |
         GN_FIELD(index, GN_HDR_SEM_SIGNAL_IDX_SHIFT, GN_HDR_SEM_IDX_WIDTH);
}

static inline uint64_t gn_gemm_dims(uint32_t m, uint32_t k, uint32_t n) {
  return GN_FIELD(m, GN_GEMM_M_SHIFT, GN_GEMM_M_WIDTH) |
         GN_FIELD(k, GN_GEMM_K_SHIFT, GN_GEMM_K_WIDTH) |
         GN_FIELD(n, GN_GEMM_N_SHIFT, GN_GEMM_N_WIDTH);
}

static inline uint64_t gn_gemm_mode(uint32_t dtype, uint32_t out_fmt,
                                    uint32_t residual_en,
                                    uint32_t residual_bf16,
                                    uint32_t x_scale_bits) {
  return GN_FIELD(dtype, GN_GEMM_DTYPE_SHIFT, GN_GEMM_DTYPE_WIDTH) |
         GN_FIELD(out_fmt, GN_GEMM_OUT_FMT_SHIFT, GN_GEMM_OUT_FMT_WIDTH) |
         GN_FIELD(residual_en, GN_GEMM_RESIDUAL_EN_SHIFT, 1u) |
         GN_FIELD(residual_bf16, GN_GEMM_RESIDUAL_BF16_SHIFT, 1u) |
         GN_FIELD(x_scale_bits, GN_GEMM_X_SCALE_SHIFT, 32u);
}

static inline uint64_t gn_sem_body(uint32_t op, uint32_t index,
                                   uint32_t value) {
  return GN_FIELD(value, GN_SEM_VALUE_SHIFT, 32u) |
         GN_FIELD(op, GN_SEM_OP_SHIFT, GN_SEM_OP_WIDTH) |
         GN_FIELD(index, GN_SEM_IDX_SHIFT, GN_SEM_IDX_WIDTH);
}

/* ============================================================================
 * Completion record (32 bytes, little endian)
 * ============================================================================ */

#define GN_CPL_STATUS_MASK          0x07u
#define GN_CPL_PHASE                0x80u

typedef struct gn_cpl_rec {
  uint64_t tag;
  uint32_t seq;
  uint8_t  opcode;
  uint8_t  status_phase;
  uint8_t  err_code;
  uint8_t  reserved15;
  uint16_t err_pu_mask;
  uint16_t reserved18;
  uint32_t cycles;
  uint64_t err_addr;
} gn_cpl_rec_t;

#define GN_CPL_OFF_TAG              0u
#define GN_CPL_OFF_SEQ              8u
#define GN_CPL_OFF_OPCODE           12u
#define GN_CPL_OFF_STATUS           13u
#define GN_CPL_OFF_ERR_CODE         14u
#define GN_CPL_OFF_ERR_PU_MASK      16u
#define GN_CPL_OFF_CYCLES           20u
#define GN_CPL_OFF_ERR_ADDR         24u

#ifdef __cplusplus
}
#endif

#endif /* GN_REGS_H */
