#ifndef SNR_NPU_REGS_H
#define SNR_NPU_REGS_H

#include <stddef.h>
#include <stdint.h>

#if defined(__cplusplus)
#define SNR_STATIC_ASSERT(cond, msg) static_assert(cond, msg)
#else
#define SNR_STATIC_ASSERT(cond, msg) _Static_assert(cond, msg)
#endif

/* Every multi-byte field in memory and scratchpad is little-endian, and the
 * structs below assume a little-endian host with natural alignment. */

/* JOB CLASSES */
#define SNR_CLASS_TRAIN 0u
#define SNR_CLASS_INFER 1u
#define SNR_NUM_CLASSES 2u

/* REGISTER OFFSETS */
#define SNR_REG_ID         0x000u
#define SNR_REG_BUILD      0x004u
#define SNR_REG_VERSION    0x008u
#define SNR_REG_IRQ_STATUS 0x010u
#define SNR_REG_IRQ_ENABLE 0x014u
#define SNR_REG_ABORT      0x018u
#define SNR_REG_STATE      0x01Cu
#define SNR_REG_ERR_INFO   0x020u

/* ring of class c */
#define SNR_REG_RING_BASE_LO(c) (0x040u + 0x20u * (c))
#define SNR_REG_RING_BASE_HI(c) (0x044u + 0x20u * (c))
#define SNR_REG_RING_SIZE(c)    (0x048u + 0x20u * (c))
#define SNR_REG_RING_TAIL(c)    (0x04Cu + 0x20u * (c))
#define SNR_REG_RING_HEAD(c)    (0x050u + 0x20u * (c))

#define SNR_REG_TRAIN_RING_BASE_LO 0x040u
#define SNR_REG_TRAIN_RING_BASE_HI 0x044u
#define SNR_REG_TRAIN_RING_SIZE    0x048u
#define SNR_REG_TRAIN_RING_TAIL    0x04Cu
#define SNR_REG_TRAIN_RING_HEAD    0x050u
#define SNR_REG_INFER_RING_BASE_LO 0x060u
#define SNR_REG_INFER_RING_BASE_HI 0x064u
#define SNR_REG_INFER_RING_SIZE    0x068u
#define SNR_REG_INFER_RING_TAIL    0x06Cu
#define SNR_REG_INFER_RING_HEAD    0x070u

/* shadow configuration set, copied to the active set at training start */
#define SNR_REG_CFG_LR         0x080u
#define SNR_REG_CFG_MU         0x084u
#define SNR_REG_CFG_GSCALE     0x088u
#define SNR_REG_CFG_TWIN_BASE  0x08Cu
#define SNR_REG_CFG_TWIN_LIMIT 0x090u
#define SNR_REG_INF_WIN_BASE   0x094u
#define SNR_REG_INF_WIN_LIMIT  0x098u

#define SNR_REG_ACT_LR         0x0A0u
#define SNR_REG_ACT_MU         0x0A4u
#define SNR_REG_ACT_GSCALE     0x0A8u
#define SNR_REG_ACT_TWIN_BASE  0x0ACu
#define SNR_REG_ACT_TWIN_LIMIT 0x0B0u

/* tensor table programming */
#define SNR_REG_TT_INDEX        0x0C0u
#define SNR_REG_TT_BASE0_LO     0x0C4u
#define SNR_REG_TT_BASE0_HI     0x0C8u
#define SNR_REG_TT_BASE1_LO     0x0CCu
#define SNR_REG_TT_BASE1_HI     0x0D0u
#define SNR_REG_TT_SIZE         0x0D4u
#define SNR_REG_TT_CMD          0x0D8u
#define SNR_REG_TT_STATUS       0x0DCu
#define SNR_REG_TT_COMMITTED_LO 0x0E0u
#define SNR_REG_TT_COMMITTED_HI 0x0E4u
#define SNR_REG_TT_DIRTY_LO     0x0E8u
#define SNR_REG_TT_DIRTY_HI     0x0ECu

/* training results */
#define SNR_REG_LOSS_LO      0x100u
#define SNR_REG_LOSS_HI      0x104u
#define SNR_REG_NORM_LO      0x108u
#define SNR_REG_NORM_HI      0x10Cu
#define SNR_REG_STEP_FLAGS   0x110u
#define SNR_REG_TABLE_STATUS 0x114u

