class ml_corr_channel;
  int index;
  ml_ctx ctx;  // the scheduler's copy of the ten words
  bit active;
  bit activate_due;
  bit overrun_due;
  bit pending;
  bit replaced;
  bit [ML_GENERATION_BITS-1:0] generation;
  int idle_blocks;

  function new(int channel);
    index = channel;
    ctx   = new();
  endfunction

  // NCO update as the NCO command writes it
  function void nco(bit [31:0] carrier_rate, bit [31:0] code_rate, bit [15:0] effective);
    ctx.lane[CTX_LANE_PEND_CARRIER] = carrier_rate;
    ctx.lane[CTX_LANE_PEND_CODE] = code_rate;
    ctx.lane[CTX_LANE_PEND_BLOCK] = {16'd0, effective};
    replaced = pending;
    pending = 1'b1;
  endfunction

  // Context set up by INIT and an optional slew, as the slew engine would
  function void init(ml_profile profile, int band, bit [31:0] args[3], int unsigned slew_chips);
    ml_cgen_model::init(ctx, profile, band, index, args);
    ml_cgen_model::slew(ctx, profile, slew_chips);
    pending  = 1'b0;
    replaced = 1'b0;
  endfunction
endclass
