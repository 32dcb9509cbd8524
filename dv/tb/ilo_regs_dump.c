/* Register table from include/ilo_hbmc_regs.h for the reg_header test */
#include <stdio.h>
#include <string.h>

#include "ilo_hbmc_regs.h"

/* Interrupt bits, with those that only some header versions define */
#ifdef ILO_INT_SEQ_TIMEOUT
#define INT_SEQ_TIMEOUT_BIT ILO_INT_SEQ_TIMEOUT
#else
#define INT_SEQ_TIMEOUT_BIT 0u
#endif
#define INT_BITS                                                                                       \
  (ILO_INT_INIT_DONE | ILO_INT_MRW_DONE | ILO_INT_TRAIN_DONE | ILO_INT_TRAIN_TIMEOUT | ILO_INT_ALIGN_FAIL | \
   INT_SEQ_TIMEOUT_BIT)

#ifdef ILO_PC_INT_WPE_EXHAUSTED
#define PC_INT_WPE_EXHAUSTED_BIT ILO_PC_INT_WPE_EXHAUSTED
#else
#define PC_INT_WPE_EXHAUSTED_BIT 0u
#endif
#ifdef ILO_PC_INT_DEAD_PIN
#define PC_INT_DEAD_PIN_BIT ILO_PC_INT_DEAD_PIN
#else
#define PC_INT_DEAD_PIN_BIT 0u
#endif
#define PC_INT_BITS                                                                                      \
  (ILO_PC_INT_CORRECTED | ILO_PC_INT_UNCORRECTABLE | ILO_PC_INT_LINK_RETRY | ILO_PC_INT_WPE_REPLAY |       \
   ILO_PC_INT_ALERT | ILO_PC_INT_LINK_EXHAUSTED | ILO_PC_INT_SCRUB_CORRECTED | ILO_PC_INT_MERGE_UNCORRECTABLE | \
   ILO_PC_INT_FATAL | ILO_PC_INT_ERROR_UNHANDLED | PC_INT_WPE_EXHAUSTED_BIT | PC_INT_DEAD_PIN_BIT)

#ifdef ILO_PC_DEAD_PIN_RESET
#define DEAD_PIN_RESET ILO_PC_DEAD_PIN_RESET
#else
#define DEAD_PIN_RESET 0x08000000u
#endif

struct reg {
  const char *name;
  unsigned offset;
  unsigned reset;
  const char *access;
  unsigned writable;
};

static void emit(const struct reg *r) {
  printf("0x%03X 0x%08X %-4s 0x%08X %s\n", r->offset, r->reset, r->access, r->writable, r->name);
}

