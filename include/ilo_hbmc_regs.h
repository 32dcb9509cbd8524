/* Iloilo-HBMC register offsets and fields */
#ifndef ILO_HBMC_REGS_H
#define ILO_HBMC_REGS_H

#define ILO_FIELD(shift, width) ((((1u << ((width) - 1)) << 1) - 1u) << (shift))

/* Common registers */
#define ILO_ID               0x000u
#define ILO_VERSION          0x004u
#define ILO_CTRL             0x008u
#define ILO_STATUS           0x00Cu
#define ILO_CMD              0x010u
#define ILO_MRW_ARG          0x014u
#define ILO_INIT_SETTLE      0x018u
#define ILO_TIMING0          0x020u
#define ILO_TIMING1          0x024u
#define ILO_TIMING2          0x028u
#define ILO_TIMING3          0x02Cu
#define ILO_TIMING4          0x030u
#define ILO_TIMING5          0x034u
#define ILO_LATENCY          0x038u
#define ILO_PHY_RD_DELAY     0x03Cu
#define ILO_SCHED0           0x040u
#define ILO_SCHED1           0x044u
#define ILO_SCHED2           0x048u
#define ILO_MR_TABLE(n)      (0x050u + 4u * ((n) / 4u))
#define ILO_SCRUB_CTRL       0x060u
#define ILO_SCRUB_RATE       0x064u
#define ILO_INT_STATUS       0x070u
#define ILO_INT_ENABLE       0x074u

/* Error-log block of each pseudo-channel */
#define ILO_PC_BASE(pc)                 (0x100u + 0x80u * (pc))
#define ILO_PC_CNT_CORRECTED            0x00u
#define ILO_PC_CNT_UNCORRECTABLE        0x04u
#define ILO_PC_CNT_LINK_RETRY           0x08u
#define ILO_PC_CNT_WPE_REPLAY           0x0Cu
#define ILO_PC_CNT_ALERT                0x10u
#define ILO_PC_CNT_LINK_EXHAUSTED       0x14u
#define ILO_PC_CNT_SCRUB_CORRECTED      0x18u
#define ILO_PC_CNT_MERGE_UNCORRECTABLE  0x1Cu
#define ILO_PC_CNT_FATAL                0x20u
#define ILO_PC_SCRUB_POS                0x24u
#define ILO_PC_CNT_WPE_EXHAUSTED        0x28u
#define ILO_PC_FIRST_CE_ADDR            0x30u
#define ILO_PC_FIRST_CE_SYM0            0x34u
#define ILO_PC_FIRST_CE_SYM1            0x38u
#define ILO_PC_FIRST_CE_SYMC            0x3Cu
#define ILO_PC_FIRST_UE_ADDR            0x40u
#define ILO_PC_FIRST_UE_SYM0            0x44u
#define ILO_PC_FIRST_UE_SYM1            0x48u
#define ILO_PC_FIRST_UE_SYMC            0x4Cu
#define ILO_PC_INT_STATUS               0x50u
#define ILO_PC_INT_ENABLE               0x54u
#define ILO_PC_DEAD_PIN                 0x58u
#define ILO_PC_FIRST_ALERT              0x5Cu
#define ILO_PC_REG(pc, off)             (ILO_PC_BASE(pc) + (off))

/* ID and VERSION */
#define ILO_ID_VALUE               0x494C4F48u
#define ILO_VERSION_MINOR_SHIFT    0
#define ILO_VERSION_MINOR_MASK     ILO_FIELD(0, 8)
#define ILO_VERSION_MAJOR_SHIFT    8
#define ILO_VERSION_MAJOR_MASK     ILO_FIELD(8, 8)
#define ILO_VERSION_NUM_PC_SHIFT   16
#define ILO_VERSION_NUM_PC_MASK    ILO_FIELD(16, 4)
#define ILO_VERSION_NUM_SID_SHIFT  20
#define ILO_VERSION_NUM_SID_MASK   ILO_FIELD(20, 4)
#define ILO_VERSION_RESET_LARGE    0x00420100u
#define ILO_VERSION_RESET_SMALL    0x00110100u

/* CTRL */
#define ILO_CTRL_ENABLE              (1u << 0)
#define ILO_CTRL_REF_ENABLE          (1u << 1)
#define ILO_CTRL_REF_MODE            (1u << 2)
#define ILO_CTRL_BANK_HASH           (1u << 3)
#define ILO_CTRL_REF_POSTPONE_SHIFT  4
#define ILO_CTRL_REF_POSTPONE_MASK   ILO_FIELD(4, 4)
#define ILO_CTRL_ALERT_FATAL_SHIFT   8
#define ILO_CTRL_ALERT_FATAL_MASK    ILO_FIELD(8, 4)
#define ILO_CTRL_RESET               0x00000883u

