/* Utena-MEE registers */

#ifndef UME_REGS_H
#define UME_REGS_H

/* Register offsets */
#define UME_REG_ID             0x000u
#define UME_REG_STATUS         0x004u
#define UME_REG_WIN_BASE_LO    0x008u
#define UME_REG_WIN_BASE_HI    0x00Cu
#define UME_REG_WIN_PAGES      0x010u
#define UME_REG_META_BASE_LO   0x014u
#define UME_REG_META_BASE_HI   0x018u
#define UME_REG_INIT_PAGE      0x020u
#define UME_REG_INIT_PAGES     0x024u
#define UME_REG_INIT_CMD       0x028u
#define UME_REG_ERR_INFO       0x030u
#define UME_REG_ERR_ADDR_LO    0x034u
#define UME_REG_ERR_ADDR_HI    0x038u
#define UME_REG_ERR_CLEAR      0x03Cu
#define UME_REG_INT_STATUS     0x040u
#define UME_REG_INT_ENABLE     0x044u
#define UME_REG_ARB_SHARE      0x048u
#define UME_REG_CHANNELS       0x04Cu
#define UME_REG_STAT_BASE      0x080u

#define UME_ID_VALUE           0x554D4501u

/* STATUS */
#define UME_STATUS_TREE_VALID_SHIFT      0u
#define UME_STATUS_TREE_VALID_MASK       0x00000001u
#define UME_STATUS_LOCKED_SHIFT          1u
#define UME_STATUS_LOCKED_MASK           0x00000002u
#define UME_STATUS_INIT_BUSY_SHIFT       2u
#define UME_STATUS_INIT_BUSY_MASK        0x00000004u
#define UME_STATUS_CLEAN_SHIFT           3u
#define UME_STATUS_CLEAN_MASK            0x00000008u
#define UME_STATUS_TREE_KEY_VALID_SHIFT  4u
#define UME_STATUS_TREE_KEY_VALID_MASK   0x00000010u
#define UME_STATUS_KEY_LOAD_BUSY_SHIFT   5u
#define UME_STATUS_KEY_LOAD_BUSY_MASK    0x00000020u
#define UME_STATUS_REENC_BUSY_SHIFT      6u
#define UME_STATUS_REENC_BUSY_MASK       0x00000040u
#define UME_STATUS_QUIESCED_SHIFT        7u
#define UME_STATUS_QUIESCED_MASK         0x00000080u

/* WIN_BASE and META_BASE, page-aligned byte addresses split in two */
#define UME_BASE_LO_ADDR_SHIFT           12u
#define UME_BASE_LO_ADDR_MASK            0xFFFFF000u
#define UME_BASE_HI_ADDR_SHIFT           0u
#define UME_BASE_HI_ADDR_MASK            0x000000FFu

/* WIN_PAGES */
#define UME_WIN_PAGES_SHIFT              0u
#define UME_WIN_PAGES_MASK               0x007FFFFFu
#define UME_WIN_PAGES_MAX                0x00400000u

/* INIT_PAGE and INIT_PAGES */
#define UME_INIT_PAGE_SHIFT              0u
#define UME_INIT_PAGE_MASK               0x003FFFFFu
#define UME_INIT_PAGES_SHIFT             0u
#define UME_INIT_PAGES_MASK              0x007FFFFFu

/* INIT_CMD, START when written and BUSY when read */
#define UME_INIT_CMD_START_SHIFT         0u
#define UME_INIT_CMD_START_MASK          0x00000001u
#define UME_INIT_CMD_BUSY_SHIFT          0u
#define UME_INIT_CMD_BUSY_MASK           0x00000001u
#define UME_INIT_CMD_DONE_SHIFT          1u
#define UME_INIT_CMD_DONE_MASK           0x00000002u
#define UME_INIT_CMD_REFUSED_SHIFT       2u
#define UME_INIT_CMD_REFUSED_MASK        0x00000004u
#define UME_INIT_CMD_FAILED_SHIFT        3u
#define UME_INIT_CMD_FAILED_MASK         0x00000008u
#define UME_INIT_CMD_KEY_ID_SHIFT        8u
#define UME_INIT_CMD_KEY_ID_MASK         0x00003F00u

/* ERR_INFO */
#define UME_ERR_INFO_VALID_SHIFT         0u
#define UME_ERR_INFO_VALID_MASK          0x00000001u
#define UME_ERR_INFO_CAUSE_SHIFT         4u
#define UME_ERR_INFO_CAUSE_MASK          0x000000F0u
#define UME_ERR_INFO_LEVEL_SHIFT         8u
#define UME_ERR_INFO_LEVEL_MASK          0x00000700u

