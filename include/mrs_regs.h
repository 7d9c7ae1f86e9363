/* Mersing-RSP register map */

#ifndef MRS_REGS_H
#define MRS_REGS_H

/* Control and status */
#define MRS_ID                      0x000u
#define MRS_VERSION                 0x004u
#define MRS_CTRL                    0x008u
#define MRS_COMMIT                  0x00Cu
#define MRS_STATUS                  0x010u
#define MRS_IRQ_STATUS              0x014u
#define MRS_IRQ_ENABLE              0x018u
#define MRS_BANK_BUSY               0x01Cu
#define MRS_ERR_INJECT              0x020u
#define MRS_FRAME_NUMBER            0x024u
#define MRS_ABORTED_FRAME           0x028u

#define MRS_ID_VALUE                0x4D525350u
#define MRS_VERSION_MAJOR_SHIFT     16
#define MRS_VERSION_MAJOR_MASK      (0xFFFFu << 16)
#define MRS_VERSION_MINOR_SHIFT     0
#define MRS_VERSION_MINOR_MASK      (0xFFFFu << 0)

#define MRS_CTRL_ENABLE             (1u << 0)
#define MRS_CTRL_END_FRAME          (1u << 8)
#define MRS_CTRL_ABORT_POST         (1u << 9)
#define MRS_COMMIT_PENDING          (1u << 0)

#define MRS_STATUS_RANGE_ACTIVE     (1u << 0)
#define MRS_STATUS_POST_ACTIVE      (1u << 1)
#define MRS_STATUS_FRAMES_LIVE_SHIFT 2
#define MRS_STATUS_FRAMES_LIVE_MASK (3u << 2)

/* Interrupt bits */
#define MRS_IRQ_FRAME_DONE          (1u << 0)
#define MRS_IRQ_CHIRP_DROP          (1u << 1)
#define MRS_IRQ_AXI_WRITE_ERROR     (1u << 2)
#define MRS_IRQ_AXI_READ_ERROR      (1u << 3)
#define MRS_IRQ_ECC_DOUBLE          (1u << 4)
#define MRS_IRQ_LIST_OVERFLOW       (1u << 5)
#define MRS_IRQ_FRAME_OVERRUN       (1u << 6)
#define MRS_IRQ_CONFIG_ERROR        (1u << 7)
#define MRS_IRQ_ECC_SINGLE          (1u << 8)
#define MRS_IRQ_FFT_OVERFLOW        (1u << 9)
#define MRS_IRQ_EXTRA_SAMPLES       (1u << 10)

/* Bank busy fields */
#define MRS_BANK_BUSY_RANGE_WINDOW_SHIFT   0
#define MRS_BANK_BUSY_DOPPLER_WINDOW_SHIFT 4
#define MRS_BANK_BUSY_CALIBRATION_SHIFT    8
#define MRS_BANK_BUSY_ARRAY_MAP_SHIFT      12
#define MRS_BANK_BUSY_RANGE_WINDOW_MASK    (0x3u << 0)
#define MRS_BANK_BUSY_DOPPLER_WINDOW_MASK  (0xFu << 4)
#define MRS_BANK_BUSY_CALIBRATION_MASK     (0xFu << 8)
#define MRS_BANK_BUSY_ARRAY_MAP_MASK       (0xFu << 12)

/* Error injection */
#define MRS_ERR_INJECT_SINGLE       (1u << 0)
#define MRS_ERR_INJECT_DOUBLE       (1u << 1)
#define MRS_ERR_INJECT_CHIRP_BUFFER (1u << 4)
#define MRS_ERR_INJECT_REORDER_0    (1u << 5)
#define MRS_ERR_INJECT_REORDER_1    (1u << 6)

