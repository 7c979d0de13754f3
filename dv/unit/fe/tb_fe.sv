// Front end against a real-arithmetic model: derotation, resampling, headroom and input drops
module tb_fe;

  // branch coefficients of the interpolator, for the sample-exact model
  `include "dln_fe_farrow_coef.vh"

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_32 = 4294967296.0;
  localparam integer TONES = 12;
  localparam real TONE_AMP = 120.0;
  localparam real FE_GAIN = 5.0 / 16.0;  // output scale against the input
  localparam real MER_MIN_DB = 40.0;  // pass threshold of every resampling segment
  localparam integer SKIP = 16;  // outputs that still see the zero window after a reset
  localparam integer WATCHDOG = 4_000_000;
  localparam integer DROP_LATENCY = 9;  // cycles from a dropped sample to its fe_ovf pulse

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg rst_n = 1'b1;
  // The design starts from random values, so the reset is asserted with an edge after time 0.
  initial #1 rst_n = 1'b0;
  reg         sw_rst = 1'b0;
  reg         in_valid = 1'b0;
  reg  [11:0] in_i = 12'd0;
  reg  [11:0] in_q = 12'd0;
  reg  [31:0] freq_word = 32'd0;
  reg  [15:0] phase_word = 16'd0;
  reg  [23:0] rate_word = 24'd0;
  reg         tracking = 1'b0;
  reg         fe_update = 1'b0;
  reg  [15:0] fe_sample = 16'd0;
  wire        fe_valid;
  wire [11:0] fe_i;
  wire [11:0] fe_q;
  wire [31:0] fe_index;
  wire        fe_ovf;

  dln_fe u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_rst        (sw_rst),
      .in_valid      (in_valid),
      .in_i          (in_i),
      .in_q          (in_q),
      .trk_freq_word (freq_word),
      .trk_phase_word(phase_word),
      .trk_rate_word (rate_word),
      .sync_tracking (tracking),
      .sync_fe_update(fe_update),
      .sync_fe_sample(fe_sample),
      .fe_valid      (fe_valid),
      .fe_i          (fe_i),
      .fe_q          (fe_q),
      .fe_index      (fe_index),
      .fe_ovf        (fe_ovf)
  );

  // SIGNAL MODEL
  // A sum of tones across the passband is its own ideal band-limited interpolation. The
  // tones sit around the segment's carrier offset, which the frequency word removes.
  real tone_freq[TONES];
  real tone_phase[TONES];
  real tone_offset;
  integer errors = 0;
  integer cycle = 0;

  function automatic void tone_value(input real t, output real re, output real im);
    re = 0.0;
    im = 0.0;
    for (int k = 0; k < TONES; k++) begin
      re += TONE_AMP * $cos(TWO_PI * (tone_freq[k] + tone_offset) * t + tone_phase[k]);
      im += TONE_AMP * $sin(TWO_PI * (tone_freq[k] + tone_offset) * t + tone_phase[k]);
    end
  endfunction

  // OUTPUT MODEL
  // Input sample k is scaled by the gain and rotated by -(phi_k + phase), where phi steps by
  // the frequency word in effect at each input sample taken. Output n is the derotated input
  // interpolated at n * (1 + rate * 2^-32). The ideal model takes the tones' own
  // interpolation, the exact one the interpolator's coefficients in real arithmetic.
  longint unsigned        out_count;
  longint                 model_rate;
  longint unsigned        model_acc;
  reg              [31:0] model_freq;
  reg              [15:0] model_phase;
  real                    sig_power;
  real                    err_power;
  integer                 skip_left;
  bit                     compare_on;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired");
    end
  end

  // output n against the tones' own interpolation, derotated with the segment's words
  real model_lag;  // input samples that the phase accumulator is behind the sample count

  function automatic void ideal_check(input longint unsigned n);
    real t, re, im, angle, ref_re, ref_im, got_re, got_im, turns;
    t = real'(n) + real'(n) * real'(model_rate) / TWO_32;
    tone_value(t, re, im);
    turns  = real'($signed(model_freq)) * (t - model_lag) / TWO_32 + real'(model_phase) / 65536.0;
    angle  = -TWO_PI * turns;
    ref_re = FE_GAIN * (re * $cos(angle) - im * $sin(angle));
    ref_im = FE_GAIN * (re * $sin(angle) + im * $cos(angle));
    got_re = real'($signed(fe_i));
    got_im = real'($signed(fe_q));
    if (skip_left > 0) begin
      skip_left--;
    end else begin
      sig_power += ref_re * ref_re + ref_im * ref_im;
      err_power += (got_re - ref_re) ** 2 + (got_im - ref_im) ** 2;
    end
  endfunction

  // EXACT MODEL
  // Every input taken is derotated and scaled in real arithmetic with the words the model
  // holds at that sample. Each output is the coefficients' interpolation of those samples
  // around floor(t) at the delay nu, as the branches see it. An output may differ from it
  // by the rounding of the rotator, the branches, Horner and the output.
  localparam real EXACT_TOL = 1.25;  // output units
  localparam real HEAD_REACH = 1800.0;

  real coef[4][8];

  function automatic integer branch_coef(input int p, input int m);
    integer table_row[4][8];
    table_row = '{
        '{FE_H0_0, FE_H0_1, FE_H0_2, FE_H0_3, FE_H0_4, FE_H0_5, FE_H0_6, FE_H0_7},
        '{FE_H1_0, FE_H1_1, FE_H1_2, FE_H1_3, FE_H1_4, FE_H1_5, FE_H1_6, FE_H1_7},
        '{FE_H2_0, FE_H2_1, FE_H2_2, FE_H2_3, FE_H2_4, FE_H2_5, FE_H2_6, FE_H2_7},
        '{FE_H3_0, FE_H3_1, FE_H3_2, FE_H3_3, FE_H3_4, FE_H3_5, FE_H3_6, FE_H3_7}
    };
    return table_row[p][m];
  endfunction

  real    derot_re        [$];
  real    derot_im        [$];
  bit     exact_on = 1'b0;
  integer exact_errors;
  integer exact_outputs;
  real    exact_worst;
  real    exact_peak;
  integer exact_clips;

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // an input sample taken with the model's words
  function automatic void model_input(input real re, input real im);
    real turns, angle;
    turns = real'(model_acc) / TWO_32 + real'(model_phase) / 65536.0;
    angle = -TWO_PI * turns;
    derot_re.push_back(FE_GAIN * (re * $cos(angle) - im * $sin(angle)));
    derot_im.push_back(FE_GAIN * (re * $sin(angle) + im * $cos(angle)));
    model_acc = (model_acc + model_freq) & 64'hFFFF_FFFF;
  endfunction

  function automatic real derot_sample(input int k, input bit imag);
    if (k < 0 || k >= derot_re.size()) return 0.0;
    return imag ? derot_im[k] : derot_re[k];
  endfunction

  // Output times in units of 2^-32 input samples. The rate word of output n sets the step
  // to output n + 1, so a rate update at output m starts a new piece there.
  longint time_start_out[$];
  longint time_start_t  [$];
  longint time_rate     [$];

  function automatic void time_reset(input longint rate);
    time_start_out.delete();
    time_start_t.delete();
    time_rate.delete();
    time_start_out.push_back(0);
    time_start_t.push_back(0);
    time_rate.push_back(rate);
  endfunction

  function automatic longint model_time(input longint unsigned n);
    int p;
    p = 0;
    for (int i = 0; i < time_start_out.size(); i++) begin
      if (longint'(n) >= time_start_out[i]) p = i;
    end
    return time_start_t[p] + (longint'(n) - time_start_out[p]) * (64'sd4294967296 + time_rate[p]);
  endfunction

  // Derotated input k under a word change at input K_alt, from the raw inputs and the phase
  // accumulator at the model's own update sample. ALT_OLD keeps the old words throughout and
  // ALT_NEW takes the new ones throughout.
  localparam longint ALT_OLD = 64'sh7FFF_FFFF_FFFF_FFFF;
  localparam longint ALT_NEW = -64'sh7FFF_FFFF_FFFF_FFFF;
  real             raw_re      [$];
  real             raw_im      [$];
  longint          upd_in;  // K of the last update
  longint unsigned upd_acc;  // phi_K
  reg       [31:0] upd_old_freq;
  reg       [15:0] upd_old_phase;
  reg       [31:0] upd_new_freq;
  reg       [15:0] upd_new_phase;
  longint          alt_switch;

  function automatic real alt_sample(input int k, input bit imag);
    longint unsigned acc;
    longint          lag;
    reg       [15:0] phase;
    real turns, angle, re, im;
    if (k < 0 || k >= raw_re.size()) return 0.0;
    lag = longint'(k) - upd_in;
    if (longint'(k) < alt_switch) begin
      acc   = upd_acc + longint'(lag) * longint'(upd_old_freq);
      phase = upd_old_phase;
    end else if (alt_switch == ALT_NEW) begin
      acc   = upd_acc + longint'(lag) * longint'(upd_new_freq);
      phase = upd_new_phase;
    end else begin
      acc = upd_acc + (alt_switch - upd_in) * longint'(upd_old_freq) +
          (longint'(k) - alt_switch) * longint'(upd_new_freq);
      phase = upd_new_phase;
    end
    acc   = acc & 64'hFFFF_FFFF;
    turns = real'(acc) / TWO_32 + real'(phase) / 65536.0;
    angle = -TWO_PI * turns;
    re    = raw_re[k];
    im    = raw_im[k];
    return imag ? FE_GAIN * (re * $sin(angle) + im * $cos(angle)) :
        FE_GAIN * (re * $cos(angle) - im * $sin(angle));
  endfunction

  function automatic void alt_interp(input longint unsigned n, output real re, output real im);
    longint t_fixed;
    longint k0;
    longint unsigned frac;
    real nu, even, odd;
    t_fixed = model_time(n);
    k0 = t_fixed >>> 32;
    frac = t_fixed & 64'hFFFF_FFFF;
    nu = (real'(frac >> 14) - 131072.0) / 262144.0;
    re = 0.0;
    im = 0.0;
    for (int m = 0; m < 8; m++) begin
      even = coef[0][m] + nu * nu * coef[2][m];
      odd  = nu * coef[1][m] + nu * nu * nu * coef[3][m];
      re += (even + odd) * alt_sample(int'(k0) + 1 + m, 1'b0) +
          (even - odd) * alt_sample(int'(k0) - m, 1'b0);
      im += (even + odd) * alt_sample(int'(k0) + 1 + m, 1'b1) +
          (even - odd) * alt_sample(int'(k0) - m, 1'b1);
    end
  endfunction

  function automatic void exact_interp(input longint unsigned n, output real re, output real im);
    longint t_fixed;
    longint k0;
    longint unsigned frac;
    real nu, even, odd;
    t_fixed = model_time(n);
    k0 = t_fixed >>> 32;
    frac = t_fixed & 64'hFFFF_FFFF;
    nu = (real'(frac >> 14) - 131072.0) / 262144.0;
    re = 0.0;
    im = 0.0;
    for (int m = 0; m < 8; m++) begin
      even = coef[0][m] + nu * nu * coef[2][m];
      odd  = nu * coef[1][m] + nu * nu * nu * coef[3][m];
      re += (even + odd) * derot_sample(
          int'(k0) + 1 + m, 1'b0
      ) + (even - odd) * derot_sample(
          int'(k0) - m, 1'b0
      );
      im += (even + odd) * derot_sample(
          int'(k0) + 1 + m, 1'b1
      ) + (even - odd) * derot_sample(
          int'(k0) - m, 1'b1
      );
    end
  endfunction

  function automatic void exact_check(input longint unsigned n);
    real exp_re, exp_im, err;
    exact_interp(n, exp_re, exp_im);
    if (abs_real(exp_re) > exact_peak) exact_peak = abs_real(exp_re);
    if (abs_real(exp_im) > exact_peak) exact_peak = abs_real(exp_im);
    err = abs_real(real'($signed(fe_i)) - exp_re);
    if (abs_real(real'($signed(fe_q)) - exp_im) > err)
      err = abs_real(real'($signed(fe_q)) - exp_im);
    if (err > exact_worst) exact_worst = err;
    if (err > EXACT_TOL) begin
      if (exact_errors < 5) begin
        $display("exact model: output %0d is (%0d, %0d), expected (%0.2f, %0.2f)", n,
                 $signed(fe_i), $signed(fe_q), exp_re, exp_im);
      end
      exact_errors++;
    end
    if (fe_i == 12'h7FF || fe_i == 12'h800 || fe_q == 12'h7FF || fe_q == 12'h800) exact_clips++;
    exact_outputs++;
  endfunction

  // OUTPUT CHECKS
  longint unsigned in_count;

  // inputs sent when an output appears, against its index
  longint lag_min = 1 << 30;
  longint lag_max = -(1 << 30);
  real got_re[$];
  real got_im[$];

  always @(posedge clk) begin
    if (fe_valid && (compare_on || exact_on)) begin
      if (fe_index != out_count[31:0]) begin
        $error("fe_index %0d, expected %0d", fe_index, out_count);
        errors++;
      end
      if (longint'(in_count) - longint'(out_count) < lag_min)
        lag_min = longint'(in_count) - longint'(out_count);
      if (longint'(in_count) - longint'(out_count) > lag_max)
        lag_max = longint'(in_count) - longint'(out_count);
      got_re.push_back(real'($signed(fe_i)));
      got_im.push_back(real'($signed(fe_q)));
      if (compare_on) ideal_check(out_count);
      if (exact_on) exact_check(out_count);
      out_count++;
    end
  end

  // STIMULUS

  function automatic logic [11:0] to_sample(input real value);
    return 12'($rtoi(value + ((value >= 0.0) ? 0.5 : -0.5)));
  endfunction

  // the model's pending update: the words of input K on
  bit              turn_pending = 1'b0;
  longint          turn_in;
  reg       [31:0] turn_freq;
  reg       [15:0] turn_phase;

  task automatic send_sample(input logic [11:0] re, input logic [11:0] im);
    in_i     <= re;
    in_q     <= im;
    in_valid <= 1'b1;
    if (turn_pending && longint'(in_count) == turn_in) begin
      upd_in        = turn_in;
      upd_acc       = model_acc;
      upd_old_freq  = model_freq;
      upd_old_phase = model_phase;
      upd_new_freq  = turn_freq;
      upd_new_phase = turn_phase;
      model_freq    = turn_freq;
      model_phase   = turn_phase;
      turn_pending  = 1'b0;
    end
    raw_re.push_back(real'($signed(re)));
    raw_im.push_back(real'($signed(im)));
    model_input(real'($signed(re)), real'($signed(im)));
    @(posedge clk);
    in_count++;
  endtask

  task automatic send_burst(input integer length);
    real re, im;
    for (int s = 0; s < length; s++) begin
      tone_value(real'(in_count), re, im);
      send_sample(to_sample(re), to_sample(im));
    end
    in_valid <= 1'b0;
  endtask

  task automatic stream(input integer samples);
    for (int s = 0; s < samples; s++) begin
      send_burst(1);
      repeat ($urandom_range(7, 5)) @(posedge clk);
    end
  endtask

  task automatic drain();
    repeat (200) @(posedge clk);
  endtask

  // WORD UPDATE AT A NAMED SAMPLE
  longint unsigned update_m;

  task automatic name_update(input longint unsigned m, input logic [31:0] freq,
                             input logic [15:0] phase, input longint rate);
    longint t_m;
    t_m          = model_time(m);
    turn_in      = (t_m >>> 32) + 1;
    turn_freq    = freq;
    turn_phase   = phase;
    turn_pending = 1'b1;
    time_start_out.push_back(longint'(m));
    time_start_t.push_back(t_m);
    time_rate.push_back(rate);
    fe_sample <= m[15:0];
    fe_update <= 1'b1;
    @(posedge clk);
    fe_update <= 1'b0;
  endtask

  function automatic real alt_error(input longint unsigned n, input longint switch_in);
    real re, im, err;
    alt_switch = switch_in;
    alt_interp(n, re, im);
    err = abs_real(got_re[n] - re);
    if (abs_real(got_im[n] - im) > err) err = abs_real(got_im[n] - im);
    return err;
  endfunction

  // Outputs m - 8 and earlier must match the old words alone and m + 8 and later the new
  // ones alone. The same outputs must miss a change one input early or late, or the case
  // could not tell the named sample from its neighbours.
  task automatic check_update(input longint unsigned m, input string name);
    integer off_old, off_new, checked_old, checked_new, see_early, see_late;
    longint t_m;
    longint unsigned frac;
    longint slack;
    off_old     = 0;
    off_new     = 0;
    checked_old = 0;
    checked_new = 0;
    see_early   = 0;
    see_late    = 0;
    t_m         = model_time(m);
    frac        = t_m & 64'hFFFF_FFFF;
    slack       = 0;
    for (int i = time_rate.size() - 2; i < time_rate.size(); i++) begin
      if (8 * time_rate[i] > slack) slack = 8 * time_rate[i];
      if (-8 * time_rate[i] > slack) slack = -8 * time_rate[i];
    end
    if (turn_pending) begin
      $error("%s: input %0d not yet sent", name, turn_in);
      errors++;
    end
    if (longint'(frac) < slack || longint'(frac) > 64'sd4294967296 - slack) begin
      $error("%s: t_m too close to a whole sample for the case", name);
      errors++;
    end
    for (longint unsigned n = m - 40; n <= m + 40; n++) begin
      if (n <= m - 8) begin
        checked_old++;
        if (alt_error(n, ALT_OLD) > EXACT_TOL) begin
          if (off_old < 3) $display("%s: output %0d is not the old words alone", name, n);
          off_old++;
        end
      end
      if (n >= m + 8) begin
        checked_new++;
        if (alt_error(n, ALT_NEW) > EXACT_TOL) begin
          if (off_new < 3) $display("%s: output %0d is not the new words alone", name, n);
          off_new++;
        end
      end
      if (alt_error(n, upd_in - 1) > EXACT_TOL) see_early++;
      if (alt_error(n, upd_in + 1) > EXACT_TOL) see_late++;
    end
    $display("%s: output %0d, input %0d; %0d outputs old alone, %0d new alone, %0d off; a change one input early or late misses %0d and %0d outputs",
             name, m, upd_in, checked_old, checked_new, off_old + off_new, see_early, see_late);
    if (off_old != 0 || off_new != 0 || see_early == 0 || see_late == 0) begin
      $error("%s: word change not at the named sample", name);
      errors++;
    end
  endtask

  // full-scale blocks of 64 samples, alternating sign, overshoot past full scale
  bit     step_mode = 1'b0;
  integer step_errors;
  integer step_out;

  task automatic send_step(input integer length);
    for (int s = 0; s < length; s++) begin
      if ((in_count / 64) % 2 == 0) send_sample(12'h7FF, 12'h800);
      else send_sample(12'h800, 12'h7FF);
      in_valid <= 1'b0;
      repeat ($urandom_range(7, 5)) @(posedge clk);
    end
  endtask

  // away from a block edge every output sits near its block's level times the gain, never
  // wrapped around
  localparam integer STEP_LOW = 600;
  localparam integer STEP_HIGH = 680;

  always @(posedge clk) begin
    if (fe_valid && step_mode) begin
      if (step_out % 64 >= 10 && step_out % 64 < 54) begin
        if ((step_out / 64) % 2 == 0) begin
          if ($signed(
                  fe_i
              ) < STEP_LOW || $signed(
                  fe_i
              ) > STEP_HIGH || $signed(
                  fe_q
              ) > -STEP_LOW || $signed(
                  fe_q
              ) < -STEP_HIGH)
            step_errors++;
        end else begin
          if ($signed(
                  fe_i
              ) > -STEP_LOW || $signed(
                  fe_i
              ) < -STEP_HIGH || $signed(
                  fe_q
              ) < STEP_LOW || $signed(
                  fe_q
              ) > STEP_HIGH)
            step_errors++;
        end
      end
      step_out++;
    end
  end

  // The signal's carrier offset follows the frequency word of the segment, so the word
  // centres its spectrum.
  task automatic start_segment(input longint rate, input logic [31:0] freq,
                               input logic [15:0] phase);
    rate_word  <= 24'(rate);
    freq_word  <= freq;
    phase_word <= phase;
    @(posedge clk);
    sw_rst <= 1'b1;
    @(posedge clk);
    sw_rst <= 1'b0;
    in_count    = 0;
    out_count   = 0;
    model_rate  = rate;
    model_acc   = 0;
    model_freq  = freq;
    model_phase = phase;
    tone_offset = real'($signed(freq)) / TWO_32;
    model_lag   = 0.0;
    sig_power   = 0.0;
    err_power   = 0.0;
    skip_left   = SKIP;
    derot_re.delete();
    derot_im.delete();
    raw_re.delete();
    raw_im.delete();
    got_re.delete();
    got_im.delete();
    time_reset(rate);
    turn_pending = 1'b0;
    compare_on = 1'b1;
    exact_on   = 1'b1;
    @(posedge clk);
  endtask

  task automatic check_mer(input string name);
    real mer;
    mer = 10.0 * $log10(sig_power / err_power);
    $display("%s: %0d inputs, %0d outputs, MER %0.1f dB (threshold %0.1f dB)", name, in_count,
             out_count, mer, MER_MIN_DB);
    if (!(mer >= MER_MIN_DB)) begin
      $error("%s: MER below threshold", name);
      errors++;
    end
  endtask

  // HEADROOM
  // Full-scale corners in patterns that meet the interpolator's largest tap sum, at rates
  // that sweep the delay and frequency words that turn through every phase, against the
  // exact model. No output may clip, and the largest expected component must come near
  // full scale, or the patterns missed the worst case.
  localparam integer PAT_FLIP = 0;  // alternating signs, reversed every 16 samples
  localparam integer PAT_RANDOM = 1;  // a random corner in every sample

  function automatic logic [11:0] corner(input int sign);
    return (sign > 0) ? 12'h7FF : 12'h800;
  endfunction

  task automatic send_headroom(input int pattern, input integer length);
    int block_sign;
    int corner_i;
    int corner_q;
    int sign;
    block_sign = 1;
    corner_i   = 1;
    corner_q   = 1;
    for (int s = 0; s < length; s++) begin
      if (pattern == PAT_FLIP) begin
        if (s % 16 == 0) begin
          block_sign = -block_sign;
          if ($urandom_range(0, 3) == 0) begin
            corner_i = ($urandom_range(0, 1) == 1) ? 1 : -1;
            corner_q = ($urandom_range(0, 1) == 1) ? 1 : -1;
          end
        end
        sign = ((s % 2) == 0) ? block_sign : -block_sign;
        send_sample(corner(sign * corner_i), corner(sign * corner_q));
      end else begin
        send_sample(corner(($urandom_range(0, 1) == 1) ? 1 : -1), corner(
                    ($urandom_range(0, 1) == 1) ? 1 : -1));
      end
      in_valid <= 1'b0;
      repeat ($urandom_range(7, 5)) @(posedge clk);
    end
  endtask

  task automatic headroom_segment(input longint rate, input logic [31:0] freq,
                                  input logic [15:0] phase, input int pattern);
    start_segment(rate, freq, phase);
    compare_on = 1'b0;
    send_headroom(pattern, 1536);
    drain();
  endtask

  // FIFO OVERFLOW
  // The samples that were not flagged must come out in order. With no offset the filter
  // is close to identity, so each output is compared with the accepted sample it stands on,
  // times the gain. A drop is flagged DROP_LATENCY cycles after its sample.
  localparam integer TOL_IDENTITY = 13;
  integer                    ovf_count;
  integer                    accepted;
  integer                    burst_out;
  integer                    order_errors;
  bit                        order_check = 1'b0;
  reg     [DROP_LATENCY-1:0] in_valid_d = '0;
  reg     [            23:0] in_word_d          [DROP_LATENCY];
  reg     [            23:0] kept               [           $];

  always @(posedge clk) begin
    if (fe_ovf) ovf_count++;
    if (order_check && in_valid_d[DROP_LATENCY-1] && !fe_ovf)
      kept.push_back(in_word_d[DROP_LATENCY-1]);
    in_valid_d   <= {in_valid_d[DROP_LATENCY-2:0], in_valid && !sw_rst};
    in_word_d[0] <= {in_q, in_i};
    for (int d = 1; d < DROP_LATENCY; d++) in_word_d[d] <= in_word_d[d-1];
    if (fe_valid) begin
      if (order_check) begin
        int di, dq;
        di = $signed(fe_i) - $rtoi(FE_GAIN * real'($signed(kept[burst_out][11:0])));
        dq = $signed(fe_q) - $rtoi(FE_GAIN * real'($signed(kept[burst_out][23:12])));
        if (di > TOL_IDENTITY || di < -TOL_IDENTITY || dq > TOL_IDENTITY || dq < -TOL_IDENTITY) begin
          order_errors++;
        end
      end
      burst_out++;
    end
  end

  // LEGAL BURSTS
  // Input within the rate rule: runs of at most 4 samples and at most 9 samples in any 64
  // cycles. The two runs of 4 with one more sample fill 7 entries when an extra output of a
  // fast transmitter clock falls among their launches.
  localparam integer RULE_WINDOW = 64;
  localparam integer RULE_MAX = 9;
  localparam integer RUN_MAX = 4;
  reg [RULE_WINDOW-2:0] rule_history = '0;
  integer               rule_run = 0;

  task automatic legal_cycle(input bit want);
    real re, im;
    if (want && $countones(rule_history) < RULE_MAX && rule_run < RUN_MAX) begin
      tone_value(real'(in_count), re, im);
      send_sample(to_sample(re), to_sample(im));
      rule_history = {rule_history[RULE_WINDOW-3:0], 1'b1};
      rule_run++;
    end else begin
      in_valid <= 1'b0;
      @(posedge clk);
      rule_history = {rule_history[RULE_WINDOW-3:0], 1'b0};
      rule_run = 0;
    end
  endtask

  task automatic legal_idle(input integer cycles);
    for (int c = 0; c < cycles; c++) legal_cycle(1'b0);
  endtask

  // two runs of 4, the second starting space cycles after the first, and one more sample
  // extra cycles after the first when extra is not 0
  task automatic two_runs(input integer space, input integer extra);
    legal_idle(RULE_WINDOW);
    for (int c = 0; c < 2 * RULE_WINDOW; c++) begin
      legal_cycle(c < RUN_MAX || (c >= space && c < space + RUN_MAX) || (extra != 0 && c == extra));
    end
  endtask

  task automatic random_bursts(input integer cycles);
    integer burst_left = 0;
    for (int c = 0; c < cycles; c++) begin
      if (burst_left == 0 && $urandom_range(99) < 8) burst_left = $urandom_range(RUN_MAX, 1);
      legal_cycle(burst_left != 0);
      if (burst_left != 0) burst_left--;
    end
  endtask

  initial begin
    for (int m = 0; m < 8; m++) begin
      coef[0][m] = real'(branch_coef(0, m)) / real'(1 << FE_COEF_FRAC);
      coef[1][m] = real'(branch_coef(1, m)) / real'(1 << FE_COEF_FRAC);
      coef[2][m] = real'(branch_coef(2, m)) / real'(1 << FE_COEF_FRAC);
      coef[3][m] = real'(branch_coef(3, m)) / real'(1 << FE_COEF_FRAC);
    end
    for (int k = 0; k < TONES; k++) begin
      tone_freq[k] = -0.42 + 0.84 * real'(k) / real'(TONES - 1) +
          0.003 * real'($urandom_range(100)) / 100.0;
      tone_phase[k] = TWO_PI * real'($urandom_range(1000)) / 1000.0;
    end
    tone_offset   = 0.0;
    model_lag     = 0.0;
    compare_on    = 1'b0;
    exact_errors  = 0;
    exact_outputs = 0;
    exact_worst   = 0.0;
    exact_peak    = 0.0;
    exact_clips   = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // resampling at plus and minus 50 ppm, with derotation
    start_segment(214748, 32'h0350_0000, 16'h1234);
    stream(4000);
    drain();
    check_mer("rate +50 ppm");

    start_segment(-214748, 32'hF700_0000, 16'hC000);
    stream(4000);
    drain();
    check_mer("rate -50 ppm");

    // a carrier offset of 129 carriers at 8K takes the band edge to 0.44 cycles per sample,
    // past the interpolator's passband, and the derotation brings it back inside
    start_segment(214748, 32'h0408_0000, 16'h0800);
    stream(4000);
    drain();
    check_mer("offset of 129 carriers at 8K, +50 ppm");

    // a fast transmitter clock far beyond 50 ppm gives an extra output every 1000 samples
    start_segment(-4294967, 32'h0000_0000, 16'h0000);
    stream(4000);
    drain();
    check_mer("rate -1000 ppm");
    if (out_count < in_count - 9 + 3) begin
      $error("expected extra outputs at -1000 ppm: %0d inputs, %0d outputs", in_count, out_count);
      errors++;
    end

    // derotation alone, no resampling
    start_segment(0, 32'h1999_999A, 16'h4000);
    stream(2000);
    drain();
    check_mer("derotation 0.1 cycles per sample");

    // While tracking, the words move only at a named output m. The model applies the rate
    // word from output m and the other words from input K = floor(t_m) + 1 on. Words that
    // change after the name wait for the next one.
    start_segment(150000, 32'h0100_0000, 16'h0000);
    compare_on = 1'b0;
    lag_min    = 1 << 30;
    lag_max    = -(1 << 30);
    tracking <= 1'b1;
    stream(300);
    freq_word  <= 32'h0180_0000;
    phase_word <= 16'h6000;
    rate_word  <= -24'sd120000;
    stream(200);
    update_m = out_count + 100;
    name_update(update_m, 32'h0180_0000, 16'h6000, -120000);
    freq_word  <= 32'h00C0_0000;
    phase_word <= 16'hA000;
    rate_word  <= 24'sd60000;
    stream(300);
    check_update(update_m, "first update");
    update_m = out_count + 1500;
    name_update(update_m, 32'h00C0_0000, 16'hA000, 60000);
    stream(1800);
    drain();
    check_update(update_m, "second update");
    tracking <= 1'b0;
    $display("words held until the named samples: %0d outputs, worst error %0.3f, %0d off",
             out_count, exact_worst, exact_errors);
    $display("output n appeared with inputs up to n + %0d to n + %0d sent", lag_min - 1, lag_max - 1);

    // full-scale steps
    start_segment(214748, 32'h0, 16'h0);
    compare_on  = 1'b0;
    step_errors = 0;
    step_out    = 0;
    step_mode   = 1'b1;
    send_step(1024);
    drain();
    step_mode = 1'b0;
    $display("full-scale steps: %0d outputs, %0d off their level", step_out, step_errors);
    if (step_errors != 0 || step_out < 1000) begin
      $error("full-scale steps: %0d outputs off their level", step_errors);
      errors++;
    end

    // every rotation of full-scale corners, at rates that sweep the delay
    exact_peak = 0.0;
    headroom_segment(8388607, 32'h0123_4567, 16'h0000, PAT_FLIP);
    headroom_segment(-8388608, 32'hFEDC_BA99, 16'h2000, PAT_FLIP);
    headroom_segment(4194304, 32'h0A00_0000, 16'h6000, PAT_FLIP);
    headroom_segment(-3000001, 32'hF600_0000, 16'hA000, PAT_FLIP);
    headroom_segment(6543210, 32'h3333_3333, 16'hE000, PAT_FLIP);
    headroom_segment(214748, 32'h0050_0000, 16'h1000, PAT_FLIP);
    headroom_segment(-214748, 32'h7000_0001, 16'h5000, PAT_RANDOM);
    headroom_segment(8000000, 32'hC000_0000, 16'h9000, PAT_RANDOM);
    $display("headroom: largest expected component %0.1f", exact_peak);
    if (exact_peak < HEAD_REACH) begin
      $error("headroom: the patterns reached only %0.1f", exact_peak);
      errors++;
    end

    // Power-on reset in mid-stream, with a sample in the first cycle after it. That sample
    // still sees the words' reset values, which are loaded in the same cycle.
    start_segment(214748, 32'h0200_0000, 16'h0100);
    stream(500);
    exact_on = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    in_count    = 0;
    out_count   = 0;
    model_acc   = 0;
    model_freq  = 32'h0;
    model_phase = 16'h0;
    model_lag   = 1.0;
    sig_power   = 0.0;
    err_power   = 0.0;
    skip_left   = SKIP;
    derot_re.delete();
    derot_im.delete();
    raw_re.delete();
    raw_im.delete();
    got_re.delete();
    got_im.delete();
    time_reset(model_rate);
    exact_on = 1'b1;
    stream(1);
    model_freq  = 32'h0200_0000;
    model_phase = 16'h0100;
    stream(1499);
    drain();
    check_mer("after a reset in mid-stream");

    $display("exact model: %0d outputs, worst error %0.3f (tolerance %0.2f), %0d off, %0d clipped",
             exact_outputs, exact_worst, EXACT_TOL, exact_errors, exact_clips);
    if (exact_errors != 0 || exact_clips != 0 || exact_outputs < 30000) begin
      $error("exact model: %0d of %0d outputs off, %0d clipped", exact_errors, exact_outputs,
             exact_clips);
      errors++;
    end

    // legal bursts after idle and at random, none dropped and all in order
    start_segment(0, 32'h0, 16'h0);
    compare_on   = 1'b0;
    exact_on     = 1'b0;
    ovf_count    = 0;
    burst_out    = 0;
    order_errors = 0;
    kept.delete();
    order_check = 1'b1;
    stream(100);
    for (int space = RUN_MAX + 1; space <= 12; space++) begin
      two_runs(space, 0);
      two_runs(space, space + RUN_MAX + 1);
      two_runs(space, space + RUN_MAX + 2);
    end
    random_bursts(120_000);
    drain();
    order_check = 1'b0;
    accepted = int'(in_count) - ovf_count;
    $display("legal bursts: %0d inputs, %0d dropped, %0d outputs", in_count, ovf_count, burst_out);
    if (ovf_count != 0 || order_errors != 0 || burst_out != accepted - 8) begin
      $error("legal bursts: %0d dropped, %0d outputs off, %0d outputs for %0d inputs", ovf_count,
             order_errors, burst_out, in_count);
      errors++;
    end

    // The largest rate word gives an extra output every 512. Each pattern of 9 samples
    // moves it by one launch, so 600 of them put it on every launch of the bursts.
    start_segment(-8388608, 32'h0, 16'h0);
    compare_on = 1'b0;
    exact_on   = 1'b0;
    ovf_count  = 0;
    burst_out  = 0;
    stream(100);
    for (int n = 0; n < 600; n++) begin
      two_runs(RUN_MAX + 1 + n % 2, 2 * RUN_MAX + 2 + n % 2);
    end
    drain();
    $display("legal bursts with extra outputs: %0d inputs, %0d dropped, %0d outputs", in_count,
             ovf_count, burst_out);
    if (ovf_count != 0 || burst_out < int'(in_count) - 8 + 5) begin
      $error("legal bursts with extra outputs: %0d dropped, %0d outputs for %0d inputs",
             ovf_count, burst_out, in_count);
      errors++;
    end

    // input bursts overflow the FIFO; every drop is flagged and the rest go through in order
    start_segment(0, 32'h0, 16'h0);
    compare_on   = 1'b0;
    exact_on     = 1'b0;
    ovf_count    = 0;
    burst_out    = 0;
    order_errors = 0;
    kept.delete();
    order_check = 1'b1;
    stream(100);
    for (int b = 0; b < 5; b++) begin
      send_burst(10);
      repeat (120) @(posedge clk);
    end
    stream(50);
    drain();
    accepted = int'(in_count) - ovf_count;
    $display("overflow: %0d inputs, %0d dropped, %0d outputs", in_count, ovf_count, burst_out);
    if (ovf_count == 0) begin
      $error("bursts of 10 samples dropped nothing");
      errors++;
    end
    if (order_errors != 0) begin
      $error("%0d outputs differ from the accepted samples", order_errors);
      errors++;
    end
    if (burst_out != accepted - 8) begin
      $error("outputs %0d, expected accepted minus window %0d", burst_out, accepted - 8);
      errors++;
    end

    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
