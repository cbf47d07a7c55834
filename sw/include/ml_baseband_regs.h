#ifndef ML_BASEBAND_REGS_H
#define ML_BASEBAND_REGS_H

#include <stdint.h>

/* GLOBAL PAGE */
#define ML_REG_ID              0x0000u
#define ML_REG_VERSION         0x0004u
#define ML_REG_CTRL            0x0008u
#define ML_REG_STATUS          0x000Cu
#define ML_REG_BLOCK           0x0010u
#define ML_REG_IRQ_STATUS      0x0014u
#define ML_REG_IRQ_ENABLE      0x0018u
#define ML_REG_FE_START        0x0020u
#define ML_REG_FE_GAPS         0x0024u
#define ML_REG_FE_SLIPS        0x0028u
#define ML_REG_FE_RESTARTS     0x002Cu
#define ML_REG_OVERRUNS(b)     (0x0030u + 4u * (uint32_t)(b))
#define ML_REG_CMD_STATUS(b)   (0x0040u + 4u * (uint32_t)(b))
#define ML_REG_CMD_REJECTS(b)  (0x0050u + 4u * (uint32_t)(b))
#define ML_REG_CMD_ARG0        0x0060u
#define ML_REG_CMD_ARG1        0x0064u
#define ML_REG_CMD_ARG2        0x0068u
#define ML_REG_DUMP_DROPS      0x0070u
#define ML_REG_STALE_DROPS     0x0074u

#define ML_ID_VALUE            0x4D474E53u
#define ML_VERSION_VALUE       0x00010000u

#define ML_BANDS               3u
#define ML_BAND_L1             0u
#define ML_BAND_L2             1u
#define ML_BAND_L5             2u
#define ML_CHANNELS            24u
#define ML_PROFILES            4u
#define ML_RINGS               3u

#define ML_CTRL_COMMIT         (1u << 0)
#define ML_STATUS_COMMIT       (1u << 0)
#define ML_STATUS_RUNNING      (1u << 1)

/* Fields of CMD_STATUS */
#define ML_CMDST_STATUS(v)     ((uint32_t)(v) & 0x7u)
#define ML_CMDST_OP(v)         (((uint32_t)(v) >> 4) & 0xFu)
#define ML_CMDST_CHANNEL(v)    (((uint32_t)(v) >> 8) & 0x1Fu)
#define ML_CMDST_SOURCE(v)     (((uint32_t)(v) >> 13) & 0x1u)
#define ML_CMDST_COUNT(v)      (((uint32_t)(v) >> 16) & 0xFFFFu)

/* Command opcodes and result statuses */
#define ML_CMD_WRITE           0u
#define ML_CMD_ENABLE          1u
#define ML_CMD_DISABLE         2u
#define ML_CMD_PARK            3u
#define ML_CMD_INIT            4u
#define ML_CMD_SLEW            5u
#define ML_CMD_START           6u
#define ML_CMD_NCO             7u
#define ML_CMD_CL_PHASE        8u
#define ML_CMD_READ            9u
#define ML_CMD_OVERLAY         10u

#define ML_CMD_OK              0u
#define ML_CMD_BAD_STATE       1u
#define ML_CMD_BAD_VALUE       2u
#define ML_CMD_BUSY            3u
#define ML_CMD_STALE           4u
#define ML_CMD_UNSUPPORTED     5u

/* INTERRUPTS */
#define ML_IRQ_RING_MARK(r)    (1u << (0u + (uint32_t)(r)))
#define ML_IRQ_RING_ERROR(r)   (1u << (3u + (uint32_t)(r)))
#define ML_IRQ_RING_DROP(r)    (1u << (6u + (uint32_t)(r)))
#define ML_IRQ_OVERRUN(b)      (1u << (9u + (uint32_t)(b)))
#define ML_IRQ_REJECT(b)       (1u << (12u + (uint32_t)(b)))
#define ML_IRQ_COMMIT          (1u << 15)
#define ML_IRQ_DUMP_DROP       (1u << 16)
#define ML_IRQ_STREAM          (1u << 17)
#define ML_IRQ_LOOP_LSB        18u
#define ML_IRQ_ACQ_LSB         21u
#define ML_IRQ_SYMBOL_LSB      23u
#define ML_IRQ_TIME_LSB        25u
#define ML_IRQ_FE(b)           (1u << (27u + (uint32_t)(b)))
#define ML_IRQ_ENTRY_LATE      (1u << 30)
#define ML_IRQ_ALL             0x7FFFFFFFu