/* Shadowed profile */
#define MRS_LANE_MASK               0x100u
#define MRS_CHIRP_PROFILE           0x104u
#define MRS_RANGE_BINS              0x108u
#define MRS_GROUP                   0x10Cu
#define MRS_RANGE_SCHEDULE          0x110u
#define MRS_DOPPLER_SCHEDULE        0x114u
#define MRS_AZIMUTH_SCHEDULE        0x118u
#define MRS_ELEVATION_SCHEDULE      0x11Cu
#define MRS_INGEST_CTRL             0x120u
#define MRS_TABLE_SELECT            0x124u
#define MRS_CFAR_CTRL               0x128u
#define MRS_CFAR_RANGE_WINDOW       0x12Cu
#define MRS_CFAR_RANGE_OFFSET       0x130u
#define MRS_CFAR_DOPPLER_WINDOW     0x134u
#define MRS_CFAR_DOPPLER_OFFSET     0x138u
#define MRS_ANGLE_CTRL              0x13Cu
#define MRS_PHASE_STEP              0x140u
#define MRS_FRAME_CTRL              0x144u
#define MRS_RANGE_CUBE_BASE_0_LO    0x150u
#define MRS_RANGE_CUBE_BASE_0_HI    0x154u
#define MRS_RANGE_CUBE_BASE_1_LO    0x158u
#define MRS_RANGE_CUBE_BASE_1_HI    0x15Cu
#define MRS_RANGE_CUBE_BASE_2_LO    0x160u
#define MRS_RANGE_CUBE_BASE_2_HI    0x164u
#define MRS_DOPPLER_CUBE_BASE_LO    0x168u
#define MRS_DOPPLER_CUBE_BASE_HI    0x16Cu
#define MRS_LIST_BASE_0_LO          0x170u
#define MRS_LIST_BASE_0_HI          0x174u
#define MRS_LIST_BASE_1_LO          0x178u
#define MRS_LIST_BASE_1_HI          0x17Cu
#define MRS_DDM_CTRL                0x180u
#define MRS_DDM_BANDS_LO            0x184u
#define MRS_DDM_BANDS_HI            0x188u

