// Bank-conflict and alternation proof harness for the FFT engine at 64 and 128 points
module dln_fft_banks_formal (
    input logic         clk,
    input logic         sym_start,
    input logic         odd_size,
    input logic         abort,
    input logic [ 12:0] metric,
    input logic [191:0] rdata
);

  localparam int FFT_MAX_LOG2 = 7;
  localparam int BANK_AW = FFT_MAX_LOG2 - 3;
  localparam logic [2:0] PASS_R4 = 3'd0;
  localparam logic [2:0] PASS_R4_LAST = 3'd1;
  localparam logic [2:0] PASS_R2 = 3'd2;

  // RESET
  logic [1:0] reset_count = 2'd0;
  wire rst_n = reset_count == 2'd3;
  always_ff @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  // ENGINE
  logic [3:0] bank_en;
  logic bank_we;
  logic [4*BANK_AW-1:0] bank_addr;
  logic [191:0] bank_wdata;
  logic busy;
  logic pre_mode;
  logic done;
  logic [4:0] exponent;

  dln_fft_engine #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .sw_rst        (1'b0),
      .eng_abort     (abort),
      .eng_sym_start (sym_start),
      .eng_sym_log2  (odd_size ? 4'd7 : 4'd6),
      .eng_sym_metric(metric),
      .eng_pre_start (1'b0),
      .eng_busy      (busy),
      .eng_pre_mode  (pre_mode),
      .eng_done      (done),
      .eng_exp       (exponent),
      .eng_bank_en   (bank_en),
      .eng_bank_we   (bank_we),
      .eng_bank_addr (bank_addr),
      .eng_bank_wdata(bank_wdata),
      .eng_bank_rdata(rdata)
  );

  wire [2:0] pass_type = u_engine.eng_type_q;
  wire signed [4:0] pass_s = u_engine.eng_s_q;

  function automatic logic [1:0] digit_sum(input logic [7:0] word);
    digit_sum = word[1:0] + word[3:2] + word[5:4] + word[7:6];
  endfunction

  // word held by bank k at bank address high
  function automatic logic [7:0] bank_word(input logic [BANK_AW-1:0] high, input logic [1:0] k);
    logic [7:0] upper;
    upper = {4'd0, high} << 2;
    bank_word = upper | {6'd0, k - digit_sum(upper)};
  endfunction

  logic [7:0] word       [4];
  logic [7:0] field_mask;
  logic [3:0] seen;
  logic       same_base;
  int         z;

  always_comb begin
    z = (pass_type == PASS_R4) ? int'(pass_s) - 1 : 0;
    field_mask = 8'd3 << z;
    seen = 4'd0;
    same_base = 1'b1;
    for (int k = 0; k < 4; k++) begin
      word[k] = bank_word(bank_addr[BANK_AW*k+:BANK_AW], k[1:0]);
      seen = seen | (4'd1 << ((word[k] & field_mask) >> z));
      if ((word[k] & ~field_mask) != (word[0] & ~field_mask)) same_base = 1'b0;
    end
  end

  logic read_q;
  logic write_q;
  always_ff @(posedge clk) begin
    read_q  <= rst_n && |bank_en && !bank_we;
    write_q <= rst_n && |bank_en && bank_we;
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!pre_mode);
      // four banks, each given the word it holds, and the four words of one pair
      if (|bank_en) begin
        assert (bank_en == 4'hf);
        assert (same_base);
        assert (seen == 4'hf);
      end
      // read and write cycles alternate
      if (read_q) assert (!(|bank_en && !bank_we));
      if (write_q) assert (!(|bank_en && bank_we));
      cover (|bank_en && bank_we && pass_type == PASS_R4_LAST);
      cover (|bank_en && bank_we && pass_type == PASS_R2);
    end
  end

endmodule