/* program context of class c: op index and loop busy bits, loop counters */
#define SNR_REG_CTX(c)      (0x120u + 8u * (c))
#define SNR_REG_LOOP(c)     (0x124u + 8u * (c))
#define SNR_REG_TRAIN_CTX   0x120u
#define SNR_REG_TRAIN_LOOP  0x124u
#define SNR_REG_INFER_CTX   0x128u
#define SNR_REG_INFER_LOOP  0x12Cu

/* statistics, 64-bit, low word first; reading LO latches HI */
#define SNR_REG_STAT_LO(n)          (0x200u + 8u * (n))
#define SNR_REG_STAT_HI(n)          (0x204u + 8u * (n))
#define SNR_REG_INFER_LATENCY_MAX   0x2E0u
#define SNR_REG_STATS_FREEZE        0x2F8u
#define SNR_REG_STATS_CLEAR         0x2FCu

#define SNR_STAT_CYCLES         0u
#define SNR_STAT_MAC_ACTIVE     1u
#define SNR_STAT_TILES          2u
#define SNR_STAT_PREEMPTIONS    3u
#define SNR_STAT_COMMITS        4u
#define SNR_STAT_DISCARDS       5u
#define SNR_STAT_JOBS_TRAIN     6u
#define SNR_STAT_JOBS_INFER     7u
#define SNR_STAT_BYTES_LOADED   8u
#define SNR_STAT_BYTES_STORED   9u
#define SNR_STAT_AXI_RD_WAIT    10u
#define SNR_STAT_AXI_WR_WAIT    11u
#define SNR_STAT_SPAD_WAIT(g)   (12u + (g))
#define SNR_STAT_BUSY(c, u)     (17u + 5u * (c) + (u))
#define SNR_NUM_STATS           27u

/* scratchpad wait groups */
#define SNR_SPAD_GROUP_GEMM 0u
#define SNR_SPAD_GROUP_VEC  1u
#define SNR_SPAD_GROUP_OPT  2u
#define SNR_SPAD_GROUP_DMA  3u
#define SNR_SPAD_GROUP_CP   4u
#define SNR_NUM_SPAD_GROUPS 5u

/* unit numbers of the busy counters, as the wait-mask bits */
#define SNR_UNIT_LOAD       0u
#define SNR_UNIT_GEMM       1u
#define SNR_UNIT_VEC        2u
#define SNR_UNIT_OPT        3u
#define SNR_UNIT_STORE      4u
#define SNR_NUM_STAT_UNITS  5u

/* REGISTER FIELDS */
#define SNR_ID_VALUE 0x534E5231u

#define SNR_BUILD_ARRAY_SHIFT      0u
#define SNR_BUILD_ARRAY_MASK       0x000000FFu
#define SNR_BUILD_VEC_LANES_SHIFT  8u
#define SNR_BUILD_VEC_LANES_MASK   0x0000FF00u
#define SNR_BUILD_LOG2_LINES_SHIFT 16u
#define SNR_BUILD_LOG2_LINES_MASK  0x00FF0000u

#define SNR_VERSION_MINOR_SHIFT 0u
#define SNR_VERSION_MINOR_MASK  0x000000FFu
#define SNR_VERSION_MAJOR_SHIFT 8u
#define SNR_VERSION_MAJOR_MASK  0x0000FF00u
#define SNR_VERSION_VALUE       0x00000100u

#define SNR_CTX_OP_SHIFT     0u
#define SNR_CTX_OP_MASK      0x0000FFFFu
#define SNR_CTX_OP_NONE      0xFFFFu
#define SNR_CTX_LOOP_BUSY(l) (1u << (16u + (l)))
#define SNR_LOOP_SHIFT(l)    (16u * (l))
#define SNR_LOOP_MASK(l)     (0xFFFFu << (16u * (l)))

#define SNR_STATS_FREEZE_HOLD 1u

#define SNR_IRQ_INFER_DONE        (1u << 0)
#define SNR_IRQ_TRAIN_COMMITTED   (1u << 1)
#define SNR_IRQ_TRAIN_UNCOMMITTED (1u << 2)
#define SNR_IRQ_ERROR             (1u << 3)
#define SNR_IRQ_MASK              0x0000000Fu

#define SNR_ABORT_REQUEST 1u

