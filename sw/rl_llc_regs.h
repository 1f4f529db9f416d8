/* Rurutu-LLC register map */

#ifndef RL_LLC_REGS_H
#define RL_LLC_REGS_H

/* Identification and build */
#define RL_LLC_ID_OFFSET                    0x0000u
#define RL_LLC_ID_VALUE                     0x524C0100u
#define RL_LLC_ID_MAGIC_SHIFT               16u
#define RL_LLC_ID_MAGIC_MASK                0xFFFF0000u
#define RL_LLC_ID_MAJOR_SHIFT               8u
#define RL_LLC_ID_MAJOR_MASK                0x0000FF00u
#define RL_LLC_ID_MINOR_SHIFT               0u
#define RL_LLC_ID_MINOR_MASK                0x000000FFu

#define RL_LLC_CFG_SETS_OFFSET              0x0004u
#define RL_LLC_CFG_SETS_LLC_SETS_SHIFT      0u
#define RL_LLC_CFG_SETS_LLC_SETS_MASK       0x0000FFFFu
#define RL_LLC_CFG_SETS_SF_SETS_SHIFT       16u
#define RL_LLC_CFG_SETS_SF_SETS_MASK        0xFFFF0000u

#define RL_LLC_CFG_WAYS_OFFSET              0x0008u
#define RL_LLC_CFG_WAYS_LLC_WAYS_SHIFT      0u
#define RL_LLC_CFG_WAYS_LLC_WAYS_MASK       0x000000FFu
#define RL_LLC_CFG_WAYS_SF_WAYS_SHIFT       8u
#define RL_LLC_CFG_WAYS_SF_WAYS_MASK        0x0000FF00u
#define RL_LLC_CFG_WAYS_BLOCK_SETS_SHIFT    16u
#define RL_LLC_CFG_WAYS_BLOCK_SETS_MASK     0x00FF0000u
#define RL_LLC_CFG_WAYS_COLUMN_WAYS_SHIFT   24u
#define RL_LLC_CFG_WAYS_COLUMN_WAYS_MASK    0xFF000000u

#define RL_LLC_CFG_DOMAINS_OFFSET           0x000Cu
#define RL_LLC_CFG_DOMAINS_DOMAINS_SHIFT    0u
#define RL_LLC_CFG_DOMAINS_DOMAINS_MASK     0x000000FFu
#define RL_LLC_CFG_DOMAINS_SLOTS_SHIFT      8u
#define RL_LLC_CFG_DOMAINS_SLOTS_MASK       0x0000FF00u
#define RL_LLC_CFG_DOMAINS_CORES_SHIFT      16u
#define RL_LLC_CFG_DOMAINS_CORES_MASK       0x00FF0000u
#define RL_LLC_CFG_DOMAINS_TRACKERS_SHIFT   24u
#define RL_LLC_CFG_DOMAINS_TRACKERS_MASK    0xFF000000u

#define RL_LLC_CFG_WINDOW_OFFSET            0x0010u
#define RL_LLC_CFG_WINDOW_LLC_SLOTS_SHIFT   0u
#define RL_LLC_CFG_WINDOW_LLC_SLOTS_MASK    0x0000FFFFu
#define RL_LLC_CFG_WINDOW_SF_SLOTS_SHIFT    16u
#define RL_LLC_CFG_WINDOW_SF_SLOTS_MASK     0xFFFF0000u

#define RL_LLC_CFG_BUFFERS_OFFSET                0x0014u
#define RL_LLC_CFG_BUFFERS_EVICT_ENTRIES_SHIFT   0u
#define RL_LLC_CFG_BUFFERS_EVICT_ENTRIES_MASK    0x000000FFu
#define RL_LLC_CFG_BUFFERS_BINV_SHARED_SHIFT     8u
#define RL_LLC_CFG_BUFFERS_BINV_SHARED_MASK      0x0000FF00u
#define RL_LLC_CFG_BUFFERS_BINV_RESERVE_SHIFT    16u
#define RL_LLC_CFG_BUFFERS_BINV_RESERVE_MASK     0x00FF0000u
#define RL_LLC_CFG_BUFFERS_CMD_QUEUE_SHIFT       24u
#define RL_LLC_CFG_BUFFERS_CMD_QUEUE_MASK        0xFF000000u

