/*
 * ri_npu_regs.h - Rialto-NPU register map, descriptor and completion-record layouts.
 *
 * Register offsets are byte offsets in the 4 KiB APB window; every register is 32 bits.
 * Offsets and fields mirror the SystemVerilog packages ri_reg_pkg and ri_ras_pkg and the
 * register chapter of the specification. Descriptor and completion-record layouts follow
 * the data-formats chapter: each struct member is one little-endian 32-bit word of the
 * in-memory record, with field macros giving the bit positions inside the word.
 */
#ifndef RI_NPU_REGS_H
#define RI_NPU_REGS_H

#include <stdint.h>

/* ------------------------------------------------------------------ register offsets */
#define RI_REG_ID           0x000u /* RO identification */
#define RI_REG_CFG0         0x004u /* RO slots, lanes, banks, queue entries */
#define RI_REG_CFG1         0x008u /* RO scratchpad KiB, accumulator KiB, AXI bytes */
#define RI_REG_CTRL         0x010u /* RW enable, stop-on-error; W resume, abort pulses */
#define RI_REG_STATUS       0x014u /* RO busy, stopped, fatal, queue count, tag */
#define RI_REG_RING_BASE_LO 0x020u /* RW descriptor ring base [31:6] */
#define RI_REG_RING_BASE_HI 0x024u /* RW descriptor ring base [39:32] */
#define RI_REG_RING_SIZE    0x028u /* RW log2(entries) [3:0] */
#define RI_REG_RING_PROD    0x02Cu /* RW producer index (doorbell) */
#define RI_REG_RING_CONS    0x030u /* RO consumer index */
#define RI_REG_CPL_BASE_LO  0x034u /* RW completion ring base [31:5] */
#define RI_REG_CPL_BASE_HI  0x038u /* RW completion ring base [39:32] */
#define RI_REG_IRQ_STATUS   0x040u /* W1C done, ce, fatal, command error */
#define RI_REG_IRQ_ENABLE   0x044u /* RW */
#define RI_REG_ERR_POLICY   0x050u /* RW abort-instead-of-poison bit per data error */
#define RI_REG_ERR_FIRST0   0x060u /* RO valid, multi, class, source */
#define RI_REG_ERR_FIRST1   0x064u /* RO address [31:0] */
#define RI_REG_ERR_FIRST2   0x068u /* RO address [39:32], tag */
#define RI_REG_ERR_FIRST3   0x06Cu /* RO detail */
#define RI_REG_ERR_CLEAR    0x070u /* WO clear capture, clear counters */
#define RI_REG_CE_SPM       0x074u /* RO corrected scratchpad errors (saturating) */
#define RI_REG_CE_ACC       0x078u /* RO corrected accumulator errors (saturating) */
#define RI_REG_CE_THRESH    0x07Cu /* RW corrected-error interrupt threshold [15:0] */
#define RI_REG_INJ_CTRL     0x080u /* RW target, every, arm */
#define RI_REG_INJ_MASK_LO  0x084u /* RW bits to flip [31:0] */
#define RI_REG_INJ_MASK_HI  0x088u /* RW bits to flip [63:32] */
#define RI_REG_INJ_MASK_X   0x08Cu /* RW bits to flip [72:64] */
#define RI_REG_WDOG_RD      0x090u /* RW read watchdog limit, cycles (0 = off) */
#define RI_REG_WDOG_WR      0x094u /* RW write watchdog limit, cycles (0 = off) */
#define RI_REG_DRAIN_LIMIT  0x098u /* RW abort drain limit, cycles */
#define RI_REG_SCRUB_CTRL   0x0A0u /* RW scrubber enable [0] */
#define RI_REG_SCRUB_INTV   0x0A4u /* RW cycles between scrubber reads [23:0] */
#define RI_REG_STARVE_LIMIT 0x0A8u /* RW arbiter starvation limit [7:0] */
#define RI_REG_PERF_CYC_LO  0x0C0u /* RO cycles while enabled [31:0]; latches [63:32] */
#define RI_REG_PERF_CYC_HI  0x0C4u /* RO [63:32] latched by the last PERF_CYC_LO read */
#define RI_REG_PERF_BUSY    0x0C8u /* RO cycles with a command executing */
#define RI_REG_PERF_CMDS    0x0CCu /* RO completion records written */
#define RI_REG_PERF_BAR_LOAD  0x0D0u /* RO cycles a band load waited for an input buffer */
#define RI_REG_PERF_BAR_IN    0x0D4u /* RO cycles compute waited for a full input buffer */
#define RI_REG_PERF_BAR_OUT   0x0D8u /* RO cycles compute waited for an output buffer */
#define RI_REG_PERF_BAR_STORE 0x0DCu /* RO cycles a band store waited for its band */

