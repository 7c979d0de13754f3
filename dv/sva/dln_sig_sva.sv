// Handshake and bound checks for dln_sig, bound into every instance.
module dln_sig_sva #(
    parameter int FFT_MAX_LOG2 = 15,
    parameter bit ENGINE_SEEN  = 1'b0   // symbol transforms connected, for the bound at 16K and 32K
) (
    input logic       clk,
    input logic       rst_n,
    input logic       sw_rst,
    input logic       sync_tracking,
    input logic       sync_stop,
    input logic       symbol_fill_done,
    input logic       symbol_transformed,
    input logic       pre_active,
    input logic       tbl_req,
    input logic       tbl_ack,
    input logic       pre_cap_ready,
    input logic       sig_fft_req,
    input logic       fft_pre_done,
    input logic [3:0] sig_cap_en,
    input logic       sig_cap_release,
    input logic       sig_done,
    input logic       sig_size_ok,
    input logic       sig_strong,
    input logic [3:0] sig_size_log2
);

  localparam int ACK_BOUND = 14;
  localparam int DONE_BOUND_FULL = 7700;
  localparam int DONE_BOUND_NARROW = 5500;
  localparam int ENGINE_FROM_LOG2 = 14;  // symbols of 16K and up: the bound counts from the end of the running transform

  // AUXILIARY STATE
  logic        transform_done_q;  // bins are in the banks for this capture
  int unsigned tbl_wait_q;
  int unsigned capture_age_q;
  logic        capture_open_q;
  logic        symbol_busy_q;  // a symbol transform holds the engine
  logic        transformed_q;
  logic        pre_active_q;
  logic        engine_free;  // the transform running at the capture has ended
  logic        waiting_q;  // the capture found a symbol transform running
  int unsigned engine_age_q;  // cycles since the end of that transform
  logic        narrow_q;  // the last decode was accepted, so the narrow range is in use
  logic        narrow_at_capture_q;
  logic [3:0]  symbol_log2_q;  // size of the symbol transforms, that of the last accepted decode
  logic        engine_rule_q;  // the capture came while symbols of 16K or 32K ran
  int unsigned done_bound;
  logic        capture_starts;  // a capture is ready and not yet counted
  int unsigned done_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transform_done_q <= 1'b0;
      tbl_wait_q       <= 0;
      capture_age_q    <= 0;
      capture_open_q   <= 1'b0;
      symbol_busy_q    <= 1'b0;
      transformed_q    <= 1'b0;
      pre_active_q     <= 1'b0;
      waiting_q        <= 1'b0;
      engine_age_q     <= 0;
      narrow_q         <= 1'b0;
      narrow_at_capture_q <= 1'b0;
      symbol_log2_q    <= '0;
      engine_rule_q    <= 1'b0;
    end else begin
      if (fft_pre_done) transform_done_q <= 1'b1;
      if (sig_cap_release || sw_rst || !pre_cap_ready) transform_done_q <= 1'b0;
      tbl_wait_q <= (tbl_req && !tbl_ack) ? tbl_wait_q + 1 : 0;
      if (sw_rst || sig_done || !pre_cap_ready) begin
        capture_open_q <= 1'b0;
        capture_age_q  <= 0;
      end else if (capture_starts) begin
        capture_open_q <= 1'b1;
        capture_age_q  <= 0;
      end else if (capture_open_q) begin
        capture_age_q <= capture_age_q + 1;
      end

      // engine
      transformed_q <= symbol_transformed;
      pre_active_q  <= pre_active;
      if (symbol_fill_done) symbol_busy_q <= 1'b1;
      else if (engine_free || sw_rst) symbol_busy_q <= 1'b0;

      // The end of a held symbol's transform shows at no port, so the preamble transform's start stands for it.
      if (sw_rst || sig_done || !pre_cap_ready) begin
        waiting_q    <= 1'b0;
        engine_age_q <= 0;
      end else if (capture_starts) begin
        waiting_q    <= symbol_busy_q && !engine_free;
        engine_age_q <= 0;
      end else if (waiting_q && engine_free) begin
        waiting_q    <= 1'b0;
        engine_age_q <= 0;
      end else if (capture_open_q) begin
        engine_age_q <= engine_age_q + 1;
      end

      // symbol size at the capture
      if (sw_rst) symbol_log2_q <= '0;
      else if (sig_done && sig_strong && sig_size_ok) symbol_log2_q <= sig_size_log2;
      if (capture_starts)
        engine_rule_q <= 32'(symbol_log2_q) >= ENGINE_FROM_LOG2;

      // search range
      if (capture_starts) narrow_at_capture_q <= narrow_q;
      if (sw_rst || sync_stop) narrow_q <= 1'b0;
      else if (sig_done && sig_strong && sig_size_ok) narrow_q <= 1'b1;
      else if (sig_done && !sync_tracking) narrow_q <= 1'b0;
    end
  end

  assign capture_starts = pre_cap_ready && !capture_open_q && !transform_done_q;
  assign engine_free = (symbol_transformed && !transformed_q) || (pre_active && !pre_active_q);

  // DECODE BOUND
  // The reference point follows the size of the symbols running at the capture, not the decoded size: a preamble
  // of another size waits for the same transform. From the capture with symbols up to 8K, from the end of the
  // running transform at 16K and 32K, which only an instance that sees the engine can check.
  always_comb begin
    done_bound = narrow_at_capture_q ? DONE_BOUND_NARROW : DONE_BOUND_FULL;
    done_age   = capture_age_q;
    if (engine_rule_q) done_age = waiting_q ? 0 : engine_age_q;
  end

  // TABLE PORT
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> tbl_req);
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wait_q <= ACK_BOUND);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |=> !tbl_ack);

  // TRANSFORM REQUEST
  // Disable clauses take the software reset at its sampled value, so that both simulators leave out
  // the cycle it acts in. One of them reads a plain clause after the clock edge, where that cycle is checked.
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
                   sig_fft_req && !fft_pre_done |=> sig_fft_req);
  a_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) fft_pre_done |=> !sig_fft_req);
  a_req_needs_capture :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) sig_fft_req |-> pre_cap_ready);

  // CAPTURE BANKS
  a_bank_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sig_cap_en));
  a_bank_after_transform :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) |sig_cap_en |-> transform_done_q && pre_cap_ready);

  // RESULT
  a_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) sig_done |=> sig_cap_release);
  a_release_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) sig_cap_release |-> $past(
      sig_done
  ));
  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
                   sig_done && capture_open_q && (ENGINE_SEEN || !engine_rule_q)
                   |-> done_age <= done_bound);
  a_size_ok_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sig_done && sig_size_ok |-> sig_size_log2 >= 4'd10 && 32'(sig_size_log2) <= FFT_MAX_LOG2);

  c_done_strong :
  cover property (@(posedge clk) sig_done);

endmodule

// The symbol transforms are outside dln_sig, so this instance checks the bound up to 8K only.
bind dln_sig dln_sig_sva #(
    .FFT_MAX_LOG2(FFT_MAX_LOG2),
    .ENGINE_SEEN (1'b0)
) u_sig_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .sw_rst            (sw_rst),
    .sync_tracking     (sync_tracking),
    .sync_stop         (sync_stop),
    .symbol_fill_done  (1'b0),
    .symbol_transformed(1'b0),
    .pre_active        (1'b0),
    .tbl_req        (tbl_req),
    .tbl_ack        (tbl_ack),
    .pre_cap_ready  (pre_cap_ready),
    .sig_fft_req    (sig_fft_req),
    .fft_pre_done   (fft_pre_done),
    .sig_cap_en     (sig_cap_en),
    .sig_cap_release(sig_cap_release),
    .sig_done       (sig_done),
    .sig_size_ok    (sig_size_ok),
    .sig_strong     (sig_strong),
    .sig_size_log2  (sig_size_log2)
);