/* Status and hold time */
#define RL_LLC_STATUS_OFFSET                0x0020u
#define RL_LLC_STATUS_INIT_DONE_SHIFT       0u
#define RL_LLC_STATUS_INIT_DONE_MASK        0x00000001u
#define RL_LLC_STATUS_MIG_BUSY_SHIFT        1u
#define RL_LLC_STATUS_MIG_BUSY_MASK         0x00000002u
#define RL_LLC_STATUS_WINDOW_ACTIVE_SHIFT   2u
#define RL_LLC_STATUS_WINDOW_ACTIVE_MASK    0x00000004u
#define RL_LLC_STATUS_CMD_FULL_SHIFT        3u
#define RL_LLC_STATUS_CMD_FULL_MASK         0x00000008u
#define RL_LLC_STATUS_RESULT_VALID_SHIFT    4u
#define RL_LLC_STATUS_RESULT_VALID_MASK     0x00000010u

#define RL_LLC_HOLD_OFFSET                  0x0024u
#define RL_LLC_HOLD_CYCLES_SHIFT            0u
#define RL_LLC_HOLD_CYCLES_MASK             0x0000FFFFu

/* Interrupts (IRQ_STATUS is write-one-to-clear) */
#define RL_LLC_IRQ_STATUS_OFFSET            0x0030u
#define RL_LLC_IRQ_ENABLE_OFFSET            0x0034u
#define RL_LLC_IRQ_CMD_DONE_SHIFT           0u
#define RL_LLC_IRQ_CMD_DONE_MASK            0x00000001u
#define RL_LLC_IRQ_PROF_INTERVAL_SHIFT      1u
#define RL_LLC_IRQ_PROF_INTERVAL_MASK       0x00000002u
#define RL_LLC_IRQ_ERROR_SHIFT              2u
#define RL_LLC_IRQ_ERROR_MASK               0x00000004u

/* Table access */
#define RL_LLC_TBL_INDEX_OFFSET             0x0040u
#define RL_LLC_TBL_INDEX_SEL_SHIFT          0u
#define RL_LLC_TBL_INDEX_SEL_MASK           0x00000007u
#define RL_LLC_TBL_INDEX_SLOT_SHIFT         4u
#define RL_LLC_TBL_INDEX_SLOT_MASK          0x000000F0u
#define RL_LLC_TBL_INDEX_INDEX_SHIFT        8u
#define RL_LLC_TBL_INDEX_INDEX_MASK         0x00007F00u
#define RL_LLC_TBL_INDEX_COLUMN_SHIFT       16u
#define RL_LLC_TBL_INDEX_COLUMN_MASK        0x00030000u

#define RL_LLC_TBL_SEL_CAM                  0u
#define RL_LLC_TBL_SEL_LLC_MAP              1u
#define RL_LLC_TBL_SEL_SF_MAP               2u
#define RL_LLC_TBL_SEL_LLC_OWNER            3u
#define RL_LLC_TBL_SEL_SF_OWNER             4u

#define RL_LLC_TBL_DATA_OFFSET              0x0044u
#define RL_LLC_TBL_CAM_VALID_SHIFT          6u
#define RL_LLC_TBL_CAM_VALID_MASK           0x00000040u
#define RL_LLC_TBL_CAM_DOMAIN_SHIFT         0u
#define RL_LLC_TBL_CAM_DOMAIN_MASK          0x0000003Fu
#define RL_LLC_TBL_MAP_RESTORE_SHIFT        10u
#define RL_LLC_TBL_MAP_RESTORE_MASK         0x0000FC00u
#define RL_LLC_TBL_MAP_VALID_SHIFT          9u
#define RL_LLC_TBL_MAP_VALID_MASK           0x00000200u
#define RL_LLC_TBL_MAP_GROUP_SHIFT          7u
#define RL_LLC_TBL_MAP_GROUP_MASK           0x00000180u
#define RL_LLC_TBL_MAP_PCHUNK_SHIFT         0u
#define RL_LLC_TBL_MAP_PCHUNK_MASK          0x0000007Fu
#define RL_LLC_TBL_OWNER_FREE_SHIFT         6u
#define RL_LLC_TBL_OWNER_FREE_MASK          0x00000040u
#define RL_LLC_TBL_OWNER_DOMAIN_SHIFT       0u
#define RL_LLC_TBL_OWNER_DOMAIN_MASK        0x0000003Fu