#define RI_ID_VALUE 0x52490100u /* "RI", version 1.0 */

/* ------------------------------------------------------------------ register fields */
#define RI_FIELD(v, lsb, mask) (((uint32_t)(v) >> (lsb)) & (mask))

#define RI_CFG0_SLOTS(v) RI_FIELD(v, 0, 0xFFu)
#define RI_CFG0_LANES(v) RI_FIELD(v, 8, 0xFFu)
#define RI_CFG0_BANKS(v) RI_FIELD(v, 16, 0xFFu)
#define RI_CFG0_DQ(v)    RI_FIELD(v, 24, 0xFFu)

#define RI_CFG1_SPM_KIB(v)   RI_FIELD(v, 0, 0xFFFFu)
#define RI_CFG1_ACC_KIB(v)   RI_FIELD(v, 16, 0xFFu)
#define RI_CFG1_AXI_BYTES(v) RI_FIELD(v, 24, 0xFFu)

#define RI_CTRL_ENABLE      (1u << 0)
#define RI_CTRL_STOP_ON_ERR (1u << 1)
#define RI_CTRL_RESUME      (1u << 2) /* write 1: pulse, reads 0 */
#define RI_CTRL_SW_ABORT    (1u << 3) /* write 1: pulse, reads 0 */

#define RI_STATUS_BUSY      (1u << 0)
#define RI_STATUS_STOPPED   (1u << 1)
#define RI_STATUS_FATAL     (1u << 2)
#define RI_STATUS_DQ(v)     RI_FIELD(v, 8, 0xFFu)
#define RI_STATUS_TAG(v)    RI_FIELD(v, 16, 0xFFFFu)

#define RI_RING_BASE_ALIGN 64u /* descriptor ring base alignment, bytes */
#define RI_CPL_BASE_ALIGN  32u /* completion ring base alignment, bytes */
#define RI_RING_SIZE_MASK  0xFu
#define RI_RING_INDEX_MASK 0xFFFFu

#define RI_IRQ_DONE    (1u << 0)
#define RI_IRQ_CE      (1u << 1)
#define RI_IRQ_FATAL   (1u << 2)
#define RI_IRQ_CMD_ERR (1u << 3)
#define RI_IRQ_ALL     0xFu

#define RI_POL_RD_BUS    (1u << 0)
#define RI_POL_RPOISON   (1u << 1)
#define RI_POL_SPM_UE    (1u << 2)
#define RI_POL_ACC_UE    (1u << 3)
#define RI_POL_FIFO_DATA (1u << 4)

#define RI_EF0_VALID    (1u << 0)
#define RI_EF0_MULTI    (1u << 1)
#define RI_EF0_LOST     (1u << 2) /* a unit dropped a report; cleared with the capture */
#define RI_EF0_CLASS(v) RI_FIELD(v, 8, 0xFu)
#define RI_EF0_SRC(v)   RI_FIELD(v, 12, 0xFu)
#define RI_EF2_ADDR_HI(v) RI_FIELD(v, 0, 0xFFu)
#define RI_EF2_TAG(v)   RI_FIELD(v, 16, 0xFFFFu)

#define RI_ERR_CLEAR_CAPTURE (1u << 0)
#define RI_ERR_CLEAR_CE      (1u << 1)

#define RI_INJ_TARGET(t) ((uint32_t)(t) & 0xFu)
#define RI_INJ_EVERY     (1u << 4)
#define RI_INJ_ARM       (1u << 5) /* cleared by hardware after a single shot */

