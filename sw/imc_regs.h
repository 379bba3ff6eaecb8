#ifndef IMC_REGS_H
#define IMC_REGS_H

/* byte offsets on the apb port; masks are in place, not shifted down */

/* registers */
#define IMC_REG_ID                               0x000u
#define IMC_REG_CTRL                             0x004u
#define IMC_REG_STATUS                           0x008u
#define IMC_REG_META_BASE                        0x010u
#define IMC_REG_STACK_BASE                       0x014u
#define IMC_REG_POOL_BASE                        0x018u
#define IMC_REG_POOL_CHUNKS                      0x01Cu
#define IMC_REG_HOST_PAGES                       0x020u
#define IMC_REG_LOW_WM                           0x024u
#define IMC_REG_CRIT_WM                          0x028u
#define IMC_REG_REPACK                           0x02Cu
#define IMC_REG_WQ_WM                            0x030u
#define IMC_REG_FREE_COUNT                       0x034u
#define IMC_REG_LOST_CHUNKS                      0x038u
#define IMC_REG_CMD                              0x040u
#define IMC_REG_CMD_PAGE                         0x044u
#define IMC_REG_CMD_COUNT                        0x048u
#define IMC_REG_CMD_STATUS                       0x04Cu
#define IMC_REG_IRQ_STATUS                       0x050u
#define IMC_REG_IRQ_ENABLE                       0x054u
#define IMC_REG_ERR_LOG                          0x060u
#define IMC_REG_ERR_ADDR_LO                      0x064u
#define IMC_REG_ERR_ADDR_HI                      0x068u
#define IMC_REG_ECC_INJECT                       0x070u

/* id */
#define IMC_ID_MAGIC_SHIFT                       16u
#define IMC_ID_MAGIC_MASK                        0xFFFF0000u
#define IMC_ID_MAJOR_SHIFT                       8u
#define IMC_ID_MAJOR_MASK                        0x0000FF00u
#define IMC_ID_MINOR_SHIFT                       0u
#define IMC_ID_MINOR_MASK                        0x000000FFu

/* ctrl */
#define IMC_CTRL_ENABLE_SHIFT                    0u
#define IMC_CTRL_ENABLE_MASK                     0x00000001u

/* status */
#define IMC_STATUS_INIT_BUSY_SHIFT               0u
#define IMC_STATUS_INIT_BUSY_MASK                0x00000001u
#define IMC_STATUS_INIT_DONE_SHIFT               1u
#define IMC_STATUS_INIT_DONE_MASK                0x00000002u
#define IMC_STATUS_INIT_FAILED_SHIFT             2u
#define IMC_STATUS_INIT_FAILED_MASK              0x00000004u
#define IMC_STATUS_HOST_OPEN_SHIFT               3u
#define IMC_STATUS_HOST_OPEN_MASK                0x00000008u
#define IMC_STATUS_FATAL_SHIFT                   4u
#define IMC_STATUS_FATAL_MASK                    0x00000010u
#define IMC_STATUS_LOW_SHIFT                     5u
#define IMC_STATUS_LOW_MASK                      0x00000020u
#define IMC_STATUS_CRITICAL_SHIFT                6u
#define IMC_STATUS_CRITICAL_MASK                 0x00000040u

/* meta base */
#define IMC_META_BASE_BLOCK_SHIFT                0u
#define IMC_META_BASE_BLOCK_MASK                 0xFFFFFFFFu

/* stack base */
#define IMC_STACK_BASE_BLOCK_SHIFT               0u
#define IMC_STACK_BASE_BLOCK_MASK                0xFFFFFFFFu

/* pool base */
#define IMC_POOL_BASE_CHUNK_SHIFT                0u
#define IMC_POOL_BASE_CHUNK_MASK                 0x1FFFFFFFu

/* pool chunks */
#define IMC_POOL_CHUNKS_COUNT_SHIFT              0u
#define IMC_POOL_CHUNKS_COUNT_MASK               0x1FFFFFFFu