/* FRONT-END PAGE, SHADOWED */
#define ML_REG_FE_CTRL(b)      (0x0100u + 16u * (uint32_t)(b))
#define ML_REG_FE_GAIN(b)      (0x0104u + 16u * (uint32_t)(b))
#define ML_FE_DC_ENABLE        (1u << 0)
#define ML_FE_DC_SHIFT(k)      (((uint32_t)(k) & 0xFu) << 4)
#define ML_FE_GAIN(g)          ((uint32_t)(g) & 0xFFu)

/* PROFILE PAGE, SHADOWED */
#define ML_REG_PROFILE(p, r)   (0x0200u + 64u * (uint32_t)(p) + (uint32_t)(r))
#define ML_PROF_TAPS(k)        (0x00u + 4u * (uint32_t)(k))
#define ML_PROF_SHORT0         0x0Cu
#define ML_PROF_SHORT1         0x10u
#define ML_PROF_SHORT2         0x14u
#define ML_PROF_CLOCK          0x18u
#define ML_PROF_ARM            0x1Cu
#define ML_PROF_PERIOD         0x20u
#define ML_PROF_SEC0           0x24u
#define ML_PROF_SEC1           0x28u
#define ML_PROF_WEIL           0x2Cu
#define ML_PROF_TMBOC          0x30u
#define ML_PROF_OVERLAY        0x34u

#define ML_PROF_TAPS_MASK      0x07FFFFFFu
#define ML_PROF_SHORT0_MASK    0x000FFFFFu
#define ML_PROF_SHORT1_MASK    0x00003FFFu
#define ML_PROF_SHORT2_MASK    0x00001FFFu
#define ML_PCLK_SLOTS(k, m)    (((uint32_t)(m) & 0x3u) << (2u * (uint32_t)(k)))
#define ML_PCLK_RESTART(k)     (1u << (8u + (uint32_t)(k)))
#define ML_PARM_DATA(sel, m)   (((uint32_t)(sel) & 0x7u) | (((uint32_t)(m) & 0x3u) << 3))
#define ML_PARM_PILOT(sel, m)  ((((uint32_t)(sel) & 0x7u) << 8) | (((uint32_t)(m) & 0x3u) << 11))
#define ML_PPER(ms_chips, ms)  (((uint32_t)(ms_chips) & 0x3FFFu) | (((uint32_t)(ms) & 0x1Fu) << 16))
#define ML_PSEC(code, length)  (((uint32_t)(code) & 0xFFFFFu) | (((uint32_t)(length) & 0x1Fu) << 24))

/* Weil mode: arms (bit 0 data, bit 1 pilot), arm modulations, overlay LFSRs on the
   pilot, pad chips (chip j in bit j) and Weil length N */
#define ML_MOD_BPSK            0u
#define ML_MOD_BOC11           1u
#define ML_MOD_TMBOC           2u
#define ML_PWEIL(arms, mod_data, mod_pilot, overlay, pad, length)                              \
  (((uint32_t)(arms) & 0x3u) | (((uint32_t)(mod_data) & 0x3u) << 2) |                         \
   (((uint32_t)(mod_pilot) & 0x3u) << 4) | (((uint32_t)(overlay) & 0x3u) << 6) |             \
   (((uint32_t)(pad) & 0x7Fu) << 8) | (((uint32_t)(length) & 0x3FFFu) << 16))
#define ML_POVERLAY(tmboc_slot32, length)                                                      \
  (((uint32_t)(tmboc_slot32) & 0x1u) | (((uint32_t)(length) & 0x7FFu) << 16))
#define ML_WEIL_LENGTH_MAX     16320u

/* RING PAGE */
#define ML_RING_DUMP           0u
#define ML_RING_MEASUREMENT    1u
#define ML_RING_ACQUISITION    2u

