// Checker for the tracking unit's search port and word rules.
module dln_trk_sva #(
    parameter int FFT_MAX_LOG2 = 15
) (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_rst,
    input logic [ 2:0] sync_state,
    input logic        fft_work_valid,
    input logic        trk_search_active,
    input logic        trk_rd_en,
    input logic        trk_cp_en,
    input logic        trk_work_done,
    input logic        trk_search_done,
    input logic        trk_cp_no_pair,
    input logic [31:0] trk_freq_word,
    input logic [15:0] trk_phase_word,
    input logic [23:0] trk_rate_word,
    input logic        sync_tracking,
    input logic        ch_tap_valid,
    input logic        trk_mer_loss,
    input logic        trk_mer_valid
);

  // SEARCH PORT
  a_cp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) trk_cp_en |=> !trk_cp_en)
  else $error("table reads in consecutive cycles leave no slot for the register port");

  a_cp_active :
  assert property (@(posedge clk) disable iff (!rst_n) trk_cp_en |-> trk_search_active)
  else $error("table read outside the search");

  a_rd_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rd_en |-> trk_search_active && fft_work_valid)
  else $error("cell read outside an owned work buffer");

  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_work_done |-> trk_search_active && fft_work_valid)
  else $error("release of a buffer the search does not hold");

  a_search_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) trk_search_done |=> !trk_search_done)
  else $error("search done longer than one cycle");

  a_no_pair_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) trk_cp_no_pair |=> !trk_cp_no_pair)
  else $error("no-pair flag longer than one cycle");

  a_no_pair_result :
  assert property (@(posedge clk) disable iff (!rst_n) trk_cp_no_pair |-> !trk_search_done)
  else $error("a search with no usable pair also gave a result");

  // WORDS
  a_sw_rst_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_rst |=> trk_freq_word == '0 && trk_rate_word == '0)
  else $error("words not cleared by the software reset");

  a_phase_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      !sync_tracking && !$past(sync_tracking) && !sw_rst |=> $stable(trk_phase_word))
  else $error("phase word moved outside tracking");

  a_rate_limit :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rate_word != 24'h800000)
  else $error("rate word beyond its saturation");

  // TAPS AND PAIRS
  a_tap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ch_tap_valid |=> !ch_tap_valid)
  else $error("taps in consecutive cycles would meet the store's write");

  a_loss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mer_loss |=> !trk_mer_loss)
  else $error("MER loss longer than one cycle");

  a_loss_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) trk_mer_loss |-> sync_tracking)
  else $error("MER loss outside tracking");

  a_mer_valid_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_tracking |=> !trk_mer_valid)
  else $error("MER valid outside tracking");

  c_mer_loss :
  cover property (@(posedge clk) trk_mer_loss);

  c_search :
  cover property (@(posedge clk) trk_search_done && sync_state == 3'd5);

  c_no_pair :
  cover property (@(posedge clk) trk_cp_no_pair);

endmodule

bind dln_trk dln_trk_sva #(.FFT_MAX_LOG2(FFT_MAX_LOG2)) u_trk_sva (.*);