/* Profile fields */
#define MRS_LANE_MASK_MASK_SHIFT                 0
#define MRS_LANE_MASK_MASK_MASK                  0xFFFFu
#define MRS_CHIRP_PROFILE_RANGE_LOG_SIZE_SHIFT   0
#define MRS_CHIRP_PROFILE_RANGE_LOG_SIZE_MASK    (0xFu << 0)
#define MRS_CHIRP_PROFILE_TX_SLOTS_SHIFT         4
#define MRS_CHIRP_PROFILE_TX_SLOTS_MASK          (0xFu << 4)
#define MRS_CHIRP_PROFILE_LOG_LOOPS_SHIFT        8
#define MRS_CHIRP_PROFILE_LOG_LOOPS_MASK         (0xFu << 8)
#define MRS_RANGE_BINS_BIN_START_SHIFT           0
#define MRS_RANGE_BINS_BIN_START_MASK            (0xFFFu << 0)
#define MRS_RANGE_BINS_BIN_COUNT_SHIFT           16
#define MRS_RANGE_BINS_BIN_COUNT_MASK            (0x1FFFu << 16)
#define MRS_GROUP_CHIRPS_SHIFT                   0
#define MRS_GROUP_CHIRPS_MASK                    (0xFFFu << 0)
#define MRS_GROUP_COUNT_SHIFT                    16
#define MRS_GROUP_COUNT_MASK                     (0x1FFFu << 16)
#define MRS_SCHEDULE_STAGE_SHIFT(stage)          (2u * (stage))
#define MRS_SCHEDULE_STAGE_MASK(stage)           (0x3u << (2u * (stage)))
#define MRS_SCHEDULE_OUT_SHIFT_SHIFT             16
#define MRS_SCHEDULE_OUT_SHIFT_MASK              (0xFu << 16)
#define MRS_INGEST_DC_ENABLE                     (1u << 0)
#define MRS_INGEST_RANGE_WINDOW_ENABLE           (1u << 1)
#define MRS_INGEST_DOPPLER_WINDOW_ENABLE         (1u << 2)
#define MRS_INGEST_BLANK_ENABLE                  (1u << 3)
#define MRS_INGEST_BLANK_THRESHOLD_SHIFT         16
#define MRS_INGEST_BLANK_THRESHOLD_MASK          (0xFFFFu << 16)
#define MRS_TABLE_RANGE_WINDOW_BANK              (1u << 0)
#define MRS_TABLE_RANGE_WINDOW_BANK_SHIFT        0
#define MRS_TABLE_RANGE_WINDOW_BANK_MASK         (0x1u << 0)
#define MRS_TABLE_DOPPLER_WINDOW_BANK_SHIFT      4
#define MRS_TABLE_DOPPLER_WINDOW_BANK_MASK       (0x3u << 4)
#define MRS_TABLE_CALIBRATION_BANK_SHIFT         8
#define MRS_TABLE_CALIBRATION_BANK_MASK          (0x3u << 8)
#define MRS_TABLE_ARRAY_MAP_BANK_SHIFT           12
#define MRS_TABLE_ARRAY_MAP_BANK_MASK            (0x3u << 12)
#define MRS_CFAR_MODE                            (1u << 0)
#define MRS_CFAR_DOPPLER_ENABLE                  (1u << 1)
#define MRS_CFAR_TRAIN_SHIFT                     0
#define MRS_CFAR_TRAIN_MASK                      (0x3Fu << 0)
#define MRS_CFAR_GUARD_SHIFT                     8
#define MRS_CFAR_GUARD_MASK                      (0xFu << 8)
#define MRS_CFAR_RANK_SHIFT                      16
#define MRS_CFAR_RANK_MASK                       (0x7Fu << 16)
#define MRS_CFAR_OFFSET_SHIFT                    0
#define MRS_CFAR_OFFSET_MASK                     (0xFFFFu << 0)
#define MRS_ANGLE_ENABLE                         (1u << 0)
#define MRS_ANGLE_AZIMUTH_LOG_SIZE_SHIFT         4
#define MRS_ANGLE_AZIMUTH_LOG_SIZE_MASK          (0xFu << 4)
#define MRS_ANGLE_ELEVATION_LOG_SIZE_SHIFT       8
#define MRS_ANGLE_ELEVATION_LOG_SIZE_MASK        (0xFu << 8)
#define MRS_PHASE_STEP_SHIFT                     0
#define MRS_PHASE_STEP_MASK                      (0xFFFFFFu << 0)
#define MRS_FRAME_POST_ENABLE                    (1u << 0)
#define MRS_BASE_LO_MASK                         0xFFFFF000u
#define MRS_DDM_ENABLE                           (1u << 0)
#define MRS_DDM_LOG_BANDS_SHIFT                  4
#define MRS_DDM_LOG_BANDS_MASK                   (0x7u << 4)
#define MRS_DDM_TX_COUNT_SHIFT                   8
#define MRS_DDM_TX_COUNT_MASK                    (0xFu << 8)

/* Band of transmitter t, in DDM_BANDS_LO for t below 8 and in DDM_BANDS_HI above */
#define MRS_DDM_BANDS(t)                         (0x184u + 4u * ((t) >> 3))
#define MRS_DDM_BAND_SHIFT(t)                    (4u * ((t) & 7u))
#define MRS_DDM_BAND_MASK(t)                     (0xFu << (4u * ((t) & 7u)))

