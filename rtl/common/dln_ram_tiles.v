// SRAM macro tiling of one single-port array, for synthesis
module dln_ram_tiles #(
    parameter integer WIDTH = 24,
    parameter integer DEPTH = 8192
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wmask,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer ROWS_4K = DEPTH / 4096;
  localparam integer REST = DEPTH % 4096;

  // rows of 4096, then 1024, 512 and 256 words; a rest under 256 takes one 256 row
  localparam integer ROWS_1K = REST / 1024;
  localparam integer REST_1K = REST % 1024;
  localparam integer ROWS_512 = REST_1K / 512;
  localparam integer REST_512 = REST_1K % 512;
  localparam integer ROWS_256 = (REST_512 + 255) / 256;
  localparam integer ROWS = ROWS_4K + ROWS_1K + ROWS_512 + ROWS_256;

  // columns of 16 bits, then one of 8 where the width leaves 8 or fewer
  localparam integer COLS_16 = (WIDTH % 16 > 8) ? WIDTH / 16 + 1 : WIDTH / 16;
  localparam integer COL_8 = (WIDTH % 16 > 0 && WIDTH % 16 <= 8) ? 1 : 0;
  localparam integer COLS = COLS_16 + COL_8;
  localparam integer PAD_W = COLS_16 * 16 + COL_8 * 8;

  function integer row_depth;
    input integer row;
    begin
      if (row < ROWS_4K) row_depth = 4096;
      else if (row < ROWS_4K + ROWS_1K) row_depth = 1024;
      else if (row < ROWS_4K + ROWS_1K + ROWS_512) row_depth = 512;
      else row_depth = 256;
    end
  endfunction

  function integer row_base;
    input integer row;
    integer index;
    begin
      row_base = 0;
      for (index = 0; index < row; index = index + 1) begin
        row_base = row_base + row_depth(index);
      end
    end
  endfunction

  wire [PAD_W-1:0] tile_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
  wire [PAD_W-1:0] tile_wmask = {{(PAD_W - WIDTH) {1'b0}}, wmask};
  wire [PAD_W-1:0] tile_rdata[0:ROWS-1];
  reg  [ROWS-1:0] tile_sel_q;
  wire [ROWS-1:0] tile_sel;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam integer DEPTH_R = row_depth(row);
      localparam integer BASE_R = row_base(row);
      localparam integer AW_R = $clog2(DEPTH_R);
      wire [ADDR_W:0] row_offset = {1'b0, addr} - BASE_R;
      wire [AW_R-1:0] row_addr = row_offset[AW_R-1:0];

      assign tile_sel[row] = ({1'b0, addr} >= BASE_R) && ({1'b0, addr} < BASE_R + DEPTH_R);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam integer CW = (col < COLS_16) ? 16 : 8;
        localparam integer LSB = col * 16;
        wire          macro_men = en && tile_sel[row];
        wire          macro_wen = macro_men && we;
        wire          macro_ren = macro_men && !we;
        wire [CW-1:0] macro_dout;

        dln_sram_macro #(
            .DEPTH(DEPTH_R),
            .WIDTH(CW)
        ) u_macro (
            .clk  (clk),
            .men  (macro_men),
            .wen  (macro_wen),
            .ren  (macro_ren),
            .addr (row_addr),
            .din  (tile_wdata[LSB+:CW]),
            .bm   (tile_wmask[LSB+:CW]),
            .dout (macro_dout)
        );

        assign tile_rdata[row][LSB+:CW] = macro_dout;
      end
    end
  endgenerate

  // READ MUX
  always @(posedge clk) begin
    if (en && !we) begin
      tile_sel_q <= tile_sel;
    end
  end

  reg [PAD_W-1:0] tile_rdata_mux;
  integer sel_row;
  always @* begin
    tile_rdata_mux = {PAD_W{1'b0}};
    for (sel_row = 0; sel_row < ROWS; sel_row = sel_row + 1) begin
      if (tile_sel_q[sel_row]) begin
        tile_rdata_mux = tile_rdata_mux | tile_rdata[sel_row];
      end
    end
  end

  assign rdata = tile_rdata_mux[WIDTH-1:0];

endmodule
