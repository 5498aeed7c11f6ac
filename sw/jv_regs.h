#ifndef JV_REGS_H
#define JV_REGS_H

/* Joinville-VPU APB register map. Byte offsets from the cluster base: the vector
   unit's registers from 0x0000 and the load-store unit's from JV_LSU_BASE. */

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
#define JV_CTX_REG_LAST JV_REG_FMA_LOST

/* reset values */
#define JV_ID_RESET 0x4A560100u
#define JV_STATUS_RESET JV_STATUS_IDLE_MASK
#define JV_CTRL_RESET 0x00000001u
#define JV_FLAGS_RESET 0x00000000u
#define JV_ERROR_RESET 0x00000000u
#define JV_TRAP_INFO_RESET 0x00000000u
#define JV_COUNTER_RESET 0x00000000u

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
#define JV_ERROR_CHKPROTO 0x04u
#define JV_ERROR_MASK 0x00000007u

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
#define JV_CAUSE_MEMFAULT 3u

/* rounding modes, in CTRL and in the op word */
#define JV_RM_RNE 0u
#define JV_RM_RTZ 1u
#define JV_RM_RDN 2u
#define JV_RM_RUP 3u
#define JV_RM_RMM 4u
#define JV_RM_DYN 7u

/* load-store unit, from JV_LSU_BASE */
#define JV_LSU_BASE 0x1000u
#define JV_LSU_REG(offset) (JV_LSU_BASE + (offset))
#define JV_LSU_REG_ID 0x000u
#define JV_LSU_REG_STATUS 0x004u
#define JV_LSU_REG_IRQ_ENABLE 0x008u
#define JV_LSU_REG_TLB_INVAL 0x00Cu
#define JV_LSU_REG_TLB_INVAL_VPN_LO 0x010u
#define JV_LSU_REG_TLB_INVAL_VPN_HI 0x014u

/* load-store context blocks */
#define JV_LSU_CTX_BASE 0x100u
#define JV_LSU_CTX_STRIDE 0x040u
#define JV_LSU_CTX_REG(c, reg) (JV_LSU_BASE + JV_LSU_CTX_BASE + JV_LSU_CTX_STRIDE * (unsigned)(c) + (reg))

/* offsets within a load-store context block */
#define JV_LSU_REG_ERROR 0x00u
#define JV_LSU_REG_STORE_ERROR_INFO 0x04u
#define JV_LSU_REG_STORE_ERROR_ADDR_LO 0x08u
#define JV_LSU_REG_STORE_ERROR_ADDR_HI 0x0Cu
#define JV_LSU_REG_LOAD_OPS 0x10u
#define JV_LSU_REG_STORE_OPS 0x14u
#define JV_LSU_REG_READ_BEATS 0x18u
#define JV_LSU_REG_WRITE_BEATS 0x1Cu
#define JV_LSU_REG_TLB_MISSES 0x20u
#define JV_LSU_REG_HAZARD_CYCLES 0x24u
#define JV_LSU_CTX_REG_LAST JV_LSU_REG_HAZARD_CYCLES

/* load-store reset values */
#define JV_LSU_ID_RESET 0x4A4C0100u
#define JV_LSU_STATUS_RESET JV_LSU_STATUS_IDLE_MASK
#define JV_LSU_IRQ_ENABLE_RESET JV_LSU_IRQ_ENABLE_MASK
#define JV_LSU_ERROR_RESET 0x00000000u

/* LSU_STATUS */
#define JV_LSU_STATUS_IDLE_SHIFT 0u
#define JV_LSU_STATUS_IDLE_MASK (((1u << JV_CTX_N) - 1u) << JV_LSU_STATUS_IDLE_SHIFT)

/* IRQ_ENABLE */
#define JV_LSU_IRQ_ENABLE_MASK ((1u << JV_CTX_N) - 1u)

/* TLB_INVAL and its page number */
#define JV_LSU_TLB_INVAL_CTX_SHIFT 0u
#define JV_LSU_TLB_INVAL_CTX_MASK ((1u << JV_CTX_N) - 1u)
#define JV_LSU_TLB_INVAL_PAGE 0x00000100u
#define JV_LSU_TLB_INVAL_VPN_HI_MASK 0x0000000Fu

/* load-store ERROR */
#define JV_LSU_ERROR_OVERFLOW 0x01u
#define JV_LSU_ERROR_INDEX 0x02u
#define JV_LSU_ERROR_WRITE 0x04u
#define JV_LSU_ERROR_WRITE_LOOKUP 0x08u
#define JV_LSU_ERROR_STORE_PROTO 0x10u
#define JV_LSU_ERROR_MASK 0x0000001Fu

/* STORE_ERROR_INFO and its address */
#define JV_LSU_STORE_ERROR_TAG_SHIFT 0u
#define JV_LSU_STORE_ERROR_TAG_MASK 0x000000FFu
#define JV_LSU_STORE_ERROR_VIRTUAL 0x00000100u
#define JV_LSU_STORE_ERROR_VALID 0x80000000u
#define JV_LSU_STORE_ERROR_ADDR_HI_MASK 0x0000FFFFu

#endif