/* Injection targets (INJ_CTRL.TARGET). */
#define RI_INJ_NONE  0u
#define RI_INJ_SPM   1u
#define RI_INJ_ACC   2u
#define RI_INJ_DQ    3u
#define RI_INJ_FIFO  4u
#define RI_INJ_RDATA 5u

/* INJ_FIFO (target 4): INJ_MASK_LO [5:0] selects the storage, [6] its field (0 data,
 * 1 control). The block refuses (PSLVERR, no change) an INJ_CTRL write that arms
 * INJ_FIFO while INJ_MASK_LO [5:0] >= RI_FIFO_IDS, and any INJ_MASK_* write while
 * INJ_CTRL.ARM is set: write the mask with ARM clear, then arm. */
#define RI_INJ_FIFO_ID_MASK   0x3Fu
#define RI_INJ_FIFO_CTRL_BIT  6u
#define RI_INJ_FIFO_MASK(id, ctrl) \
  (((uint32_t)(id) & RI_INJ_FIFO_ID_MASK) | ((ctrl) ? (1u << RI_INJ_FIFO_CTRL_BIT) : 0u))

/* Parity-protected internal storage IDs (errors chapter, Internal FIFO parity; ri_pkg
 * FID_*), numbered without gaps. */
#define RI_FIFO_CP_FILL   0u  /* loop-nest window-fill queue */
#define RI_FIFO_CP_WJOB   1u  /* loop-nest weight-job queue */
#define RI_FIFO_CP_VJOB   2u  /* loop-nest post-processor job queue */
#define RI_FIFO_WSD_TQ    3u  /* decoder tile queue */
#define RI_FIFO_WSD_VAL   4u  /* decoder value slots */
#define RI_FIFO_WSD_SEG   5u  /* decoder segment queue */
#define RI_FIFO_WSD_META  6u  /* decoder metadata buffers */
#define RI_FIFO_WSD_MTAG  7u  /* decoder metadata read-tag queue */
#define RI_FIFO_WSD_VTAG  8u  /* decoder value read-tag queue */
#define RI_FIFO_WSD_OWN   9u  /* decoder port owner queues */
#define RI_FIFO_WSD_CUR   10u /* decoder cursor tables */
#define RI_FIFO_AWIN_FILL 11u /* window fill command queue */
#define RI_FIFO_AWIN_REQ  12u /* window read request queue */
#define RI_FIFO_BSCH_GQ   13u /* scheduler group queue */
#define RI_FIFO_BSCH_TQ   14u /* scheduler tile queue */
#define RI_FIFO_ACC_ERRQ  15u /* accumulator error-report queue */
#define RI_FIFO_VPP_PRM   16u /* post-processor parameter response FIFO */
#define RI_FIFO_VPP_RES   17u /* post-processor residual word buffers */
#define RI_FIFO_VPP_PEND  18u /* post-processor pending output words */
#define RI_FIFO_VPP_PWL   19u /* post-processor PWL table */
#define RI_FIFO_VPP_DRAIN 20u /* post-processor drain buffer */
#define RI_FIFO_DMA_LOAD  21u /* reorder-buffer beats (data), read trackers (control) */
#define RI_FIFO_DMA_STORE 22u /* store W buffer */
#define RI_FIFO_DMA_FETCH 23u /* descriptor-fetch return buffer */
#define RI_FIFO_DMA_ROW   24u /* row job FIFO */
#define RI_FIFO_DMA_RALN  25u /* realigner job FIFO */
#define RI_FIFO_DMA_SRSP  26u /* store scratchpad response FIFO */
#define RI_FIFO_DMA_BTRK  27u /* store B tracker */
#define RI_FIFO_DMA_WORD  28u /* W-order FIFO */
#define RI_FIFO_WSD_SCQ   29u /* decoder scale-record queue (INT4) */
#define RI_FIFO_BSCH_SCB  30u /* scheduler scale-record buffer (INT4) */
#define RI_FIFO_DMA_CREQ  31u /* client request FIFOs (descriptor fetch, record writes) */
#define RI_FIFO_DMA_CPLB  32u /* completion B buffer */
#define RI_FIFO_DMA_WDOG  33u /* watchdog issue-time FIFOs */
#define RI_FIFO_WSD_CURV  34u /* decoder cursor valid bits */
#define RI_FIFO_WSD_EPOCH 35u /* decoder command epoch */
#define RI_FIFO_IDS       36u /* IDs 0 .. RI_FIFO_IDS - 1 name a storage */
/* FIFO_DATA / FIFO_CTRL / CTRL_PAR reports of the DMA engine: err_info [5:0] ID,
 * [8] control. */
