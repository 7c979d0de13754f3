// Frequency-interleaver address generator with prefetch FIFO
module dln_fdi_gen #(
    parameter integer ADDR_W = 15
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clr,
    input  wire              start,
    input  wire [       3:0] cfg_nr,
    input  wire [      13:0] cfg_taps,
    input  wire [      55:0] cfg_perm,
    input  wire [      14:0] cfg_cells,
    output wire              addr_valid,
    input  wire              addr_ready,
    output wire [ADDR_W-1:0] addr
);

  localparam integer REG_W = 14;  // Nr - 1 at most
  localparam integer CAND_W = 15;
  localparam integer INDEX_W = 16;
  localparam integer FIFO_DEPTH = 4;
  localparam integer COUNT_W = $clog2(FIFO_DEPTH) + 1;

  // SETTINGS
  reg     [        3:0] gen_nr_q;
  reg     [  REG_W-1:0] gen_taps_q;
  reg     [       55:0] gen_perm_q;
  reg     [       14:0] gen_cells_q;
  reg     [  REG_W-1:0] gen_mask_q;

  // SEQUENCE STATE
  reg                   gen_run_q;
  reg     [INDEX_W-1:0] gen_index_q;
  reg     [  REG_W-1:0] gen_lfsr_q;
  reg     [       14:0] gen_kept_q;
  reg                   gen_cand_valid_s1;
  reg     [ CAND_W-1:0] gen_cand_s1;

  wire    [COUNT_W-1:0] gen_fifo_count;
  wire                  gen_fifo_in_ready;
  wire                  gen_push;
  wire                  gen_fire;
  wire                  gen_exhausted;
  wire                  gen_feedback;
  reg     [  REG_W-1:0] gen_permuted;
  reg     [ CAND_W-1:0] gen_cand;
  wire    [INDEX_W-1:0] gen_span;
  integer               bit_j;

  assign gen_span = {{(INDEX_W - 1) {1'b0}}, 1'b1} << gen_nr_q;
  assign gen_exhausted = (gen_index_q >= gen_span);
  assign gen_fire = gen_run_q && gen_fifo_in_ready &&
      ({1'b0, gen_fifo_count} + {{COUNT_W{1'b0}}, gen_cand_valid_s1} < FIFO_DEPTH[COUNT_W:0]);
  assign gen_feedback = ^(gen_lfsr_q & gen_taps_q);

  // BIT PERMUTATION
  always @(*) begin
    gen_permuted = {REG_W{1'b0}};
    for (bit_j = 0; bit_j < REG_W; bit_j = bit_j + 1) begin
      if (gen_mask_q[bit_j] && gen_lfsr_q[bit_j]) begin
        gen_permuted = gen_permuted | ({{(REG_W - 1) {1'b0}}, 1'b1} << gen_perm_q[4*bit_j+:4]);
      end
    end
  end

  // CANDIDATE
  // Past the last candidate a bad table would stall the pass, so address 0
  // is issued instead and the symbol comes out wrong but complete.
  always @(*) begin
    gen_cand = {{(CAND_W - REG_W) {1'b0}}, gen_permuted};
    if (gen_index_q[0]) begin
      gen_cand = gen_cand | ({{(CAND_W - 1) {1'b0}}, 1'b1} << (gen_nr_q - 4'd1));
    end
    if (gen_exhausted) begin
      gen_cand = {CAND_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_nr_q          <= 4'd0;
      gen_taps_q        <= {REG_W{1'b0}};
      gen_perm_q        <= 56'd0;
      gen_cells_q       <= 15'd0;
      gen_mask_q        <= {REG_W{1'b0}};
      gen_run_q         <= 1'b0;
      gen_index_q       <= {INDEX_W{1'b0}};
      gen_lfsr_q        <= {REG_W{1'b0}};
      gen_kept_q        <= 15'd0;
      gen_cand_valid_s1 <= 1'b0;
      gen_cand_s1       <= {CAND_W{1'b0}};
    end else if (clr) begin
      gen_run_q         <= 1'b0;
      gen_cand_valid_s1 <= 1'b0;
      gen_kept_q        <= 15'd0;
    end else if (start) begin
      gen_nr_q          <= cfg_nr;
      gen_mask_q        <= ({{(REG_W - 1) {1'b0}}, 1'b1} << (cfg_nr - 4'd1)) - 1'b1;
      gen_taps_q        <= cfg_taps & (({{(REG_W - 1) {1'b0}}, 1'b1} << (cfg_nr - 4'd1)) - 1'b1);
      gen_perm_q        <= cfg_perm;
      gen_cells_q       <= cfg_cells;
      gen_run_q         <= (cfg_cells != 15'd0);
      gen_index_q       <= {INDEX_W{1'b0}};
      gen_lfsr_q        <= {REG_W{1'b0}};
      gen_kept_q        <= 15'd0;
      gen_cand_valid_s1 <= 1'b0;
    end else begin
      // STEP
      gen_cand_valid_s1 <= gen_fire;
      if (gen_fire) begin
        gen_cand_s1 <= gen_cand;
        if (!gen_exhausted) begin
          gen_index_q <= gen_index_q + 1'b1;
        end
        if (gen_index_q == {{(INDEX_W - 1) {1'b0}}, 1'b1}) begin
          gen_lfsr_q <= {{(REG_W - 1) {1'b0}}, 1'b1};
        end else if (gen_index_q > {{(INDEX_W - 1) {1'b0}}, 1'b1}) begin
          gen_lfsr_q <= (gen_lfsr_q >> 1) | (({{(REG_W - 1) {1'b0}}, gen_feedback}) << (gen_nr_q - 4'd2));
        end
      end

      // VALIDITY CHECK
      if (gen_push) begin
        gen_kept_q <= gen_kept_q + 1'b1;
        if (gen_kept_q + 1'b1 == gen_cells_q) begin
          gen_run_q <= 1'b0;
        end
      end
    end
  end

  assign gen_push = gen_cand_valid_s1 && ({1'b0, gen_cand_s1} < {1'b0, gen_cells_q}) &&
      (gen_kept_q < gen_cells_q);

  // PREFETCH FIFO
  dln_fifo #(
      .WIDTH(ADDR_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clr || start),
      .in_valid  (gen_push),
      .in_ready  (gen_fifo_in_ready),
      .in_data   (gen_cand_s1[ADDR_W-1:0]),
      .out_valid (addr_valid),
      .out_ready (addr_ready),
      .out_data  (addr),
      .next_valid(),
      .next_data (),
      .count     (gen_fifo_count)
  );

endmodule