/* Reset values at the default parameters */
#define MRS_VERSION_RESET                   0x00010000u
#define MRS_CTRL_RESET                      0x00000000u
#define MRS_COMMIT_RESET                    0x00000000u
#define MRS_STATUS_RESET                    0x00000000u
#define MRS_IRQ_STATUS_RESET                0x00000000u
#define MRS_IRQ_ENABLE_RESET                0x00000000u
#define MRS_BANK_BUSY_RESET                 0x00001111u
#define MRS_ERR_INJECT_RESET                0x00000000u
#define MRS_FRAME_NUMBER_RESET              0x00000000u
#define MRS_ABORTED_FRAME_RESET             0x00000000u
#define MRS_LANE_MASK_RESET                 0x0000000Fu
#define MRS_CHIRP_PROFILE_RESET             0x00000438u
#define MRS_RANGE_BINS_RESET                0x01000000u
#define MRS_GROUP_RESET                     0x00030010u
#define MRS_RANGE_SCHEDULE_RESET            0x00080000u
#define MRS_DOPPLER_SCHEDULE_RESET          0x00080000u
#define MRS_AZIMUTH_SCHEDULE_RESET          0x00080000u
#define MRS_ELEVATION_SCHEDULE_RESET        0x00080000u
#define MRS_INGEST_CTRL_RESET               0x00000001u
#define MRS_TABLE_SELECT_RESET              0x00000000u
#define MRS_CFAR_CTRL_RESET                 0x00000002u
#define MRS_CFAR_RANGE_WINDOW_RESET         0x00080208u
#define MRS_CFAR_RANGE_OFFSET_RESET         0x00000300u
#define MRS_CFAR_DOPPLER_WINDOW_RESET       0x00080208u
#define MRS_CFAR_DOPPLER_OFFSET_RESET       0x00000300u
#define MRS_ANGLE_CTRL_RESET                0x00000360u
#define MRS_PHASE_STEP_RESET                0x00000000u
#define MRS_FRAME_CTRL_RESET                0x00000001u
#define MRS_RANGE_CUBE_BASE_0_LO_RESET      0x00000000u
#define MRS_RANGE_CUBE_BASE_0_HI_RESET      0x00000000u
#define MRS_RANGE_CUBE_BASE_1_LO_RESET      0x00000000u
#define MRS_RANGE_CUBE_BASE_1_HI_RESET      0x00000000u
#define MRS_RANGE_CUBE_BASE_2_LO_RESET      0x00000000u
#define MRS_RANGE_CUBE_BASE_2_HI_RESET      0x00000000u
#define MRS_DOPPLER_CUBE_BASE_LO_RESET      0x00000000u
#define MRS_DOPPLER_CUBE_BASE_HI_RESET      0x00000000u
#define MRS_LIST_BASE_0_LO_RESET            0x00000000u
#define MRS_LIST_BASE_0_HI_RESET            0x00000000u
#define MRS_LIST_BASE_1_LO_RESET            0x00000000u
#define MRS_LIST_BASE_1_HI_RESET            0x00000000u
#define MRS_DDM_CTRL_RESET                  0x00000120u
#define MRS_DDM_BANDS_LO_RESET              0x00000000u
#define MRS_DDM_BANDS_HI_RESET              0x00000000u
#define MRS_COUNTER_RESET                   0x00000000u

/* Counters, any write clears */
#define MRS_CHIRPS_STORED           0x200u
#define MRS_CHIRPS_DROPPED          0x204u
#define MRS_DROP_CAUSE              0x208u
#define MRS_EXTRA_SAMPLES           0x20Cu
#define MRS_EXTRA_CHIRPS            0x210u
#define MRS_AXI_WRITE_ERRORS        0x214u
#define MRS_AXI_READ_ERRORS         0x218u
#define MRS_FIRST_WRITE_ERROR_LO    0x21Cu
#define MRS_FIRST_WRITE_ERROR_HI    0x220u
#define MRS_FIRST_READ_ERROR_LO     0x224u
#define MRS_FIRST_READ_ERROR_HI     0x228u
#define MRS_ECC_SINGLE              0x22Cu
#define MRS_ECC_DOUBLE              0x230u
#define MRS_FFT_OVERFLOWS           0x234u
#define MRS_OUTPUT_SATURATIONS      0x238u
#define MRS_FRAMES_DONE             0x23Cu
#define MRS_FRAMES_ABORTED          0x240u
#define MRS_CONFIG_ERRORS           0x244u
#define MRS_LIST_OVERFLOWS          0x248u
#define MRS_BUSY_CYCLES_0           0x24Cu
#define MRS_BUSY_CYCLES_1           0x250u
#define MRS_BLANKED_SAMPLES         0x254u

