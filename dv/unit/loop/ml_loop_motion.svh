// Carrier Doppler trajectory made of constant-jerk segments
class ml_loop_motion;
  real start_time[$];
  real jerk[$];
  real phase_at[$];  // cycles at each segment start
  real freq_at[$];  // Hz
  real accel_at[$];  // Hz/s
  int cursor;

  function new(real initial_phase = 0.0, real initial_freq = 0.0, real initial_accel = 0.0);
    start_time.push_back(0.0);
    jerk.push_back(0.0);
    phase_at.push_back(initial_phase);
    freq_at.push_back(initial_freq);
    accel_at.push_back(initial_accel);
    cursor = 0;
  endfunction

  // Appends a segment from time t with jerk j, carrying the state across.
  function void add_segment(real t, real j);
    int  last = start_time.size() - 1;
    real dt = t - start_time[last];
    real p, f, a;
    state_in(last, dt, p, f, a);
    start_time.push_back(t);
    jerk.push_back(j);
    phase_at.push_back(p);
    freq_at.push_back(f);
    accel_at.push_back(a);
  endfunction

  // Appends a jump of the carrier phase at time t, keeping the jerk.
  function void add_phase_step(real t, real cycles);
    add_segment(t, jerk[jerk.size()-1]);
    phase_at[phase_at.size()-1] += cycles;
  endfunction

  function void state_in(int s, real dt, output real p, output real f, output real a);
    a = accel_at[s] + jerk[s] * dt;
    f = freq_at[s] + accel_at[s] * dt + jerk[s] * dt * dt / 2.0;
    p = phase_at[s] + freq_at[s] * dt + accel_at[s] * dt * dt / 2.0 + jerk[s] * dt * dt * dt / 6.0;
  endfunction

  // Times are mostly increasing, so the search starts at the last segment used.
  function void at(real t, output real p, output real f, output real a);
    if (cursor >= start_time.size() || start_time[cursor] > t) cursor = 0;
    while (cursor + 1 < start_time.size() && start_time[cursor+1] <= t) cursor++;
    state_in(cursor, t - start_time[cursor], p, f, a);
  endfunction

  // The same trajectory on another carrier, scaled by the carrier ratio
  function ml_loop_motion scaled(real ratio);
    ml_loop_motion m = new(phase_at[0] * ratio, freq_at[0] * ratio, accel_at[0] * ratio);
    m.jerk[0] = jerk[0] * ratio;
    for (int s = 1; s < start_time.size(); s++) m.add_segment(start_time[s], jerk[s] * ratio);
    return m;
  endfunction

  // DYNAMICS PROFILES
  // Acceleration swings between +accel_max and -accel_max at the given jerk,
  // with holds of hold_s at each extreme, until the duration is covered.
  static function ml_loop_motion swing(real initial_freq, real accel_max, real jerk_max,
                                       real hold_s, real duration_s, real lead_s = 0.0);
    ml_loop_motion m = new(0.0, initial_freq, 0.0);
    real ramp = accel_max / jerk_max;
    real t = lead_s;
    m.add_segment(t, jerk_max);
    t += ramp;
    while (t < duration_s) begin
      m.add_segment(t, 0.0);
      t += hold_s;
      m.add_segment(t, -jerk_max);
      t += 2.0 * ramp;
      m.add_segment(t, 0.0);
      t += hold_s;
      m.add_segment(t, jerk_max);
      t += 2.0 * ramp;
    end
    return m;
  endfunction

  // Constant acceleration through zero Doppler
  static function ml_loop_motion ramp(real initial_freq, real accel);
    ml_loop_motion m = new(0.0, initial_freq, accel);
    return m;
  endfunction
endclass
