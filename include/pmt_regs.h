/* =============================================================================
 * pmt_regs.h : register offsets and fields of Piemontite-FRB
 * ============================================================================= */

#ifndef PMT_REGS_H
#define PMT_REGS_H

/* Identification and global */
#define PMT_REG_ID                             0x0000u
#define PMT_REG_VERSION                        0x0004u
#define PMT_REG_BUILD                          0x0008u
#define PMT_REG_SCRATCH                        0x000Cu
#define PMT_REG_STATUS                         0x0010u
#define PMT_REG_SCRUB_INTERVAL                 0x0014u

/* Interrupts */
#define PMT_REG_IRQ_STATUS                     0x0020u
#define PMT_REG_IRQ_ENABLE                     0x0024u
#define PMT_REG_IRQ_PENDING                    0x0028u
#define PMT_REG_IRQ_FORCE                      0x002Cu

/* Commit and measurement */
#define PMT_REG_COMMIT_CONTROL                 0x0030u
#define PMT_REG_COMMIT_BLOCK                   0x0034u
#define PMT_REG_MEASURE_CONTROL                0x0040u
#define PMT_REG_MEASURE_CYCLES                 0x0044u
#define PMT_REG_MEASURE_BUSY                   0x0048u

/* Network */
#define PMT_REG_NET_MAC_LOW                    0x0080u
#define PMT_REG_NET_MAC_HIGH                   0x0084u
#define PMT_REG_NET_IP                         0x0088u
#define PMT_REG_NET_UDP_PORT                   0x008Cu
#define PMT_REG_NET_PORT_VID                   0x0090u

/* Reorder window */
#define PMT_REG_ROB_MAX_JUMP                   0x00A0u
#define PMT_REG_ROB_BEAM_TIMEOUT               0x00A4u
#define PMT_REG_ROB_RESYNC_BEAMS               0x00A8u

/* DRAM geometry */
#define PMT_REG_MEM_INPUT_BASE_LOW             0x00C0u
#define PMT_REG_MEM_INPUT_BASE_HIGH            0x00C4u
#define PMT_REG_MEM_SUBBAND_BASE_LOW           0x00C8u
#define PMT_REG_MEM_SUBBAND_BASE_HIGH          0x00CCu
#define PMT_REG_MEM_RING_BLOCKS                0x00D0u
#define PMT_REG_MEM_RESPONSE_TIMEOUT           0x00D4u

/* Coincidence and host ring */
#define PMT_REG_OUT_VETO_BEAMS                 0x0100u
#define PMT_REG_OUT_DECIDE_DEADLINE            0x0104u
#define PMT_REG_OUT_TRIGGER_HOLDOFF            0x0108u
#define PMT_REG_OUT_COINCIDENCE_BINS           0x010Cu
#define PMT_REG_RING_BASE_LOW                  0x0120u
#define PMT_REG_RING_BASE_HIGH                 0x0124u
#define PMT_REG_RING_ENTRIES                   0x0128u
#define PMT_REG_RING_PRODUCER                  0x012Cu
#define PMT_REG_RING_CONSUMER                  0x0130u
#define PMT_REG_RING_COALESCE_COUNT            0x0134u
#define PMT_REG_RING_COALESCE_CYCLES           0x0138u

/* Counters and error log */
#define PMT_REG_COUNTER_INDEX                  0x0140u
#define PMT_REG_COUNTER_DATA                   0x0144u
#define PMT_REG_COUNTER_LOST                   0x0148u
#define PMT_REG_LOG_STATUS                     0x0160u
#define PMT_REG_LOG_HEAD                       0x0164u
#define PMT_REG_LOG_INFO                       0x0168u
#define PMT_REG_LOG_POP                        0x016Cu
#define PMT_REG_LOG_OVERFLOW                   0x0170u

/* Table loading */
#define PMT_REG_PLAN_PAGE                      0x0180u
#define PMT_REG_DELAY_PAGE                     0x0184u
#define PMT_REG_PLAN_COST                      0x0188u
#define PMT_REG_DELAY_COST                     0x018Cu
#define PMT_PLAN_WINDOW                        0x8000u
#define PMT_DELAY_WINDOW                       0xC000u
#define PMT_WINDOW_SIZE                        0x4000u