#define ML_REG_RING(r, o)      (0x0400u + 32u * (uint32_t)(r) + (uint32_t)(o))
#define ML_RING_ADDR           0x00u
#define ML_RING_SIZE           0x04u
#define ML_RING_WRITE          0x08u
#define ML_RING_READ           0x0Cu
#define ML_RING_CTRL           0x10u
#define ML_RING_STATUS         0x14u
#define ML_RING_DROPS          0x18u
#define ML_RING_MARK           0x1Cu

#define ML_RING_ENABLE         (1u << 0)
#define ML_RING_HALTED         (1u << 0)
#define ML_RING_ERROR          (1u << 1)
#define ML_RING_RESP(v)        (((uint32_t)(v) >> 2) & 0x3u)
#define ML_RING_SIZE_MIN       2u
#define ML_RING_SIZE_MAX       65535u
#define ML_RECORD_BYTES        64u
#define ML_RECORD_WORDS        16u

/* CHANNEL WINDOWS */
#define ML_REG_CHANNEL(b, c)   (0x8000u + 0x2000u * (uint32_t)(b) + 0x100u * (uint32_t)(c))
#define ML_CH_LANE(l)          (4u * (uint32_t)(l))
#define ML_CH_STATUS           0xC0u
#define ML_CH_ENABLE           0xC4u
#define ML_CH_DISABLE          0xC8u
#define ML_CH_PARK             0xCCu
#define ML_CH_INIT             0xD0u
#define ML_CH_SLEW             0xD4u
#define ML_CH_START            0xD8u
#define ML_CH_NCO              0xDCu
#define ML_CH_CL_PHASE         0xE0u
#define ML_CH_OVERLAY          0xE4u

#define ML_CH_LANES            41u
#define ML_CH_CONFIG_LANES     12u

/* Fields of CH_STATUS */
#define ML_CHST_STATE(v)       ((uint32_t)(v) & 0x7u)
#define ML_CHST_GENERATION(v)  (((uint32_t)(v) >> 4) & 0xFu)
#define ML_CHST_NCO_PENDING    (1u << 8)
#define ML_CHST_DISABLE_PENDING (1u << 9)
/* State of the band's CL or overlay entry, for the channel that owns it */
#define ML_CHST_ENTRY(v)       (((uint32_t)(v) >> 16) & 0x7u)
#define ML_ENTRY_NONE          0u
#define ML_ENTRY_COMPUTING     1u
#define ML_ENTRY_WAITING       2u
#define ML_ENTRY_INSTALLED     3u
#define ML_ENTRY_LATE          4u
#define ML_ENTRY_DISCARDED     5u

#define ML_RUN_DISABLED        0u
#define ML_RUN_PARKING         1u
#define ML_RUN_PARKED          2u
#define ML_RUN_INITIALIZING    3u
#define ML_RUN_SLEWING         4u
#define ML_RUN_READY           5u
#define ML_RUN_ACTIVE          6u

/* Context lanes */
#define ML_LANE_CFG            0u
#define ML_LANE_START          1u
#define ML_LANE_INIT0          2u
#define ML_LANE_INIT1          3u
#define ML_LANE_CORR(k)        (4u + (uint32_t)(k) / 2u)
#define ML_LANE_INIT2          8u
#define ML_LANE_PEND_CARRIER   9u
#define ML_LANE_PEND_CODE      10u
#define ML_LANE_PEND_BLOCK     11u
#define ML_LANE_WEIL           40u

/* Weil code of an arm in INIT2 (data) or the WEIL lane (pilot), and an overlay
   LFSR in INIT0 or INIT1 on a Weil profile */
#define ML_WEIL_ARM(w, p)      (((uint32_t)(w) & 0x1FFFu) | (((uint32_t)(p) & 0x3FFFu) << 13))
#define ML_OVERLAY_LFSR(state, taps) (((uint32_t)(state) & 0x7FFu) | (((uint32_t)(taps) & 0x7FFu) << 11))

/* Data of CH_OVERLAY: overlay bit index k and the epoch count of the install */
#define ML_CH_OVERLAY_DATA(k, epoch) (((uint32_t)(k) & 0x7FFu) | (((uint32_t)(epoch) & 0xFFFFu) << 16))