/* STATUS */
#define ILO_STATUS_INIT_DONE              (1u << 0)
#define ILO_STATUS_QUIESCED               (1u << 1)
#define ILO_STATUS_SEQ_BUSY               (1u << 2)
#define ILO_STATUS_TRAIN_BUSY             (1u << 3)
#define ILO_STATUS_TRAIN_TIMEOUT          (1u << 4)
#define ILO_STATUS_ALIGN_FAIL             (1u << 5)
#define ILO_STATUS_SEQ_TIMEOUT            (1u << 6)
#define ILO_STATUS_FATAL_SHIFT            8
#define ILO_STATUS_FATAL_MASK             ILO_FIELD(8, 2)
#define ILO_STATUS_ERROR_UNHANDLED_SHIFT  12
#define ILO_STATUS_ERROR_UNHANDLED_MASK   ILO_FIELD(12, 2)
#define ILO_STATUS_IDLE_SHIFT             16
#define ILO_STATUS_IDLE_MASK              ILO_FIELD(16, 2)

/* CMD and MRW_ARG */
#define ILO_CMD_MRW                   (1u << 0)
#define ILO_CMD_RETRAIN               (1u << 1)
#define ILO_MRW_ARG_ADDR_SHIFT        0
#define ILO_MRW_ARG_ADDR_MASK         ILO_FIELD(0, 4)
#define ILO_MRW_ARG_DATA_SHIFT        8
#define ILO_MRW_ARG_DATA_MASK         ILO_FIELD(8, 8)
#define ILO_MRW_ARG_PC_MASK_SHIFT     16
#define ILO_MRW_ARG_PC_MASK_MASK      ILO_FIELD(16, 2)
#define ILO_MRW_ARG_RESET_LARGE       0x00030000u
#define ILO_MRW_ARG_RESET_SMALL       0x00010000u

/* INIT_SETTLE */
#define ILO_INIT_SETTLE_CYCLES_SHIFT  0
#define ILO_INIT_SETTLE_CYCLES_MASK   ILO_FIELD(0, 16)
#define ILO_INIT_SETTLE_RESET         0x00000100u

/* TIMING0 to TIMING5 */
#define ILO_TIMING0_T_RCD_SHIFT     0
#define ILO_TIMING0_T_RCD_MASK      ILO_FIELD(0, 8)
#define ILO_TIMING0_T_RP_SHIFT      8
#define ILO_TIMING0_T_RP_MASK       ILO_FIELD(8, 8)
#define ILO_TIMING0_T_RAS_SHIFT     16
#define ILO_TIMING0_T_RAS_MASK      ILO_FIELD(16, 8)
#define ILO_TIMING0_T_RC_SHIFT      24
#define ILO_TIMING0_T_RC_MASK       ILO_FIELD(24, 8)
#define ILO_TIMING0_RESET           0x140E0606u

#define ILO_TIMING1_T_RTP_SHIFT     0
#define ILO_TIMING1_T_RTP_MASK      ILO_FIELD(0, 8)
#define ILO_TIMING1_T_WR_SHIFT      8
#define ILO_TIMING1_T_WR_MASK       ILO_FIELD(8, 8)
#define ILO_TIMING1_T_CCD_S_SHIFT   16
#define ILO_TIMING1_T_CCD_S_MASK    ILO_FIELD(16, 8)
#define ILO_TIMING1_T_CCD_L_SHIFT   24
#define ILO_TIMING1_T_CCD_L_MASK    ILO_FIELD(24, 8)
#define ILO_TIMING1_RESET           0x02010A02u

#define ILO_TIMING2_T_RRD_S_SHIFT   0
#define ILO_TIMING2_T_RRD_S_MASK    ILO_FIELD(0, 8)
#define ILO_TIMING2_T_RRD_L_SHIFT   8
#define ILO_TIMING2_T_RRD_L_MASK    ILO_FIELD(8, 8)
#define ILO_TIMING2_T_FAW_SHIFT     16
#define ILO_TIMING2_T_FAW_MASK      ILO_FIELD(16, 8)
#define ILO_TIMING2_T_WTR_S_SHIFT   24
#define ILO_TIMING2_T_WTR_S_MASK    ILO_FIELD(24, 8)
#define ILO_TIMING2_RESET           0x05080302u

