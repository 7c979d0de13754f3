  // The FFT drops its work buffer at a software reset (unit_fft checks it), and no new one
  // can be transformed by the next cycle.
  reg sw_rst_last = 1'b0;
  always @(posedge clk) sw_rst_last <= sw_rst;
  wire fft_work_valid_env = fft_work_valid && !sw_rst_last;
