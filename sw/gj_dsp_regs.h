/* Gwangju-DSP APB registers */

#ifndef GJ_DSP_REGS_H
#define GJ_DSP_REGS_H

/* Global registers */
#define GJ_ID                0x0000u
#define GJ_SEM_FLAGS         0x0004u
#define GJ_PERF_CTRL         0x0010u
#define GJ_PERF_CTRL_CLEAR   0x00000001u
#define GJ_CYCLE_LO          0x0014u
#define GJ_CYCLE_HI          0x0018u
#define GJ_DMA_BEATS         0x001cu
#define GJ_ISSUE_STALL       0x0020u
#define GJ_REPLAYS           0x0024u
#define GJ_WAIT_SHORT        0x0028u
#define GJ_WAIT_MID          0x002cu
#define GJ_WAIT_LONG         0x0030u
#define GJ_WAIT_MAX          0x0034u
#define GJ_BANK_CONFLICTS    0x0038u

/* Semaphores: a read takes the flag and returns its old value, a write sets it */
#define GJ_SEM_BASE          0x0100u
#define GJ_SEM_STRIDE        0x0004u
#define GJ_SEM_COUNT         16u
#define GJ_SEM(n)            (GJ_SEM_BASE + GJ_SEM_STRIDE * (n))

/* Thread blocks */
#define GJ_THREAD_BASE       0x1000u
#define GJ_THREAD_STRIDE     0x0400u
#define GJ_THREAD(t)         (GJ_THREAD_BASE + GJ_THREAD_STRIDE * (t))

#define GJ_START_PC          0x000u
#define GJ_RUN_CTRL          0x004u
#define GJ_STATUS            0x008u
#define GJ_FAULT_PC          0x00cu
#define GJ_PC                0x010u  /* written only while halted */
#define GJ_IRQ_ENABLE        0x014u
#define GJ_IRQ_PENDING       0x018u
#define GJ_VECTOR_BASE       0x01cu
#define GJ_EVENT_CAUSE       0x020u
#define GJ_EVENT_ENABLE      0x024u
#define GJ_SYS_CAUSE         0x028u
#define GJ_SYS_ENABLE        0x02cu
#define GJ_ISSUE_SHARE       0x030u  /* bits 7:0 */
#define GJ_WAIT_BOUND        0x034u  /* bits 7:0 */
#define GJ_PERF_BUNDLES      0x040u
#define GJ_PERF_OPS          0x044u
#define GJ_PERF_SB_STALL     0x048u
#define GJ_PERF_CREDIT_STALL 0x04cu
#define GJ_DBG_ADDR          0x060u
#define GJ_DBG_DATA          0x064u
#define GJ_DBG_CTRL          0x068u

#define GJ_REGION_BASE       0x080u
#define GJ_REGION_STRIDE     0x010u
#define GJ_REGION_COUNT      8u
#define GJ_REGION_START(r)   (GJ_REGION_BASE + GJ_REGION_STRIDE * (r))
#define GJ_REGION_LIMIT(r)   (GJ_REGION_BASE + GJ_REGION_STRIDE * (r) + 0x4u)
#define GJ_REGION_CTRL(r)    (GJ_REGION_BASE + GJ_REGION_STRIDE * (r) + 0x8u)

/* Regions cover whole lines: the low bits of a base read as zero, those of a limit as one */
#define GJ_REGION_LINE_LARGE 64u
#define GJ_REGION_LINE_SMALL 32u

#define GJ_BREAK_BASE        0x100u
#define GJ_BREAK_STRIDE      0x008u
#define GJ_BREAK_COUNT       4u
#define GJ_BREAK_PC(b)       (GJ_BREAK_BASE + GJ_BREAK_STRIDE * (b))
#define GJ_BREAK_CTRL(b)     (GJ_BREAK_BASE + GJ_BREAK_STRIDE * (b) + 0x4u)

/* DMA window, forwarded to the DMA channel registers */
#define GJ_DMA_BASE          0x8000u
#define GJ_DMA_SIZE          0x1000u