#define RI_FIFO_INFO_ID(info)   RI_FIELD(info, 0, 0x3Fu)
#define RI_FIFO_INFO_CTRL(info) RI_FIELD(info, 8, 0x1u)

/* Error classes (ERR_FIRST0.CLASS, completion record err_class). */
#define RI_ERR_NONE      0u
#define RI_ERR_RD_BUS    1u
#define RI_ERR_RPOISON   2u
#define RI_ERR_SPM_UE    3u
#define RI_ERR_ACC_UE    4u
#define RI_ERR_FIFO_DATA 5u
#define RI_ERR_DESC      6u
#define RI_ERR_FORMAT    7u
/* FORMAT checks: err_info [3:0] of an RI_ERR_FORMAT error (data formats, Format checks). */
#define RI_FMT_POPCOUNT   1u
#define RI_FMT_ZERO_COUNT 2u
#define RI_FMT_COL_RANGE  3u
#define RI_FMT_COL_ORDER  4u
#define RI_FMT_PTR_ORDER  5u
#define RI_FMT_PTR_BOUND  6u
#define RI_FMT_VAL_BYTES  7u
#define RI_FMT_POISON     8u
#define RI_ERR_WR_BUS    8u
#define RI_ERR_TIMEOUT   9u
#define RI_ERR_FIFO_CTRL 10u
#define RI_ERR_SW_ABORT  11u
#define RI_ERR_DQ_PARITY 12u
#define RI_ERR_CTRL_PAR  13u
#define RI_ERR_HUNG      14u

/* Error sources (ERR_FIRST0.SRC). */
#define RI_SRC_NONE  0u
#define RI_SRC_CP    1u
#define RI_SRC_DMA   2u
#define RI_SRC_AXI   3u
#define RI_SRC_WSD   4u
#define RI_SRC_BSCH  5u
#define RI_SRC_AWIN  6u
#define RI_SRC_MAC   7u
#define RI_SRC_ACC   8u
#define RI_SRC_VPP   9u
#define RI_SRC_SPM   10u
#define RI_SRC_SCRUB 11u
#define RI_SRC_RAS   12u

/* ------------------------------------------------------------------ descriptors */
#define RI_DESC_BYTES 64u
#define RI_DESC_WORDS 16u
#define RI_CPL_BYTES  32u
#define RI_CPL_WORDS  8u

#define RI_OP_DMA     0x01u
#define RI_OP_COMPUTE 0x02u
#define RI_OP_POOL    0x03u

/* Word 0, common to every opcode. */
#define RI_DESC_W0(op, irq_en, tag) \
  (((uint32_t)(op) & 0xFFu) | ((irq_en) ? (1u << 8) : 0u) | (((uint32_t)(tag) & 0xFFFFu) << 16))
#define RI_DESC_W0_OPCODE(v) RI_FIELD(v, 0, 0xFFu)
#define RI_DESC_W0_IRQ_EN    (1u << 8)
/* Compute: start only after the earlier commands' writes (data-formats chapter, Command
 * overlap); DMA, pool and band-streaming commands always wait. OR into RI_DESC_W0(). */
#define RI_DESC_W0_WAIT_PREV (1u << 9)
#define RI_DESC_W0_TAG(v)    RI_FIELD(v, 16, 0xFFFFu)
/* FP8 fields of a compute command (data-formats chapter, FP8 layers), word 0 [15:10], ORed
 * into RI_DESC_W0(); reserved (zero) in DMA and pool commands. A format bit is 0 E4M3,
 * 1 E5M2, and is reserved without its enabling field. ri_npu_set_fp8() sets them. */