#define ILO_TIMING3_T_WTR_L_SHIFT   0
#define ILO_TIMING3_T_WTR_L_MASK    ILO_FIELD(0, 8)
#define ILO_TIMING3_T_RTW_SHIFT     8
#define ILO_TIMING3_T_RTW_MASK      ILO_FIELD(8, 8)
#define ILO_TIMING3_T_RFC_PB_SHIFT  16
#define ILO_TIMING3_T_RFC_PB_MASK   ILO_FIELD(16, 8)
#define ILO_TIMING3_T_RREFD_SHIFT   24
#define ILO_TIMING3_T_RREFD_MASK    ILO_FIELD(24, 8)
#define ILO_TIMING3_RESET           0x04400607u

#define ILO_TIMING4_T_RFC_AB_SHIFT  0
#define ILO_TIMING4_T_RFC_AB_MASK   ILO_FIELD(0, 10)
#define ILO_TIMING4_T_MRD_SHIFT     16
#define ILO_TIMING4_T_MRD_MASK      ILO_FIELD(16, 8)
#define ILO_TIMING4_RESET           0x0006008Cu

#define ILO_TIMING5_T_REFI_SHIFT    0
#define ILO_TIMING5_T_REFI_MASK     ILO_FIELD(0, 16)
#define ILO_TIMING5_RESET           0x00000618u

/* LATENCY and PHY_RD_DELAY */
#define ILO_LATENCY_RL_SHIFT         0
#define ILO_LATENCY_RL_MASK          ILO_FIELD(0, 5)
#define ILO_LATENCY_WL_SHIFT         8
#define ILO_LATENCY_WL_MASK          ILO_FIELD(8, 5)
#define ILO_LATENCY_ALERT_LAT_SHIFT  16
#define ILO_LATENCY_ALERT_LAT_MASK   ILO_FIELD(16, 5)
#define ILO_LATENCY_WPE_LAT_SHIFT    24
#define ILO_LATENCY_WPE_LAT_MASK     ILO_FIELD(24, 5)
#define ILO_LATENCY_RESET            0x06060308u
#define ILO_PHY_RD_DELAY_SHIFT       0
#define ILO_PHY_RD_DELAY_MASK        ILO_FIELD(0, 3)

/* SCHED0 to SCHED2 */
#define ILO_SCHED0_WR_HI_MARK_SHIFT    0
#define ILO_SCHED0_WR_HI_MARK_MASK     ILO_FIELD(0, 7)
#define ILO_SCHED0_WR_LO_MARK_SHIFT    8
#define ILO_SCHED0_WR_LO_MARK_MASK     ILO_FIELD(8, 7)
#define ILO_SCHED0_IDLE_CLOSE_SHIFT    16
#define ILO_SCHED0_IDLE_CLOSE_MASK     ILO_FIELD(16, 8)
#define ILO_SCHED0_RESET_LARGE         0x00201020u
#define ILO_SCHED0_RESET_SMALL         0x0020060Cu
#define ILO_SCHED1_RD_AGE_LIMIT_SHIFT  0
#define ILO_SCHED1_RD_AGE_LIMIT_MASK   ILO_FIELD(0, 10)
#define ILO_SCHED1_WR_AGE_LIMIT_SHIFT  16
#define ILO_SCHED1_WR_AGE_LIMIT_MASK   ILO_FIELD(16, 10)
#define ILO_SCHED1_RESET               0x02000100u
#define ILO_SCHED2_DRAIN_LIMIT_SHIFT   0
#define ILO_SCHED2_DRAIN_LIMIT_MASK    ILO_FIELD(0, 10)
#define ILO_SCHED2_RESET               0x00000100u

/* MR_TABLE: mode register n is byte (n % 4) of MR_TABLE(n / 4) */
#define ILO_MR_TABLE_SHIFT(n)   (8u * ((n) % 4u))
#define ILO_MR_TABLE_MASK(n)    (0xFFu << ILO_MR_TABLE_SHIFT(n))
#define ILO_MR_CLEAR_ADDR       15u
#define ILO_MR_CLEAR_DATA       0x01u
#define ILO_MR_TABLE3_RESET     0x01000000u

/* SCRUB_CTRL and SCRUB_RATE */
#define ILO_SCRUB_CTRL_ENABLE          (1u << 0)
#define ILO_SCRUB_RATE_INTERVAL_SHIFT  0
#define ILO_SCRUB_RATE_INTERVAL_MASK   ILO_FIELD(0, 24)
#define ILO_SCRUB_RATE_RESET           0x00001000u
#define ILO_SCRUB_RATE_MIN_INTERVAL    16u

