// Behavioural single-port RAM, also the flop array for small memories
module dln_ram_flops #(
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

  localparam integer LAST_I = DEPTH - 1;
  localparam [$clog2(DEPTH)-1:0] ADDR_LAST = LAST_I[$clog2(DEPTH)-1:0];

  reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  generate
    if (DEPTH == (1 << $clog2(DEPTH))) begin : g_whole
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_mem_q[addr] <= (ram_mem_q[addr] & ~wmask) | (wdata & wmask);
          end else begin
            ram_rdata_q <= ram_mem_q[addr];
          end
        end
      end
    end else begin : g_part
      // An address past the last word is ignored, so no access leaves the
      // array; a read there keeps the previous output.
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            if (addr <= ADDR_LAST) begin
              ram_mem_q[addr] <= (ram_mem_q[addr] & ~wmask) | (wdata & wmask);
            end
          end else if (addr <= ADDR_LAST) begin
            ram_rdata_q <= ram_mem_q[addr];
          end
        end
      end
    end
  endgenerate

  assign rdata = ram_rdata_q;

endmodule