#define SNR_STATE_TRAIN_ACTIVE    (1u << 0)
#define SNR_STATE_TRAIN_PREEMPTED (1u << 1)
#define SNR_STATE_INFER_ACTIVE    (1u << 2)
#define SNR_STATE_COMMIT_BUSY     (1u << 3)
#define SNR_STATE_ABORT_PENDING   (1u << 4)
#define SNR_STATE_MASK            0x0000001Fu

#define SNR_ERR_INFO_CODE_MASK  0x000000FFu
#define SNR_ERR_INFO_CLASS_BIT  (1u << 8)
#define SNR_ERR_INFO_OP_SHIFT   16u
#define SNR_ERR_INFO_OP_MASK    0xFFFF0000u

#define SNR_RING_BASE_LO_MASK 0xFFFFFFC0u
#define SNR_RING_BASE_HI_MASK 0x000000FFu
#define SNR_RING_SIZE_MASK    0x0000000Fu
#define SNR_RING_SIZE_MAX     12u

#define SNR_TT_INDEX_MASK   0x0000003Fu
#define SNR_TT_BASE_HI_MASK 0x000000FFu
#define SNR_TT_KIND_INVALID   0u
#define SNR_TT_KIND_SCRATCH   1u
#define SNR_TT_KIND_VERSIONED 2u
#define SNR_TT_STATUS_RESULT_MASK 0x00000003u
#define SNR_TT_STATUS_PENDING     (1u << 31)
#define SNR_TT_OK      0u
#define SNR_TT_OVERLAP 1u
#define SNR_TT_BUSY    2u
#define SNR_TT_BAD     3u
#define SNR_TT_ENTRIES 64u

#define SNR_STEP_INVALID       (1u << 0)
#define SNR_STEP_LOSS_SAT      (1u << 1)
#define SNR_STEP_NORM_SAT      (1u << 2)
#define SNR_STEP_TRAIN_WR_ERR  (1u << 3)
#define SNR_STEP_TRAIN_RD_ERR  (1u << 4)
#define SNR_STEP_INFER_WR_ERR  (1u << 5)
#define SNR_STEP_INFER_RD_ERR  (1u << 6)

/* TABLE_STATUS: three bits per class and table */
#define SNR_TABLE_STATUS_SHIFT(cls, table) (3u * (4u * (cls) + (table)))
#define SNR_TABLE_BANK0_VALID 1u
#define SNR_TABLE_BANK1_VALID 2u
#define SNR_TABLE_ACTIVE_BANK 4u

/* ERROR CODES */
#define SNR_ERR_NONE      0x00u
#define SNR_ERR_BAD_OP    0x01u
#define SNR_ERR_WINDOW    0x02u
#define SNR_ERR_ENTRY     0x03u
#define SNR_ERR_BOUNDS    0x04u
#define SNR_ERR_VER_WRITE 0x05u
#define SNR_ERR_ABS_READ  0x06u
#define SNR_ERR_RD_RESP   0x07u
#define SNR_ERR_WR_RESP   0x08u
#define SNR_ERR_NO_TABLE  0x09u
#define SNR_ERR_BAD_TABLE 0x0Au
#define SNR_ERR_CLASS     0x0Bu
#define SNR_ERR_PRELOAD   0x0Cu
#define SNR_ERR_DESC      0x0Du

/* DESCRIPTOR */
#define SNR_DESC_BYTES    64u
#define SNR_DESC_FLAG_IRQ (1u << 0)

typedef struct {
  uint32_t prog_line;
  uint16_t preload_ops;
  uint16_t flags;
  uint64_t preload_addr;
  uint32_t args[8];
  uint64_t user;
  uint32_t status;
  uint32_t reserved;
} snr_desc_t;

#define SNR_DESC_STATUS_OFFSET 56u

/* status word */
#define SNR_STATUS_OUTCOME_MASK  0x0000000Fu
#define SNR_STATUS_STEP_INVALID  (1u << 4)
#define SNR_STATUS_WR_ERR        (1u << 5)
#define SNR_STATUS_RD_ERR        (1u << 6)
#define SNR_STATUS_LOSS_SAT      (1u << 7)
#define SNR_STATUS_CODE_SHIFT    8u
#define SNR_STATUS_CODE_MASK     0x0000FF00u
#define SNR_STATUS_OP_SHIFT      16u
#define SNR_STATUS_OP_MASK       0xFFFF0000u
#define SNR_STATUS_OP_NONE       0xFFFFu

#define SNR_OUTCOME_DONE      1u
#define SNR_OUTCOME_COMMITTED 2u
#define SNR_OUTCOME_DISCARDED 3u
#define SNR_OUTCOME_ABORTED   4u
#define SNR_OUTCOME_ERROR     5u