#define RI_DESC_W0_FP8       (1u << 10) /* FP8 operands: dtype INT8, no wt_int4 */
#define RI_DESC_W0_ACT_E5M2  (1u << 11) /* with FP8: activations E5M2 */
#define RI_DESC_W0_WT_E5M2   (1u << 12) /* with FP8: weights E5M2 */
#define RI_DESC_W0_OUT_FP8   (1u << 13) /* FP8 output, one byte per element: out_fmt 0 */
#define RI_DESC_W0_OUT_E5M2  (1u << 14) /* with OUT_FP8: output E5M2 */
#define RI_DESC_W0_E5M2_INF  (1u << 15) /* with OUT_FP8 and OUT_E5M2: overflow to infinity */
#define RI_DESC_W0_FP8_MASK  (0x3Fu << 10)
#define RI_FP8_E4M3          0u
#define RI_FP8_E5M2          1u

/* DMA descriptor (opcode 0x01). */
typedef struct {
  uint32_t w0;               /* opcode, irq_en, tag */
  uint32_t dir;              /* [0] 0 load (external to scratchpad), 1 store */
  uint32_t ext_addr_lo;      /* external byte address [31:0] */
  uint32_t ext_addr_hi;      /* [7:0] external byte address [39:32] */
  uint32_t spm_addr;         /* [19:0] scratchpad byte address */
  uint32_t size;             /* [15:0] row_bytes, [31:16] rows */
  uint32_t planes;           /* [15:0] planes */
  uint32_t ext_row_stride;
  uint32_t ext_plane_stride;
  uint32_t spm_row_stride;   /* [19:0] */
  uint32_t spm_plane_stride; /* [19:0] */
  uint32_t rsvd[5];          /* must be zero */
} ri_dma_desc_t;

#define RI_DMA_DIR_LOAD  0u
#define RI_DMA_DIR_STORE 1u
#define RI_DMA_SIZE(row_bytes, rows) \
  (((uint32_t)(row_bytes) & 0xFFFFu) | (((uint32_t)(rows) & 0xFFFFu) << 16))

/* Compute (opcode 0x02) and pool (opcode 0x03) descriptor. With RI_LAYER_EXT_IO (band
 * streaming, compute only) words 2 and 6 hold the external input and output addresses
 * and the [31:20] fields below are defined (RI_CMP_* macros); otherwise those bits are
 * reserved (zero). */
typedef struct {
  uint32_t w0;            /* opcode, irq_en, wait_prev, FP8 fields (compute), tag */
  uint32_t layer;         /* mode, wt_int4, wt_gsel, dtype, out_fmt, act, residual, ext_io,
                           * kernel, padding */
  uint32_t in_base;       /* [19:0]; ext_io: ext_in[31:0] */
  uint32_t in_hw;         /* [15:0] in_h, [31:16] in_w */
  uint32_t in_c_pitch;    /* [15:0] in_c, [31:16] in_pix_pitch */
  uint32_t in_row_pitch;  /* [19:0]; ext_io: [31:20] in_buf */
  uint32_t out_base;      /* [19:0]; ext_io: ext_out[31:0] */
  uint32_t out_hw;        /* [15:0] out_h, [31:16] out_w */
  uint32_t out_c_pitch;   /* [15:0] out_c, [31:16] out_pix_pitch */
  uint32_t out_row_pitch; /* [19:0]; ext_io: [31:20] out_buf */
  uint32_t wt_base;       /* [19:0] weight image base (4-byte aligned); ext_io: [31:20]
                           * in_buf_size */
  uint32_t wt_tiles;      /* [19:0] stored tiles; ext_io: [31:20] out_buf_size */
  uint32_t wt_val_bytes;  /* [19:0] value array bytes; ext_io: [31:20] band_rows */
  uint32_t param_base;    /* [19:0] per-channel parameters, 16-byte aligned; wt_int4:
                           * [31:20] scale_base */
  uint32_t res_base;      /* [19:0] residual tensor; wt_int4: [31:20] scale_pitch */
  uint32_t pad_value;     /* [15:0] padding value (INT8, FP8 in [7:0]); ext_io: [23:16]
                           * ext_in[39:32], [31:24] ext_out[39:32] */
} ri_cmp_desc_t;

