#include <string.h>

#include "svdpi.h"

#include "../../../sw/include/ml_baseband_regs.h"

/* Verilator builds this file as C++, so the exports keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* Offsets of the software header, looked up by register name. */
unsigned header_register(const char *name, int first, int second) {
  static const struct {
    const char *name;
    unsigned offset;
  } globals[] = {
      {"ID", ML_REG_ID},
      {"VERSION", ML_REG_VERSION},
      {"CTRL", ML_REG_CTRL},
      {"STATUS", ML_REG_STATUS},
      {"BLOCK", ML_REG_BLOCK},
      {"IRQ_STATUS", ML_REG_IRQ_STATUS},
      {"IRQ_ENABLE", ML_REG_IRQ_ENABLE},
      {"FE_START", ML_REG_FE_START},
      {"FE_GAPS", ML_REG_FE_GAPS},
      {"FE_SLIPS", ML_REG_FE_SLIPS},
      {"FE_RESTARTS", ML_REG_FE_RESTARTS},
      {"CMD_ARG0", ML_REG_CMD_ARG0},
      {"CMD_ARG1", ML_REG_CMD_ARG1},
      {"CMD_ARG2", ML_REG_CMD_ARG2},
      {"DUMP_DROPS", ML_REG_DUMP_DROPS},
      {"STALE_DROPS", ML_REG_STALE_DROPS},
      {"TABLE_INDEX", ML_REG_TABLE_INDEX},
      {"TABLE_DATA", ML_REG_TABLE_DATA},
      {"TABLE_STATUS", ML_REG_TABLE_STATUS},
  };
  for (unsigned index = 0; index < sizeof globals / sizeof globals[0]; index++) {
    if (strcmp(name, globals[index].name) == 0) return globals[index].offset;
  }
  if (strcmp(name, "OVERRUNS") == 0) return ML_REG_OVERRUNS(first);
  if (strcmp(name, "CMD_STATUS") == 0) return ML_REG_CMD_STATUS(first);
  if (strcmp(name, "CMD_REJECTS") == 0) return ML_REG_CMD_REJECTS(first);
  if (strcmp(name, "FE_CTRL") == 0) return ML_REG_FE_CTRL(first);
  if (strcmp(name, "FE_GAIN") == 0) return ML_REG_FE_GAIN(first);
  if (strcmp(name, "PROFILE") == 0) {
    static const unsigned registers[] = {
        ML_PROF_TAPS(0), ML_PROF_TAPS(1), ML_PROF_TAPS(2), ML_PROF_SHORT0, ML_PROF_SHORT1,
        ML_PROF_SHORT2,  ML_PROF_CLOCK,   ML_PROF_ARM,     ML_PROF_PERIOD, ML_PROF_SEC0,
        ML_PROF_SEC1,    ML_PROF_WEIL,    ML_PROF_TMBOC,   ML_PROF_OVERLAY};
    return ML_REG_PROFILE(first, registers[second]);
  }
  if (strcmp(name, "RING") == 0) {
    static const unsigned registers[] = {ML_RING_ADDR, ML_RING_SIZE,   ML_RING_WRITE,
                                         ML_RING_READ, ML_RING_CTRL,   ML_RING_STATUS,
                                         ML_RING_DROPS, ML_RING_MARK};
    return ML_REG_RING(first, registers[second]);
  }
  if (strcmp(name, "LANE") == 0) return ML_REG_CHANNEL(first >> 5, first & 31) + ML_CH_LANE(second);
  if (strcmp(name, "CHANNEL") == 0) {
    static const unsigned registers[] = {ML_CH_STATUS, ML_CH_ENABLE, ML_CH_DISABLE,
                                         ML_CH_PARK,   ML_CH_INIT,   ML_CH_SLEW,
                                         ML_CH_START,  ML_CH_NCO,    ML_CH_CL_PHASE,
                                         ML_CH_OVERLAY};
    return ML_REG_CHANNEL(first >> 5, first & 31) + registers[second];
  }
  if (strcmp(name, "IRQ") == 0) {
    static const unsigned bits[] = {ML_IRQ_RING_MARK(0), ML_IRQ_RING_ERROR(0), ML_IRQ_RING_DROP(0),
                                    ML_IRQ_OVERRUN(0),   ML_IRQ_REJECT(0),     ML_IRQ_COMMIT,
                                    ML_IRQ_DUMP_DROP,    ML_IRQ_STREAM,        ML_IRQ_ENTRY_LATE};
    return second < 5 ? bits[second] << first : bits[second];
  }
  /* Field packing macros, with the fields taken from first and second */
  if (strcmp(name, "PWEIL") == 0) {
    return ML_PWEIL(first & 3, (first >> 2) & 3, (first >> 4) & 3, (first >> 6) & 3, second & 0x7F,
                    second >> 7);
  }
  if (strcmp(name, "POVERLAY") == 0) return ML_POVERLAY(first, second);
  if (strcmp(name, "WEIL_ARM") == 0) return ML_WEIL_ARM(first, second);
  if (strcmp(name, "OVERLAY_LFSR") == 0) return ML_OVERLAY_LFSR(first, second);
  if (strcmp(name, "CH_OVERLAY_DATA") == 0) return ML_CH_OVERLAY_DATA(first, second);
  if (strcmp(name, "NCO_DATA") == 0) return ML_NCO_DATA(first, second);
  if (strcmp(name, "CHST_ENTRY") == 0) return ML_CHST_ENTRY((unsigned)first);
  if (strcmp(name, "CORR_BOC11") == 0) return ML_CORR_FIELD(first, second, 0) | ML_CORR_BOC11;
  if (strcmp(name, "CONSTANT") == 0) {
    static const unsigned constants[] = {
        ML_CMD_OVERLAY,   ML_LANE_WEIL,      ML_CH_LANES,     ML_MOD_BPSK,     ML_MOD_BOC11,
        ML_MOD_TMBOC,     ML_MOVE_NONE,      ML_MOVE_AHEAD,   ML_MOVE_BACK,    ML_TABLE_WORDS,
        ML_TABLE_BUSY,    ML_IRQ_ALL,        ML_SYM_MODE_L1C, ML_SOURCE_SOFT,  ML_SOFT_SYMBOLS,
        ML_DECODED_SOURCE_LSB, ML_WEIL_LENGTH_MAX, ML_ENTRY_NONE, ML_ENTRY_COMPUTING,
        ML_ENTRY_WAITING, ML_ENTRY_INSTALLED, ML_ENTRY_LATE, ML_ENTRY_DISCARDED};
    return constants[first];
  }
  return 0xFFFFFFFFu;
}

/* Record fields read through the header helpers. */
int header_record_field(const svBitVecVal *record, int which, int index) {
  ml_record_t copy;
  for (unsigned word = 0; word < ML_RECORD_WORDS; word++) copy.word[word] = record[word];
  switch (which) {
    case 0: return ml_dump_corr_i(&copy, (unsigned)index);
    case 1: return ml_dump_corr_q(&copy, (unsigned)index);
    case 2: return (int)ml_record_type(&copy);
    case 3: return (int)ml_record_field(&copy, ML_DUMP_EPOCH_LSB, 16);
    case 4: return (int)ml_record_field(&copy, ML_DUMP_SAMPLE_LSB, 9);
    case 6: return (int)ml_decoded_soft(&copy, (unsigned)index);
    default: return (int)ml_record_field(&copy, ML_REC_GENERATION_LSB, 4);
  }
}

#ifdef __cplusplus
}
#endif
