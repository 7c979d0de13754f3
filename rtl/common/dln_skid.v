// Registered valid/ready slice with a skid entry
module dln_skid #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clr,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg             skid_out_valid_q;
  reg [WIDTH-1:0] skid_out_data_q;
  reg             skid_full_q;
  reg [WIDTH-1:0] skid_data_q;

  assign in_ready  = !skid_full_q;
  assign out_valid = skid_out_valid_q;
  assign out_data  = skid_out_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_out_valid_q <= 1'b0;
      skid_full_q      <= 1'b0;
    end else if (clr) begin
      skid_out_valid_q <= 1'b0;
      skid_full_q      <= 1'b0;
    end else begin
      if (!skid_out_valid_q || out_ready) begin
        skid_out_valid_q <= skid_full_q || in_valid;
        skid_full_q      <= 1'b0;
      end else if (in_valid && !skid_full_q) begin
        skid_full_q <= 1'b1;
      end
    end
  end

  // DATA PATH
  always @(posedge clk) begin
    if (!skid_out_valid_q || out_ready) begin
      skid_out_data_q <= skid_full_q ? skid_data_q : in_data;
    end
    if (in_valid && !skid_full_q && skid_out_valid_q && !out_ready) begin
      skid_data_q <= in_data;
    end
  end

endmodule
