#ifndef MZ_REGS_H
#define MZ_REGS_H

#include <stdint.h>

/* Register block base on the host port */
#define MZ_REG_BASE 0x00200000u

/* Host and core-local register offsets */
#define MZ_CORE_CTRL    0x000u
#define MZ_CORE_STATUS  0x004u
#define MZ_BOOT_PC      0x008u
#define MZ_OVL_CH       0x00Cu
#define MZ_CMD          0x010u
#define MZ_ARG0         0x014u
#define MZ_ARG1         0x018u
#define MZ_ARG2         0x01Cu
#define MZ_CMD_STATUS   0x020u
#define MZ_REGION_STATE 0x024u
#define MZ_ITCM_WAYS    0x028u
#define MZ_ID           0x030u
#define MZ_CONFIG       0x034u
#define MZ_A2D_SET      0x040u
#define MZ_A2D_PENDING  0x044u
#define MZ_D2A_SET      0x048u
#define MZ_D2A_PENDING  0x04Cu
#define MZ_D2A_IRQ_EN   0x050u
#define MZ_A2D_MSG(n)   (0x080u + 4u * (uint32_t)(n))
#define MZ_D2A_MSG(n)   (0x0C0u + 4u * (uint32_t)(n))
#define MZ_NUM_DOORBELLS 16u
#define MZ_DMA_VIEW_STATUS(n) (0x200u + 8u * (uint32_t)(n)) /* host side only */
#define MZ_DMA_VIEW_BYTES(n)  (0x204u + 8u * (uint32_t)(n)) /* host side only */

/* Unit blocks in the same window */
#define MZ_IRQ_BLOCK   0x1000u
#define MZ_MPU_BLOCK   0x2000u
#define MZ_CACHE_BLOCK 0x3000u
#define MZ_DMA_BLOCK   0x4000u

/* CORE_CTRL */
#define MZ_CORE_CTRL_RUN   (1u << 0)
#define MZ_CORE_CTRL_RESET (1u << 1)

/* CORE_STATUS */
#define MZ_CORE_STATUS_RUNNING   (1u << 0)
#define MZ_CORE_STATUS_RESETTING (1u << 1)
#define MZ_CORE_STATUS_WFI       (1u << 2)
#define MZ_CORE_STATUS_HALTED    (1u << 3) /* debugger halt only */

/* BOOT_PC, OVL_CH, CMD */
#define MZ_BOOT_PC_MASK 0xFFFFFFFCu
#define MZ_OVL_CH_MASK  0x7u
#define MZ_CMD_MASK     0xFFu

/* CMD_STATUS */
#define MZ_CMD_STATUS_BUSY      (1u << 0)
#define MZ_CMD_STATUS_DONE      (1u << 1)
#define MZ_CMD_STATUS_REFUSED   (1u << 2)
#define MZ_CMD_STATUS_ERR_SHIFT 8u
#define MZ_CMD_STATUS_ERR_MASK  (0xFFu << MZ_CMD_STATUS_ERR_SHIFT)
#define MZ_CMD_STATUS_ERR(s)    (((s) & MZ_CMD_STATUS_ERR_MASK) >> MZ_CMD_STATUS_ERR_SHIFT)

/* REGION_STATE, two bits per region */
#define MZ_NUM_REGIONS        5u
#define MZ_REGION_SHIFT(r)    (2u * (uint32_t)(r))
#define MZ_REGION_GET(v, r)   (((v) >> MZ_REGION_SHIFT(r)) & 0x3u)
#define MZ_REGION_LOADING     0u
#define MZ_REGION_SEALED      1u
#define MZ_REGION_LIVE        2u

/* ITCM_WAYS */
#define MZ_ITCM_WAYS_MASK 0x3u

/* ID and CONFIG */
#define MZ_ID_PART(v)         (((v) >> 16) & 0xFFFFu)
#define MZ_ID_MAJOR(v)        (((v) >> 8) & 0xFFu)
#define MZ_ID_MINOR(v)        ((v) & 0xFFu)
#define MZ_ID_PART_MZ         0x4D5Au
#define MZ_CONFIG_ITCM_KB(v)  (1u << ((v) & 0xFu))
#define MZ_CONFIG_DTCM_KB(v)  (1u << (((v) >> 4) & 0xFu))
#define MZ_CONFIG_IWAYS(v)    (((v) >> 8) & 0xFu)
#define MZ_CONFIG_DCACHE_KB(v) (1u << (((v) >> 12) & 0xFu))
#define MZ_CONFIG_DMA_CH(v)   (((v) >> 16) & 0xFu)

/* Command codes */
#define MZ_CMD_OVL_LOAD   1u
#define MZ_CMD_OVL_COMMIT 2u
#define MZ_CMD_REPART     3u
#define MZ_CMD_MPU_COMMIT 4u
#define MZ_CMD_DMA_ABORT  5u