/* DMA channel registers, offsets in the DMA window */
#define GJ_DMA_CHAN_STRIDE      0x20u
#define GJ_DMA_CTRL(c)          (GJ_DMA_CHAN_STRIDE * (c) + 0x00u)
#define GJ_DMA_STATUS(c)        (GJ_DMA_CHAN_STRIDE * (c) + 0x04u)
#define GJ_DMA_SYS_ADDR_LO(c)   (GJ_DMA_CHAN_STRIDE * (c) + 0x08u)
#define GJ_DMA_SYS_ADDR_HI(c)   (GJ_DMA_CHAN_STRIDE * (c) + 0x0cu)
#define GJ_DMA_LOCAL_ADDR(c)    (GJ_DMA_CHAN_STRIDE * (c) + 0x10u)
#define GJ_DMA_SIZE_REG(c)      (GJ_DMA_CHAN_STRIDE * (c) + 0x14u)
#define GJ_DMA_SYS_STRIDE(c)    (GJ_DMA_CHAN_STRIDE * (c) + 0x18u)
#define GJ_DMA_LOCAL_STRIDE(c)  (GJ_DMA_CHAN_STRIDE * (c) + 0x1cu)

/* DMA error registers, read-only, reached only through APB */
#define GJ_DMA_ERR_BASE         0x100u
#define GJ_DMA_ERR_STRIDE       0x10u
#define GJ_DMA_ERR_CAUSE(c)     (GJ_DMA_ERR_BASE + GJ_DMA_ERR_STRIDE * (c) + 0x0u)
#define GJ_DMA_ERR_ADDR_LO(c)   (GJ_DMA_ERR_BASE + GJ_DMA_ERR_STRIDE * (c) + 0x4u)
#define GJ_DMA_ERR_ADDR_HI(c)   (GJ_DMA_ERR_BASE + GJ_DMA_ERR_STRIDE * (c) + 0x8u)

/* DMA control register number of channel c, word i, for MTCR */
#define GJ_CR_DMA(c, i)         (0x40u + 8u * (c) + (i))

/* DMA CTRL fields */
#define GJ_DMA_CTRL_START       0x00000001u
#define GJ_DMA_CTRL_ABORT       0x00000002u
#define GJ_DMA_CTRL_OUTBOUND    0x00000004u
#define GJ_DMA_CTRL_EVT_EN      0x00000008u
#define GJ_DMA_CTRL_THREAD_SHIFT 4u
#define GJ_DMA_CTRL_THREAD_MASK 0x00000030u
#define GJ_DMA_CTRL_LEN_SHIFT   8u
#define GJ_DMA_CTRL_LEN_MASK    0x0000ff00u

/* DMA STATUS bits */
#define GJ_DMA_STATUS_BUSY      0x00000001u
#define GJ_DMA_STATUS_DONE      0x00000002u
#define GJ_DMA_STATUS_ERROR     0x00000004u
#define GJ_DMA_STATUS_CFG_ERROR 0x00000008u
#define GJ_DMA_STATUS_ABORTED   0x00000010u

/* DMA ERR_CAUSE values */
#define GJ_DMA_ERR_NONE         0u
#define GJ_DMA_ERR_R_SLVERR     1u
#define GJ_DMA_ERR_R_DECERR     2u
#define GJ_DMA_ERR_B_SLVERR     3u
#define GJ_DMA_ERR_B_DECERR     4u
#define GJ_DMA_ERR_PROT_READ    5u
#define GJ_DMA_ERR_PROT_WRITE   6u
#define GJ_DMA_ERR_CAUSE_MASK   0x00000007u

/* RUN_CTRL bits. Only the highest-priority bit of a write acts, in the
   order soft reset, halt, step, resume, start, and the others are ignored. */
#define GJ_RUN_START         0x00000001u
#define GJ_RUN_HALT          0x00000002u
#define GJ_RUN_RESUME        0x00000004u
#define GJ_RUN_STEP          0x00000008u
#define GJ_RUN_SOFT_RESET    0x00000010u

/* STATUS fields */
#define GJ_STATUS_STATE_MASK    0x00000003u
#define GJ_STATUS_STATE_SHIFT   0u
#define GJ_STATUS_IE            0x00000008u
#define GJ_STATUS_FAULT_MASK    0x00000070u
#define GJ_STATUS_FAULT_SHIFT   4u
#define GJ_STATUS_REASON_MASK   0x00000700u
#define GJ_STATUS_REASON_SHIFT  8u

#define GJ_STATE_HALTED      0u
#define GJ_STATE_RUNNING     1u
#define GJ_STATE_STOPPING    2u
#define GJ_STATE_SLEEPING    3u

