#ifndef SPW_L1D_REGS_H
#define SPW_L1D_REGS_H

#include <stdint.h>

/* register offsets */
#define SPW_REG_ID 0x00u
#define SPW_REG_CARVE 0x04u
#define SPW_REG_STATUS 0x08u
#define SPW_REG_SPAD_BASE 0x0Cu
#define SPW_REG_ERR_STATUS 0x10u
#define SPW_REG_ERR_ADDR_LO 0x14u
#define SPW_REG_ERR_ADDR_HI 0x18u
#define SPW_REG_IRQ_ENABLE 0x1Cu

/* ID */
#define SPW_ID_TRAINING_SHIFT 0u
#define SPW_ID_TRAINING_MASK 0x00000001u
#define SPW_ID_VERSION_SHIFT 8u
#define SPW_ID_VERSION_MASK 0x0000FF00u
#define SPW_ID_MAGIC_SHIFT 16u
#define SPW_ID_MAGIC_MASK 0xFFFF0000u
#define SPW_ID_MAGIC 0x5357u
#define SPW_ID_VERSION 1u

/* CARVE */
#define SPW_CARVE_WAYS_SHIFT 0u
#define SPW_CARVE_WAYS_MASK 0x00000007u
#define SPW_CARVE_WAYS_MAX 6u

/* STATUS */
#define SPW_STATUS_BUSY_SHIFT 0u
#define SPW_STATUS_BUSY_MASK 0x00000001u
#define SPW_STATUS_CARVE_DONE_SHIFT 1u
#define SPW_STATUS_CARVE_DONE_MASK 0x00000002u
#define SPW_STATUS_WAYS_SHIFT 4u
#define SPW_STATUS_WAYS_MASK 0x00000070u
#define SPW_STATUS_EPOCH_SHIFT 8u
#define SPW_STATUS_EPOCH_MASK 0x00000700u
#define SPW_STATUS_FLOOR_SHIFT 12u
#define SPW_STATUS_FLOOR_MASK 0x00007000u
#define SPW_STATUS_SWEEP_SHIFT 15u
#define SPW_STATUS_SWEEP_MASK 0x00008000u
#define SPW_STATUS_FIFO_COUNT_SHIFT 16u
#define SPW_STATUS_FIFO_COUNT_MASK 0x007F0000u

/* SPAD_BASE holds address bits [39:18] of the window */
#define SPW_SPAD_BASE_SHIFT 0u
#define SPW_SPAD_BASE_MASK 0x003FFFFFu
#define SPW_SPAD_BASE_ADDR_SHIFT 18u

/* ERR_STATUS, and IRQ_ENABLE bits 7:0 */
#define SPW_ERR_MISALIGNED 0x00000001u
#define SPW_ERR_SPAD_RANGE 0x00000002u
#define SPW_ERR_NO_WAYS 0x00000004u
#define SPW_ERR_BAD_ATOMIC 0x00000008u
#define SPW_ERR_L2_READ 0x00000010u
#define SPW_ERR_L2_WRITE 0x00000020u
#define SPW_ERR_L2_ATOMIC 0x00000040u
#define SPW_ERR_L2_FENCE 0x00000080u
#define SPW_ERR_ALL_MASK 0x000000FFu

/* ERR_ADDR_HI */
#define SPW_ERR_ADDR_HI_MASK 0x000000FFu

/* IRQ_ENABLE */
#define SPW_IRQ_ENABLE_ERR_MASK 0x000000FFu
#define SPW_IRQ_ENABLE_CARVE_DONE 0x00000100u

static inline uint32_t spw_field_get(uint32_t value, uint32_t mask, uint32_t shift)
{
    return (value & mask) >> shift;
}

static inline uint32_t spw_field_put(uint32_t field, uint32_t mask, uint32_t shift)
{
    return (field << shift) & mask;
}

static inline uint64_t spw_err_addr(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & SPW_ERR_ADDR_HI_MASK) << 32) | lo;
}

static inline uint64_t spw_spad_base_addr(uint32_t spad_base)
{
    return (uint64_t)(spad_base & SPW_SPAD_BASE_MASK) << SPW_SPAD_BASE_ADDR_SHIFT;
}

#endif