/* Band-streaming fields (ext_io = 1), ORed into the words named. Buffer addresses and
 * sizes are in 256-byte units (data-formats chapter, Descriptors). */
#define RI_CMP_HI12(v)          (((uint32_t)(v) & 0xFFFu) << 20)
#define RI_CMP_IN_BUF(v)        RI_CMP_HI12(v) /* word 5, in_row_pitch */
#define RI_CMP_OUT_BUF(v)       RI_CMP_HI12(v) /* word 9, out_row_pitch */
#define RI_CMP_IN_BUF_SIZE(v)   RI_CMP_HI12(v) /* word 10, wt_base */
#define RI_CMP_OUT_BUF_SIZE(v)  RI_CMP_HI12(v) /* word 11, wt_tiles */
#define RI_CMP_BAND_ROWS(v)     RI_CMP_HI12(v) /* word 12, wt_val_bytes */
#define RI_CMP_EXT_IN_HI(v)     (((uint32_t)(v) & 0xFFu) << 16) /* word 15 */
#define RI_CMP_EXT_OUT_HI(v)    (((uint32_t)(v) & 0xFFu) << 24) /* word 15 */
#define RI_CMP_BUF_UNIT         256u

/* INT4 weights (compute with RI_LAYER_WT_INT4; data-formats chapter, Scale table): the
 * scale table address in 256-byte units and the bytes between block rows' scale records
 * (a multiple of 8, at least 8 * ceil(K / G)), ORed into the words named. Reserved (zero)
 * without RI_LAYER_WT_INT4. */
#define RI_CMP_SCALE_BASE(v)    RI_CMP_HI12(v) /* word 13, param_base */
#define RI_CMP_SCALE_PITCH(v)   RI_CMP_HI12(v) /* word 14, res_base */
#define RI_CMP_SCALE_UNIT       256u
#define RI_CMP_SCALE_REC_BYTES  8u /* one record: four BF16 scales */

/* Fields of ri_cmp_desc_t.layer (word 1). */
#define RI_MODE_MATMUL    0u
#define RI_MODE_CONV      1u
#define RI_MODE_DEPTHWISE 2u
#define RI_POOL_MAX       0u
#define RI_POOL_AVG       1u
#define RI_POOL_GAVG      2u /* average over the whole input plane */
#define RI_DTYPE_INT8     0u
#define RI_DTYPE_BF16     1u
#define RI_ACT_NONE       0u
#define RI_ACT_RELU       1u
#define RI_ACT_CLIP       2u
#define RI_ACT_PWL        3u
#define RI_LAYER_MODE(v)        (((uint32_t)(v) & 0x3u) << 0)
/* INT4 weights with per-group BF16 scales (compute only; reserved in a pool command);
 * group size G = 32 << gsel K elements, gsel 0..3, reserved without RI_LAYER_WT_INT4. */
#define RI_LAYER_WT_INT4        (1u << 2)
#define RI_LAYER_WT_GSEL(v)     (((uint32_t)(v) & 0x7u) << 3)
#define RI_WT_GSEL_MAX          3u
#define RI_LAYER_DTYPE(v)       (((uint32_t)(v) & 0x1u) << 8)
#define RI_LAYER_OUT_FMT(v)     (((uint32_t)(v) & 0x1u) << 9)
#define RI_LAYER_ACT(v)         (((uint32_t)(v) & 0x3u) << 10)
#define RI_LAYER_RESIDUAL_EN    (1u << 12)
#define RI_LAYER_EXT_IO         (1u << 13)
#define RI_LAYER_KH(v)          (((uint32_t)(v) & 0x7u) << 14)
#define RI_LAYER_KW(v)          (((uint32_t)(v) & 0x7u) << 17)
#define RI_LAYER_STRIDE(v)      (((uint32_t)(v) & 0x3u) << 20)
#define RI_LAYER_DIL(v)         (((uint32_t)(v) & 0xFu) << 22)
#define RI_LAYER_PAD_TOP(v)     (((uint32_t)(v) & 0x7u) << 26)
#define RI_LAYER_PAD_LEFT(v)    (((uint32_t)(v) & 0x7u) << 29)
#define RI_PAIR16(lo, hi) (((uint32_t)(lo) & 0xFFFFu) | (((uint32_t)(hi) & 0xFFFFu) << 16))