/* Locked writes are held at most this many cycles before PSLVERR */
#define ILO_LOCK_WAIT_MAX              256u

/* INT_STATUS and INT_ENABLE */
#define ILO_INT_INIT_DONE      (1u << 0)
#define ILO_INT_MRW_DONE       (1u << 1)
#define ILO_INT_TRAIN_DONE     (1u << 2)
#define ILO_INT_TRAIN_TIMEOUT  (1u << 3)
#define ILO_INT_ALIGN_FAIL     (1u << 4)
#define ILO_INT_SEQ_TIMEOUT    (1u << 5)
#define ILO_INT_PC_SHIFT       16
#define ILO_INT_PC_MASK        ILO_FIELD(16, 2)

/* Error-log fields */
#define ILO_PC_CNT_MASK              ILO_FIELD(0, 16)
#define ILO_PC_SCRUB_POS_LINE_SHIFT  0
#define ILO_PC_SCRUB_POS_LINE_MASK   ILO_FIELD(0, 25)
#define ILO_PC_SCRUB_POS_VALID       (1u << 31)
#define ILO_PC_FIRST_LINE_SHIFT      0
#define ILO_PC_FIRST_LINE_MASK       ILO_FIELD(0, 25)
#define ILO_PC_FIRST_VALID           (1u << 31)
#define ILO_PC_SYMC_CW0_SHIFT        0
#define ILO_PC_SYMC_CW0_MASK         ILO_FIELD(0, 4)
#define ILO_PC_SYMC_CW1_SHIFT        8
#define ILO_PC_SYMC_CW1_MASK         ILO_FIELD(8, 4)

/* DEAD_PIN */
#define ILO_PC_DEAD_PIN_PIN_SHIFT        0
#define ILO_PC_DEAD_PIN_PIN_MASK         ILO_FIELD(0, 6)
#define ILO_PC_DEAD_PIN_LEVEL            (1u << 8)
#define ILO_PC_DEAD_PIN_VALID            (1u << 16)
#define ILO_PC_DEAD_PIN_THRESHOLD_SHIFT  24
#define ILO_PC_DEAD_PIN_THRESHOLD_MASK   ILO_FIELD(24, 8)
#define ILO_PC_DEAD_PIN_RESET            0x08000000u
#define ILO_PC_DEAD_PIN_NUM_PINS         36u

/* FIRST_ALERT */
#define ILO_PC_FIRST_ALERT_ROW_SHIFT         0
#define ILO_PC_FIRST_ALERT_ROW_MASK          ILO_FIELD(0, 15)
#define ILO_PC_FIRST_ALERT_COLUMN_SHIFT      16
#define ILO_PC_FIRST_ALERT_COLUMN_MASK       ILO_FIELD(16, 4)
#define ILO_PC_FIRST_ALERT_BANK_SHIFT        20
#define ILO_PC_FIRST_ALERT_BANK_MASK         ILO_FIELD(20, 2)
#define ILO_PC_FIRST_ALERT_BANK_GROUP_SHIFT  22
#define ILO_PC_FIRST_ALERT_BANK_GROUP_MASK   ILO_FIELD(22, 2)
#define ILO_PC_FIRST_ALERT_SID_SHIFT         24
#define ILO_PC_FIRST_ALERT_SID_MASK          ILO_FIELD(24, 2)
#define ILO_PC_FIRST_ALERT_SLOT_SHIFT        28
#define ILO_PC_FIRST_ALERT_SLOT_MASK         ILO_FIELD(28, 2)
#define ILO_PC_FIRST_ALERT_VALID             (1u << 31)

/* PC_INT_STATUS and PC_INT_ENABLE */
#define ILO_PC_INT_CORRECTED            (1u << 0)
#define ILO_PC_INT_UNCORRECTABLE        (1u << 1)
#define ILO_PC_INT_LINK_RETRY           (1u << 2)
#define ILO_PC_INT_WPE_REPLAY           (1u << 3)
#define ILO_PC_INT_ALERT                (1u << 4)
#define ILO_PC_INT_LINK_EXHAUSTED       (1u << 5)
#define ILO_PC_INT_SCRUB_CORRECTED      (1u << 6)
#define ILO_PC_INT_MERGE_UNCORRECTABLE  (1u << 7)
#define ILO_PC_INT_FATAL                (1u << 8)
#define ILO_PC_INT_ERROR_UNHANDLED      (1u << 9)
#define ILO_PC_INT_WPE_EXHAUSTED        (1u << 10)
#define ILO_PC_INT_DEAD_PIN             (1u << 11)

#endif
