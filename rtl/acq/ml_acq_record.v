// Acquisition result record and its four ring beats.
module ml_acq_record (
    record_active,
    record_beat,
    job_band,
    job_channel,
    job_generation,
    job_tag,
    slot_source,
    job_status,
    reference_exponent,
    job_saturated,
    snap_first_index,
    peak_entries,
    peak_noise,
    record_first,
    acq_record_valid,
    acq_record_beat,
    acq_record_data,
    acq_loop_valid,
    acq_loop_data,
    acq_irq_event
);

  `include "ml_sizes.vh"
  `include "ml_record.vh"
  `include "ml_acq.vh"

  localparam integer EXP_SUM_BITS = ACQ_EXPONENT_BITS + 1;
  localparam integer ENTRY_BITS = ACQ_POWER_BITS + ACQ_LAG_BITS + ACQ_BINS_BITS;

  input wire record_active;
  input wire [1:0] record_beat;
  input wire [ML_BAND_BITS-1:0] job_band;
  input wire [ML_CHANNEL_BITS-1:0] job_channel;
  input wire [ML_GENERATION_BITS-1:0] job_generation;
  input wire [ACQ_TAG_JOB_BITS-1:0] job_tag;
  input wire slot_source;
  input wire [ACQ_STATUS_BITS-1:0] job_status;
  input wire [EXP_SUM_BITS-1:0] reference_exponent;
  input wire job_saturated;
  input wire [ACQ_START_BITS-1:0] snap_first_index;
  input wire [ACQ_PEAKS*ENTRY_BITS-1:0] peak_entries;
  input wire [ACQ_POWER_BITS-1:0] peak_noise;
  output wire record_first;
  output wire acq_record_valid;
  output wire [ML_RECORD_BEAT_BITS-1:0] acq_record_beat;
  output wire [ML_BEAT_BITS-1:0] acq_record_data;
  output wire acq_loop_valid;
  output wire [ML_ACQ_RESULT_BITS-1:0] acq_loop_data;
  output wire [ACQ_IRQ_BITS-1:0] acq_irq_event;

  reg [ML_RECORD_BITS-1:0] record;
  integer peak;

  always @(*) begin
    record = {ML_RECORD_BITS{1'b0}};
    record[REC_TYPE_LSB+:REC_TYPE_BITS] = REC_ACQUISITION;
    record[REC_BAND_LSB+:ML_BAND_BITS] = job_band;
    record[REC_CHANNEL_LSB+:ML_CHANNEL_BITS] = job_channel;
    record[REC_GENERATION_LSB+:ML_GENERATION_BITS] = job_generation;
    record[ACQ_REC_SOURCE_BIT] = slot_source;
    record[ACQ_JOB_LSB+:ACQ_TAG_JOB_BITS] = job_tag;
    record[ACQ_STATUS_LSB+:ACQ_STATUS_BITS] = job_status;
    record[ACQ_EXPONENT_LSB+:ACQ_EXPONENT_BITS] = reference_exponent[EXP_SUM_BITS-1] ?
        {ACQ_EXPONENT_BITS{1'b1}} : reference_exponent[ACQ_EXPONENT_BITS-1:0];
    record[ACQ_REC_SATURATED_BIT] = job_saturated;
    record[ACQ_REC_START_LSB+:ACQ_START_BITS] = snap_first_index;
    record[ACQ_NOISE_LSB+:ACQ_POWER_BITS] = peak_noise;
    for (peak = 0; peak < ACQ_PEAKS; peak = peak + 1) begin
      record[ACQ_PEAK_LSB+peak*ACQ_PEAK_BITS+ACQ_PEAK_POWER_LSB+:ACQ_POWER_BITS] =
          peak_entries[peak*ENTRY_BITS+ACQ_LAG_BITS+ACQ_BINS_BITS+:ACQ_POWER_BITS];
      record[ACQ_PEAK_LSB+peak*ACQ_PEAK_BITS+ACQ_PEAK_LAG_LSB+:ACQ_LAG_BITS] =
          peak_entries[peak*ENTRY_BITS+ACQ_BINS_BITS+:ACQ_LAG_BITS];
      record[ACQ_PEAK_LSB+peak*ACQ_PEAK_BITS+ACQ_PEAK_BIN_LSB+:ACQ_BINS_BITS] =
          peak_entries[peak*ENTRY_BITS+:ACQ_BINS_BITS];
    end

    // A job ended late or cancelled after its first millisecond still holds the
    // exponent, start and flag of the earlier ones, so every result field is cleared.
    if (job_status != ACQ_STATUS_OK) begin
      record[ML_RECORD_BITS-1:ACQ_EXPONENT_LSB] = {(ML_RECORD_BITS - ACQ_EXPONENT_LSB) {1'b0}};
    end
  end

  assign record_first = record_active && record_beat == 2'd0;

  assign acq_record_valid = record_active;
  assign acq_record_beat = record_beat;
  assign acq_record_data = record[record_beat*ML_BEAT_BITS+:ML_BEAT_BITS];
  assign acq_loop_valid = record_first && slot_source;
  assign acq_loop_data = record[ML_ACQ_RESULT_BITS-1:0];
  assign acq_irq_event[ACQ_IRQ_DONE_BIT] = record_first && job_status == ACQ_STATUS_OK;
  assign acq_irq_event[ACQ_IRQ_REJECT_BIT] = record_first && job_status != ACQ_STATUS_OK;



endmodule
