  // The search steps take consecutive sample indices, one per front-end sample, and the
  // index starts again only when the unit restarts: at a software reset, which also
  // restarts the front end's count, or at a change of PRE_LEN, made while disabled.
  reg step_seen = 1'b0;
  reg [31:0] step_last = 32'd0;
  wire step_next = rst_n_env && !restart && step_seen && step && step_go;
  wire [31:0] step_index_env = step_next ? step_last + 32'd1 : step_index;
  always @(posedge clk) begin
    if (!rst_n_env || restart) begin
      step_seen <= 1'b0;
    end else if (step && step_go) begin
      step_seen <= 1'b1;
      step_last <= step_index_env;
    end
  end
