#ifndef JV_REGS_H
#define JV_REGS_H

/* Joinville-VPU APB register map. Byte offsets from the block base. */

/* contexts, four unless the block is built at a reduced size */
#ifndef JV_CTX_N
#define JV_CTX_N 4u
#endif

/* block registers */
#define JV_REG_ID 0x000u
#define JV_REG_STATUS 0x004u

/* context blocks */
#define JV_CTX_BASE 0x100u
#define JV_CTX_STRIDE 0x040u
#define JV_CTX_BLOCK(c) (JV_CTX_BASE + JV_CTX_STRIDE * (unsigned)(c))
#define JV_CTX_REG(c, reg) (JV_CTX_BLOCK(c) + (reg))

/* offsets within a context block */
#define JV_REG_CTRL 0x00u
#define JV_REG_FLAGS 0x04u
#define JV_REG_ERROR 0x08u
#define JV_REG_TRAP_INFO 0x0Cu
#define JV_REG_TRAP_COUNT 0x10u
#define JV_REG_OPS_ACCEPTED 0x14u
#define JV_REG_OPS_DISCARDED 0x18u
#define JV_REG_FMA_SLOTS 0x1Cu
#define JV_REG_CVT_GROUPS 0x20u
#define JV_REG_AFULL_CYCLES 0x24u
#define JV_REG_FMA_LOST 0x28u
#define JV_REG_TURN_LIMIT 0x2Cu
#define JV_CTX_REG_LAST JV_REG_TURN_LIMIT

/* reset values */
#define JV_ID_RESET 0x4A560100u
#define JV_STATUS_RESET JV_STATUS_IDLE_MASK
#define JV_CTRL_RESET 0x00000001u
#define JV_FLAGS_RESET 0x00000000u
#define JV_ERROR_RESET 0x00000000u
#define JV_TRAP_INFO_RESET 0x00000000u
#define JV_COUNTER_RESET 0x00000000u
#define JV_TURN_LIMIT_RESET 0x00000100u

/* ID */
#define JV_ID_VALUE JV_ID_RESET

/* STATUS */
#define JV_STATUS_TRAP_SHIFT 0u
#define JV_STATUS_TRAP_MASK (((1u << JV_CTX_N) - 1u) << JV_STATUS_TRAP_SHIFT)
#define JV_STATUS_IDLE_SHIFT 4u
#define JV_STATUS_IDLE_MASK (((1u << JV_CTX_N) - 1u) << JV_STATUS_IDLE_SHIFT)

/* CTRL */
#define JV_CTRL_WEIGHT_SHIFT 0u
#define JV_CTRL_WEIGHT_MASK 0x0000000Fu
#define JV_CTRL_TRAP_EN_SHIFT 8u
#define JV_CTRL_TRAP_EN_MASK 0x00000100u
#define JV_CTRL_RM_SHIFT 16u
#define JV_CTRL_RM_MASK 0x00070000u

/* TURN_LIMIT */
#define JV_TURN_LIMIT_SHIFT 0u
#define JV_TURN_LIMIT_MASK 0x000003FFu

/* FLAGS, also the flag field of TRAP_INFO and of the trap and retire ports */
#define JV_FLAG_NX 0x01u
#define JV_FLAG_UF 0x02u
#define JV_FLAG_OF 0x04u
#define JV_FLAG_DZ 0x08u
#define JV_FLAG_NV 0x10u
#define JV_FLAGS_MASK 0x0000001Fu

/* ERROR */
#define JV_ERROR_OVERFLOW 0x01u
#define JV_ERROR_LDPROTO 0x02u
#define JV_ERROR_MASK 0x00000003u

/* TRAP_INFO */
#define JV_TRAP_INFO_CAUSE_SHIFT 0u
#define JV_TRAP_INFO_CAUSE_MASK 0x00000003u
#define JV_TRAP_INFO_TAG_SHIFT 8u
#define JV_TRAP_INFO_TAG_MASK 0x0000FF00u
#define JV_TRAP_INFO_ELEMENT_SHIFT 16u
#define JV_TRAP_INFO_ELEMENT_MASK 0x001F0000u
#define JV_TRAP_INFO_FLAGS_SHIFT 24u
#define JV_TRAP_INFO_FLAGS_MASK 0x1F000000u
#define JV_TRAP_INFO_PENDING_SHIFT 31u
#define JV_TRAP_INFO_PENDING_MASK 0x80000000u

/* trap causes */
#define JV_CAUSE_NONE 0u
#define JV_CAUSE_OVERFLOW 1u
#define JV_CAUSE_ILLEGAL 2u
#define JV_CAUSE_LDFAULT 3u

/* rounding modes, in CTRL and in the op word */
#define JV_RM_RNE 0u
#define JV_RM_RTZ 1u
#define JV_RM_RDN 2u
#define JV_RM_RUP 3u
#define JV_RM_RMM 4u
#define JV_RM_DYN 7u

#endif
