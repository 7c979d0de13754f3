// Capture banks of the preamble and their ownership multiplexer.
module dln_pre_banks #(
    parameter integer WORD_W = 24,
    parameter integer ADDR_W = 8,
    parameter integer BANKS  = 4
) (
    input  wire                    clk,
    input  wire                    capturing,
    input  wire                    cap_ready,
    input  wire [       BANKS-1:0] cap_we,
    input  wire [      ADDR_W-1:0] cap_addr,
    input  wire [      WORD_W-1:0] cap_wdata,
    input  wire                    fft_pre_active,
    input  wire [       BANKS-1:0] fft_cap_en,
    input  wire [       BANKS-1:0] fft_cap_we,
    input  wire [BANKS*ADDR_W-1:0] fft_cap_addr,
    input  wire [BANKS*WORD_W-1:0] fft_cap_wdata,
    input  wire [       BANKS-1:0] sig_cap_en,
    input  wire [BANKS*ADDR_W-1:0] sig_cap_addr,
    output wire [BANKS*WORD_W-1:0] cap_rdata
);

  localparam integer DEPTH = 1 << ADDR_W;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg              bank_en;
      reg              bank_we;
      reg [ADDR_W-1:0] bank_addr;
      reg [WORD_W-1:0] bank_wdata;

      // OWNERSHIP
      // The capture writes until the banks are ready, then fft or sig hold them until release.
      always @* begin
        bank_en    = 1'b0;
        bank_we    = 1'b0;
        bank_addr  = cap_addr;
        bank_wdata = cap_wdata;
        if (capturing) begin
          bank_en = cap_we[bank];
          bank_we = cap_we[bank];
        end else if (cap_ready && fft_pre_active) begin
          bank_en    = fft_cap_en[bank];
          bank_we    = fft_cap_we[bank];
          bank_addr  = fft_cap_addr[ADDR_W*bank+:ADDR_W];
          bank_wdata = fft_cap_wdata[WORD_W*bank+:WORD_W];
        end else if (cap_ready) begin
          bank_en   = sig_cap_en[bank];
          bank_addr = sig_cap_addr[ADDR_W*bank+:ADDR_W];
        end
      end

      dln_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wmask({WORD_W{1'b1}}),
          .wdata(bank_wdata),
          .rdata(cap_rdata[WORD_W*bank+:WORD_W])
      );
    end
  endgenerate

endmodule