/* Command error codes */
#define MZ_ERR_OK             0u
#define MZ_ERR_BAD_COMMAND    1u
#define MZ_ERR_BAD_ARG        2u
#define MZ_ERR_REGION_STATE   3u
#define MZ_ERR_BUSY           4u
#define MZ_ERR_REGION_IN_USE  5u
#define MZ_ERR_TRANSFER       6u
#define MZ_ERR_ABORTED        7u
#define MZ_ERR_NOT_BUILT      8u

/* Interrupt block, core side only */
#define MZ_IRQ_PENDING0 0x1000u
#define MZ_IRQ_PENDING1 0x1004u
#define MZ_IRQ_SET0     0x1008u
#define MZ_IRQ_ENABLE0  0x1010u
#define MZ_IRQ_ENABLE1  0x1014u
#define MZ_IRQ_PRIO(n)  (0x1020u + 4u * (uint32_t)(n))
#define MZ_IRQ_ACTIVE   0x1040u
#define MZ_IRQ_PRIO_SHIFT(s)  (4u * ((uint32_t)(s) & 7u))
#define MZ_IRQ_PRIO_MASK      0x7u
#define MZ_IRQ_EDGE_MASK      0xFFFF0000u /* edge sources 16 to 31 in IRQ_PENDING0 */
#define MZ_IRQ_LEVEL_NONE     8u
#define MZ_IRQ_VECTOR(vbase, s) ((vbase) + 16u * (uint32_t)(s))

/* Interrupt sources */
#define MZ_IRQ_SRC_DOORBELL(n) ((uint32_t)(n))
#define MZ_IRQ_SRC_DMA(c)      (16u + (uint32_t)(c))
#define MZ_IRQ_SRC_DEBUG       24u
#define MZ_IRQ_SRC_PERF        25u
#define MZ_IRQ_SRC_DCACHE_BUS  26u
#define MZ_IRQ_SRC_CMD         27u
#define MZ_IRQ_SRC_IRQ_I(n)    (32u + (uint32_t)(n))

/* MPU block, offsets from MZ_REG_BASE */
#define MZ_MPU_STATUS        (MZ_MPU_BLOCK + 0x000u)
#define MZ_MPU_STATUS_ACTIVE (1u << 0)
#define MZ_MPU_SETS          2u
#define MZ_MPU_REGIONS       16u
#define MZ_MPU_REGION(s, r)  (MZ_MPU_BLOCK + 0x100u + 0x100u * (uint32_t)(s) + 16u * (uint32_t)(r))
#define MZ_MPU_BASE(s, r)    (MZ_MPU_REGION(s, r) + 0x0u)
#define MZ_MPU_LIMIT(s, r)   (MZ_MPU_REGION(s, r) + 0x4u)
#define MZ_MPU_PERM(s, r)    (MZ_MPU_REGION(s, r) + 0x8u)
#define MZ_MPU_GRAIN_MASK    0xFFFFFFE0u
#define MZ_MPU_PERM_SR       (1u << 0)
#define MZ_MPU_PERM_SW       (1u << 1)
#define MZ_MPU_PERM_SX       (1u << 2)
#define MZ_MPU_PERM_UR       (1u << 4)
#define MZ_MPU_PERM_UW       (1u << 5)
#define MZ_MPU_PERM_UX       (1u << 6)
#define MZ_MPU_PERM_EN       (1u << 8)
#define MZ_MPU_PERM_MASK     0x177u

/* Debug APB port */
#define MZ_DBG_DCTRL       0x000u
#define MZ_DBG_DSTATUS     0x004u
#define MZ_DBG_DPC         0x008u
#define MZ_DBG_REGSEL      0x010u
#define MZ_DBG_REGDATA     0x014u
#define MZ_DBG_BP_ADDR(b)  (0x020u + 4u * (uint32_t)(b))
#define MZ_DBG_WP_ADDR(w)  (0x040u + 16u * (uint32_t)(w))
#define MZ_DBG_WP_MASK(w)  (0x044u + 16u * (uint32_t)(w))
#define MZ_DBG_WP_CTRL(w)  (0x048u + 16u * (uint32_t)(w))
#define MZ_DBG_MEM_ADDR    0x080u
#define MZ_DBG_MEM_DATA    0x084u
#define MZ_DBG_PERF_CTRL   0x0C0u
#define MZ_DBG_PERF_OVF    0x0C4u
#define MZ_DBG_PERF_IRQ_EN 0x0C8u
#define MZ_DBG_PERF_CNT(c) (0x100u + 4u * (uint32_t)(c))
#define MZ_DBG_NUM_BP      4u
#define MZ_DBG_NUM_WP      2u
#define MZ_DBG_NUM_PERF    9u

/* DCTRL */
#define MZ_DBG_DCTRL_HALT    (1u << 0)
#define MZ_DBG_DCTRL_RESUME  (1u << 1)
#define MZ_DBG_DCTRL_STEP    (1u << 2)
#define MZ_DBG_DCTRL_BKPT_EN (1u << 8)