/* Migration commands */
#define RL_LLC_CMD_CTRL_OFFSET              0x0050u
#define RL_LLC_CMD_CTRL_KIND_SHIFT          0u
#define RL_LLC_CMD_CTRL_KIND_MASK           0x00000003u
#define RL_LLC_CMD_CTRL_SF_SHIFT            2u
#define RL_LLC_CMD_CTRL_SF_MASK             0x00000004u
#define RL_LLC_CMD_CTRL_FREE_SRC_SHIFT      3u
#define RL_LLC_CMD_CTRL_FREE_SRC_MASK       0x00000008u
#define RL_LLC_CMD_CTRL_DOMAIN_SHIFT        8u
#define RL_LLC_CMD_CTRL_DOMAIN_MASK         0x00003F00u
#define RL_LLC_CMD_CTRL_NEW_OWNER_SHIFT     16u
#define RL_LLC_CMD_CTRL_NEW_OWNER_MASK      0x003F0000u
#define RL_LLC_CMD_CTRL_GROUP_SHIFT         24u
#define RL_LLC_CMD_CTRL_GROUP_MASK          0x03000000u

#define RL_LLC_CMD_KIND_MIGRATE             0u
#define RL_LLC_CMD_KIND_MIGRATE_RELEASE     1u
#define RL_LLC_CMD_KIND_FLUSH_DOMAIN        2u

#define RL_LLC_CMD_SRC_OFFSET               0x0054u
#define RL_LLC_CMD_SRC_CHUNK_SHIFT          0u
#define RL_LLC_CMD_SRC_CHUNK_MASK           0x0000007Fu
#define RL_LLC_CMD_SRC_COLUMN_SHIFT         8u
#define RL_LLC_CMD_SRC_COLUMN_MASK          0x00000300u
#define RL_LLC_CMD_SRC_LCHUNK_SHIFT         16u
#define RL_LLC_CMD_SRC_LCHUNK_MASK          0x007F0000u

#define RL_LLC_CMD_DST_OFFSET               0x0058u
#define RL_LLC_CMD_DST_CHUNK_SHIFT          0u
#define RL_LLC_CMD_DST_CHUNK_MASK           0x0000007Fu
#define RL_LLC_CMD_DST_COLUMN_SHIFT         8u
#define RL_LLC_CMD_DST_COLUMN_MASK          0x00000300u

#define RL_LLC_CMD_STATUS_OFFSET            0x005Cu
#define RL_LLC_CMD_STATUS_QUEUED_SHIFT      0u
#define RL_LLC_CMD_STATUS_QUEUED_MASK       0x0000000Fu
#define RL_LLC_CMD_STATUS_RESULTS_SHIFT     8u
#define RL_LLC_CMD_STATUS_RESULTS_MASK      0x00000F00u
#define RL_LLC_CMD_STATUS_NEXT_TAG_SHIFT    16u
#define RL_LLC_CMD_STATUS_NEXT_TAG_MASK     0x00FF0000u

#define RL_LLC_CMD_RESULT_OFFSET            0x0060u
#define RL_LLC_CMD_RESULT_STATUS_SHIFT      0u
#define RL_LLC_CMD_RESULT_STATUS_MASK       0x00000007u
#define RL_LLC_CMD_RESULT_KIND_SHIFT        4u
#define RL_LLC_CMD_RESULT_KIND_MASK         0x00000030u
#define RL_LLC_CMD_RESULT_DOMAIN_SHIFT      8u
#define RL_LLC_CMD_RESULT_DOMAIN_MASK       0x00003F00u
#define RL_LLC_CMD_RESULT_TAG_SHIFT         16u
#define RL_LLC_CMD_RESULT_TAG_MASK          0x00FF0000u
#define RL_LLC_CMD_RESULT_VALID_SHIFT       31u
#define RL_LLC_CMD_RESULT_VALID_MASK        0x80000000u

#define RL_LLC_CMD_OK                       0u
#define RL_LLC_CMD_ERR_RULE                 1u
#define RL_LLC_CMD_ERR_BUDGET               2u
#define RL_LLC_CMD_ERR_OWNER                3u
#define RL_LLC_CMD_ERR_SLOT                 4u
#define RL_LLC_CMD_ERR_COLUMNS              5u

#define RL_LLC_CMD_QUEUE_DEPTH              8u

/* Profiling */
#define RL_LLC_PROF_CTRL_OFFSET             0x0070u
#define RL_LLC_PROF_CTRL_ENABLE_SHIFT       0u
#define RL_LLC_PROF_CTRL_ENABLE_MASK        0x00000001u

#define RL_LLC_PROF_INTERVAL_OFFSET         0x0074u
#define RL_LLC_PROF_INTERVAL_CYCLES_SHIFT   0u
#define RL_LLC_PROF_INTERVAL_CYCLES_MASK    0xFFFFFFFFu
#define RL_LLC_PROF_INTERVAL_RESET          0x00100000u
#define RL_LLC_PROF_INTERVAL_MIN            64u

