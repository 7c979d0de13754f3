// Front end against a real-arithmetic model: resampling, derotation and input drops
module tb_fe;

  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_32 = 4294967296.0;
  localparam integer TONES = 12;
  localparam real TONE_AMP = 120.0;
  localparam real MER_MIN_DB = 40.0;  // pass threshold of every resampling segment
  localparam integer SKIP = 16;  // outputs that still see the zero window after a reset
  localparam integer WATCHDOG = 2_000_000;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg         rst_n = 1'b1;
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
      .fe_valid      (fe_valid),
      .fe_i          (fe_i),
      .fe_q          (fe_q),
      .fe_index      (fe_index),
      .fe_ovf        (fe_ovf)
  );

  // SIGNAL MODEL
  // A sum of tones across the passband is its own ideal band-limited interpolation.
  real tone_freq[TONES];
  real tone_phase[TONES];
  integer errors = 0;
  integer cycle = 0;

  function automatic void tone_value(input real t, output real re, output real im);
    re = 0.0;
    im = 0.0;
    for (int k = 0; k < TONES; k++) begin
      re += TONE_AMP * $cos(TWO_PI * tone_freq[k] * t + tone_phase[k]);
      im += TONE_AMP * $sin(TWO_PI * tone_freq[k] * t + tone_phase[k]);
    end
  endfunction

  // OUTPUT MODEL
  // Output n sits at n * (1 + rate * 2^-32) and is rotated by -(phi_n + phase); phi
  // advances by the frequency word in effect for that output.
  longint unsigned        out_count;
  longint                 model_rate;
  longint unsigned        model_phi;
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

  always @(posedge clk) begin
    if (fe_valid && compare_on) begin
      real t, re, im, angle, ref_re, ref_im, got_re, got_im, turns;
      if (fe_index != out_count[31:0]) begin
        $error("fe_index %0d, expected %0d", fe_index, out_count);
        errors++;
      end
      t = real'(out_count) + real'(out_count) * real'(model_rate) / TWO_32;
      tone_value(t, re, im);
      turns  = real'(model_phi) / TWO_32 + real'(model_phase) / 65536.0;
      angle  = -TWO_PI * turns;
      ref_re = re * $cos(angle) - im * $sin(angle);
      ref_im = re * $sin(angle) + im * $cos(angle);
      got_re = real'($signed(fe_i));
      got_im = real'($signed(fe_q));
      if (skip_left > 0) begin
        skip_left--;
      end else begin
        sig_power += ref_re * ref_re + ref_im * ref_im;
        err_power += (got_re - ref_re) ** 2 + (got_im - ref_im) ** 2;
      end
      out_count++;
      model_phi = (model_phi + model_freq) & 64'hFFFF_FFFF;
    end
  end

  // STIMULUS
  longint unsigned in_count;

  task automatic send_burst(input integer length);
    real re, im;
    for (int s = 0; s < length; s++) begin
      tone_value(real'(in_count), re, im);
      in_i     <= 12'($rtoi(re + ((re >= 0.0) ? 0.5 : -0.5)));
      in_q     <= 12'($rtoi(im + ((im >= 0.0) ? 0.5 : -0.5)));
      in_valid <= 1'b1;
      @(posedge clk);
      in_count++;
    end
    in_valid <= 1'b0;
  endtask

  // full-scale blocks of 64 samples, alternating sign, overshoot past full scale
  bit     step_mode = 1'b0;
  integer step_errors;
  integer step_out;

  task automatic send_step(input integer length);
    for (int s = 0; s < length; s++) begin
      in_i     <= ((in_count / 64) % 2 == 0) ? 12'h7FF : 12'h800;
      in_q     <= ((in_count / 64) % 2 == 0) ? 12'h800 : 12'h7FF;
      in_valid <= 1'b1;
      @(posedge clk);
      in_valid <= 1'b0;
      in_count++;
      repeat ($urandom_range(7, 5)) @(posedge clk);
    end
  endtask

  // away from a block edge every output sits at its block's rail, never wrapped around
  always @(posedge clk) begin
    if (fe_valid && step_mode) begin
      if (step_out % 64 >= 10 && step_out % 64 < 54) begin
        if ((step_out / 64) % 2 == 0) begin
          if ($signed(fe_i) < 2000 || $signed(fe_q) > -2000) step_errors++;
        end else begin
          if ($signed(fe_i) > -2000 || $signed(fe_q) < 2000) step_errors++;
        end
      end
      step_out++;
    end
  end

  task automatic stream(input integer samples);
    for (int s = 0; s < samples; s++) begin
      send_burst(1);
      repeat ($urandom_range(7, 5)) @(posedge clk);
    end
  endtask

  task automatic drain();
    repeat (200) @(posedge clk);
  endtask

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
    model_phi   = 0;
    model_freq  = freq;
    model_phase = phase;
    sig_power   = 0.0;
    err_power   = 0.0;
    skip_left   = SKIP;
    compare_on  = 1'b1;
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

  // FIFO OVERFLOW
  // The samples that were not flagged must come out in order. With no offset the filter
  // is close to identity, so each output is compared with the accepted sample it stands on.
  localparam integer TOL_IDENTITY = 40;
  integer        ovf_count;
  integer        accepted;
  integer        burst_out;
  integer        order_errors;
  bit            order_check = 1'b0;
  reg            in_valid_d = 1'b0;
  reg     [23:0] in_word_d;
  reg     [23:0] kept               [$];

  always @(posedge clk) begin
    if (fe_ovf) ovf_count++;
    if (order_check && in_valid_d && !fe_ovf) kept.push_back(in_word_d);
    in_valid_d <= in_valid && !sw_rst;
    in_word_d  <= {in_q, in_i};
    if (fe_valid) begin
      if (order_check) begin
        int di, dq;
        di = $signed(fe_i) - $signed(kept[burst_out][11:0]);
        dq = $signed(fe_q) - $signed(kept[burst_out][23:12]);
        if (di > TOL_IDENTITY || di < -TOL_IDENTITY || dq > TOL_IDENTITY || dq < -TOL_IDENTITY) begin
          order_errors++;
        end
      end
      burst_out++;
    end
  end

  initial begin
    for (int k = 0; k < TONES; k++) begin
      tone_freq[k] = -0.42 + 0.84 * real'(k) / real'(TONES - 1) +
          0.003 * real'($urandom_range(100)) / 100.0;
      tone_phase[k] = TWO_PI * real'($urandom_range(1000)) / 1000.0;
    end
    compare_on = 1'b0;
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

    // while tracking, a word moves only at the update strobe
    start_segment(0, 32'h0100_0000, 16'h0000);
    tracking <= 1'b1;
    stream(1000);
    freq_word  <= 32'h0500_0000;
    phase_word <= 16'h2000;
    stream(1000);
    drain();
    model_freq  = 32'h0500_0000;
    model_phase = 16'h2000;
    fe_update <= 1'b1;
    @(posedge clk);
    fe_update <= 1'b0;
    stream(1000);
    drain();
    tracking <= 1'b0;
    check_mer("words held until the update strobe");

    // full-scale steps: the interpolator's overshoot saturates
    start_segment(214748, 32'h0, 16'h0);
    compare_on  = 1'b0;
    step_errors = 0;
    step_out    = 0;
    step_mode   = 1'b1;
    send_step(1024);
    drain();
    step_mode = 1'b0;
    $display("full-scale steps: %0d outputs, %0d off their rail", step_out, step_errors);
    if (step_errors != 0 || step_out < 1000) begin
      $error("full-scale steps: %0d outputs off their rail", step_errors);
      errors++;
    end

    // power-on reset in mid-stream, with a sample in the first cycle after it
    start_segment(214748, 32'h0200_0000, 16'h0100);
    stream(500);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    in_count  = 0;
    out_count = 0;
    model_phi = 0;
    sig_power = 0.0;
    err_power = 0.0;
    skip_left = SKIP;
    stream(1500);
    drain();
    check_mer("after a reset in mid-stream");

    // input bursts overflow the FIFO; every drop is flagged and the rest go through in order
    start_segment(0, 32'h0, 16'h0);
    compare_on   = 1'b0;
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
