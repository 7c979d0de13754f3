// Show-ahead FIFO in flops, with a look at the entry after the head
module dln_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clr,
    input  wire                   in_valid,
    output wire                   in_ready,
    input  wire [      WIDTH-1:0] in_data,
    output wire                   out_valid,
    input  wire                   out_ready,
    output wire [      WIDTH-1:0] out_data,
    output wire                   next_valid,
    output wire [      WIDTH-1:0] next_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer PTR_LAST_I = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = PTR_LAST_I[PTR_W-1:0];

  reg [WIDTH-1:0] fifo_mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] fifo_wr_ptr_q;
  reg [PTR_W-1:0] fifo_rd_ptr_q;
  reg [$clog2(DEPTH):0] fifo_count_q;

  wire [PTR_W-1:0] fifo_next_ptr = (fifo_rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
  wire fifo_push = in_valid && in_ready;
  wire fifo_pop = out_valid && out_ready;

  assign in_ready   = (fifo_count_q != DEPTH[$clog2(DEPTH):0]);
  assign out_valid  = (fifo_count_q != 0);
  assign out_data   = fifo_mem_q[fifo_rd_ptr_q];
  assign next_valid = (fifo_count_q > 1);
  assign next_data  = fifo_mem_q[fifo_next_ptr];
  assign count      = fifo_count_q;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {PTR_W{1'b0}};
      fifo_rd_ptr_q <= {PTR_W{1'b0}};
      fifo_count_q  <= 0;
    end else if (clr) begin
      fifo_wr_ptr_q <= {PTR_W{1'b0}};
      fifo_rd_ptr_q <= {PTR_W{1'b0}};
      fifo_count_q  <= 0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem_q[fifo_wr_ptr_q] <= in_data;
    end
  end

endmodule