/* DESC err_info: [15:8] descriptor word, [7:0] check code (command processor chapter). */
#define RI_DESC_INFO_WORD(info) RI_FIELD(info, 8, 0xFFu)
#define RI_DESC_INFO_CODE(info) RI_FIELD(info, 0, 0xFFu)
#define RI_DCHK_OPCODE         0x01u
#define RI_DCHK_RSVD           0x02u
#define RI_DCHK_EXT_IO         0x03u
/* FP8 combinations (compute, word 0), right after the reserved-bit and ext_io checks. */
#define RI_DCHK_FP8_DTYPE      0x78u /* FP8 with dtype BF16 */
#define RI_DCHK_FP8_INT4       0x79u /* FP8 with wt_int4 */
#define RI_DCHK_FP8_OUT_FMT    0x7Au /* OUT_FP8 with out_fmt BF16 */
#define RI_DCHK_DMA_ROW_BYTES  0x10u
#define RI_DCHK_DMA_ROWS       0x11u
#define RI_DCHK_DMA_PLANES     0x12u
#define RI_DCHK_DMA_EXTENT     0x13u
#define RI_DCHK_MODE           0x20u
#define RI_DCHK_KH             0x21u
#define RI_DCHK_KW             0x22u
#define RI_DCHK_STRIDE         0x23u
#define RI_DCHK_DIL            0x24u
#define RI_DCHK_IN_H           0x25u
#define RI_DCHK_IN_W           0x26u
#define RI_DCHK_IN_C           0x27u
#define RI_DCHK_OUT_H          0x28u
#define RI_DCHK_OUT_W          0x29u
#define RI_DCHK_OUT_C          0x2Au
#define RI_DCHK_MATMUL_SHAPE   0x2Bu
#define RI_DCHK_DW_CHANNELS    0x2Cu
#define RI_DCHK_OUT_H_SIZE     0x2Du
#define RI_DCHK_OUT_W_SIZE     0x2Eu
#define RI_DCHK_IN_PIX_PITCH   0x2Fu
#define RI_DCHK_K_RANGE        0x34u
#define RI_DCHK_POOL_MODE      0x40u
#define RI_DCHK_POOL_DIL       0x41u
#define RI_DCHK_POOL_CHANNELS  0x42u
#define RI_DCHK_POOL_OUT_FMT   0x43u
#define RI_DCHK_POOL_RESIDUAL  0x44u
#define RI_DCHK_POOL_GSHAPE    0x45u
#define RI_DCHK_POOL_GOUT      0x46u
/* Band streaming (compute with ext_io), reported after every other check. */
#define RI_DCHK_BAND_ROWS      0x50u
#define RI_DCHK_EXT_OUT_PITCH  0x51u
#define RI_DCHK_EXT_IN_ROW     0x52u
#define RI_DCHK_EXT_OUT_ROW    0x53u
#define RI_DCHK_IN_BUF_RANGE   0x54u
#define RI_DCHK_OUT_BUF_RANGE  0x55u
#define RI_DCHK_IN_BUF_SIZE    0x56u
#define RI_DCHK_OUT_BUF_SIZE   0x57u
#define RI_DCHK_BUF_OVERLAP    0x58u
#define RI_DCHK_BUF_WEIGHTS    0x59u
#define RI_DCHK_BUF_PARAMS     0x5Au
#define RI_DCHK_BUF_RESIDUAL   0x5Bu
#define RI_DCHK_BUF_SCALES     0x5Cu /* wt_int4: a buffer region overlaps the scale table */
/* BF16 element alignment (compute and pool): an odd base or pitch of a BF16 tensor,
 * reported after the field and shape checks and before the band-streaming checks. */