#define UME_CAUSE_NONE                   0u
#define UME_CAUSE_DATA_TAG               1u
#define UME_CAUSE_TREE_MAC               2u
#define UME_CAUSE_REENC_TAG              3u
#define UME_CAUSE_DN_FATAL               4u

/* ERR_ADDR_LO and ERR_ADDR_HI */
#define UME_ERR_ADDR_LO_MASK             0xFFFFFFFFu
#define UME_ERR_ADDR_HI_MASK             0x000000FFu

/* ERR_CLEAR */
#define UME_ERR_CLEAR_SHIFT              0u
#define UME_ERR_CLEAR_MASK               0x00000001u

/* INT_STATUS and INT_ENABLE */
#define UME_INT_INTEGRITY_SHIFT          0u
#define UME_INT_INTEGRITY_MASK           0x00000001u
#define UME_INT_DN_FATAL_SHIFT           1u
#define UME_INT_DN_FATAL_MASK            0x00000002u
#define UME_INT_INIT_DONE_SHIFT          2u
#define UME_INT_INIT_DONE_MASK           0x00000004u
#define UME_INT_KEY_REFUSED_SHIFT        3u
#define UME_INT_KEY_REFUSED_MASK         0x00000008u
#define UME_INT_REFUSED_SHIFT            4u
#define UME_INT_REFUSED_MASK             0x00000010u
#define UME_INT_ALL_MASK                 0x0000001Fu

/* ARB_SHARE */
#define UME_ARB_DATA_WEIGHT_SHIFT        0u
#define UME_ARB_DATA_WEIGHT_MASK         0x0000000Fu
#define UME_ARB_META_WEIGHT_SHIFT        4u
#define UME_ARB_META_WEIGHT_MASK         0x000000F0u
#define UME_ARB_META_CREDITS_SHIFT       8u
#define UME_ARB_META_CREDITS_MASK        0x00001F00u
#define UME_ARB_SHARE_RESET              0x00000824u

/* CHANNELS, captured from the straps in a cold reset */
#define UME_CHANNELS_TWO_SHIFT           0u
#define UME_CHANNELS_TWO_MASK            0x00000001u
#define UME_CHANNELS_GRANULE_SHIFT       1u
#define UME_CHANNELS_GRANULE_MASK        0x00000006u

#define UME_GRANULE_128B                 0u
#define UME_GRANULE_256B                 1u
#define UME_GRANULE_512B                 2u

/* Statistics counters, one 32-bit register each */
#define UME_STAT_RD_LINES                0u
#define UME_STAT_WR_LINES                1u
#define UME_STAT_PASS_LINES              2u
#define UME_STAT_CTR_HITS                3u
#define UME_STAT_CTR_MISSES              4u
#define UME_STAT_MAC_HITS                5u
#define UME_STAT_MAC_MISSES              6u
#define UME_STAT_NODE_HITS               7u
#define UME_STAT_NODE_MISSES             8u
#define UME_STAT_META_RD_LINES           9u
#define UME_STAT_META_WR_LINES           10u
#define UME_STAT_REFUSED                 11u
#define UME_STAT_DN_ERRORS               12u
#define UME_STAT_OVF_LIMIT               13u
#define UME_STAT_OVF_FULL                14u
#define UME_STAT_REBASES                 15u
#define UME_STAT_UNEVEN                  16u
#define UME_STAT_CH0_RD_LINES            17u
#define UME_STAT_CH0_WR_LINES            18u
#define UME_STAT_CH1_RD_LINES            19u
#define UME_STAT_CH1_WR_LINES            20u
#define UME_STAT_COUNT                   21u
#define UME_REG_STAT(s)                  (UME_REG_STAT_BASE + 4u * (s))

/* Metadata layout, byte offsets from the metadata base */
#define UME_META_MAC_OFS                 0x0000000000ull
#define UME_META_CTR_OFS                 0x0080000000ull
#define UME_META_NODE_OFS                0x0088000000ull
#define UME_META_LEVEL_SHIFT             24u
#define UME_META_SPAN                    0x008E000000ull

/* Counter line g holds pages 2g and 2g+1 */
#define UME_CTR_LINE_PAGE_SHIFT          1u

#define UME_PAGE_SHIFT                   12u
#define UME_LINE_SHIFT                   6u
#define UME_NUM_KEYS                     64u

#endif
