package ml_fft_tb_pkg;

  `include "ml_fft.vh"
  `include "ml_fft_model.svh"

  // STIMULUS KINDS
  typedef enum int {
    PATTERN_RANDOM_FULL,
    PATTERN_RANDOM_SMALL,
    PATTERN_RANDOM_MEDIUM,
    PATTERN_IMPULSE,
    PATTERN_TONE,
    PATTERN_TONE_OFF_BIN,
    PATTERN_CONSTANT,
    PATTERN_EXTREME,
    PATTERN_ZERO,
    PATTERN_OVERWRITE,
    PATTERN_COUNT
  } ml_fft_pattern_e;

  function automatic int clamp16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Signed random value of at most the given number of bits
  function automatic int random_bits(int bits);
    int half = 1 << (bits - 1);
    return random_range(-half, half - 1);
  endfunction

  // Fill a transform input. The overwrite pattern also returns a large point
  // loaded first and later overwritten by the real data.
  function automatic void fill_pattern(ml_fft_pattern_e pattern, ref int re[FFT_POINTS],
                                       ref int im[FFT_POINTS], output int decoy);
    real amplitude, frequency, phase;
    int position, bits;
    decoy = 0;
    case (pattern)
      PATTERN_RANDOM_FULL:
      for (int n = 0; n < FFT_POINTS; n++) begin
        re[n] = random_bits(16);
        im[n] = random_bits(16);
      end
      PATTERN_RANDOM_SMALL: begin
        bits = random_range(1, 4);
        for (int n = 0; n < FFT_POINTS; n++) begin
          re[n] = random_bits(bits);
          im[n] = random_bits(bits);
        end
      end
      PATTERN_RANDOM_MEDIUM: begin
        bits = random_range(5, 15);
        for (int n = 0; n < FFT_POINTS; n++) begin
          re[n] = random_bits(bits);
          im[n] = random_bits(bits);
        end
      end
      PATTERN_IMPULSE: begin
        position = ($urandom % 4 == 0) ? 0 : random_range(0, FFT_POINTS - 1);
        for (int n = 0; n < FFT_POINTS; n++) begin
          re[n] = 0;
          im[n] = 0;
        end
        case ($urandom % 4)
          0: begin
            re[position] = -32768;
            im[position] = -32768;
          end
          1: begin
            re[position] = 32767;
            im[position] = 0;
          end
          default: begin
            re[position] = random_bits(16);
            im[position] = random_bits(16);
          end
        endcase
      end
      PATTERN_TONE, PATTERN_TONE_OFF_BIN: begin
        frequency = real'(random_range(0, FFT_POINTS - 1));
        if (pattern == PATTERN_TONE_OFF_BIN) frequency += real'($urandom % 1000) / 1000.0;
        amplitude = ($urandom % 2 != 0) ? 32767.0 : real'(random_range(1, 32767));
        phase = real'($urandom % 1000) / 1000.0;
        for (int n = 0; n < FFT_POINTS; n++) begin
          real angle = 6.283185307179586 * (frequency * real'(n) / real'(FFT_POINTS) + phase);
          re[n] = clamp16(int'($floor(amplitude * $cos(angle) + 0.5)));
          im[n] = clamp16(int'($floor(amplitude * $sin(angle) + 0.5)));
        end
      end
      PATTERN_CONSTANT: begin
        int value_re = random_bits(16);
        int value_im = random_bits(16);
        for (int n = 0; n < FFT_POINTS; n++) begin
          re[n] = value_re;
          im[n] = value_im;
        end
      end
      PATTERN_EXTREME:
      for (int n = 0; n < FFT_POINTS; n++) begin
        re[n] = ($urandom % 2 != 0) ? -32768 : 32767;
        im[n] = ($urandom % 2 != 0) ? -32768 : 32767;
      end
      PATTERN_ZERO:
      for (int n = 0; n < FFT_POINTS; n++) begin
        re[n] = 0;
        im[n] = 0;
      end
      default: begin
        for (int n = 0; n < FFT_POINTS; n++) begin
          re[n] = random_bits(8);
          im[n] = random_bits(8);
        end
        decoy = random_range(4096, 32768);
      end
    endcase
  endfunction

  function automatic string pattern_name(ml_fft_pattern_e pattern);
    return pattern.name();
  endfunction

endpackage