/* OP LINES */
#define SNR_OP_BYTES   64u
#define SNR_LINE_BYTES 64u

#define SNR_OPC_END    0x01u
#define SNR_OPC_LOOP   0x02u
#define SNR_OPC_COMMIT 0x03u
#define SNR_OPC_DMA    0x10u
#define SNR_OPC_GEMM   0x20u
#define SNR_OPC_VEC    0x30u
#define SNR_OPC_OPT    0x40u

#define SNR_WAIT_LOAD  (1u << 0)
#define SNR_WAIT_GEMM  (1u << 1)
#define SNR_WAIT_VEC   (1u << 2)
#define SNR_WAIT_OPT   (1u << 3)
#define SNR_WAIT_STORE (1u << 4)
#define SNR_WAIT_DMA   (SNR_WAIT_LOAD | SNR_WAIT_STORE)
#define SNR_WAIT_ALL   0x1Fu

#define SNR_OPF_GRAD   (1u << 0)
#define SNR_OPF_BCAST1 (1u << 1)
#define SNR_OPF_BCAST2 (1u << 2)
#define SNR_OPF_CAUSAL (1u << 3)
#define SNR_OPF_FIRST  (1u << 4)

#define SNR_FMT_INT8  0u
#define SNR_FMT_INT16 1u
#define SNR_FMT_INT32 2u

typedef struct {
  uint8_t opcode;
  uint8_t wait_mask;
  uint8_t flags;
  uint8_t subop;
} snr_op_hdr_t;

/* scratchpad tensor reference */
typedef struct {
  uint32_t line;
  uint16_t pitch;
  uint8_t fmt;
  uint8_t frac;
} snr_ref_t;

typedef struct {
  snr_op_hdr_t hdr;
  uint8_t reserved[60];
} snr_op_plain_t; /* END, COMMIT */

#define SNR_LOOP_COUNTER_MASK 1u /* subop bit 0 selects counter 0 or 1 */

typedef struct {
  snr_op_hdr_t hdr;
  uint16_t target;
  uint16_t count;
  uint8_t reserved8[8];
  int32_t step[8];
  uint8_t reserved48[16];
} snr_op_loop_t;

#define SNR_DMA_LOAD     0u
#define SNR_DMA_STORE    1u
#define SNR_DMA_MF_ENTRY (1u << 0)
#define SNR_DMA_MF_ARG   (1u << 1)

typedef struct {
  snr_op_hdr_t hdr;
  uint8_t mflags;
  uint8_t entry;
  uint8_t arg;
  uint8_t reserved7;
  uint64_t mem_offset;
  uint32_t mem_pitch;
  uint32_t row_bytes;
  uint16_t rows;
  uint16_t spad_pitch;
  uint32_t spad_line;
  uint8_t reserved32[32];
} snr_op_dma_t;

#define SNR_GEMM_AB  0u
#define SNR_GEMM_ATB 1u
#define SNR_GEMM_ABT 2u

typedef struct {
  snr_op_hdr_t hdr;
  uint16_t m;
  uint16_t n;
  uint16_t k;
  int16_t m0;
  uint8_t out_fmt;
  uint8_t out_shift;
  uint16_t reserved14;
  snr_ref_t a;
  snr_ref_t b;
  snr_ref_t c;
  uint8_t reserved40[24];
} snr_op_gemm_t;

#define SNR_VEC_ADD      0u
#define SNR_VEC_SUB      1u
#define SNR_VEC_MUL      2u
#define SNR_VEC_SCALE    3u
#define SNR_VEC_CONVERT  4u
#define SNR_VEC_SMAX_FWD 5u
#define SNR_VEC_SMAX_BWD 6u
#define SNR_VEC_LN_FWD   7u
#define SNR_VEC_LN_BWD   8u
#define SNR_VEC_GELU     9u
#define SNR_VEC_MSE      10u
#define SNR_VEC_TLOAD    11u

typedef struct {
  snr_op_hdr_t hdr;
  uint16_t rows;
  uint16_t cols;
  snr_ref_t r[6];
  int32_t c0;
  int32_t c1;
} snr_op_vec_t;

#define SNR_OPT_ACC    0u
#define SNR_OPT_UPDATE 1u
#define SNR_OPT_GROUP  32u /* elements per line group */