/* Search settings, two banks */
#define PMT_REG_SEARCH_BANK0                   0x0200u
#define PMT_REG_SEARCH_BANK1                   0x0220u
#define PMT_SEARCH_BANK_STRIDE                 0x0020u
#define PMT_SEARCH_NORMALIZE                   0x0000u
#define PMT_SEARCH_THRESHOLDS                  0x0004u
#define PMT_SEARCH_DETECT                      0x0008u
#define PMT_SEARCH_CLUSTER                     0x000Cu
#define PMT_SEARCH_INITIAL_VARIANCE            0x0010u
#define PMT_SEARCH_DETECT_RESET                0x0014u

/* Channel mask, NUM_CHANNELS / 32 words per bank */
#define PMT_REG_CHANNEL_MASK0                  0x0600u
#define PMT_REG_CHANNEL_MASK1                  0x0680u
#define PMT_CHANNEL_MASK_STRIDE                0x0080u

/* Binding table */
#define PMT_REG_BINDING0                       0x0400u
#define PMT_BINDING_STRIDE                     0x0010u
#define PMT_BINDING_MAC_LOW                    0x0000u
#define PMT_BINDING_MAC_HIGH                   0x0004u
#define PMT_BINDING_VID                        0x0008u
#define PMT_BINDING_BEAMS                      0x000Cu

