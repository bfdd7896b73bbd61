/* Tilefish-KVPA register map, as byte offsets from the block's APB base */
#ifndef TKV_REGS_H
#define TKV_REGS_H

/* Control and status */
#define TKV_REG_ID 0x000u
#define TKV_REG_PARAMS 0x004u
#define TKV_REG_STATUS 0x008u
#define TKV_REG_CTRL 0x00Cu
#define TKV_REG_IRQ_STATUS 0x010u
#define TKV_REG_IRQ_ENABLE 0x014u
#define TKV_REG_WMARK_STATUS 0x018u

/* Error log */
#define TKV_REG_ERR_LEVEL 0x020u
#define TKV_REG_ERR_DROPPED 0x024u
#define TKV_REG_ERR_INFO 0x028u
#define TKV_REG_ERR_PAGE 0x02Cu
#define TKV_REG_ERR_POP 0x030u

/* Indexed registers, i below NUM_RSV and m below MAX_ORDER */
#define TKV_REG_RSV_BASE(i) (0x040u + 4u * (unsigned)(i))
#define TKV_REG_RSV_COUNT(i) (0x060u + 4u * (unsigned)(i))
#define TKV_REG_FREE(m) (0x100u + 4u * (unsigned)(m))
#define TKV_REG_WMARK(m) (0x140u + 4u * (unsigned)(m))
#define TKV_REG_AVAIL(m) (0x180u + 4u * (unsigned)(m))

#define TKV_NUM_RSV_MAX 8u
#define TKV_MAX_ORDER_MAX 10u

/* Constant reset values */
#define TKV_ID_VALUE 0x544B0009u
#define TKV_IRQ_ENABLE_RESET 0x0u
#define TKV_WMARK_RESET 0x0u
#define TKV_ERR_LEVEL_RESET 0x0u
#define TKV_ERR_DROPPED_RESET 0x0u

/* ID, the block code and the release */
#define TKV_ID_BLOCK_SHIFT 16u
#define TKV_ID_BLOCK_MASK 0xFFFF0000u
#define TKV_ID_MAJOR_SHIFT 8u
#define TKV_ID_MAJOR_MASK 0x0000FF00u
#define TKV_ID_MINOR_SHIFT 0u
#define TKV_ID_MINOR_MASK 0x000000FFu
#define TKV_ID_BLOCK 0x544Bu
#define TKV_ID_MAJOR 0u
#define TKV_ID_MINOR 9u

/* PARAMS */
#define TKV_PARAMS_POOL_LOG2_SHIFT 0u
#define TKV_PARAMS_POOL_LOG2_MASK 0x0000001Fu
#define TKV_PARAMS_MAX_ORDER_SHIFT 8u
#define TKV_PARAMS_MAX_ORDER_MASK 0x00000F00u
#define TKV_PARAMS_STREAMS_M1_SHIFT 12u
#define TKV_PARAMS_STREAMS_M1_MASK 0x0000F000u
#define TKV_PARAMS_NUM_RSV_SHIFT 16u
#define TKV_PARAMS_NUM_RSV_MASK 0x000F0000u
#define TKV_PARAMS_RSP_SLOTS_SHIFT 20u
#define TKV_PARAMS_RSP_SLOTS_MASK 0x00F00000u

/* STATUS */
#define TKV_STATUS_INIT_BUSY_SHIFT 0u
#define TKV_STATUS_INIT_BUSY_MASK 0x00000001u
#define TKV_STATUS_IDLE_SHIFT 1u
#define TKV_STATUS_IDLE_MASK 0x00000002u

/* CTRL, see interface.rst, "Reinitialization" for when REINIT reads 1 */
#define TKV_CTRL_REINIT_SHIFT 0u
#define TKV_CTRL_REINIT_MASK 0x00000001u

/* IRQ_STATUS and IRQ_ENABLE */
#define TKV_IRQ_ERROR_SHIFT 0u
#define TKV_IRQ_ERROR_MASK 0x00000001u
#define TKV_IRQ_DROPPED_SHIFT 1u
#define TKV_IRQ_DROPPED_MASK 0x00000002u
#define TKV_IRQ_LOW_WATER_SHIFT 2u
#define TKV_IRQ_LOW_WATER_MASK 0x00000004u
#define TKV_IRQ_INIT_DONE_SHIFT 3u
#define TKV_IRQ_INIT_DONE_MASK 0x00000008u
#define TKV_IRQ_ALL_MASK 0x0000000Fu

/* WMARK_STATUS, one bit per order */
#define TKV_WMARK_STATUS_ORDER_MASK(m) (1u << (unsigned)(m))

/* ERR_LEVEL and ERR_DROPPED */
#define TKV_ERR_LEVEL_SHIFT 0u
#define TKV_ERR_LEVEL_MASK 0x0000000Fu
#define TKV_ERR_LOG_DEPTH 8u
#define TKV_ERR_DROPPED_SHIFT 0u
#define TKV_ERR_DROPPED_MASK 0x000000FFu

/* ERR_INFO */
#define TKV_ERR_INFO_STATUS_SHIFT 0u
#define TKV_ERR_INFO_STATUS_MASK 0x00000007u
#define TKV_ERR_INFO_STREAM_SHIFT 4u
#define TKV_ERR_INFO_STREAM_MASK 0x00000070u
#define TKV_ERR_INFO_ORDER_SHIFT 8u
#define TKV_ERR_INFO_ORDER_MASK 0x00000F00u
#define TKV_ERR_INFO_TAG_SHIFT 16u
#define TKV_ERR_INFO_TAG_MASK 0xFFFF0000u

/* ERR_POP, the pop needs i_pstrb bit 0 (interface.rst, "Registers") */
#define TKV_ERR_POP_SHIFT 0u
#define TKV_ERR_POP_MASK 0x00000001u

/* WMARK_m holds bits log2(NUM_PAGES):0 */
#define TKV_WMARK_MASK(pool_log2) ((2u << (unsigned)(pool_log2)) - 1u)

/* Response status codes, as found in ERR_INFO */
#define TKV_ST_OK 0u
#define TKV_ST_NO_SPACE 1u
#define TKV_ST_BAD_REQUEST 2u
#define TKV_ST_BAD_RANGE 3u
#define TKV_ST_MISALIGNED 4u
#define TKV_ST_NOT_ALLOCATED 5u
#define TKV_ST_WRONG_ORDER 6u

#endif /* TKV_REGS_H */