typedef struct {
  snr_op_hdr_t hdr;
  uint32_t count;
  snr_ref_t r[6];
  uint8_t reserved56[8];
} snr_op_opt_t;

/* FUNCTION TABLE IMAGES */
#define SNR_TABLE_MAGIC 0x54424C53u
#define SNR_TABLE_EXP   0u
#define SNR_TABLE_RECIP 1u
#define SNR_TABLE_RSQRT 2u
#define SNR_TABLE_GELU  3u
#define SNR_NUM_TABLES  4u
#define SNR_TABLE_MAX_ENTRIES 64u
#define SNR_TABLE_MAX_SHIFT   24u

#define SNR_TPOL_CLAMP 0u
#define SNR_TPOL_ZERO  1u
#define SNR_TPOL_IDENT 2u

typedef struct {
  uint32_t magic;
  uint8_t id;
  uint8_t entries;
  uint8_t shift;
  uint8_t below;
  uint8_t above;
  uint8_t reserved9[3];
  int32_t x0;
  uint8_t reserved16[48];
} snr_table_hdr_t;

typedef struct {
  int32_t value;
  int32_t slope;
} snr_table_entry_t; /* exp, reciprocal, rsqrt: 8 per line */

typedef struct {
  int32_t value;
  int32_t slope;
  int32_t deriv;
  int32_t deriv_slope;
} snr_table_gelu_entry_t; /* GELU: 4 per line */

/* LAYOUT CHECKS */
SNR_STATIC_ASSERT(sizeof(snr_desc_t) == 64, "descriptor size");
SNR_STATIC_ASSERT(offsetof(snr_desc_t, preload_addr) == 8, "descriptor preload_addr");
SNR_STATIC_ASSERT(offsetof(snr_desc_t, args) == 16, "descriptor args");
SNR_STATIC_ASSERT(offsetof(snr_desc_t, user) == 48, "descriptor user");
SNR_STATIC_ASSERT(offsetof(snr_desc_t, status) == SNR_DESC_STATUS_OFFSET, "descriptor status");
SNR_STATIC_ASSERT(sizeof(snr_ref_t) == 8, "ref size");
SNR_STATIC_ASSERT(sizeof(snr_op_plain_t) == 64, "plain op size");
SNR_STATIC_ASSERT(sizeof(snr_op_loop_t) == 64, "loop op size");
SNR_STATIC_ASSERT(offsetof(snr_op_loop_t, step) == 16, "loop step");
SNR_STATIC_ASSERT(sizeof(snr_op_dma_t) == 64, "dma op size");
SNR_STATIC_ASSERT(offsetof(snr_op_dma_t, mem_offset) == 8, "dma mem_offset");
SNR_STATIC_ASSERT(offsetof(snr_op_dma_t, rows) == 24, "dma rows");
SNR_STATIC_ASSERT(offsetof(snr_op_dma_t, spad_line) == 28, "dma spad_line");
SNR_STATIC_ASSERT(sizeof(snr_op_gemm_t) == 64, "gemm op size");
SNR_STATIC_ASSERT(offsetof(snr_op_gemm_t, out_shift) == 13, "gemm out_shift");
SNR_STATIC_ASSERT(offsetof(snr_op_gemm_t, a) == 16, "gemm a");
SNR_STATIC_ASSERT(offsetof(snr_op_gemm_t, c) == 32, "gemm c");
SNR_STATIC_ASSERT(sizeof(snr_op_vec_t) == 64, "vector op size");
SNR_STATIC_ASSERT(offsetof(snr_op_vec_t, r) == 8, "vector refs");
SNR_STATIC_ASSERT(offsetof(snr_op_vec_t, c0) == 56, "vector c0");
SNR_STATIC_ASSERT(sizeof(snr_op_opt_t) == 64, "optimizer op size");
SNR_STATIC_ASSERT(offsetof(snr_op_opt_t, r) == 8, "optimizer refs");
SNR_STATIC_ASSERT(sizeof(snr_table_hdr_t) == 64, "table header size");
SNR_STATIC_ASSERT(offsetof(snr_table_hdr_t, above) == 8, "table above policy");
SNR_STATIC_ASSERT(offsetof(snr_table_hdr_t, x0) == 12, "table x0");
SNR_STATIC_ASSERT(sizeof(snr_table_gelu_entry_t) == 16, "GELU entry size");

#endif /* SNR_NPU_REGS_H */
