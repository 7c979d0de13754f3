// Handshake and bound checks for dln_sig, bound into every instance.
module dln_sig_sva #(
    parameter int FFT_MAX_LOG2 = 15
) (
    input logic       clk,
    input logic       rst_n,
    input logic       sw_rst,
    input logic       tbl_req,
    input logic       tbl_ack,
    input logic       pre_cap_ready,
    input logic       sig_fft_req,
    input logic       fft_pre_done,
    input logic [3:0] sig_cap_en,
    input logic       sig_cap_release,
    input logic       sig_done,
    input logic       sig_size_ok,
    input logic [3:0] sig_size_log2
);

  localparam int ACK_BOUND = 14;
  localparam int DONE_BOUND = 16000;

  // AUXILIARY STATE
  logic        transform_done_q;  // bins are in the banks for this capture
  int unsigned tbl_wait_q;
  int unsigned capture_age_q;
  logic        capture_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transform_done_q <= 1'b0;
      tbl_wait_q       <= 0;
      capture_age_q    <= 0;
      capture_open_q   <= 1'b0;
    end else begin
      if (fft_pre_done) transform_done_q <= 1'b1;
      if (sig_cap_release || sw_rst || !pre_cap_ready) transform_done_q <= 1'b0;
      tbl_wait_q <= (tbl_req && !tbl_ack) ? tbl_wait_q + 1 : 0;
      if (sw_rst || sig_done || !pre_cap_ready) begin
        capture_open_q <= 1'b0;
        capture_age_q  <= 0;
      end else if (pre_cap_ready && !capture_open_q && !transform_done_q) begin
        capture_open_q <= 1'b1;
        capture_age_q  <= 0;
      end else if (capture_open_q) begin
        capture_age_q <= capture_age_q + 1;
      end
    end
  end

  // TABLE PORT
  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |-> tbl_req);
  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wait_q <= ACK_BOUND);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_ack |=> !tbl_ack);

  // TRANSFORM REQUEST
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst)
                   sig_fft_req && !fft_pre_done |=> sig_fft_req);
  a_req_drops :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) fft_pre_done |=> !sig_fft_req);
  a_req_needs_capture :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) sig_fft_req |-> pre_cap_ready);

  // CAPTURE BANKS
  a_bank_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sig_cap_en));
  a_bank_after_transform :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) |sig_cap_en |-> transform_done_q && pre_cap_ready);

  // RESULT
  a_release_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) sig_done |=> sig_cap_release);
  a_release_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) sig_cap_release |-> $past(
      sig_done
  ));
  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) capture_age_q <= DONE_BOUND);
  a_size_ok_in_build :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sig_done && sig_size_ok |-> sig_size_log2 >= 4'd10 && 32'(sig_size_log2) <= FFT_MAX_LOG2);

  c_done_strong :
  cover property (@(posedge clk) sig_done);

endmodule

bind dln_sig dln_sig_sva #(
    .FFT_MAX_LOG2(FFT_MAX_LOG2)
) u_sig_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .sw_rst         (sw_rst),
    .tbl_req        (tbl_req),
    .tbl_ack        (tbl_ack),
    .pre_cap_ready  (pre_cap_ready),
    .sig_fft_req    (sig_fft_req),
    .fft_pre_done   (fft_pre_done),
    .sig_cap_en     (sig_cap_en),
    .sig_cap_release(sig_cap_release),
    .sig_done       (sig_done),
    .sig_size_ok    (sig_size_ok),
    .sig_size_log2  (sig_size_log2)
);