/* host pages */
#define IMC_HOST_PAGES_COUNT_SHIFT               0u
#define IMC_HOST_PAGES_COUNT_MASK                0x0FFFFFFFu

/* low wm */
#define IMC_LOW_WM_CHUNKS_SHIFT                  0u
#define IMC_LOW_WM_CHUNKS_MASK                   0x1FFFFFFFu

/* crit wm */
#define IMC_CRIT_WM_CHUNKS_SHIFT                 0u
#define IMC_CRIT_WM_CHUNKS_MASK                  0x1FFFFFFFu

/* repack */
#define IMC_REPACK_INFL_THRESHOLD_SHIFT          0u
#define IMC_REPACK_INFL_THRESHOLD_MASK           0x0000007Fu
#define IMC_REPACK_MODE_SLACK_SHIFT              8u
#define IMC_REPACK_MODE_SLACK_MASK               0x00000F00u

/* wq wm */
#define IMC_WQ_WM_HIGH_SHIFT                     0u
#define IMC_WQ_WM_HIGH_MASK                      0x000000FFu
#define IMC_WQ_WM_LOW_SHIFT                      8u
#define IMC_WQ_WM_LOW_MASK                       0x0000FF00u

/* free count */
#define IMC_FREE_COUNT_CHUNKS_SHIFT              0u
#define IMC_FREE_COUNT_CHUNKS_MASK               0x1FFFFFFFu

/* lost chunks */
#define IMC_LOST_CHUNKS_COUNT_SHIFT              0u
#define IMC_LOST_CHUNKS_COUNT_MASK               0xFFFFFFFFu

/* cmd */
#define IMC_CMD_KIND_SHIFT                       0u
#define IMC_CMD_KIND_MASK                        0x00000003u
#define IMC_CMD_GO_SHIFT                         31u
#define IMC_CMD_GO_MASK                          0x80000000u

/* cmd page */
#define IMC_CMD_PAGE_PAGE_SHIFT                  0u
#define IMC_CMD_PAGE_PAGE_MASK                   0x07FFFFFFu

/* cmd count */
#define IMC_CMD_COUNT_COUNT_SHIFT                0u
#define IMC_CMD_COUNT_COUNT_MASK                 0x0FFFFFFFu

/* cmd status */
#define IMC_CMD_STATUS_BUSY_SHIFT                0u
#define IMC_CMD_STATUS_BUSY_MASK                 0x00000001u
#define IMC_CMD_STATUS_DONE_SHIFT                1u
#define IMC_CMD_STATUS_DONE_MASK                 0x00000002u
#define IMC_CMD_STATUS_ERROR_SHIFT               2u
#define IMC_CMD_STATUS_ERROR_MASK                0x00000004u
#define IMC_CMD_STATUS_REJECTED_SHIFT            3u
#define IMC_CMD_STATUS_REJECTED_MASK             0x00000008u
#define IMC_CMD_STATUS_SKIPPED_SHIFT             4u
#define IMC_CMD_STATUS_SKIPPED_MASK              0x00000010u

/* err log */
#define IMC_ERR_LOG_KIND_SHIFT                   0u
#define IMC_ERR_LOG_KIND_MASK                    0x0000000Fu
#define IMC_ERR_LOG_VALID_SHIFT                  8u
#define IMC_ERR_LOG_VALID_MASK                   0x00000100u
#define IMC_ERR_LOG_OVERFLOW_SHIFT               9u
#define IMC_ERR_LOG_OVERFLOW_MASK                0x00000200u
#define IMC_ERR_LOG_COUNT_SHIFT                  16u
#define IMC_ERR_LOG_COUNT_MASK                   0xFFFF0000u

/* err addr lo */
#define IMC_ERR_ADDR_LO_ADDR_SHIFT               0u
#define IMC_ERR_ADDR_LO_ADDR_MASK                0xFFFFFFFFu