/* Data of CH_NCO: effective block and code move */
#define ML_MOVE_NONE           0u
#define ML_MOVE_AHEAD          1u
#define ML_MOVE_BACK           3u
#define ML_NCO_DATA(block, move) (((uint32_t)(block) & 0xFFFFu) | (((uint32_t)(move) & 0x3u) << 16))

#define ML_CFG(profile, dump_ms, dither, gate, raw_log)                                        \
  (((uint32_t)(profile) & 0x3u) | (((uint32_t)(dump_ms) & 0x1Fu) << 2) |                      \
   (((uint32_t)(dither) & 0xFu) << 7) | (((uint32_t)(gate) & 0xFFu) << 11) |                  \
   (((uint32_t)(raw_log) & 0x1u) << 19))

/* One correlator in its 16-bit half of a CORR lane, offset in 1/256 chip */
#define ML_CORR_FIELD(offset, pilot, gated)                                                    \
  (((uint32_t)(int32_t)(offset) & 0x7FFu) | (((uint32_t)(pilot) & 0x1u) << 11) |              \
   (((uint32_t)(gated) & 0x1u) << 12))
/* A point correlator on a TMBOC arm with the BOC(1,1)-only reference */
#define ML_CORR_BOC11          (1u << 13)
#define ML_CORR_LANE(even, odd) (((uint32_t)(even) & 0xFFFFu) | ((uint32_t)(odd) << 16))

/* RECORDS */
#define ML_REC_DUMP            1u
#define ML_REC_LOOP_STATUS     2u
#define ML_REC_DECODED         3u
#define ML_REC_MEASUREMENT     4u
#define ML_REC_EVENT           5u
#define ML_REC_ACQUISITION     6u

/* Bit positions, bit 0 is bit 0 of byte 0 */
#define ML_REC_TYPE_LSB        0u
#define ML_REC_BAND_LSB        4u
#define ML_REC_CHANNEL_LSB     6u
#define ML_REC_GENERATION_LSB  11u

#define ML_DUMP_STARTED_BIT    15u
#define ML_DUMP_LATE_BIT       16u
#define ML_DUMP_REPLACED_BIT   17u
#define ML_DUMP_OVERRUN_BIT    18u
#define ML_DUMP_EPOCH_LSB      19u
#define ML_DUMP_BLOCK_LSB      35u
#define ML_DUMP_SAMPLE_LSB     51u
#define ML_DUMP_GAP_LSB        60u
#define ML_DUMP_BLANK_LSB      70u
#define ML_DUMP_CORR_I_LSB(k)  (80u + 54u * (uint32_t)(k))
#define ML_DUMP_CORR_Q_LSB(k)  (107u + 54u * (uint32_t)(k))
#define ML_DUMP_CORRELATORS    8u
#define ML_DUMP_ACC_BITS       27u

#define ML_LOOP_ROUTINE_LSB    16u
#define ML_LOOP_LOCK_LSB       24u
#define ML_LOOP_CN0_LSB        32u
#define ML_LOOP_CARRIER_LSB    48u
#define ML_LOOP_CODE_LSB       80u

#define ML_DECODED_EPOCH_LSB   16u
#define ML_DECODED_COUNT_LSB   32u
#define ML_DECODED_SOURCE_LSB  41u
#define ML_DECODED_UNCONFIRMED_LSB 48u
#define ML_DECODED_BITS_LSB    64u
#define ML_DECODED_SOFT_LSB(i) (64u + 8u * (uint32_t)(i))

#define ML_SOURCE_CA           0u
#define ML_SOURCE_SIGNS        1u
#define ML_SOURCE_VITERBI      2u
#define ML_SOURCE_SOFT         3u
#define ML_SOFT_SYMBOLS        8u