int main(int argc, char **argv) {
  unsigned num_pc;
  unsigned num_sid;
  unsigned pc_bits;
  unsigned sched0;
  char name[64];

  if (argc != 2 || (strcmp(argv[1], "large") != 0 && strcmp(argv[1], "small") != 0)) {
    fprintf(stderr, "usage: %s large|small\n", argv[0]);
    return 2;
  }
  if (strcmp(argv[1], "large") == 0) {
    num_pc = 2;
    num_sid = 4;
    sched0 = ILO_SCHED0_RESET_LARGE;
  } else {
    num_pc = 1;
    num_sid = 1;
    sched0 = ILO_SCHED0_RESET_SMALL;
  }
  pc_bits = (1u << num_pc) - 1u;

  /* Common block */
  {
    const struct reg common[] = {
        {"ID", ILO_ID, ILO_ID_VALUE, "RO", 0},
        {"VERSION", ILO_VERSION,
         (1u << ILO_VERSION_MAJOR_SHIFT) | (num_pc << ILO_VERSION_NUM_PC_SHIFT) |
             (num_sid << ILO_VERSION_NUM_SID_SHIFT),
         "RO", 0},
        {"CTRL", ILO_CTRL, ILO_CTRL_RESET, "RW",
         ILO_CTRL_ENABLE | ILO_CTRL_REF_ENABLE | ILO_CTRL_REF_MODE | ILO_CTRL_BANK_HASH |
             ILO_CTRL_REF_POSTPONE_MASK | ILO_CTRL_ALERT_FATAL_MASK},
        /* Before INIT_DONE: the sequencer is busy and every PC is idle */
        {"STATUS", ILO_STATUS, ILO_STATUS_SEQ_BUSY | (pc_bits << ILO_STATUS_IDLE_SHIFT), "RO", 0},
        {"CMD", ILO_CMD, 0, "W1S", ILO_CMD_MRW | ILO_CMD_RETRAIN},
        {"MRW_ARG", ILO_MRW_ARG, pc_bits << ILO_MRW_ARG_PC_MASK_SHIFT, "RWL",
         ILO_MRW_ARG_ADDR_MASK | ILO_MRW_ARG_DATA_MASK | (pc_bits << ILO_MRW_ARG_PC_MASK_SHIFT)},
        {"INIT_SETTLE", ILO_INIT_SETTLE, ILO_INIT_SETTLE_RESET, "RW", ILO_INIT_SETTLE_CYCLES_MASK},
        {"TIMING0", ILO_TIMING0, ILO_TIMING0_RESET, "RWL",
         ILO_TIMING0_T_RCD_MASK | ILO_TIMING0_T_RP_MASK | ILO_TIMING0_T_RAS_MASK | ILO_TIMING0_T_RC_MASK},
        {"TIMING1", ILO_TIMING1, ILO_TIMING1_RESET, "RWL",
         ILO_TIMING1_T_RTP_MASK | ILO_TIMING1_T_WR_MASK | ILO_TIMING1_T_CCD_S_MASK | ILO_TIMING1_T_CCD_L_MASK},
        {"TIMING2", ILO_TIMING2, ILO_TIMING2_RESET, "RWL",
         ILO_TIMING2_T_RRD_S_MASK | ILO_TIMING2_T_RRD_L_MASK | ILO_TIMING2_T_FAW_MASK | ILO_TIMING2_T_WTR_S_MASK},
        {"TIMING3", ILO_TIMING3, ILO_TIMING3_RESET, "RWL",
         ILO_TIMING3_T_WTR_L_MASK | ILO_TIMING3_T_RTW_MASK | ILO_TIMING3_T_RFC_PB_MASK |
             ILO_TIMING3_T_RREFD_MASK},
        {"TIMING4", ILO_TIMING4, ILO_TIMING4_RESET, "RWL", ILO_TIMING4_T_RFC_AB_MASK | ILO_TIMING4_T_MRD_MASK},
        {"TIMING5", ILO_TIMING5, ILO_TIMING5_RESET, "RWL", ILO_TIMING5_T_REFI_MASK},
        {"LATENCY", ILO_LATENCY, ILO_LATENCY_RESET, "RWL",
         ILO_LATENCY_RL_MASK | ILO_LATENCY_WL_MASK | ILO_LATENCY_ALERT_LAT_MASK | ILO_LATENCY_WPE_LAT_MASK},
        {"PHY_RD_DELAY", ILO_PHY_RD_DELAY, 0, "RWL", ILO_PHY_RD_DELAY_MASK},
        {"SCHED0", ILO_SCHED0, sched0, "RW",
         ILO_SCHED0_WR_HI_MARK_MASK | ILO_SCHED0_WR_LO_MARK_MASK | ILO_SCHED0_IDLE_CLOSE_MASK},
        {"SCHED1", ILO_SCHED1, ILO_SCHED1_RESET, "RW", ILO_SCHED1_RD_AGE_LIMIT_MASK | ILO_SCHED1_WR_AGE_LIMIT_MASK},
        {"SCHED2", ILO_SCHED2, ILO_SCHED2_RESET, "RW", ILO_SCHED2_DRAIN_LIMIT_MASK},
        {"MR_TABLE0", ILO_MR_TABLE(0), 0, "RWL", 0xFFFFFFFFu},
        {"MR_TABLE1", ILO_MR_TABLE(4), 0, "RWL", 0xFFFFFFFFu},
        {"MR_TABLE2", ILO_MR_TABLE(8), 0, "RWL", 0xFFFFFFFFu},
        {"MR_TABLE3", ILO_MR_TABLE(12), ILO_MR_CLEAR_DATA << ILO_MR_TABLE_SHIFT(ILO_MR_CLEAR_ADDR), "RWL",
         0xFFFFFFFFu},
        {"SCRUB_CTRL", ILO_SCRUB_CTRL, 0, "RW", ILO_SCRUB_CTRL_ENABLE},
        {"SCRUB_RATE", ILO_SCRUB_RATE, ILO_SCRUB_RATE_RESET, "RW", ILO_SCRUB_RATE_INTERVAL_MASK},
        {"INT_STATUS", ILO_INT_STATUS, 0, "W1C", INT_BITS},
        {"INT_ENABLE", ILO_INT_ENABLE, 0, "RW", INT_BITS},
    };
    for (unsigned i = 0; i < sizeof common / sizeof common[0]; i++) emit(&common[i]);
  }

  /* Error-log block of each PC of the build */
  for (unsigned pc = 0; pc < num_pc; pc++) {
    const struct reg block[] = {
        {"CNT_CORRECTED", ILO_PC_CNT_CORRECTED, 0, "WC", 0},
        {"CNT_UNCORRECTABLE", ILO_PC_CNT_UNCORRECTABLE, 0, "WC", 0},
        {"CNT_LINK_RETRY", ILO_PC_CNT_LINK_RETRY, 0, "WC", 0},
        {"CNT_WPE_REPLAY", ILO_PC_CNT_WPE_REPLAY, 0, "WC", 0},
        {"CNT_ALERT", ILO_PC_CNT_ALERT, 0, "WC", 0},
        {"CNT_LINK_EXHAUSTED", ILO_PC_CNT_LINK_EXHAUSTED, 0, "WC", 0},
        {"CNT_SCRUB_CORRECTED", ILO_PC_CNT_SCRUB_CORRECTED, 0, "WC", 0},
        {"CNT_MERGE_UNCORRECTABLE", ILO_PC_CNT_MERGE_UNCORRECTABLE, 0, "WC", 0},
        {"CNT_FATAL", ILO_PC_CNT_FATAL, 0, "WC", 0},
        {"SCRUB_POS", ILO_PC_SCRUB_POS, 0, "RO", 0},
        {"FIRST_CE_ADDR", ILO_PC_FIRST_CE_ADDR, 0, "WC", 0},
        {"FIRST_CE_SYM0", ILO_PC_FIRST_CE_SYM0, 0, "RO", 0},
        {"FIRST_CE_SYM1", ILO_PC_FIRST_CE_SYM1, 0, "RO", 0},
        {"FIRST_CE_SYMC", ILO_PC_FIRST_CE_SYMC, 0, "RO", 0},
        {"FIRST_UE_ADDR", ILO_PC_FIRST_UE_ADDR, 0, "WC", 0},
        {"FIRST_UE_SYM0", ILO_PC_FIRST_UE_SYM0, 0, "RO", 0},
        {"FIRST_UE_SYM1", ILO_PC_FIRST_UE_SYM1, 0, "RO", 0},
        {"FIRST_UE_SYMC", ILO_PC_FIRST_UE_SYMC, 0, "RO", 0},
        {"PC_INT_STATUS", ILO_PC_INT_STATUS, 0, "W1C", PC_INT_BITS},
        {"PC_INT_ENABLE", ILO_PC_INT_ENABLE, 0, "RW", PC_INT_BITS},
#ifdef ILO_PC_CNT_WPE_EXHAUSTED
        {"CNT_WPE_EXHAUSTED", ILO_PC_CNT_WPE_EXHAUSTED, 0, "WC", 0},
#endif
#ifdef ILO_PC_DEAD_PIN
        {"DEAD_PIN", ILO_PC_DEAD_PIN, DEAD_PIN_RESET, "RWA", 0xFF01013Fu},
#endif
#ifdef ILO_PC_FIRST_ALERT
        {"FIRST_ALERT", ILO_PC_FIRST_ALERT, 0, "WC", 0},
#endif
    };
    for (unsigned i = 0; i < sizeof block / sizeof block[0]; i++) {
      struct reg r = block[i];
      snprintf(name, sizeof name, "PC%u_%s", pc, block[i].name);
      r.name = name;
      r.offset = ILO_PC_REG(pc, block[i].offset);
      emit(&r);
    }
  }
  return 0;
}
