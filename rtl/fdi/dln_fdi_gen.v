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
  localparam integer STEPS = 16;  // candidates examined per cycle
  localparam integer STEP_W = 4;
  localparam integer BLOCK_W = REG_W + STEPS;
  localparam integer FIFO_DEPTH = 4;
  localparam integer COUNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam [INDEX_W-1:0] STEPS_SPAN = STEPS[INDEX_W-1:0];

  // The register is kept at the top of its 14 bits whatever Nr is, so that the
  // feedback bit always enters bit 13 and the unrolled steps need no shifter.
  // Taps, permutation and mask are moved up to match at the start.

  // SETTINGS
  reg     [  REG_W-1:0] gen_taps_q;
  reg     [       55:0] gen_perm_q;
  reg     [  REG_W-1:0] gen_mask_q;
  reg     [       14:0] gen_cells_q;
  reg     [ CAND_W-1:0] gen_odd_cells_q;  // limit on R for an odd index
  reg     [ CAND_W-1:0] gen_half_q;

  // SEQUENCE STATE
  reg                   gen_run_q;
  reg     [       14:0] gen_kept_q;
  reg     [BLOCK_W-1:0] gen_lfsr_q;  // block base state, then the 16 new bits
  reg                   gen_prefix_q;  // block of i = 0 and 1
  reg     [INDEX_W-1:0] gen_left_q;  // candidates left from the block base

  // PICK STAGE
  reg     [  STEPS-1:0] gen_pick_q;
  reg     [BLOCK_W-1:0] gen_block_q;
  reg                   gen_past_q;

  wire                  gen_fifo_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [COUNT_W-1:0] gen_fifo_count;  // the handshake alone is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  gen_push;
  wire                  gen_load;
  wire    [  REG_W-1:0] gen_one;
  wire                  gen_past;
  reg     [BLOCK_W-1:0] gen_next;
  reg     [  REG_W-1:0] gen_chain;
  reg                   gen_bit;
  reg     [  STEPS-1:0] gen_valid;
  reg     [  REG_W-1:0] gen_value;
  reg     [ CAND_W-1:0] gen_limit;
  reg     [  STEPS-1:0] gen_pick_hot;
  reg     [ STEP_W-1:0] gen_pick_index;
  reg     [  REG_W-1:0] gen_permuted;
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [ CAND_W-1:0] gen_cand;  // a kept candidate is below C_max and fits the address
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [  STEPS-1:0] gen_pick_rest;
  wire    [        3:0] start_shift;
  wire    [  REG_W-1:0] start_low;
  integer               step_m;

  // BIT PERMUTATION
  function automatic [REG_W-1:0] permute;
    input [REG_W-1:0] value;
    input [REG_W-1:0] mask;
    input [55:0] perm;
    integer j;
    begin
      permute = {REG_W{1'b0}};
      for (j = 0; j < REG_W; j = j + 1) begin
        if (mask[j] && value[j]) begin
          permute = permute | ({{(REG_W - 1) {1'b0}}, 1'b1} << perm[4*j+:4]);
        end
      end
    end
  endfunction

  // UNROLLED STEPS
  assign gen_one = gen_mask_q & ~{gen_mask_q[REG_W-2:0], 1'b0};

  always @(*) begin
    gen_chain = gen_prefix_q ? gen_one : gen_lfsr_q[BLOCK_W-1-:REG_W];
    gen_next  = {{STEPS{1'b0}}, gen_chain};
    for (step_m = 0; step_m < STEPS; step_m = step_m + 1) begin
      gen_bit = ^(gen_chain & gen_taps_q);
      gen_next[REG_W+step_m] = gen_bit;
      gen_chain = {gen_bit, gen_chain[REG_W-1:1]};
    end
  end

  // VALIDITY CHECK
  // Past the last candidate a bad table would stall the pass, so address 0
  // is issued instead and the symbol comes out wrong but complete.
  assign gen_past = !gen_prefix_q && (gen_left_q == {INDEX_W{1'b0}});

  always @(*) begin
    for (step_m = 0; step_m < STEPS; step_m = step_m + 1) begin
      gen_value = permute(gen_lfsr_q[step_m+:REG_W], gen_mask_q, gen_perm_q);
      gen_limit = step_m[0] ? gen_odd_cells_q : gen_cells_q;
      if (gen_past) begin
        gen_valid[step_m] = 1'b1;
      end else if (gen_prefix_q ? (step_m >= 2) :
                   ((gen_left_q < STEPS_SPAN) && (step_m >= gen_left_q))) begin
        gen_valid[step_m] = 1'b0;
      end else begin
        gen_valid[step_m] = {{(CAND_W - REG_W) {1'b0}}, gen_value} < gen_limit;
      end
    end
  end

  // PICK
  always @(*) begin
    gen_pick_hot   = gen_pick_q & (~gen_pick_q + 1'b1);
    gen_pick_index = {STEP_W{1'b0}};
    for (step_m = 0; step_m < STEPS; step_m = step_m + 1) begin
      if (gen_pick_hot[step_m]) begin
        gen_pick_index = step_m[STEP_W-1:0];
      end
    end
    gen_permuted = permute(gen_block_q[{1'b0, gen_pick_index}+:REG_W], gen_mask_q, gen_perm_q);
    gen_cand = {1'b0, gen_permuted} | (gen_pick_index[0] ? gen_half_q : {CAND_W{1'b0}});
    if (gen_past_q) begin
      gen_cand = {CAND_W{1'b0}};
    end
  end

  assign gen_pick_rest = gen_pick_q & ~gen_pick_hot;
  assign gen_push = gen_run_q && (gen_pick_q != {STEPS{1'b0}}) && gen_fifo_in_ready;
  assign gen_load = gen_run_q && ((gen_push ? gen_pick_rest : gen_pick_q) == {STEPS{1'b0}});

  // START SETTINGS
  assign start_shift = 4'd15 - cfg_nr;
  assign start_low = ({{(REG_W - 1) {1'b0}}, 1'b1} << (cfg_nr - 4'd1)) - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_taps_q      <= {REG_W{1'b0}};
      gen_perm_q      <= 56'd0;
      gen_mask_q      <= {REG_W{1'b0}};
      gen_cells_q     <= 15'd0;
      gen_odd_cells_q <= 15'd0;
      gen_half_q      <= {CAND_W{1'b0}};
      gen_run_q       <= 1'b0;
      gen_kept_q      <= 15'd0;
      gen_lfsr_q      <= {BLOCK_W{1'b0}};
      gen_prefix_q    <= 1'b0;
      gen_left_q      <= {INDEX_W{1'b0}};
      gen_pick_q      <= {STEPS{1'b0}};
      gen_block_q     <= {BLOCK_W{1'b0}};
      gen_past_q      <= 1'b0;
    end else if (clr) begin
      gen_run_q  <= 1'b0;
      gen_kept_q <= 15'd0;
      gen_pick_q <= {STEPS{1'b0}};
    end else if (start) begin
      gen_taps_q <= (cfg_taps & start_low) << start_shift;
      gen_perm_q <= cfg_perm << {start_shift, 2'b00};
      gen_mask_q <= start_low << start_shift;
      gen_cells_q <= cfg_cells;
      gen_odd_cells_q <= (cfg_cells > {1'b0, start_low} + 1'b1) ? cfg_cells - {1'b0, start_low} - 1'b1 :
          15'd0;
      gen_half_q <= {1'b0, start_low} + 1'b1;
      gen_run_q <= (cfg_cells != 15'd0);
      gen_kept_q <= 15'd0;
      gen_lfsr_q <= {BLOCK_W{1'b0}};
      gen_prefix_q <= 1'b1;
      gen_left_q <= ({{(INDEX_W - 1) {1'b0}}, 1'b1} << cfg_nr) - {{(INDEX_W - 2) {1'b0}}, 2'd2};
      gen_pick_q <= {STEPS{1'b0}};
    end else begin
      // STEP
      if (gen_load) begin
        gen_pick_q   <= gen_valid;
        gen_block_q  <= gen_lfsr_q;
        gen_past_q   <= gen_past;
        gen_lfsr_q   <= gen_next;
        gen_prefix_q <= 1'b0;
        if (!gen_prefix_q) begin
          gen_left_q <= (gen_left_q > STEPS_SPAN) ? gen_left_q - STEPS_SPAN : {INDEX_W{1'b0}};
        end
      end else if (gen_push) begin
        gen_pick_q <= gen_pick_rest;
      end

      // KEPT COUNT
      if (gen_push) begin
        gen_kept_q <= gen_kept_q + 1'b1;
        if (gen_kept_q + 1'b1 == gen_cells_q) begin
          gen_run_q <= 1'b0;
        end
      end
    end
  end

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
      .in_data   (gen_cand[ADDR_W-1:0]),
      .out_valid (addr_valid),
      .out_ready (addr_ready),
      .out_data  (addr),
      .next_valid(),
      .next_data (),
      .count     (gen_fifo_count)
  );

endmodule
