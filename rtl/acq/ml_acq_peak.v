// Streaming top-four search and noise mean over the final lag powers.
module ml_acq_peak (
    clk,
    rst_n,
    peak_clear,
    peak_pair_valid,
    peak_pair_data,
    peak_pair_lag,
    peak_bin,
    peak_finish,
    peak_bins,
    peak_entries,
    peak_noise,
    peak_done
);

  `include "ml_acq.vh"

  localparam integer BIN_BITS = ACQ_BINS_BITS;
  localparam integer ENTRY_BITS = ACQ_POWER_BITS + ACQ_LAG_BITS + BIN_BITS;

  input wire clk;
  input wire rst_n;
  input wire peak_clear;
  input wire peak_pair_valid;
  input wire [2*ACQ_POWER_BITS-1:0] peak_pair_data;
  input wire [ACQ_LAG_BITS-1:0] peak_pair_lag;
  input wire [BIN_BITS-1:0] peak_bin;
  input wire peak_finish;
  input wire [BIN_BITS-1:0] peak_bins;
  output wire [ACQ_PEAKS*ENTRY_BITS-1:0] peak_entries;
  output wire [ACQ_POWER_BITS-1:0] peak_noise;
  output reg peak_done;
  localparam integer CANDIDATES = ACQ_PEAKS + 2;
  localparam integer RANK_BITS = 3;
  localparam integer SUM_LOW_BITS = ACQ_POWER_BITS;
  localparam integer SUM_HIGH_BITS = 17;
  localparam integer DIVIDEND_BITS = SUM_HIGH_BITS + SUM_LOW_BITS - ACQ_LAG_BITS;
  localparam integer STEP_BITS = 6;
  localparam integer REMAINDER_BITS = BIN_BITS + 1;

  // ENTRIES
  // Entry layout: power in the top bits, then lag, then bin.
  reg [ENTRY_BITS-1:0] entry[0:ACQ_PEAKS-1];
  reg [ENTRY_BITS-1:0] candidate[0:CANDIDATES-1];
  reg [RANK_BITS-1:0] rank[0:CANDIDATES-1];
  reg [ENTRY_BITS-1:0] entry_next[0:ACQ_PEAKS-1];

  wire [ACQ_POWER_BITS-1:0] new_power0 = peak_pair_data[0+:ACQ_POWER_BITS];
  wire [ACQ_POWER_BITS-1:0] new_power1 = peak_pair_data[ACQ_POWER_BITS+:ACQ_POWER_BITS];
  integer index;
  integer slot;

  // RANKS
  // An entry is ahead of a new cell of equal power, and the lower lag of the
  // pair is ahead of the other, so ties keep the order of the scan.
  always @(*) begin
    for (index = 0; index < ACQ_PEAKS; index = index + 1) begin
      candidate[index] = entry[index];
    end
    candidate[ACQ_PEAKS] = {new_power0, peak_pair_lag, peak_bin};
    candidate[ACQ_PEAKS+1] = {new_power1, peak_pair_lag | 11'd1, peak_bin};

    rank[ACQ_PEAKS] = {{(RANK_BITS - 1) {1'b0}}, new_power1 > new_power0};
    rank[ACQ_PEAKS+1] = {{(RANK_BITS - 1) {1'b0}}, new_power0 >= new_power1};
    for (index = 0; index < ACQ_PEAKS; index = index + 1) begin
      rank[index] = index[RANK_BITS-1:0];
      if (new_power0 > entry[index][ENTRY_BITS-1-:ACQ_POWER_BITS]) begin
        rank[index] = rank[index] + 1'b1;
      end else begin
        rank[ACQ_PEAKS] = rank[ACQ_PEAKS] + 1'b1;
      end
      if (new_power1 > entry[index][ENTRY_BITS-1-:ACQ_POWER_BITS]) begin
        rank[index] = rank[index] + 1'b1;
      end else begin
        rank[ACQ_PEAKS+1] = rank[ACQ_PEAKS+1] + 1'b1;
      end
    end

    for (slot = 0; slot < ACQ_PEAKS; slot = slot + 1) begin
      entry_next[slot] = entry[slot];
      for (index = 0; index < CANDIDATES; index = index + 1) begin
        if (rank[index] == slot[RANK_BITS-1:0]) begin
          entry_next[slot] = candidate[index];
        end
      end
    end
  end

  integer clear_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (clear_index = 0; clear_index < ACQ_PEAKS; clear_index = clear_index + 1) begin
        entry[clear_index] <= {ENTRY_BITS{1'b0}};
      end
    end else if (peak_clear) begin
      for (clear_index = 0; clear_index < ACQ_PEAKS; clear_index = clear_index + 1) begin
        entry[clear_index] <= {ENTRY_BITS{1'b0}};
      end
    end else if (peak_pair_valid) begin
      for (clear_index = 0; clear_index < ACQ_PEAKS; clear_index = clear_index + 1) begin
        entry[clear_index] <= entry_next[clear_index];
      end
    end
  end

  genvar output_entry;
  generate
    for (
        output_entry = 0; output_entry < ACQ_PEAKS; output_entry = output_entry + 1
    ) begin : g_entry
      assign peak_entries[output_entry*ENTRY_BITS+:ENTRY_BITS] = entry[output_entry];
    end
  endgenerate

  // NOISE SUM
  reg                      pair_sum_valid_s1;
  reg  [ ACQ_POWER_BITS:0] pair_sum_s1;
  reg                      carry_valid_s2;
  reg  [              1:0] carry_s2;
  reg  [ SUM_LOW_BITS-1:0] sum_low;
  reg  [SUM_HIGH_BITS-1:0] sum_high;

  wire [   SUM_LOW_BITS:0] sum_low_next = sum_low + pair_sum_s1[SUM_LOW_BITS-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_sum_valid_s1 <= 1'b0;
      pair_sum_s1       <= {ACQ_POWER_BITS + 1{1'b0}};
      carry_valid_s2    <= 1'b0;
      carry_s2          <= 2'd0;
      sum_low           <= {SUM_LOW_BITS{1'b0}};
      sum_high          <= {SUM_HIGH_BITS{1'b0}};
    end else begin
      pair_sum_valid_s1 <= peak_pair_valid;
      carry_valid_s2    <= pair_sum_valid_s1;
      if (peak_pair_valid) begin
        pair_sum_s1 <= new_power0 + new_power1;
      end
      if (peak_clear) begin
        sum_low  <= {SUM_LOW_BITS{1'b0}};
        sum_high <= {SUM_HIGH_BITS{1'b0}};
        carry_s2 <= 2'd0;
      end else begin
        if (pair_sum_valid_s1) begin
          sum_low  <= sum_low_next[SUM_LOW_BITS-1:0];
          carry_s2 <= {1'b0, sum_low_next[SUM_LOW_BITS]} + {1'b0, pair_sum_s1[SUM_LOW_BITS]};
        end
        if (carry_valid_s2) begin
          sum_high <= sum_high + {{(SUM_HIGH_BITS - 2) {1'b0}}, carry_s2};
        end
      end
    end
  end

  // MEAN
  // Restoring division of the sum over 2,048 lags by the bin count, one
  // quotient bit a cycle.
  reg divide_pending;
  reg divide_active;
  reg [STEP_BITS-1:0] divide_step;
  reg [DIVIDEND_BITS-1:0] divide_quotient;
  reg [REMAINDER_BITS-1:0] divide_remainder;

  wire [REMAINDER_BITS:0] trial = {divide_remainder, divide_quotient[DIVIDEND_BITS-1]} -
      {2'b00, peak_bins};
  wire noise_quiet = !pair_sum_valid_s1 && !carry_valid_s2 && !peak_pair_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_pending   <= 1'b0;
      divide_active    <= 1'b0;
      divide_step      <= {STEP_BITS{1'b0}};
      divide_quotient  <= {DIVIDEND_BITS{1'b0}};
      divide_remainder <= {REMAINDER_BITS{1'b0}};
      peak_done        <= 1'b0;
    end else begin
      peak_done <= 1'b0;
      if (peak_clear) begin
        divide_pending  <= 1'b0;
        divide_active   <= 1'b0;
        divide_quotient <= {DIVIDEND_BITS{1'b0}};
      end else if (peak_finish) begin
        divide_pending <= 1'b1;
      end else if (divide_pending && noise_quiet) begin
        divide_pending   <= 1'b0;
        divide_active    <= 1'b1;
        divide_step      <= {STEP_BITS{1'b0}};
        divide_quotient  <= {sum_high, sum_low[SUM_LOW_BITS-1:ACQ_LAG_BITS]};
        divide_remainder <= {REMAINDER_BITS{1'b0}};
      end else if (divide_active) begin
        if (!trial[REMAINDER_BITS]) begin
          divide_remainder <= trial[REMAINDER_BITS-1:0];
        end else begin
          divide_remainder <= {
            divide_remainder[REMAINDER_BITS-2:0], divide_quotient[DIVIDEND_BITS-1]
          };
        end
        divide_quotient <= {divide_quotient[DIVIDEND_BITS-2:0], !trial[REMAINDER_BITS]};
        divide_step     <= divide_step + 1'b1;
        if (divide_step == DIVIDEND_BITS[STEP_BITS-1:0] - 1'b1) begin
          divide_active <= 1'b0;
          peak_done     <= 1'b1;
        end
      end
    end
  end

  // The mean of 32-bit powers fits the low quotient bits.
  assign peak_noise = divide_quotient[ACQ_POWER_BITS-1:0];

  wire unused_sum = &{1'b0, sum_low[ACQ_LAG_BITS-1:0], divide_quotient[DIVIDEND_BITS-1:ACQ_POWER_BITS]};

endmodule