#define ML_MEAS_BLOCK_LSB      16u
#define ML_MEAS_SAMPLE_LSB     48u
#define ML_MEAS_SET_LSB        57u
#define ML_MEAS_ENTRY_LSB(k)   (64u + 144u * (uint32_t)(k))
#define ML_MEAS_E_BAND         0u
#define ML_MEAS_E_CHANNEL      2u
#define ML_MEAS_E_GENERATION   7u
#define ML_MEAS_E_VALID        11u
#define ML_MEAS_E_CHIP_COUNT   16u
#define ML_MEAS_E_CODE_FRACTION 48u
#define ML_MEAS_E_CARRIER_CYCLES 80u
#define ML_MEAS_E_CARRIER_PHASE 112u
#define ML_MEAS_RECORDS_A_LATCH 24u

#define ML_EVENT_COUNT_LSB     16u
#define ML_EVENT_BLOCK_LSB     32u
#define ML_EVENT_SAMPLE_LSB    64u
#define ML_EVENT_CYCLE_LSB     73u

#define ML_ACQ_JOB_LSB         16u
#define ML_ACQ_STATUS_LSB      24u
#define ML_ACQ_EXPONENT_LSB    28u
#define ML_ACQ_NOISE_LSB       64u
#define ML_ACQ_PEAK_LSB(k)     (96u + 64u * (uint32_t)(k))

/* A record as software sees it in memory, word k holding bytes 4k to 4k+3 on
   a little-endian host. */
typedef struct {
  uint32_t word[ML_RECORD_WORDS];
} ml_record_t;

/* Bits lsb to lsb+width-1 of a record, for width 1 to 32. */
static inline uint32_t ml_record_field(const ml_record_t *record, unsigned lsb, unsigned width) {
  unsigned index = lsb / 32u;
  unsigned shift = lsb % 32u;
  uint64_t bits = record->word[index];
  if (index + 1u < ML_RECORD_WORDS) {
    bits |= (uint64_t)record->word[index + 1u] << 32;
  }
  bits >>= shift;
  return (uint32_t)(bits & ((width >= 32u) ? 0xFFFFFFFFu : ((1u << width) - 1u)));
}

/* A two's complement field of the given width, sign extended. */
static inline int32_t ml_record_signed(const ml_record_t *record, unsigned lsb, unsigned width) {
  uint32_t value = ml_record_field(record, lsb, width);
  uint32_t sign = 1u << (width - 1u);
  return (int32_t)((value ^ sign) - sign);
}

static inline unsigned ml_record_type(const ml_record_t *record) {
  return (unsigned)ml_record_field(record, ML_REC_TYPE_LSB, 4u);
}

static inline int32_t ml_dump_corr_i(const ml_record_t *record, unsigned k) {
  return ml_record_signed(record, ML_DUMP_CORR_I_LSB(k), ML_DUMP_ACC_BITS);
}

static inline int32_t ml_dump_corr_q(const ml_record_t *record, unsigned k) {
  return ml_record_signed(record, ML_DUMP_CORR_Q_LSB(k), ML_DUMP_ACC_BITS);
}

/* Soft symbol i (0 to 7) of an L1C symbol record, -127 to 127, 0 for an erasure */
static inline int32_t ml_decoded_soft(const ml_record_t *record, unsigned i) {
  return ml_record_signed(record, ML_DECODED_SOFT_LSB(i), 8u);
}

/* FRONT-END UNIT PAGE, CONTROLS SHADOWED */
#define ML_REG_FE_UNIT(b, o)   (0x0300u + 64u * (uint32_t)(b) + (uint32_t)(o))
#define ML_FE_BLANK_CTRL        0x00u
#define ML_FE_NOTCH0_CTRL       0x04u
#define ML_FE_NOTCH1_CTRL       0x08u
#define ML_FE_HIST_CTRL         0x0Cu
#define ML_FE_NOTCH0_FREQ       0x10u
#define ML_FE_NOTCH0_DEPTH      0x14u
#define ML_FE_NOTCH1_FREQ       0x18u
#define ML_FE_NOTCH1_DEPTH      0x1Cu
#define ML_FE_HIST_STATUS       0x20u
#define ML_FE_HIST_INDEX        0x24u
#define ML_FE_HIST_DATA         0x28u