#define GJ_REASON_RESET      0u
#define GJ_REASON_HOST       1u
#define GJ_REASON_FAULT      2u
#define GJ_REASON_BREAK      3u
#define GJ_REASON_STEP       4u
#define GJ_REASON_HALT_OP    5u
#define GJ_REASON_SOFT_RESET 6u

#define GJ_FAULT_NONE        0u
#define GJ_FAULT_ILLEGAL     1u
#define GJ_FAULT_FETCH       2u
#define GJ_FAULT_EXEC        3u
#define GJ_FAULT_DATA        4u
#define GJ_FAULT_MISALIGN    5u

/* SYS_CAUSE and SYS_ENABLE bits */
#define GJ_SYS_HALTED        0x00000001u
#define GJ_SYS_DMA_SHIFT     8u

/* DBG_ADDR fields: register index in bits 4:0, class in bits 10:8, word in bits 21:16 */
#define GJ_DBG_INDEX_MASK    0x0000001fu
#define GJ_DBG_CLASS_SHIFT   8u
#define GJ_DBG_CLASS_MASK    0x00000700u
#define GJ_DBG_WORD_SHIFT    16u
#define GJ_DBG_WORD_MASK     0x003f0000u
#define GJ_DBG_CLASS_SCALAR  0u
#define GJ_DBG_CLASS_PRED    1u
#define GJ_DBG_CLASS_ADDR    2u
#define GJ_DBG_CLASS_MOD     3u
#define GJ_DBG_CLASS_VECTOR  4u
#define GJ_DBG_CLASS_ACC     5u
#define GJ_DBG_CLASS_CTRL    6u
#define GJ_DBG_ADDRESS(c, i) (((c) << GJ_DBG_CLASS_SHIFT) | ((i) & GJ_DBG_INDEX_MASK))
#define GJ_DBG_ADDRESS_WORD(c, i, w) \
  (GJ_DBG_ADDRESS(c, i) | (((w) << GJ_DBG_WORD_SHIFT) & GJ_DBG_WORD_MASK))

/* Register counts per thread; a vector register has vector bits / 32 words */
#define GJ_DBG_SCALAR_COUNT  32u
#define GJ_DBG_PRED_COUNT    8u
#define GJ_DBG_ADDR_COUNT    8u
#define GJ_DBG_VECTOR_COUNT  16u
#define GJ_DBG_ACC_COUNT     8u
#define GJ_DBG_ACC_LANE_BITS 40u

/* Accumulator words: lane l bits 31:0 at word 2l, bits 39:32 at word 2l + 1 */
#define GJ_DBG_ACC_LOW(l)    (2u * (l))
#define GJ_DBG_ACC_HIGH(l)   (2u * (l) + 1u)

/* Control register numbers, the INDEX of the control class */
#define GJ_CR_STATUS         0x00u
#define GJ_CR_EPC            0x01u
#define GJ_CR_CAUSE          0x02u
#define GJ_CR_IMASK          0x03u
#define GJ_CR_THREADID       0x04u
#define GJ_CR_CYCLE          0x05u
#define GJ_CR_LOOP_BASE      0x08u
#define GJ_CR_LOOP_LEVELS    3u
#define GJ_CR_LS(l)          (GJ_CR_LOOP_BASE + 3u * (l))
#define GJ_CR_LE(l)          (GJ_CR_LOOP_BASE + 3u * (l) + 1u)
#define GJ_CR_LC(l)          (GJ_CR_LOOP_BASE + 3u * (l) + 2u)
#define GJ_CR_GOLDX1         0x14u
#define GJ_CR_GOLDX2         0x15u
#define GJ_CR_STATUS_SAT     0x00000001u
#define GJ_CR_STATUS_IE      0x00000002u

/* Cycles a thread must have been halted before a debug access runs */
#define GJ_DBG_HALT_CYCLES   4u

/* DBG_CTRL bits: write READ or WRITE to start, read DONE and BUSY */
#define GJ_DBG_READ          0x00000001u
#define GJ_DBG_WRITE         0x00000002u
#define GJ_DBG_DONE          0x00000004u
#define GJ_DBG_BUSY          0x00000008u

/* REGION_CTRL bits */
#define GJ_REGION_ENABLE     0x00000001u
#define GJ_REGION_READ       0x00000002u
#define GJ_REGION_WRITE      0x00000004u
#define GJ_REGION_EXEC       0x00000008u

/* Interrupt vectors are one 32-byte fetch packet apart */
#define GJ_VECTOR_STRIDE     0x20u

#endif