/* Field masks and shifts */
#define PMT_ID_VALUE                           0x504D5446u
#define PMT_VERSION_VALUE                      0x00010000u
#define PMT_BUILD_BEAMS_MASK                   0x000000FFu
#define PMT_BUILD_SUBBANDS_MASK                0x0000FF00u
#define PMT_BUILD_SUBBANDS_SHIFT               8u
#define PMT_BUILD_GROUPS_MASK                  0x00FF0000u
#define PMT_BUILD_GROUPS_SHIFT                 16u
#define PMT_BUILD_COINCIDENCE                  0x01000000u
#define PMT_BUILD_ZERO_DM                      0x02000000u
#define PMT_STATUS_FATAL                       0x00000001u
#define PMT_STATUS_COMMIT_PENDING              0x00000002u
#define PMT_STATUS_CURRENT_BANK                0x00000004u
#define PMT_STATUS_COUNTERS_READY              0x00000008u
#define PMT_STATUS_PLAN_BUSY                   0x00000010u
#define PMT_STATUS_DELAY_BUSY                  0x00000020u
#define PMT_STATUS_PLAN_ERROR                  0x00000040u
#define PMT_STATUS_DELAY_ERROR                 0x00000080u
#define PMT_STATUS_READY                       0x00000100u
#define PMT_STATUS_BANK_BUSY                   0x00000200u
#define PMT_IRQ_RECORDS                        0x00000001u
#define PMT_IRQ_LOG                            0x00000002u
#define PMT_IRQ_LOG_OVERFLOW                   0x00000004u
#define PMT_IRQ_FATAL                          0x00000008u
#define PMT_IRQ_COMMIT                         0x00000010u
#define PMT_IRQ_TABLE_ERROR                    0x00000020u
#define PMT_IRQ_ECC                            0x00000040u
#define PMT_IRQ_REJECT                         0x00000080u
#define PMT_IRQ_ALL                            0x000000FFu
#define PMT_COMMIT_START                       0x00000001u
#define PMT_COMMIT_NEW_EPOCH                   0x00000002u
#define PMT_COMMIT_CURRENT_BANK                0x00000004u
#define PMT_COMMIT_BLOCK_MASK                  0x07FFFFFFu
#define PMT_MEASURE_RUN                        0x00000001u
#define PMT_MEASURE_CLEAR                      0x00000002u
#define PMT_NET_MAC_HIGH_MASK                  0x0000FFFFu
#define PMT_NET_UDP_PORT_MASK                  0x0000FFFFu
#define PMT_NET_PORT_VID_MASK                  0x00000FFFu
#define PMT_ROB_MAX_JUMP_MASK                  0x0000FFFFu
#define PMT_ROB_RESYNC_BEAMS_MASK              0x0000000Fu
#define PMT_MEM_BASE_HIGH_MASK                 0x000000FFu
#define PMT_MEM_RING_SLOTS_MASK                0x000000FFu
#define PMT_MEM_MAX_DELAY_MASK                 0x0000FF00u
#define PMT_MEM_MAX_DELAY_SHIFT                8u
#define PMT_MEM_RESPONSE_TIMEOUT_MASK          0x0000FFFFu
#define PMT_OUT_VETO_BEAMS_MASK                0x000000FFu
#define PMT_OUT_TRIGGER_HOLDOFF_MASK           0x0000FFFFu
#define PMT_OUT_TIME_SHIFT_MASK                0x00000003u
#define PMT_OUT_TRIAL_SHIFT_MASK               0x00000F00u
#define PMT_OUT_TRIAL_SHIFT_SHIFT              8u
#define PMT_RING_BASE_LOW_MASK                 0xFFFFFFE0u
#define PMT_RING_COALESCE_COUNT_MASK           0x0000FFFFu
#define PMT_COUNTER_BEAM_MASK                  0x000000FFu
#define PMT_COUNTER_ID_MASK                    0x00001F00u
#define PMT_COUNTER_ID_SHIFT                   8u
#define PMT_COUNTER_UNIT_MASK                  0x000F0000u
#define PMT_COUNTER_UNIT_SHIFT                 16u
#define PMT_COUNTER_AUTO_INCREMENT             0x80000000u
#define PMT_LOG_COUNT_MASK                     0x0000FFFFu
#define PMT_LOG_BEAM_MASK                      0x000000FFu
#define PMT_LOG_CODE_MASK                      0x0000FF00u
#define PMT_LOG_CODE_SHIFT                     8u
#define PMT_LOG_UNIT_MASK                      0x000F0000u
#define PMT_LOG_UNIT_SHIFT                     16u
#define PMT_LOG_VALID                          0x80000000u
#define PMT_PAGE_MASK                          0x0000000Fu
#define PMT_NORMALIZE_MEAN_SHIFT_MASK          0x0000000Fu
#define PMT_NORMALIZE_VARIANCE_SHIFT_MASK      0x000000F0u
#define PMT_NORMALIZE_VARIANCE_SHIFT_SHIFT     4u
#define PMT_NORMALIZE_CLIP_MASK                0x00007F00u
#define PMT_NORMALIZE_CLIP_SHIFT               8u
#define PMT_NORMALIZE_ZERO_DM                  0x00010000u
#define PMT_THRESHOLD_CANDIDATE_MASK           0x0000FFFFu
#define PMT_THRESHOLD_TRIGGER_MASK             0xFFFF0000u
#define PMT_THRESHOLD_TRIGGER_SHIFT            16u
#define PMT_DETECT_MIN_FRACTION_MASK           0x000000FFu
#define PMT_DETECT_BASELINE_SHIFT_MASK         0x00000F00u
#define PMT_DETECT_BASELINE_SHIFT_SHIFT        8u
#define PMT_DETECT_HOLD_LIMIT_MASK             0x00003000u
#define PMT_DETECT_HOLD_LIMIT_SHIFT            12u
#define PMT_CLUSTER_TRIAL_GAP_MASK             0x0000FFFFu
#define PMT_CLUSTER_TIME_GAP_MASK              0x00FF0000u
#define PMT_CLUSTER_TIME_GAP_SHIFT             16u
#define PMT_DETECT_MEAN_RESET_MASK             0x0000FFFFu
#define PMT_DETECT_VARIANCE_RESET_MASK         0xFFFF0000u
#define PMT_DETECT_VARIANCE_RESET_SHIFT        16u
#define PMT_BINDING_MAC_HIGH_MASK              0x0000FFFFu
#define PMT_BINDING_VID_MASK                   0x00000FFFu
#define PMT_BINDING_BEAM_FIRST_MASK            0x000000FFu
#define PMT_BINDING_BEAM_LAST_MASK             0x0000FF00u
#define PMT_BINDING_BEAM_LAST_SHIFT            8u
#define PMT_BINDING_VALID                      0x80000000u

