/* Francolin-DSP L1 data memory controller registers */

#ifndef FDSP_L1D_REGS_H
#define FDSP_L1D_REGS_H

/* Windows */
#define FDSP_L1D_RAM_BASE 0x00010000u
#define FDSP_L1D_RAM_BYTES 0x8000u
#define FDSP_L1D_REG_BASE 0x00020000u
#define FDSP_L1D_REG_BYTES 0x1000u

/* Register offsets in the register window */
#define FDSP_L1D_SIZE 0x000u
#define FDSP_L1D_MPU_DEFAULT 0x004u
#define FDSP_L1D_MAINT_ADDR 0x008u
#define FDSP_L1D_MAINT_COUNT 0x00cu
#define FDSP_L1D_MAINT_CMD 0x010u
#define FDSP_L1D_FAULT_CLEAR 0x014u
#define FDSP_L1D_FAULT_ADDR 0x018u
#define FDSP_L1D_FAULT_INFO 0x01cu
#define FDSP_L1D_ATTR(n) (0x020u + 4u * (n))
#define FDSP_L1D_REGION_START(n) (0x040u + 8u * (n))
#define FDSP_L1D_REGION_END(n) (0x044u + 8u * (n))
#define FDSP_L1D_DEFINED_END 0x080u

/* Register address from an offset */
#define FDSP_L1D_REG(offset) (FDSP_L1D_REG_BASE + (offset))

/* SIZE */
#define FDSP_L1D_SIZE_MASK 0x7u
#define FDSP_L1D_SIZE_0K 0u
#define FDSP_L1D_SIZE_4K 1u
#define FDSP_L1D_SIZE_8K 2u
#define FDSP_L1D_SIZE_16K 3u
#define FDSP_L1D_SIZE_32K 4u

/* MPU_DEFAULT, REGION n START */
#define FDSP_L1D_REGION_ENABLE (1u << 0)
#define FDSP_L1D_PERM_READ (1u << 1)
#define FDSP_L1D_PERM_WRITE (1u << 2)
#define FDSP_L1D_REGION_PAGE_MASK 0xfffff000u
#define FDSP_L1D_REGION_PAGE_SHIFT 12u
#define FDSP_L1D_MPU_REGIONS 8u

/* MAINT_COUNT, in 32-bit words */
#define FDSP_L1D_MAINT_COUNT_MASK 0xffffu

/* MAINT_CMD */
#define FDSP_L1D_CMD_MASK 0x7u
#define FDSP_L1D_CMD_WRITEBACK (1u << 0)
#define FDSP_L1D_CMD_INVALIDATE (1u << 1)
#define FDSP_L1D_CMD_BLOCK (1u << 2)
#define FDSP_L1D_CMD_NONE 0u
#define FDSP_L1D_CMD_GLOBAL_WB 1u
#define FDSP_L1D_CMD_GLOBAL_INV 2u
#define FDSP_L1D_CMD_GLOBAL_WBINV 3u
#define FDSP_L1D_CMD_BLOCK_WB 5u
#define FDSP_L1D_CMD_BLOCK_INV 6u
#define FDSP_L1D_CMD_BLOCK_WBINV 7u

/* FAULT_ADDR */
#define FDSP_L1D_FAULT_ADDR_MASK 0xfffffff8u

/* FAULT_INFO */
#define FDSP_L1D_FAULT_VALID (1u << 0)
#define FDSP_L1D_FAULT_OVERFLOW (1u << 1)
#define FDSP_L1D_FAULT_PORT_B (1u << 2)
#define FDSP_L1D_FAULT_STORE (1u << 3)
#define FDSP_L1D_FAULT_CAUSE_SHIFT 4u
#define FDSP_L1D_FAULT_CAUSE_MASK (0xfu << FDSP_L1D_FAULT_CAUSE_SHIFT)
#define FDSP_L1D_FAULT_REGION_SHIFT 8u
#define FDSP_L1D_FAULT_REGION_MASK (0xfu << FDSP_L1D_FAULT_REGION_SHIFT)
#define FDSP_L1D_FAULT_REGION_DEFAULT 8u

/* Fault causes */
#define FDSP_L1D_CAUSE_NONE 0u
#define FDSP_L1D_CAUSE_READ_DENIED 1u
#define FDSP_L1D_CAUSE_WRITE_DENIED 2u
#define FDSP_L1D_CAUSE_ABOVE_SRAM 3u
#define FDSP_L1D_CAUSE_UNDEFINED_REG 4u
#define FDSP_L1D_CAUSE_FILL_ERROR 5u
#define FDSP_L1D_CAUSE_UNCACHED_ERROR 6u
#define FDSP_L1D_CAUSE_WRITE_ERROR 7u

/* ATTR n: one bit per 16 MB region, region = addr[31:24] */
#define FDSP_L1D_ATTR_REGION(addr) ((addr) >> 24)
#define FDSP_L1D_ATTR_INDEX(region) ((region) >> 5)
#define FDSP_L1D_ATTR_BIT(region) (1u << ((region) & 31u))
#define FDSP_L1D_ATTR_REGS 8u

#endif
