  // CTRL.ENABLE resets to 0, which holds the data path in software reset until firmware
  // sets it, so the first cycle after a reset is always a software reset.
  reg reset_last = 1'b1;
  always @(posedge clk) reset_last <= !rst_n_env;
  wire sw_rst_env = sw_rst || reset_last;