/* err addr hi */
#define IMC_ERR_ADDR_HI_ADDR_SHIFT               0u
#define IMC_ERR_ADDR_HI_ADDR_MASK                0x0000003Fu

/* ecc inject */
#define IMC_ECC_INJECT_ARM_SHIFT                 0u
#define IMC_ECC_INJECT_ARM_MASK                  0x00000001u
#define IMC_ECC_INJECT_TAG_SHIFT                 1u
#define IMC_ECC_INJECT_TAG_MASK                  0x00000002u
#define IMC_ECC_INJECT_TWO_SHIFT                 2u
#define IMC_ECC_INJECT_TWO_MASK                  0x00000004u
#define IMC_ECC_INJECT_BIT0_SHIFT                4u
#define IMC_ECC_INJECT_BIT0_MASK                 0x00003FF0u
#define IMC_ECC_INJECT_BIT1_SHIFT                16u
#define IMC_ECC_INJECT_BIT1_MASK                 0x03FF0000u

/* reset and fixed values */
#define IMC_ID_VALUE                             0x494D0101u
#define IMC_CRIT_WM_RESET                        16u
#define IMC_REPACK_RESET                         0x00000107u
#define IMC_WQ_WM_RESET                          0x00001030u

/* command kinds */
#define IMC_CMD_KIND_ZERO                        0u
#define IMC_CMD_KIND_DISCARD                     1u
#define IMC_CMD_KIND_REPACK                      2u

/* interrupt causes, for irq_status and irq_enable */
#define IMC_IRQ_LOW_WM_SHIFT                     0u
#define IMC_IRQ_LOW_WM_MASK                      0x00000001u
#define IMC_IRQ_CRIT_WM_SHIFT                    1u
#define IMC_IRQ_CRIT_WM_MASK                     0x00000002u
#define IMC_IRQ_CMD_DONE_SHIFT                   2u
#define IMC_IRQ_CMD_DONE_MASK                    0x00000004u
#define IMC_IRQ_HOST_WR_ERR_SHIFT                3u
#define IMC_IRQ_HOST_WR_ERR_MASK                 0x00000008u
#define IMC_IRQ_META_WB_ERR_SHIFT                4u
#define IMC_IRQ_META_WB_ERR_MASK                 0x00000010u
#define IMC_IRQ_STACK_ERR_SHIFT                  5u
#define IMC_IRQ_STACK_ERR_MASK                   0x00000020u
#define IMC_IRQ_INIT_FAILED_SHIFT                6u
#define IMC_IRQ_INIT_FAILED_MASK                 0x00000040u
#define IMC_IRQ_META_UNCORR_SHIFT                7u
#define IMC_IRQ_META_UNCORR_MASK                 0x00000080u
#define IMC_IRQ_FATAL_SHIFT                      8u
#define IMC_IRQ_FATAL_MASK                       0x00000100u
#define IMC_IRQ_CHUNKS_LOST_SHIFT                9u
#define IMC_IRQ_CHUNKS_LOST_MASK                 0x00000200u
#define IMC_IRQ_REPACK_ERR_SHIFT                 10u
#define IMC_IRQ_REPACK_ERR_MASK                  0x00000400u
#define IMC_IRQ_ALL_MASK                         0x000007FFu

/* error log kinds */
#define IMC_ERR_KIND_NONE                        0u
#define IMC_ERR_KIND_HOST_RD                     1u
#define IMC_ERR_KIND_HOST_WR                     2u
#define IMC_ERR_KIND_RMW_RD                      3u
#define IMC_ERR_KIND_META_FILL                   4u
#define IMC_ERR_KIND_META_WB                     5u
#define IMC_ERR_KIND_STACK_SPILL                 6u
#define IMC_ERR_KIND_STACK_REFILL                7u
#define IMC_ERR_KIND_INIT_WR                     8u
#define IMC_ERR_KIND_META_UNCORR                 9u
#define IMC_ERR_KIND_FATAL_TAG                   10u
#define IMC_ERR_KIND_REPACK_RD                   11u
#define IMC_ERR_KIND_REPACK_WR                   12u
#define IMC_ERR_KIND_CHUNKS_LOST                 13u
#define IMC_ERR_KIND_UNREADABLE                  14u
#define IMC_ERR_KIND_POISONED                    15u

