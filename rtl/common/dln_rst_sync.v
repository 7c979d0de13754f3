// Reset synchronizer, asynchronous assertion and synchronous release
module dln_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // The last stage is the release edge of every asynchronous reset behind it.
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] rst_pipe_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      rst_pipe_q <= 2'b00;
    end else begin
      rst_pipe_q <= {rst_pipe_q[0], 1'b1};
    end
  end

  assign rst_n_out = rst_pipe_q[1];

endmodule