#define RL_LLC_PROF_STATUS_OFFSET           0x0078u
#define RL_LLC_PROF_STATUS_INTERVALS_SHIFT  0u
#define RL_LLC_PROF_STATUS_INTERVALS_MASK   0x0000FFFFu

/* Error logs */
#define RL_LLC_ERR_MASK_OFFSET              0x0080u
#define RL_LLC_ERR_MASK_RESET               0x000007FFu

#define RL_LLC_ERR_KINDS                    11u
#define RL_LLC_ERR_STRIDE                   0x10u
#define RL_LLC_ERR_COUNT_OFFSET(k)          (0x0100u + RL_LLC_ERR_STRIDE * (k))
#define RL_LLC_ERR_INFO_OFFSET(k)           (0x0104u + RL_LLC_ERR_STRIDE * (k))
#define RL_LLC_ERR_ADDR_LO_OFFSET(k)        (0x0108u + RL_LLC_ERR_STRIDE * (k))
#define RL_LLC_ERR_ADDR_HI_OFFSET(k)        (0x010Cu + RL_LLC_ERR_STRIDE * (k))

#define RL_LLC_ERR_COUNT_COUNT_SHIFT        0u
#define RL_LLC_ERR_COUNT_COUNT_MASK         0x0000FFFFu
#define RL_LLC_ERR_INFO_SET_SHIFT           0u
#define RL_LLC_ERR_INFO_SET_MASK            0x000007FFu
#define RL_LLC_ERR_INFO_WAY_SHIFT           16u
#define RL_LLC_ERR_INFO_WAY_MASK            0x000F0000u
#define RL_LLC_ERR_INFO_DOMAIN_SHIFT        24u
#define RL_LLC_ERR_INFO_DOMAIN_MASK         0x3F000000u
#define RL_LLC_ERR_INFO_VALID_SHIFT         31u
#define RL_LLC_ERR_INFO_VALID_MASK          0x80000000u
#define RL_LLC_ERR_ADDR_LO_LINE_SHIFT       0u
#define RL_LLC_ERR_ADDR_LO_LINE_MASK        0xFFFFFFFFu
#define RL_LLC_ERR_ADDR_HI_LINE_SHIFT       0u
#define RL_LLC_ERR_ADDR_HI_LINE_MASK        0x000003FFu

#define RL_LLC_ERR_TAG_CORRECTED            0u
#define RL_LLC_ERR_TAG_UNCORRECTED          1u
#define RL_LLC_ERR_SF_CORRECTED             2u
#define RL_LLC_ERR_SF_UNCORRECTED           3u
#define RL_LLC_ERR_DATA_CORRECTED           4u
#define RL_LLC_ERR_DATA_UNCORRECTED         5u
#define RL_LLC_ERR_POISON_TO_MEMORY         6u
#define RL_LLC_ERR_WB_NON_RESIDENT          7u
#define RL_LLC_ERR_REQUEST                  8u
#define RL_LLC_ERR_AXI_RESPONSE             9u
#define RL_LLC_ERR_REGISTER                 10u

/* Budgets and reservations */
#define RL_LLC_BUDGET_OFFSET(d)             (0x0400u + 4u * (d))
#define RL_LLC_BUDGET_UNITS_SHIFT           0u
#define RL_LLC_BUDGET_UNITS_MASK            0x0000FFFFu

#define RL_LLC_RESERVE_OFFSET(d)            (0x0600u + 4u * (d))
#define RL_LLC_RESERVE_TRACKERS_SHIFT       0u
#define RL_LLC_RESERVE_TRACKERS_MASK        0x0000003Fu

/* Profile snapshots */
#define RL_LLC_SNAP_COUNTERS                10u
#define RL_LLC_SNAP_DOMAIN_STRIDE           0x40u
#define RL_LLC_SNAP_OFFSET(d, c)            (0x1000u + RL_LLC_SNAP_DOMAIN_STRIDE * (d) + 4u * (c))
#define RL_LLC_SNAP_ALL_ACCESSES            0u
#define RL_LLC_SNAP_ALL_MISSES              1u
#define RL_LLC_SNAP_GROUP_ACCESSES(g)       (2u + 2u * (g))
#define RL_LLC_SNAP_GROUP_MISSES(g)         (3u + 2u * (g))

#endif /* RL_LLC_REGS_H */
