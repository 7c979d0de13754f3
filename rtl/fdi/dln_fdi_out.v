// Output elastic buffer and AXI4-Stream master of the de-interleaver
module dln_fdi_out #(
    parameter integer DEPTH = 1024
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   sw_rst,
    input  wire                   phase,
    input  wire                   wr_en,
    input  wire [           46:0] wr_data,
    output wire [$clog2(DEPTH):0] level,
    output wire                   m_axis_tvalid,
    input  wire                   m_axis_tready,
    output wire [           31:0] m_axis_tdata,
    output wire [           13:0] m_axis_tuser,
    output wire                   m_axis_tlast
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer ENTRY_W = 48;
  localparam integer BEAT_W = 47;
  localparam integer DATA_W = 32;
  localparam integer CTRL_W = BEAT_W - DATA_W;

  // POINTERS
  reg  [  PTR_W-1:0] out_wr_ptr_q;
  reg  [  PTR_W-1:0] out_rd_ptr_q;
  reg  [    PTR_W:0] out_count_q;
  reg                out_rd_pending_q;

  // PREFETCH AND HOLD REGISTERS
  reg                out_pre_valid_q;
  reg  [ BEAT_W-1:0] out_pre_data_q;
  reg                out_hold_valid_q;
  reg  [ DATA_W-1:0] out_hold_data_q;
  reg  [ CTRL_W-1:0] out_hold_ctrl_q;  // tlast and tuser, reset so that they are known

  wire               out_take;
  wire               out_pre_to_hold;
  wire               out_pre_free;
  wire               out_rd_issue;
  wire               out_ram_en;
  wire [  PTR_W-1:0] out_ram_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] out_ram_rdata;  // top bit is padding
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_take = out_hold_valid_q && m_axis_tready;
  assign out_pre_to_hold = out_pre_valid_q && (!out_hold_valid_q || m_axis_tready) && !sw_rst;
  assign out_pre_free = !out_pre_valid_q || out_pre_to_hold;

  // Reads use the even cycle and writes the odd one, so the single port never
  // sees both.
  assign out_rd_issue = !phase && (out_count_q != 0) && out_pre_free && !out_rd_pending_q && !sw_rst;
  assign out_ram_en = out_rd_issue || (wr_en && !sw_rst);
  assign out_ram_addr = wr_en ? out_wr_ptr_q : out_rd_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr_q     <= {PTR_W{1'b0}};
      out_rd_ptr_q     <= {PTR_W{1'b0}};
      out_count_q      <= {(PTR_W + 1) {1'b0}};
      out_rd_pending_q <= 1'b0;
      out_pre_valid_q  <= 1'b0;
      out_hold_valid_q <= 1'b0;
      out_hold_ctrl_q  <= {CTRL_W{1'b0}};
    end else if (sw_rst) begin
      // an offered beat survives a software reset
      out_wr_ptr_q     <= {PTR_W{1'b0}};
      out_rd_ptr_q     <= {PTR_W{1'b0}};
      out_count_q      <= {(PTR_W + 1) {1'b0}};
      out_rd_pending_q <= 1'b0;
      out_pre_valid_q  <= 1'b0;
      if (out_take) begin
        out_hold_valid_q <= 1'b0;
      end
    end else begin
      if (wr_en) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (out_rd_issue) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      end
      if (wr_en && !out_rd_issue) begin
        out_count_q <= out_count_q + 1'b1;
      end else if (out_rd_issue && !wr_en) begin
        out_count_q <= out_count_q - 1'b1;
      end
      out_rd_pending_q <= out_rd_issue;

      // PREFETCH
      if (out_rd_pending_q) begin
        out_pre_valid_q <= 1'b1;
      end else if (out_pre_to_hold) begin
        out_pre_valid_q <= 1'b0;
      end

      // HOLD
      if (out_pre_to_hold) begin
        out_hold_valid_q <= 1'b1;
        out_hold_ctrl_q  <= out_pre_data_q[BEAT_W-1:DATA_W];
      end else if (out_take) begin
        out_hold_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (out_rd_pending_q && !sw_rst) begin
      out_pre_data_q <= out_ram_rdata[BEAT_W-1:0];
    end
    if (out_pre_to_hold) begin
      out_hold_data_q <= out_pre_data_q[DATA_W-1:0];
    end
  end

  // ELASTIC STORE
  dln_ram_sp #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_elastic (
      .clk  (clk),
      .en   (out_ram_en),
      .we   (wr_en),
      .addr (out_ram_addr),
      .wmask({ENTRY_W{1'b1}}),
      .wdata({1'b0, wr_data}),
      .rdata(out_ram_rdata)
  );

  assign level         = out_count_q;
  assign m_axis_tvalid = out_hold_valid_q;
  assign m_axis_tdata  = out_hold_data_q;
  assign m_axis_tuser  = out_hold_ctrl_q[13:0];
  assign m_axis_tlast  = out_hold_ctrl_q[14];

endmodule