/* LOOP PAGE */
#define ML_REG_LOOP_CTRL           0x0600u
#define ML_REG_LOOP_STATUS         0x0604u
#define ML_REG_LOOP_LIMIT          0x0608u
#define ML_REG_LOOP_PROG_SIZE      0x060Cu
#define ML_REG_LOOP_CS_ADDR        0x0610u
#define ML_REG_LOOP_CS_DATA        0x0614u
#define ML_REG_LOOP_DATA_ADDR      0x0618u
#define ML_REG_LOOP_DATA_DATA      0x061Cu
#define ML_REG_LOOP_DISPATCHES     0x0620u
#define ML_REG_LOOP_ABORTS         0x0624u
#define ML_REG_LOOP_ABORT_CHANNEL  0x0628u
#define ML_REG_LOOP_MAILBOX_DROPS  0x062Cu
#define ML_REG_LOOP_STALE          0x0630u
#define ML_REG_LOOP_REFUSALS       0x0634u
#define ML_REG_LOOP_RESULT_ERRORS  0x0638u
#define ML_REG_LOOP_LAST_CYCLES    0x063Cu
#define ML_REG_LOOP_MAX_CYCLES     0x0640u
#define ML_REG_LOOP_QUEUE          0x0644u

/* SYMBOL PAGE */
#define ML_REG_SYM_POLY            0x0700u
#define ML_REG_SYM_SYNC            0x0704u
#define ML_REG_SYM_DETECT          0x0708u
#define ML_REG_SYM_SELECT          0x0710u
#define ML_REG_SYM_CONFIG          0x0714u
#define ML_REG_SYM_STATUS          0x0718u
#define ML_REG_SYM_COUNTER_BASE    0x0720u

#define ML_SYM_MODE_OFF            0u
#define ML_SYM_MODE_CA             1u
#define ML_SYM_MODE_CM             2u
#define ML_SYM_MODE_L5             3u
#define ML_SYM_MODE_DETECT         4u
#define ML_SYM_MODE_L1C            5u

/* ACQUISITION PAGE */
#define ML_REG_ACQ_JOB0            0x0800u
#define ML_REG_ACQ_POST            0x0818u
#define ML_REG_ACQ_STATUS          0x081Cu
#define ML_REG_ACQ_DONE            0x0820u
#define ML_REG_ACQ_REJECTS         0x0824u
#define ML_REG_ACQ_CANCEL          0x0828u

/* ACQUISITION JOB FIELDS */
#define ML_ACQ_JOB0_NONCOHERENT_LSB 25u
#define ML_ACQ_JOB3_DRIFT_LSB       27u    /* signed, 5 bits */
#define ML_ACQ_L5_NONCOHERENT_MAX   10u
#define ML_ACQ_L5_SPACING           61380u /* tracking samples between milliseconds */

/* TIME PAGE */
#define ML_REG_TIME_SAMPLE         0x0900u
#define ML_REG_TIME_CYCLE          0x0904u
#define ML_REG_TIME_FRAME          0x0908u
#define ML_REG_TIME_STATUS         0x090Cu
#define ML_REG_FRAME_SET_SAMPLE    0x0910u
#define ML_REG_FRAME_SET_PHASE     0x0914u
#define ML_REG_PPS_CTRL            0x0920u
#define ML_REG_PPS_NEXT_SAMPLE     0x0924u
#define ML_REG_PPS_NEXT_CYCLE      0x0928u
#define ML_REG_PPS_PERIOD          0x092Cu
#define ML_REG_PPS_WIDTH           0x0930u
#define ML_REG_EVENT_CTRL          0x0940u
#define ML_REG_EVENT_COUNT         0x0944u
#define ML_REG_EVENT_SAMPLE        0x0948u
#define ML_REG_EVENT_CYCLE         0x094Cu
#define ML_REG_LATCH_BLOCK         0x0960u
#define ML_REG_LATCH_POSITION      0x0964u
#define ML_REG_LATCH_CTRL          0x0968u
#define ML_REG_LATCH_STATUS        0x096Cu

/* TABLE PAGE, SERVED BY THE L1 BAND */
#define ML_REG_TABLE_INDEX         0x0A00u
#define ML_REG_TABLE_DATA          0x0A04u
#define ML_REG_TABLE_STATUS        0x0A08u
#define ML_TABLE_WORDS             512u
#define ML_TABLE_BUSY              (1u << 0)

#endif
