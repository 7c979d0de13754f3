// Single-port RAM wrapper with bit write mask
module dln_ram_sp #(
    parameter integer WIDTH = 24,
    parameter integer DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wmask,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

`ifdef DLN_SRAM_MACROS
  localparam integer BITS = WIDTH * DEPTH;

  generate
    if (BITS > 4096) begin : g_macro
      dln_ram_tiles #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wmask(wmask),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_flops
      dln_ram_flops #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_flops (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wmask(wmask),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate
`else
  dln_ram_flops #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_model (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wmask(wmask),
      .wdata(wdata),
      .rdata(rdata)
  );
`endif

endmodule