#define RI_DCHK_BF16_IN_BASE   0x60u /* dtype BF16, ext_io 0, in_base */
#define RI_DCHK_BF16_IN_PIX    0x61u /* dtype BF16, in_pix_pitch */
#define RI_DCHK_BF16_IN_ROW    0x62u /* dtype BF16, in_row_pitch */
#define RI_DCHK_BF16_WT_BASE   0x63u /* compute, dtype BF16, wt_base */
#define RI_DCHK_BF16_EXT_IN    0x64u /* dtype BF16, ext_io 1, ext_in */
#define RI_DCHK_BF16_OUT_BASE  0x65u /* out_fmt BF16, ext_io 0, out_base */
#define RI_DCHK_BF16_OUT_PIX   0x66u /* out_fmt BF16, out_pix_pitch */
#define RI_DCHK_BF16_OUT_ROW   0x67u /* out_fmt BF16, out_row_pitch */
#define RI_DCHK_BF16_RES_BASE  0x68u /* out_fmt BF16, residual_en, res_base */
#define RI_DCHK_BF16_EXT_OUT   0x69u /* out_fmt BF16, ext_io 1, ext_out */
/* INT4 weights (compute with wt_int4), after the BF16 element alignment and before the
 * band-streaming checks; NG = ceil(K / G) weight groups per output channel. */
#define RI_DCHK_INT4_GSEL      0x70u /* word 1: wt_gsel above 3 */
#define RI_DCHK_SCALE_ALIGN    0x71u /* word 14: scale_pitch not a multiple of 8 */
#define RI_DCHK_SCALE_PITCH    0x72u /* word 14: scale_pitch below 8 * NG */
#define RI_DCHK_SCALE_RANGE    0x73u /* word 13: scale table end above the scratchpad */

/* Any descriptor, as its 16 words. */
typedef union {
  uint32_t      w[RI_DESC_WORDS];
  ri_dma_desc_t dma;
  ri_cmp_desc_t cmp;
} ri_desc_t;

/* ------------------------------------------------------------------ completion record */
#define RI_CPL_OK       0u /* completed, no error */
#define RI_CPL_POISONED 1u /* completed with poisoned data */
#define RI_CPL_ABORTED  2u /* aborted by a command error */

typedef struct {
  uint32_t w0;           /* [15:0] tag, [23:16] status, [31:24] err_class */
  uint32_t err_info;     /* detail of the first error */
  uint32_t err_addr_lo;  /* address of the first error [31:0] */
  uint32_t w3;           /* [7:0] err_addr_hi, [31:16] desc_index */
  uint32_t poison_count; /* poisoned 64-bit lanes written */
  uint32_t cycles;       /* core cycles from dispatch to record write */
  uint32_t nz_macs_lo;   /* non-zero weight slot issues x lanes [31:0] */
  uint32_t nz_macs_hi;   /* [63:32] */
} ri_cpl_t;

#define RI_CPL_TAG(w0)         RI_FIELD(w0, 0, 0xFFFFu)
#define RI_CPL_STATUS(w0)      RI_FIELD(w0, 16, 0xFFu)
#define RI_CPL_ERR_CLASS(w0)   RI_FIELD(w0, 24, 0xFFu)
#define RI_CPL_ERR_ADDR_HI(w3) RI_FIELD(w3, 0, 0xFFu)
#define RI_CPL_DESC_INDEX(w3)  RI_FIELD(w3, 16, 0xFFFFu)

/* Layout checks: a negative array size stops the build. */
typedef char ri_dma_desc_size_check[(sizeof(ri_dma_desc_t) == RI_DESC_BYTES) ? 1 : -1];
typedef char ri_cmp_desc_size_check[(sizeof(ri_cmp_desc_t) == RI_DESC_BYTES) ? 1 : -1];
typedef char ri_desc_size_check[(sizeof(ri_desc_t) == RI_DESC_BYTES) ? 1 : -1];
typedef char ri_cpl_size_check[(sizeof(ri_cpl_t) == RI_CPL_BYTES) ? 1 : -1];
typedef char ri_fifo_id_check[(RI_FIFO_IDS <= RI_INJ_FIFO_ID_MASK + 1u) ? 1 : -1];

#endif /* RI_NPU_REGS_H */
