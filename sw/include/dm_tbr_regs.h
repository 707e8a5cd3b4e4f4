/* Dormouse-TBR registers on the APB slave */

#ifndef DM_TBR_REGS_H
#define DM_TBR_REGS_H

/* Access types */
#define DM_TBR_ACCESS_RO                    0u
#define DM_TBR_ACCESS_RW                    1u
#define DM_TBR_ACCESS_W1C                   2u

/* ID */
#define DM_TBR_ID_OFFSET                    0x000u
#define DM_TBR_ID_ACCESS                    DM_TBR_ACCESS_RO
#define DM_TBR_ID_RESET                     0x444D5442u
#define DM_TBR_ID_VALUE_SHIFT               0u
#define DM_TBR_ID_VALUE_MASK                0xFFFFFFFFu

/* VERSION */
#define DM_TBR_VERSION_OFFSET               0x004u
#define DM_TBR_VERSION_ACCESS               DM_TBR_ACCESS_RO
#define DM_TBR_VERSION_RESET                0x00010000u
#define DM_TBR_VERSION_MAJOR_SHIFT          16u
#define DM_TBR_VERSION_MAJOR_MASK           0xFFFF0000u
#define DM_TBR_VERSION_MINOR_SHIFT          0u
#define DM_TBR_VERSION_MINOR_MASK           0x0000FFFFu

/* CTRL */
#define DM_TBR_CTRL_OFFSET                  0x008u
#define DM_TBR_CTRL_ACCESS                  DM_TBR_ACCESS_RW
#define DM_TBR_CTRL_RESET                   0x00000000u
#define DM_TBR_CTRL_ENABLE                  (1u << 0)
#define DM_TBR_CTRL_STOP                    (1u << 1)

/* STATUS, whose busy bits are not fixed after reset */
#define DM_TBR_STATUS_OFFSET                0x00Cu
#define DM_TBR_STATUS_ACCESS                DM_TBR_ACCESS_RO
#define DM_TBR_STATUS_IDLE                  (1u << 0)
#define DM_TBR_STATUS_HALTED                (1u << 1)
#define DM_TBR_STATUS_BUSY_CMD              (1u << 8)
#define DM_TBR_STATUS_BUSY_FRONT            (1u << 9)
#define DM_TBR_STATUS_BUSY_LIST             (1u << 10)
#define DM_TBR_STATUS_BUSY_BACK             (1u << 11)
#define DM_TBR_STATUS_BUSY_SHADER           (1u << 12)
#define DM_TBR_STATUS_BUSY_MEMORY           (1u << 13)

/* Command ring */
#define DM_TBR_CMD_RING_BASE_LO_OFFSET      0x010u
#define DM_TBR_CMD_RING_BASE_LO_ACCESS      DM_TBR_ACCESS_RW
#define DM_TBR_CMD_RING_BASE_LO_RESET       0x00000000u
#define DM_TBR_CMD_RING_BASE_LO_ADDR_SHIFT  6u
#define DM_TBR_CMD_RING_BASE_LO_ADDR_MASK   0xFFFFFFC0u

#define DM_TBR_CMD_RING_BASE_HI_OFFSET      0x014u
#define DM_TBR_CMD_RING_BASE_HI_ACCESS      DM_TBR_ACCESS_RW
#define DM_TBR_CMD_RING_BASE_HI_RESET       0x00000000u
#define DM_TBR_CMD_RING_BASE_HI_ADDR_SHIFT  0u
#define DM_TBR_CMD_RING_BASE_HI_ADDR_MASK   0x000000FFu

#define DM_TBR_CMD_RING_SIZE_OFFSET         0x018u
#define DM_TBR_CMD_RING_SIZE_ACCESS         DM_TBR_ACCESS_RW
#define DM_TBR_CMD_RING_SIZE_RESET          0x00000000u
#define DM_TBR_CMD_RING_SIZE_SIZE_SHIFT     6u
#define DM_TBR_CMD_RING_SIZE_SIZE_MASK      0xFFFFFFC0u

#define DM_TBR_CMD_WPTR_OFFSET              0x01Cu
#define DM_TBR_CMD_WPTR_ACCESS              DM_TBR_ACCESS_RW
#define DM_TBR_CMD_WPTR_RESET               0x00000000u
#define DM_TBR_CMD_WPTR_OFFSET_SHIFT        2u
#define DM_TBR_CMD_WPTR_OFFSET_MASK         0xFFFFFFFCu