/* DSTATUS */
#define MZ_DBG_DSTATUS_HALTED      (1u << 0)
#define MZ_DBG_DSTATUS_RUNNING     (1u << 1)
#define MZ_DBG_DSTATUS_MEM_ERR     (1u << 2)
#define MZ_DBG_DSTATUS_CAUSE(s)    (((s) >> 4) & 0x7u)
#define MZ_DBG_CAUSE_NONE       0u
#define MZ_DBG_CAUSE_HALT       1u
#define MZ_DBG_CAUSE_STEP       2u
#define MZ_DBG_CAUSE_BREAKPOINT 3u
#define MZ_DBG_CAUSE_WATCHPOINT 4u
#define MZ_DBG_CAUSE_BKPT       5u

/* REGSEL */
#define MZ_DBG_REG_R(n)  ((uint32_t)(n))
#define MZ_DBG_REG_I(k)  (32u + (uint32_t)(k))
#define MZ_DBG_REG_CR(c) (64u + (uint32_t)(c))

/* BP_ADDR and WP_CTRL */
#define MZ_DBG_BP_EN    (1u << 0)
#define MZ_DBG_WP_READ  (1u << 0)
#define MZ_DBG_WP_WRITE (1u << 1)

/* PERF_CTRL and counters */
#define MZ_DBG_PERF_EN       (1u << 0)
#define MZ_DBG_PERF_CLEAR    (1u << 1)
#define MZ_PERF_CYCLES       0u
#define MZ_PERF_BUNDLES      1u
#define MZ_PERF_STALL_OPERAND 2u
#define MZ_PERF_STALL_LSU    3u
#define MZ_PERF_STALL_FETCH  4u
#define MZ_PERF_ICACHE_MISS  5u /* demand misses only */
#define MZ_PERF_DCACHE_MISS  6u /* demand misses only */
#define MZ_PERF_TRAPS        7u
#define MZ_PERF_ICACHE_PREFETCH 8u

/* Address map */
#define MZ_ITCM_BASE        0x00000000u
#define MZ_ITCM_REGION_SIZE 0x00008000u
#define MZ_REGION4_BASE     0x00020000u
#define MZ_WAY_SIZE         0x00002000u
#define MZ_DTCM_BASE        0x00100000u
#define MZ_DTCM_SIZE        0x00020000u
#define MZ_DRAM_BASE        0x80000000u

/* DMA channel registers, core side, channel n at MZ_DMA_BLOCK + MZ_DMA_CH(n). The host
   reads STATUS and BYTES at MZ_DMA_VIEW_STATUS(n) and MZ_DMA_VIEW_BYTES(n). */
#define MZ_DMA_CHANNELS   8u
#define MZ_DMA_CH(n)      (0x20u * (uint32_t)(n))
#define MZ_DMA_CTRL       0x00u
#define MZ_DMA_STATUS     0x04u
#define MZ_DMA_DESC       0x08u
#define MZ_DMA_BYTES      0x0Cu
#define MZ_DMA_COUNT      0x10u
#define MZ_DMA_IRQ_FIRST  16u /* interrupt source of channel 0 */

/* DMA CTRL */
#define MZ_DMA_CTRL_START (1u << 0)
#define MZ_DMA_CTRL_ABORT (1u << 1)

/* DMA STATUS */
#define MZ_DMA_STATUS_BUSY      (1u << 0)
#define MZ_DMA_STATUS_DONE      (1u << 1)
#define MZ_DMA_STATUS_ERROR     (1u << 2)
#define MZ_DMA_STATUS_ABORTED   (1u << 3)
#define MZ_DMA_STATUS_FRAME     (1u << 4)
#define MZ_DMA_STATUS_ERR_SHIFT 8u
#define MZ_DMA_STATUS_ERR(s)    (((s) >> MZ_DMA_STATUS_ERR_SHIFT) & 0x7u)
#define MZ_DMA_ERR_DESCRIPTOR   1u
#define MZ_DMA_ERR_READ         2u
#define MZ_DMA_ERR_WRITE        3u
#define MZ_DMA_ERR_TCM          4u

/* DMA descriptor, 32 bytes at a 32-byte aligned DTCM address */
#define MZ_DMA_DESC_BYTES  32u
#define MZ_DMA_D_SRC       0x00u
#define MZ_DMA_D_DST       0x04u
#define MZ_DMA_D_SIZE      0x08u /* ROW_BYTES 15:0, ROWS 31:16 */
#define MZ_DMA_D_STRIDE    0x0Cu /* SRC_STRIDE 15:0, DST_STRIDE 31:16, signed */
#define MZ_DMA_D_NEXT      0x10u
#define MZ_DMA_D_CTRL      0x14u
#define MZ_DMA_D_CTRL_IRQ  (1u << 0)
#define MZ_DMA_D_CTRL_LAST (1u << 1)
#define MZ_DMA_D_CTRL_WAIT (1u << 2)

#endif
