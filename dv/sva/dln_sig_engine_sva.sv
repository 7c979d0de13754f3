// The sig checker bound at the top, where it sees the symbol transforms that set the decode bound from 16K.
bind dln_top dln_sig_sva #(
    .FFT_MAX_LOG2(FFT_MAX_LOG2),
    .ENGINE_SEEN (1'b1)
) u_sig_engine_sva (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .sw_rst            (sw_rst),
    .sync_tracking     (sync_tracking),
    .sync_stop         (sync_stop),
    .symbol_fill_done  (sync_fill_done),
    .symbol_transformed(fft_work_valid),
    .pre_active        (fft_pre_active),
    .tbl_req           (tbl_sig_req),
    .tbl_ack           (tbl_sig_ack),
    .pre_cap_ready     (pre_cap_ready),
    .sig_fft_req       (sig_fft_req),
    .fft_pre_done      (fft_pre_done),
    .sig_cap_en        (sig_cap_en),
    .sig_cap_release   (sig_cap_release),
    .sig_done          (sig_done),
    .sig_size_ok       (sig_size_ok),
    .sig_strong        (sig_strong),
    .sig_size_log2     (sig_size_log2)
);
