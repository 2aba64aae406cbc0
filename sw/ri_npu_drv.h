/*
 * ri_npu_drv.h - small Rialto-NPU driver over caller-supplied register accessors.
 *
 * The caller provides 32-bit register read and write functions (APB window offsets), the
 * bus addresses of the descriptor and completion rings, and CPU pointers to the same
 * ring memory. The driver sets up the rings, sets the FP8 fields of compute descriptors,
 * copies descriptors into ring slots, rings the doorbell (RING_PROD), polls RING_CONS with
 * a bounded count and reads completion records. Ring memory is written and read byte by byte in little-endian order, so the
 * driver works on hosts of either byte order. Cache maintenance and memory barriers for
 * the ring memory are the caller's (the write function should order earlier ring stores
 * before the doorbell write on hosts that need it).
 */
#ifndef RI_NPU_DRV_H
#define RI_NPU_DRV_H

#include <stdint.h>

#include "ri_npu_regs.h"

/* Return codes. */
#define RI_OK          0
#define RI_E_ARG       (-1) /* bad argument (alignment, ring size) */
#define RI_E_ID        (-2) /* identification register mismatch */
#define RI_E_FULL      (-3) /* descriptor ring full */
#define RI_E_TIMEOUT   (-4) /* completion not seen within the poll budget */
#define RI_E_FATAL     (-5) /* the block reports a fatal error; reset needed */

typedef uint32_t (*ri_reg_read_fn)(void *ctx, uint32_t offset);
typedef void (*ri_reg_write_fn)(void *ctx, uint32_t offset, uint32_t value);

/* Set-up parameters. */
typedef struct {
  ri_reg_read_fn    reg_read;      /* 32-bit register read */
  ri_reg_write_fn   reg_write;     /* 32-bit register write */
  void             *ctx;           /* passed to both accessors */
  uint64_t          ring_bus_addr; /* descriptor ring, bus address, 64-byte aligned */
  uint64_t          cpl_bus_addr;  /* completion ring, bus address, 32-byte aligned */
  volatile uint8_t *ring_cpu;      /* CPU view of the descriptor ring (64 << log2 bytes) */
  volatile uint8_t *cpl_cpu;       /* CPU view of the completion ring (32 << log2 bytes) */
  uint32_t          ring_log2;     /* ring entries = 2^ring_log2, 1..15 */
  uint32_t          irq_enable;    /* RI_IRQ_* bits to enable */
  int               stop_on_error; /* stop the queue after an aborted command */
} ri_npu_cfg_t;

/* Driver state. */
typedef struct {
  ri_reg_read_fn    reg_read;
  ri_reg_write_fn   reg_write;
  void             *ctx;
  volatile uint8_t *ring_cpu;
  volatile uint8_t *cpl_cpu;
  uint32_t          ring_log2;
  uint16_t          prod;          /* next producer index */
} ri_npu_t;

/* Checks the block, programs both rings and enables it. Returns RI_OK or RI_E_*. */
int ri_npu_init(ri_npu_t *dev, const ri_npu_cfg_t *cfg);

/* Copies one descriptor into the next ring slot and advances RING_PROD. On success
 * *index (if not NULL) receives the descriptor's ring index. RI_E_FULL if 2^ring_log2
 * descriptors are outstanding. */
int ri_npu_submit(ri_npu_t *dev, const ri_desc_t *desc, uint16_t *index);

/* Polls RING_CONS at most max_polls times until descriptor index has completed.
 * RI_OK, RI_E_TIMEOUT, or RI_E_FATAL when STATUS.FATAL is set. */
int ri_npu_wait(const ri_npu_t *dev, uint16_t index, uint32_t max_polls);

/* Reads the completion record of descriptor index from the completion ring. */
int ri_npu_read_cpl(const ri_npu_t *dev, uint16_t index, ri_cpl_t *cpl);

/* FP8 layer set-up of a compute descriptor (data-formats chapter, FP8 layers). Formats
 * are RI_FP8_E4M3 or RI_FP8_E5M2. */
typedef struct {
  int      fp8;      /* FP8 activations and weights, one byte per value */
  uint32_t act_fmt;  /* with fp8: activation format */
  uint32_t wt_fmt;   /* with fp8: weight format (any pair with act_fmt) */
  int      out_fp8;  /* FP8 output, one byte per element */
  uint32_t out_fmt;  /* with out_fp8: output format */
  int      e5m2_inf; /* with out_fp8 and an E5M2 output: overflow to infinity, else the
                      * largest finite value */
} ri_fp8_layer_t;

/* Writes the FP8 fields of word 0 of a compute descriptor (any earlier FP8 fields are
 * cleared). RI_E_ARG, leaving the descriptor unchanged, for a descriptor that is not a
 * compute command, a format other than RI_FP8_*, a format or e5m2_inf without its
 * enabling field (the block's reserved-bit check), FP8 operands with BF16 operands or
 * INT4 weights in word 1, or an FP8 output with a BF16 out_fmt (checks 0x78..0x7A). */
int ri_npu_set_fp8(ri_cmp_desc_t *desc, const ri_fp8_layer_t *fp8);

/* First-error capture (ERR_FIRST0..3). Decode first0 with RI_EF0_* (VALID, MULTI, LOST,
 * class, source). */
typedef struct {
  uint32_t first0; /* ERR_FIRST0 */
  uint32_t first2; /* ERR_FIRST2: address [39:32], tag */
  uint64_t addr;   /* 40-bit address of the first error */
  uint32_t info;   /* ERR_FIRST3: class-specific detail */
} ri_first_err_t;

/* Reads the first-error capture; clears it (and LOST) when clear is non-zero. */
int ri_npu_read_first_err(const ri_npu_t *dev, ri_first_err_t *err, int clear);

/* Arms INJ_FIFO: flips the parity of the next write (every write when every is non-zero)
 * into internal storage fifo_id (RI_FIFO_*, below RI_FIFO_IDS, else RI_E_ARG), on its
 * control field when ctrl_field is non-zero, else on its data field. Disarms any armed
 * injection first. */
int ri_npu_inject_fifo(const ri_npu_t *dev, uint32_t fifo_id, int ctrl_field, int every);

/* Barrier-wait counters of band-streaming commands (PERF_BAR_*): core cycles in which
 * each stage waited. 32-bit, wrapping, cleared only by the core reset: read them before
 * and after a command and subtract (modulo 2^32). */
typedef struct {
  uint32_t load;  /* PERF_BAR_LOAD: a band load waited for an empty input buffer */
  uint32_t in;    /* PERF_BAR_IN: compute waited for a full input buffer */
  uint32_t out;   /* PERF_BAR_OUT: compute waited for an empty output buffer */
  uint32_t store; /* PERF_BAR_STORE: a band store waited for a full output buffer */
} ri_bar_waits_t;

/* Reads the four barrier-wait counters. The reads are four register accesses, not one
 * snapshot: counters may advance between them while a command runs. */
int ri_npu_read_bar_waits(const ri_npu_t *dev, ri_bar_waits_t *waits);

#endif /* RI_NPU_DRV_H */
