// Transaction-level reference model of the baseband.
//
// Usage
//   ml_profile       Code profile. from_bus/to_bus use the profile_bus slice,
//                    from_regs/to_reg the profile page registers.
//   ml_ctx           Channel context. pack(w)/unpack(w, word) convert words 0 to 9
//                    at the ml_ctx.vh positions, read_lane/write_lane one lane.
//   ml_code_table    Legendre table of the L1 engine. load_legendre(n) fills it
//                    as firmware does, access() serves the table page.
//   ml_cgen_model    Static functions: init(ctx, profile, band, channel, args),
//                    slew(ctx, profile, n), prompt_advance, gen_chip. In Weil
//                    mode the window holds signs and weil_reference() forms the
//                    references through the table.
//   ml_engine_model  new(band), set_profile_bus(bus), load engine.code_table for
//                    Weil profiles, then for each slot
//                    run_slot(ctx, slot_info, samples, dumps) which appends
//                    ml_dump objects and returns 1 when the rates were promoted.
//   ml_fe_model      push_slot(gap, fe_input_data, track, block) once per input
//                    slot from index 0, commit_at_block for new settings.
//   ml_band_model    new(band), engine.set_profile_bus(bus) for the active
//                    profiles, command(ml_command) for each executed command in
//                    queue order (returns the result word), pass(block, samples,
//                    dumps) for each engine pass, drop_block() for an overrun.
//                    For commands that meet a channel inside its slot, set
//                    in_engine[c] and call slot_stored(c) after its store; set
//                    defer_slew and call finish_slew() to hold INIT and SLEW open.
package ml_model_pkg;

  `include "ml_sizes.vh"
  `include "ml_ctx.vh"
  `include "ml_cmd.vh"
  `include "ml_record.vh"
  `include "ml_profile.vh"
  // The channel strides in ml_regs.vh are 16-bit constants given to integers.
  /* verilator lint_off WIDTHEXPAND */
  `include "ml_regs.vh"
  /* verilator lint_on WIDTHEXPAND */

  `include "ml_profile_model.svh"
  `include "ml_ctx_model.svh"
  `include "ml_table_model.svh"
  `include "ml_cgen_model.svh"
  `include "ml_engine_model.svh"
  `include "ml_fe_model.svh"
  `include "ml_band_model.svh"
  `include "ml_test_profiles.svh"

endpackage