/* Unit numbers of the counter index and the error log */
#define PMT_UNIT_ING                           1u
#define PMT_UNIT_ROB                           2u
#define PMT_UNIT_NRM                           3u
#define PMT_UNIT_MEM                           4u
#define PMT_UNIT_SB1                           5u
#define PMT_UNIT_SB2                           6u
#define PMT_UNIT_BOX                           7u
#define PMT_UNIT_CND                           8u
#define PMT_UNIT_COI                           9u
#define PMT_UNIT_DMA                           10u
#define PMT_UNIT_CSR                           11u

/* Register block's own counter ids, all on beam 0 */
#define PMT_CSR_COUNT_WRITE_REJECTED           0u
#define PMT_CSR_COUNT_COMMIT_REJECTED          1u
#define PMT_CSR_COUNT_PLAN_LOAD_ERROR          2u
#define PMT_CSR_COUNT_DELAY_LOAD_ERROR         3u
#define PMT_CSR_COUNT_ECC_CORRECTED            4u
#define PMT_CSR_COUNT_ECC_UNCORRECTABLE        11u
#define PMT_CSR_COUNT_COUNTER_RESTARTED        18u
#define PMT_CSR_COUNT_COMMIT_DONE              19u
#define PMT_CSR_COUNT_ECC_CORRECTED_COI        20u
#define PMT_CSR_COUNT_ECC_UNCORRECTABLE_COI    21u

/* Register block's own log codes */
#define PMT_CSR_LOG_WRITE_REJECTED             0x01u
#define PMT_CSR_LOG_COMMIT_REJECTED            0x02u
#define PMT_CSR_LOG_TABLE_LOAD_ERROR           0x03u
#define PMT_CSR_LOG_ECC_UNCORRECTABLE          0x04u
#define PMT_CSR_LOG_COUNTER_RESTARTED          0x05u

/* Coincidence counter ids (per beam) and log codes */
#define PMT_COI_COUNT_RECORDS_VETOED           0u
#define PMT_COI_COUNT_TRIGGERS_SENT            1u
#define PMT_COI_COUNT_TRIGGERS_HELD_OFF        2u
#define PMT_COI_COUNT_TRIGGERS_DROPPED         3u
#define PMT_COI_COUNT_MAP_ERRORS               4u
#define PMT_COI_COUNT_MAP_STALE                5u
#define PMT_COI_COUNT_RECORDS_LOST             6u
#define PMT_COI_COUNT_BLOCKS_LATE              7u
#define PMT_COI_COUNT_BLOCKS_DEADLINE          8u
#define PMT_COI_COUNT_BLOCKS_FORCED            9u
#define PMT_COI_COUNT_CHAIN_ERRORS             10u
#define PMT_COI_COUNT_CHAINS_MISSING           11u
#define PMT_COI_LOG_MAP_READ                   0x01u
#define PMT_COI_LOG_MAP_MARK                   0x02u
#define PMT_COI_LOG_RECORD_LOST                0x03u
#define PMT_COI_LOG_CHAIN_READ                 0x04u

/* Host ring counter ids (per beam) and log codes */
#define PMT_DMA_COUNT_RECORDS_WRITTEN          0u
#define PMT_DMA_COUNT_DROP_RING_FULL           1u
#define PMT_DMA_COUNT_DROP_FIFO_FULL           2u
#define PMT_DMA_COUNT_DROP_DISABLED            3u
#define PMT_DMA_COUNT_WRITE_ERROR              4u
#define PMT_DMA_LOG_WRITE_ERROR                0x01u
#define PMT_DMA_LOG_COUNT_LOST                 0x02u

/* Address helpers */
#define PMT_REG_SEARCH(bank, reg)    (PMT_REG_SEARCH_BANK0 + (bank) * PMT_SEARCH_BANK_STRIDE + (reg))
#define PMT_REG_CHANNEL_MASK(bank, word) \
  (PMT_REG_CHANNEL_MASK0 + (bank) * PMT_CHANNEL_MASK_STRIDE + 4u * (word))
#define PMT_REG_BINDING(entry, reg)  (PMT_REG_BINDING0 + (entry) * PMT_BINDING_STRIDE + (reg))
#define PMT_COUNTER_INDEX(unit, id, beam) \
  (((unsigned)(unit) << PMT_COUNTER_UNIT_SHIFT) | ((unsigned)(id) << PMT_COUNTER_ID_SHIFT) | (unsigned)(beam))

#endif