/* DROP_CAUSE bits, a dropped chirp sets every cause that applies to it */
#define MRS_DROP_NO_BUFFER          (1u << 0)
#define MRS_DROP_SHORT              (1u << 1)
#define MRS_DROP_TX_SLOT            (1u << 2)
#define MRS_DROP_SPACING            (1u << 3)
#define MRS_DROP_MISSING            (1u << 4)

/* Table windows */
#define MRS_RANGE_WINDOW(bank, k)   (0x4000u + 0x2000u * (bank) + 4u * (k))
#define MRS_DOPPLER_WINDOW(bank, k) (0x8000u + 0x400u * (bank) + 4u * (k))
#define MRS_CALIBRATION(bank, v)    (0x9000u + 0x400u * (bank) + 4u * (v))
#define MRS_ARRAY_MAP(bank, v)      (0xA000u + 0x400u * (bank) + 4u * (v))
#define MRS_ARRAY_MAP_AZIMUTH_SHIFT     0
#define MRS_ARRAY_MAP_AZIMUTH_MASK      0xFFu
#define MRS_ARRAY_MAP_ELEVATION_SHIFT   8
#define MRS_ARRAY_MAP_ELEVATION_MASK    (0x1Fu << 8)
#define MRS_ARRAY_MAP_ENABLE            (1u << 31)
#define MRS_WINDOW_COEFFICIENT_MASK     0x3FFFFu
#define MRS_CALIBRATION_REAL_SHIFT      0
#define MRS_CALIBRATION_REAL_MASK       0xFFFFu
#define MRS_CALIBRATION_IMAGINARY_SHIFT 16
#define MRS_CALIBRATION_IMAGINARY_MASK  (0xFFFFu << 16)

/* List header, bit positions in the 256-bit beat */
#define MRS_HEADER_FRAME_NUMBER_BIT     0
#define MRS_HEADER_COUNT_BIT            32
#define MRS_HEADER_COUNT_WIDTH          13
#define MRS_HEADER_OVERFLOW_BIT         48
#define MRS_HEADER_ABORTED_BIT          49
#define MRS_HEADER_WRITE_ERROR_BIT      50
#define MRS_HEADER_READ_ERROR_BIT       51
#define MRS_HEADER_ECC_DOUBLE_BIT       52
#define MRS_HEADER_CHIRPS_DROPPED_BIT   53
#define MRS_HEADER_FFT_OVERFLOW_BIT     54
#define MRS_HEADER_BLANKED_BIT          55
#define MRS_HEADER_SLOT_BIT             56
#define MRS_HEADER_SLOT_WIDTH           2
#define MRS_HEADER_DROPPED_COUNT_BIT    64
#define MRS_HEADER_EXTRA_PEAKS_BIT      96
#define MRS_HEADER_BLANKED_COUNT_BIT    128
#define MRS_HEADER_BLANKED_COUNT_WIDTH  32

/* Detection record, bit positions in the 256-bit beat */
#define MRS_RECORD_RANGE_BIN_BIT        0
#define MRS_RECORD_DOPPLER_BIN_BIT      16
#define MRS_RECORD_MAP_VALUE_BIT        32
#define MRS_RECORD_STATISTIC_BIT        48
#define MRS_RECORD_FIRST_AZIMUTH_BIT    64
#define MRS_RECORD_FIRST_ELEVATION_BIT  80
#define MRS_RECORD_FIRST_POWER_BIT      96
#define MRS_RECORD_SECOND_AZIMUTH_BIT   128
#define MRS_RECORD_SECOND_ELEVATION_BIT 144
#define MRS_RECORD_SECOND_POWER_BIT     160
#define MRS_RECORD_BIN_WIDTH            16
#define MRS_RECORD_POWER_WIDTH          32
#define MRS_RECORD_READ_ERROR_BIT       192
#define MRS_RECORD_FIRST_VALID_BIT      193
#define MRS_RECORD_SECOND_VALID_BIT     194
#define MRS_RECORD_ROTATION_BIT         195
#define MRS_RECORD_ROTATION_WIDTH       4

#endif