#define DM_TBR_CMD_RPTR_OFFSET              0x020u
#define DM_TBR_CMD_RPTR_ACCESS              DM_TBR_ACCESS_RO
#define DM_TBR_CMD_RPTR_RESET               0x00000000u
#define DM_TBR_CMD_RPTR_OFFSET_SHIFT        0u
#define DM_TBR_CMD_RPTR_OFFSET_MASK         0xFFFFFFFFu

/* Interrupts, one bit per cause in IRQ_STATUS and IRQ_ENABLE */
#define DM_TBR_IRQ_STATUS_OFFSET            0x024u
#define DM_TBR_IRQ_STATUS_ACCESS            DM_TBR_ACCESS_W1C
#define DM_TBR_IRQ_STATUS_RESET             0x00000000u

#define DM_TBR_IRQ_ENABLE_OFFSET            0x028u
#define DM_TBR_IRQ_ENABLE_ACCESS            DM_TBR_ACCESS_RW
#define DM_TBR_IRQ_ENABLE_RESET             0x00000000u

#define DM_TBR_IRQ_CMD_ERROR                (1u << 0)
#define DM_TBR_IRQ_CONFIG_ERROR             (1u << 1)
#define DM_TBR_IRQ_AXI_ERROR                (1u << 2)
#define DM_TBR_IRQ_PARTIAL                  (1u << 3)
#define DM_TBR_IRQ_TAG_ERROR                (1u << 4)
#define DM_TBR_IRQ_PASS_DONE                (1u << 5)
#define DM_TBR_IRQ_RING_ERROR               (1u << 6)

/* Error records */
#define DM_TBR_CMD_ERROR_OFFSET             0x030u
#define DM_TBR_CMD_ERROR_ACCESS             DM_TBR_ACCESS_RO
#define DM_TBR_CMD_ERROR_RESET              0x00000000u
#define DM_TBR_CMD_ERROR_CODE_SHIFT         0u
#define DM_TBR_CMD_ERROR_CODE_MASK          0x0000000Fu

#define DM_TBR_CMD_ERROR_OFFSET_OFFSET      0x034u
#define DM_TBR_CMD_ERROR_OFFSET_ACCESS      DM_TBR_ACCESS_RO
#define DM_TBR_CMD_ERROR_OFFSET_RESET       0x00000000u
#define DM_TBR_CMD_ERROR_OFFSET_OFFSET_SHIFT 0u
#define DM_TBR_CMD_ERROR_OFFSET_OFFSET_MASK 0xFFFFFFFFu

#define DM_TBR_CFG_ERROR_OFFSET             0x038u
#define DM_TBR_CFG_ERROR_ACCESS             DM_TBR_ACCESS_RO
#define DM_TBR_CFG_ERROR_RESET              0x00000000u
#define DM_TBR_CFG_ERROR_CODE_SHIFT         0u
#define DM_TBR_CFG_ERROR_CODE_MASK          0x0000000Fu

#define DM_TBR_AXI_ERROR_OFFSET             0x040u
#define DM_TBR_AXI_ERROR_ACCESS             DM_TBR_ACCESS_RO
#define DM_TBR_AXI_ERROR_RESET              0x00000000u
#define DM_TBR_AXI_ERROR_CLIENT_SHIFT       0u
#define DM_TBR_AXI_ERROR_CLIENT_MASK        0x00000007u
#define DM_TBR_AXI_ERROR_RESP_SHIFT         4u
#define DM_TBR_AXI_ERROR_RESP_MASK          0x00000030u
#define DM_TBR_AXI_ERROR_POINTER            (1u << 8)
#define DM_TBR_AXI_ERROR_VALID              (1u << 31)

#define DM_TBR_AXI_ERROR_ADDR_LO_OFFSET     0x044u
#define DM_TBR_AXI_ERROR_ADDR_LO_ACCESS     DM_TBR_ACCESS_RO
#define DM_TBR_AXI_ERROR_ADDR_LO_RESET      0x00000000u
#define DM_TBR_AXI_ERROR_ADDR_LO_ADDR_SHIFT 0u
#define DM_TBR_AXI_ERROR_ADDR_LO_ADDR_MASK  0xFFFFFFFFu

#define DM_TBR_AXI_ERROR_ADDR_HI_OFFSET     0x048u
#define DM_TBR_AXI_ERROR_ADDR_HI_ACCESS     DM_TBR_ACCESS_RO
#define DM_TBR_AXI_ERROR_ADDR_HI_RESET      0x00000000u
#define DM_TBR_AXI_ERROR_ADDR_HI_ADDR_SHIFT 0u
#define DM_TBR_AXI_ERROR_ADDR_HI_ADDR_MASK  0x000000FFu

