// One IHP SG13G2 single-port SRAM macro by depth and width
module dln_sram_macro #(
    parameter integer DEPTH = 4096,
    parameter integer WIDTH = 16
) (
    input  wire                     clk,
    input  wire                     men,
    input  wire                     wen,
    input  wire                     ren,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] din,
    input  wire [        WIDTH-1:0] bm,
    output wire [        WIDTH-1:0] dout
);

  localparam integer AW = $clog2(DEPTH);

  // the delay-select input is tied high as the kit's notes require
`define DLN_SRAM_MACRO(CELL) \
      CELL u_sram ( \
          .A_CLK      (clk), \
          .A_MEN      (men), \
          .A_WEN      (wen), \
          .A_REN      (ren), \
          .A_ADDR     (addr), \
          .A_DIN      (din), \
          .A_DLY      (1'b1), \
          .A_DOUT     (dout), \
          .A_BM       (bm), \
          .A_BIST_CLK (1'b0), \
          .A_BIST_EN  (1'b0), \
          .A_BIST_MEN (1'b0), \
          .A_BIST_WEN (1'b0), \
          .A_BIST_REN (1'b0), \
          .A_BIST_ADDR({AW{1'b0}}), \
          .A_BIST_DIN ({WIDTH{1'b0}}), \
          .A_BIST_BM  ({WIDTH{1'b0}}) \
      );

  generate
    if (DEPTH == 4096 && WIDTH == 16) begin : g_4096x16
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
    end else if (DEPTH == 4096 && WIDTH == 8) begin : g_4096x8
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 16) begin : g_1024x16
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
    end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 16) begin : g_512x16
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_512x8_c3_bm_bist)
    end else if (DEPTH == 256 && WIDTH == 16) begin : g_256x16
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_256x16_c2_bm_bist)
    end else begin : g_256x8
      `DLN_SRAM_MACRO(RM_IHPSG13_1P_256x8_c3_bm_bist)
    end
  endgenerate

`undef DLN_SRAM_MACRO

endmodule
