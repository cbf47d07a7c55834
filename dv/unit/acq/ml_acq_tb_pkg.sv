package ml_acq_tb_pkg;
  import ml_model_pkg::*;

  `include "ml_fft.vh"
  `include "ml_acq.vh"
  `include "ml_random.svh"
  `include "ml_fft_model.svh"
  `include "ml_acq_model.svh"
  `include "ml_acq_signal.svh"

  localparam real CoreClock = 531.96e6;
  localparam real AcqRate = 2.046e6;
  localparam int StartMask = (1 << ACQ_START_BITS) - 1;

  // A record as the ring intake saw it
  typedef struct {
    ml_acq_record_t bits;
    bit ready;
    bit loop_valid;
    bit [ML_ACQ_RESULT_BITS-1:0] loop_data;
    int tick;
  } ml_acq_seen_t;

  // A job that entered the slot, with the stream position at entry
  typedef struct {
    ml_acq_job   job;
    int unsigned next_sample;
    int unsigned next_track;
    int          cancel_tick;  // cycle a CANCEL was acted on, -1 for none
    int          cancel_tick2;  // cycle of a second CANCEL, -1 for none
  } ml_acq_entry_t;

  // C/A-mode job of a satellite with every field named
  function automatic ml_acq_job make_job(int band, int profile_index, int arm, int prn, bit now,
                                         int unsigned start, int first_bin, int spacing,
                                         int bin_total, int noncoherent, int code_phase);
    ml_acq_job job = new();
    bit [ML_LFSR_BITS-1:0] states[ML_LFSRS];
    satellite_states(profile_index, prn, states);
    foreach (job.word[w]) job.word[w] = '0;
    job.set(0, ACQ_BAND_LSB, 2, band);
    job.set(0, ACQ_MODE_LSB, ACQ_MODE_BITS, ACQ_MODE_CA);
    job.set(0, ACQ_PROFILE_LSB, 2, profile_index);
    job.set(0, ACQ_ARM_BIT, 1, arm);
    job.set(0, ACQ_NOW_BIT, 1, now);
    job.set(0, ACQ_TAG_JOB_LSB, ACQ_TAG_JOB_BITS, $urandom);
    job.set(0, ACQ_TAG_CHANNEL_LSB, 5, $urandom);
    job.set(0, ACQ_TAG_GENERATION_LSB, 4, $urandom);
    job.set(0, ACQ_NONCOHERENT_LSB, ACQ_NONCOHERENT_BITS, noncoherent);
    job.set(1, ACQ_INIT_LSB, ML_LFSR_BITS, states[0]);
    job.set(1, ACQ_COHERENT_LSB, ACQ_COHERENT_BITS, 1);
    job.set(2, ACQ_INIT_LSB, ML_LFSR_BITS, states[1]);
    job.set(3, ACQ_INIT_LSB, ACQ_INIT2_BITS, states[2]);
    job.set(3, ACQ_PHASE_LSB, ACQ_PHASE_BITS, code_phase);
    job.set(4, ACQ_FIRST_BIN_LSB, ACQ_FIRST_BIN_BITS, first_bin);
    job.set(4, ACQ_SPACING_LSB, ACQ_SPACING_BITS, spacing);
    job.set(5, ACQ_START_LSB, ACQ_START_BITS, start);
    job.set(5, ACQ_BINS_LSB, ACQ_BINS_BITS, bin_total);
    return job;
  endfunction

  function automatic bit [31:0] job_mask(int w);
    case (w)
      0: return ACQ_JOB0_MASK;
      1: return ACQ_JOB1_MASK;
      2: return ACQ_JOB2_MASK;
      3: return ACQ_JOB3_MASK;
      4: return ACQ_JOB4_MASK;
      default: return ACQ_JOB5_MASK;
    endcase
  endfunction

  // Frequency of bin k in Hz at the rate of the snapshot stream
  function automatic real bin_frequency(ml_acq_job job, int k, real rate = AcqRate);
    return real'($signed(job.rate(k))) / 4294967296.0 * rate;
  endfunction

  function automatic string describe(ml_acq_record_t record);
    string text = $sformatf(
        "status %0d job %0d e0 %0d sat %0d start %0d noise %0d",
        ml_acq_model::record_status(
            record
        ),
        record[ACQ_JOB_LSB+:8],
        record[ACQ_EXPONENT_LSB+:6],
        record[ACQ_REC_SATURATED_BIT],
        ml_acq_model::record_start(
            record
        ),
        ml_acq_model::noise_mean(
            record
        )
    );
    for (int i = 0; i < ACQ_PEAKS; i++)
    text = {
      text,
      $sformatf(
          " | lag %0d bin %0d power %0d",
          ml_acq_model::peak_lag(
              record, i
          ),
          ml_acq_model::peak_bin(
              record, i
          ),
          ml_acq_model::peak_power(
              record, i
          )
      )
    };
    return text;
  endfunction

endpackage