#define DM_TBR_TAG_ERROR_OFFSET             0x04Cu
#define DM_TBR_TAG_ERROR_ACCESS             DM_TBR_ACCESS_RO
#define DM_TBR_TAG_ERROR_RESET              0x00000000u
#define DM_TBR_TAG_ERROR_TAG_SHIFT          0u
#define DM_TBR_TAG_ERROR_TAG_MASK           0x0000007Fu
#define DM_TBR_TAG_ERROR_COUNT_SHIFT        16u
#define DM_TBR_TAG_ERROR_COUNT_MASK         0xFFFF0000u

/* Command error codes in CMD_ERROR.CODE */
#define DM_TBR_CMD_ERR_NONE                 0u
#define DM_TBR_CMD_ERR_OPCODE               1u
#define DM_TBR_CMD_ERR_LENGTH               2u
#define DM_TBR_CMD_ERR_SEQUENCE             3u
#define DM_TBR_CMD_ERR_READ                 4u

/* Configuration error codes in CFG_ERROR.CODE */
#define DM_TBR_CFG_ERR_NONE                 0u
#define DM_TBR_CFG_ERR_AREA                 1u
#define DM_TBR_CFG_ERR_BIN_BANKS            2u
#define DM_TBR_CFG_ERR_TILE_BYTES           3u
#define DM_TBR_CFG_ERR_RING                 4u
#define DM_TBR_CFG_ERR_FORMAT               5u

/* Switch shares, SHARE0 to SHARE4 */
#define DM_TBR_NUM_SHARES                   5u
#define DM_TBR_SHARE_TOTAL_MAX              16u
#define DM_TBR_SHARE_OFFSET(n)              (0x050u + 4u * (unsigned)(n))
#define DM_TBR_SHARE_ACCESS                 DM_TBR_ACCESS_RW
#define DM_TBR_SHARE0_RESET                 4u
#define DM_TBR_SHARE1_RESET                 3u
#define DM_TBR_SHARE2_RESET                 4u
#define DM_TBR_SHARE3_RESET                 2u
#define DM_TBR_SHARE4_RESET                 3u
#define DM_TBR_SHARE_SLOTS_SHIFT            0u
#define DM_TBR_SHARE_SLOTS_MASK             0x0000001Fu

/* AXI_ATTR */
#define DM_TBR_AXI_ATTR_OFFSET              0x064u
#define DM_TBR_AXI_ATTR_ACCESS              DM_TBR_ACCESS_RW
#define DM_TBR_AXI_ATTR_RESET               0x00000000u
#define DM_TBR_AXI_ATTR_ARCACHE_SHIFT       0u
#define DM_TBR_AXI_ATTR_ARCACHE_MASK        0x0000000Fu
#define DM_TBR_AXI_ATTR_AWCACHE_SHIFT       4u
#define DM_TBR_AXI_ATTR_AWCACHE_MASK        0x000000F0u
#define DM_TBR_AXI_ATTR_PROT_SHIFT          8u
#define DM_TBR_AXI_ATTR_PROT_MASK           0x00000700u

/* Counters, COUNTER0 to COUNTER11 */
#define DM_TBR_NUM_COUNTERS                 12u
#define DM_TBR_COUNTER_OFFSET(n)            (0x080u + 4u * (unsigned)(n))
#define DM_TBR_COUNTER_ACCESS               DM_TBR_ACCESS_RO
#define DM_TBR_COUNTER_RESET                0x00000000u
#define DM_TBR_COUNTER_COUNT_SHIFT          0u
#define DM_TBR_COUNTER_COUNT_MASK           0xFFFFFFFFu

/* Counter indices n of DM_TBR_COUNTER_OFFSET(n) */
#define DM_TBR_CNT_TRI_IN                   0u
#define DM_TBR_CNT_TRI_NAN                  1u
#define DM_TBR_CNT_TRI_FRUSTUM              2u
#define DM_TBR_CNT_TRI_CULLED               3u
#define DM_TBR_CNT_TRI_ZERO_AREA            4u
#define DM_TBR_CNT_TRI_HOMOG                5u
#define DM_TBR_CNT_TRI_BINNED               6u
#define DM_TBR_CNT_BIN_HITS                 7u
#define DM_TBR_CNT_PARTIAL                  8u
#define DM_TBR_CNT_TILES                    9u
#define DM_TBR_CNT_GROUPS                   10u
#define DM_TBR_CNT_PASSES                   11u

#endif /* DM_TBR_REGS_H */
