// One step of the programmable Fibonacci generator
module dln_pmap_lfsr (
    input  wire [15:0] state,
    input  wire [15:0] taps,
    input  wire [ 4:0] length,
    output wire        out_bit,
    output reg  [15:0] next_state
);

  integer bit_index;
  wire    feedback = ^(state & taps);

  assign out_bit = state[0];

  // SHIFT AND INSERT
  always @(*) begin
    for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
      if (bit_index + 1 == {27'd0, length}) begin
        next_state[bit_index] = feedback;
      end else if (bit_index < 15) begin
        next_state[bit_index] = state[bit_index+1];
      end else begin
        next_state[bit_index] = 1'b0;
      end
    end
  end

endmodule