/* statistics counters, 48 bits as lo then hi */
#define IMC_STAT_BASE                            0x100u
#define IMC_STAT_STRIDE                          8u
#define IMC_STAT_COUNT                           31u
#define IMC_STAT_LO_VALUE_SHIFT                  0u
#define IMC_STAT_LO_VALUE_MASK                   0xFFFFFFFFu
#define IMC_STAT_HI_VALUE_SHIFT                  0u
#define IMC_STAT_HI_VALUE_MASK                   0x0000FFFFu
#define IMC_STAT_HOST_RD_TXNS                    0u
#define IMC_STAT_HOST_WR_TXNS                    1u
#define IMC_STAT_HOST_RD_LINES                   2u
#define IMC_STAT_HOST_WR_LINES                   3u
#define IMC_STAT_PARTIAL_WRITES                  4u
#define IMC_STAT_FWD_READS                       5u
#define IMC_STAT_COMP_BYTES                      6u
#define IMC_STAT_COMP_LINES                      7u
#define IMC_STAT_CHUNKS_ALLOC                    8u
#define IMC_STAT_CHUNKS_FREED                    9u
#define IMC_STAT_MAPPED_PAGES                    10u
#define IMC_STAT_INFLATIONS                      11u
#define IMC_STAT_DEFERRALS                       12u
#define IMC_STAT_REPACKS                         13u
#define IMC_STAT_REPACK_ABORTS                   14u
#define IMC_STAT_META_HITS                       15u
#define IMC_STAT_META_MISSES                     16u
#define IMC_STAT_META_FILLS                      17u
#define IMC_STAT_META_WRITEBACKS                 18u
#define IMC_STAT_XB_META_FILL                    19u
#define IMC_STAT_XB_META_WB                      20u
#define IMC_STAT_XB_RMW_READ                     21u
#define IMC_STAT_XB_ALLOC                        22u
#define IMC_STAT_XB_REPACK_RD                    23u
#define IMC_STAT_XB_REPACK_WR                    24u
#define IMC_STAT_XB_INIT                         25u
#define IMC_STAT_ECC_CORRECTED                   26u
#define IMC_STAT_ECC_UNCORRECTED                 27u
#define IMC_STAT_DRAM_ERRORS                     28u
#define IMC_STAT_UNREADABLE                      29u
#define IMC_STAT_RECLAIMS                        30u
#define IMC_REG_STAT_HOST_RD_TXNS_LO             0x100u
#define IMC_REG_STAT_HOST_RD_TXNS_HI             0x104u
#define IMC_REG_STAT_HOST_WR_TXNS_LO             0x108u
#define IMC_REG_STAT_HOST_WR_TXNS_HI             0x10Cu
#define IMC_REG_STAT_HOST_RD_LINES_LO            0x110u
#define IMC_REG_STAT_HOST_RD_LINES_HI            0x114u
#define IMC_REG_STAT_HOST_WR_LINES_LO            0x118u
#define IMC_REG_STAT_HOST_WR_LINES_HI            0x11Cu
#define IMC_REG_STAT_PARTIAL_WRITES_LO           0x120u
#define IMC_REG_STAT_PARTIAL_WRITES_HI           0x124u
#define IMC_REG_STAT_FWD_READS_LO                0x128u
#define IMC_REG_STAT_FWD_READS_HI                0x12Cu
#define IMC_REG_STAT_COMP_BYTES_LO               0x130u
#define IMC_REG_STAT_COMP_BYTES_HI               0x134u
#define IMC_REG_STAT_COMP_LINES_LO               0x138u
#define IMC_REG_STAT_COMP_LINES_HI               0x13Cu
#define IMC_REG_STAT_CHUNKS_ALLOC_LO             0x140u
#define IMC_REG_STAT_CHUNKS_ALLOC_HI             0x144u
#define IMC_REG_STAT_CHUNKS_FREED_LO             0x148u
#define IMC_REG_STAT_CHUNKS_FREED_HI             0x14Cu
#define IMC_REG_STAT_MAPPED_PAGES_LO             0x150u
#define IMC_REG_STAT_MAPPED_PAGES_HI             0x154u
#define IMC_REG_STAT_INFLATIONS_LO               0x158u
#define IMC_REG_STAT_INFLATIONS_HI               0x15Cu
#define IMC_REG_STAT_DEFERRALS_LO                0x160u
#define IMC_REG_STAT_DEFERRALS_HI                0x164u
#define IMC_REG_STAT_REPACKS_LO                  0x168u
#define IMC_REG_STAT_REPACKS_HI                  0x16Cu
#define IMC_REG_STAT_REPACK_ABORTS_LO            0x170u
#define IMC_REG_STAT_REPACK_ABORTS_HI            0x174u
#define IMC_REG_STAT_META_HITS_LO                0x178u
#define IMC_REG_STAT_META_HITS_HI                0x17Cu
#define IMC_REG_STAT_META_MISSES_LO              0x180u
#define IMC_REG_STAT_META_MISSES_HI              0x184u
#define IMC_REG_STAT_META_FILLS_LO               0x188u
#define IMC_REG_STAT_META_FILLS_HI               0x18Cu
#define IMC_REG_STAT_META_WRITEBACKS_LO          0x190u
#define IMC_REG_STAT_META_WRITEBACKS_HI          0x194u
#define IMC_REG_STAT_XB_META_FILL_LO             0x198u
#define IMC_REG_STAT_XB_META_FILL_HI             0x19Cu
#define IMC_REG_STAT_XB_META_WB_LO               0x1A0u
#define IMC_REG_STAT_XB_META_WB_HI               0x1A4u
#define IMC_REG_STAT_XB_RMW_READ_LO              0x1A8u
#define IMC_REG_STAT_XB_RMW_READ_HI              0x1ACu
#define IMC_REG_STAT_XB_ALLOC_LO                 0x1B0u
#define IMC_REG_STAT_XB_ALLOC_HI                 0x1B4u
#define IMC_REG_STAT_XB_REPACK_RD_LO             0x1B8u
#define IMC_REG_STAT_XB_REPACK_RD_HI             0x1BCu
#define IMC_REG_STAT_XB_REPACK_WR_LO             0x1C0u
#define IMC_REG_STAT_XB_REPACK_WR_HI             0x1C4u
#define IMC_REG_STAT_XB_INIT_LO                  0x1C8u
#define IMC_REG_STAT_XB_INIT_HI                  0x1CCu
#define IMC_REG_STAT_ECC_CORRECTED_LO            0x1D0u
#define IMC_REG_STAT_ECC_CORRECTED_HI            0x1D4u
#define IMC_REG_STAT_ECC_UNCORRECTED_LO          0x1D8u
#define IMC_REG_STAT_ECC_UNCORRECTED_HI          0x1DCu
#define IMC_REG_STAT_DRAM_ERRORS_LO              0x1E0u
#define IMC_REG_STAT_DRAM_ERRORS_HI              0x1E4u
#define IMC_REG_STAT_UNREADABLE_LO               0x1E8u
#define IMC_REG_STAT_UNREADABLE_HI               0x1ECu
#define IMC_REG_STAT_RECLAIMS_LO                 0x1F0u
#define IMC_REG_STAT_RECLAIMS_HI                 0x1F4u

#endif
