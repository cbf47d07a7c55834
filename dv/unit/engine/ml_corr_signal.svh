class ml_corr_signal;
  localparam int Mode_uniform = 0;
  localparam int Mode_rf = 1;
  localparam int Mode_marked = 2;
  localparam int Mode_full_scale = 3;
  localparam int Modes = 4;

  int code[1023];
  real carrier_phase;
  real carrier_step;
  longint unsigned sample_count;
  real amplitude = 2.0;
  real sigma = 2.0;

  // A C/A-like code at 20 samples a chip on a slow carrier
  function new();
    ml_profile p = ml_test_profiles::ca();
    ml_ctx c = new();
    bit [31:0] args[3] = '{0, 0, 0};
    c.lane[CTX_LANE_INIT0] = 32'h3FF;
    c.lane[CTX_LANE_INIT1] = 32'h155;
    ml_cgen_model::init(c, p, 0, 0, args);
    for (int n = 0; n < 1023; n++) begin
      code[n] = ml_cgen_model::window_reference(c, 0, 0);
      ml_cgen_model::gen_chip(c, p);
    end
    carrier_step = 2.0 * 3.14159265358979 * 1234.5 / 20.46e6;
  endfunction

  static function real gaussian();
    real sum = 0.0;
    for (int i = 0; i < 4; i++) sum += real'($urandom_range(1_000_000)) / 1_000_000.0;
    return (sum - 2.0) * 1.7320508;
  endfunction

  static function bit [3:0] level(real value);
    int rounded = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
    if (rounded > ML_TRACK_LEVEL_MAX) rounded = ML_TRACK_LEVEL_MAX;
    if (rounded < -ML_TRACK_LEVEL_MAX) rounded = -ML_TRACK_LEVEL_MAX;
    return 4'(rounded);
  endfunction

  static function bit [7:0] uniform_sample();
    return {4'($urandom_range(14) - 7), 4'($urandom_range(14) - 7)};
  endfunction

  function bit [7:0] rf_sample();
    int  chip = code[int'((sample_count/20)%1023)];
    real i = amplitude * chip * $cos(carrier_phase) + sigma * gaussian();
    real q = amplitude * chip * $sin(carrier_phase) + sigma * gaussian();
    carrier_phase += carrier_step;
    if (carrier_phase > 6.28318530717959) carrier_phase -= 6.28318530717959;
    sample_count++;
    return {level(i), level(q)};
  endfunction

  function void fill(ref bit [7:0] samples[ML_BLOCK_SAMPLES], input int mode);
    for (int n = 0; n < ML_BLOCK_SAMPLES; n++) begin
      case (mode)
        Mode_uniform: samples[n] = uniform_sample();
        Mode_full_scale:
        samples[n] = {
          $urandom_range(1) != 0 ? 4'd7 : 4'(-7), $urandom_range(1) != 0 ? 4'd7 : 4'(-7)
        };
        default: samples[n] = rf_sample();
      endcase
    end
    if (mode == Mode_marked) begin
      int runs = $urandom_range(1, 4);
      for (int r = 0; r < runs; r++) begin
        int start = $urandom_range(ML_BLOCK_SAMPLES - 1);
        int length = $urandom_range(1, 200);
        bit [7:0] mark = $urandom_range(1) != 0 ? 8'h81 : 8'h80;
        for (int n = start; n < start + length && n < ML_BLOCK_SAMPLES; n++) samples[n] = mark;
      end
    end
  endfunction
endclass
