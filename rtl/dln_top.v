// OFDM terrestrial-broadcast demodulator core, 12-bit I/Q in, equalized cells out
module dln_top #(
    parameter integer FFT_MAX_LOG2 = `DLN_FFT_MAX_LOG2
) (
    input wire clk,
    input wire rst_n,

    // SAMPLE INPUT
    input wire        in_valid,
    input wire [11:0] in_i,
    input wire [11:0] in_q,

    // CELL OUTPUT
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [31:0] m_axis_tdata,
    output wire [13:0] m_axis_tuser,
    output wire        m_axis_tlast,

    // APB4
    input  wire [15:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    output wire irq
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"

  // RESET
  wire rst_sync_n;
  wire sw_rst;

  dln_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // CONFIGURATION
  wire [   DLN_ACQ_W-1:0] cfg_acq;
  wire [   DLN_SYM_W-1:0] cfg_sym0;
  wire [   DLN_SYM_W-1:0] cfg_sym1;

  // SAMPLE STREAM
  wire                    fe_valid;
  wire [            11:0] fe_i;
  wire [            11:0] fe_q;
  wire [            31:0] fe_index;
  wire                    fe_ovf;

  // OFFSET WORDS
  wire [            31:0] trk_freq_word;
  wire [            15:0] trk_phase_word;
  wire [            23:0] trk_rate_word;

  // PREAMBLE AND CAPTURE BANKS
  wire                    pre_peak;
  wire [            31:0] pre_peak_index;
  wire                    pre_busy_miss;
  wire                    pre_cap_ready;
  wire [            31:0] pre_cap_index;
  wire [            31:0] pre_cap_frac;
  wire [             3:0] fft_cap_en;
  wire [             3:0] fft_cap_we;
  wire [            31:0] fft_cap_addr;
  wire [            95:0] fft_cap_wdata;
  wire [             3:0] sig_cap_en;
  wire [            31:0] sig_cap_addr;
  wire [            95:0] cap_rdata;
  wire                    fft_pre_active;
  wire                    fft_pre_done;
  wire [             4:0] fft_pre_exp;
  wire                    sig_fft_req;
  wire                    sig_cap_release;

  // SIGNATURE RESULT
  wire                    sig_done;
  wire [             2:0] sig_s1;
  wire [             3:0] sig_s2;
  wire [             6:0] sig_dist1;
  wire [             8:0] sig_dist2;
  wire [             6:0] sig_int_offset;
  wire [             3:0] sig_size_log2;
  wire                    sig_strong;
  wire                    sig_size_ok;
  wire [            31:0] sig_index;
  wire [            31:0] sig_frac_word;

  // GUARD INTERVAL AND FRAME PARAMETERS
  wire                    gi_peak;
  wire [            31:0] gi_peak_index;
  wire                    gi_frac_valid;
  wire [            31:0] gi_frac_word;
  wire [            15:0] gi_centroid;
  wire [             3:0] gi_fft_log2;
  wire [             2:0] gi_guard_entry;
  wire [            14:0] gi_guard_len;
  wire [            11:0] gi_nsym;
  wire [             2:0] gi_known;
  wire                    gi_param_change;
  wire                    gi_dl_en;
  wire                    gi_dl_we;
  wire [            15:0] gi_dl_addr;
  wire [            23:0] gi_dl_wdata;
  wire [            23:0] fft_dl_rdata;
  wire                    fft_dl_ready;

  // SYMBOL TIMING
  wire                    sync_fill_valid;
  wire [            14:0] sync_fill_addr;
  wire [            23:0] sync_fill_data;
  wire                    sync_fill_done;
  wire [  DLN_DESC_W-1:0] sync_fill_desc;
  wire                    sync_tracking;
  wire                    sync_fe_update;
  wire [            15:0] sync_fe_sample;
  wire                    sync_rate_valid;
  wire [            23:0] sync_rate_est;
  wire                    sync_adopt;
  wire                    sync_adopt_bank;
  wire                    sync_tag;
  wire                    sync_tag_bank;
  wire [             1:0] sync_open;
  wire [             1:0] sync_discard;
  wire                    sync_miss_hold;
  wire                    sync_miss_discard;
  wire [   DLN_SLOTS-1:0] sync_slot_cancel;
  wire [   DLN_SLOTS-1:0] fft_slot_free;
  wire [   DLN_SLOTS-1:0] pmap_slot_free;
  wire [   DLN_SLOTS-1:0] chest_slot_free;
  wire [   DLN_SLOTS-1:0] fdi_slot_free;
  wire                    pmap_own;
  wire                    sync_frame;
  wire                    sync_pre_miss;
  wire [             2:0] sync_state;
  wire                    sync_lock;
  wire                    sync_lock_lost;
  wire [             2:0] sync_lock_cause;
  wire                    sync_stop;

  // MER AND STATISTICS
  wire [            15:0] trk_mer;
  wire                    trk_mer_valid;
  wire                    trk_mer_loss;

  // WORK BUFFER
  wire                    fft_work_valid;
  wire [  DLN_DESC_W-1:0] fft_work_desc;
  wire                    fft_work_abort;
  wire                    fft_rd_en;
  wire [            14:0] fft_rd_addr;
  wire [            23:0] fft_rd_data;
  wire                    pmap_work_done;
  wire                    fft_drop;
  wire                    fft_tag;
  wire                    fft_tag_bank;
  wire                    fft_untag;
  wire                    fft_take;
  wire                    pmap_drop_end;

  // INTEGER SEARCH PORTS
  wire                    trk_search_active;
  wire                    trk_work_done;
  wire                    trk_rd_en;
  wire [            14:0] trk_rd_addr;
  wire                    trk_cp_en;
  wire [            10:0] trk_cp_addr;
  wire [            15:0] pmap_cp_data;
  wire                    trk_search_done;
  wire                    trk_cp_no_pair;
  wire [             6:0] trk_int_offset;

  // CARRIER STREAM
  wire                    pm_valid;
  wire                    pm_ready;
  wire [            23:0] pm_cell;
  wire [             2:0] pm_type;
  wire                    pm_ref;
  wire [             1:0] pm_boost;
  wire [            14:0] pm_carrier;
  wire                    pm_first;
  wire                    pm_last;
  wire                    pm_abort;
  wire [DLN_DESC_STREAM_W-1:0] pm_desc;
  wire                    pmap_drop_sym;
  wire                    pmap_late;
  wire [            11:0] pmap_late_sym;
  wire [            15:0] pmap_drop_cells;
  wire                    pmap_drop_bank;
  wire                    pmap_drop_held;
  wire                    pmap_count_err;
  wire                    pmap_cfg_err;
  wire                    pmap_cfg_bank;
  wire [             5:0] pmap_cfg_cause;

  // CELL STREAM AND PILOT TAPS
  wire                    ch_valid;
  wire                    ch_ready;
  wire [            11:0] ch_i;
  wire [            11:0] ch_q;
  wire [             7:0] ch_csi;
  wire                    ch_first;
  wire                    ch_last;
  wire                    ch_abort;
  wire                    ch_empty;
  wire [DLN_DESC_STREAM_W-1:0] ch_desc;
  wire                    ch_tap_valid;
  wire [            14:0] ch_tap_carrier;
  wire [            23:0] ch_tap_est;
  wire                    ch_tap_first;
  wire                    ch_tap_last;
  wire [            31:0] ch_tap_desc;  // the loops need no slot
  wire                    ch_tap_loop;
  wire                    chest_cfg_err;

  // DE-INTERLEAVER EVENTS
  wire                    fdi_drop_sym;
  wire [            15:0] fdi_drop_cells;
  wire                    fdi_count_err;
  wire                    fdi_cfg_err;
  wire                    fdi_end;
  wire                    fdi_end_bank;

  // BANKS IN USE
  wire [             1:0] csr_bank_busy;

  // TABLE PORTS
  wire                    tbl_pmap_req;
  wire                    tbl_pmap_we;
  wire [            15:0] tbl_pmap_addr;
  wire [            31:0] tbl_pmap_wdata;
  wire                    tbl_pmap_ack;
  wire [            31:0] tbl_pmap_rdata;
  wire                    tbl_sig_req;
  wire                    tbl_sig_we;
  wire [            15:0] tbl_sig_addr;
  wire [            31:0] tbl_sig_wdata;
  wire                    tbl_sig_ack;
  wire [            31:0] tbl_sig_rdata;

  // UNITS
  dln_csr #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .sw_rst          (sw_rst),
      .cfg_acq         (cfg_acq),
      .cfg_sym0        (cfg_sym0),
      .cfg_sym1        (cfg_sym1),
      .sync_adopt      (sync_adopt),
      .sync_adopt_bank (sync_adopt_bank),
      .sync_tag        (sync_tag),
      .sync_tag_bank   (sync_tag_bank),
      .fft_tag         (fft_tag),
      .fft_tag_bank    (fft_tag_bank),
      .fft_untag       (fft_untag),
      .pmap_drop_end   (pmap_drop_end),
      .pmap_drop_bank  (pmap_drop_bank),
      .pmap_drop_held  (pmap_drop_held),
      .fdi_end         (fdi_end),
      .fdi_end_bank    (fdi_end_bank),
      .cfg_err_bank    (pmap_cfg_bank),
      .csr_bank_busy   (csr_bank_busy),
      .tbl_pmap_req    (tbl_pmap_req),
      .tbl_pmap_we     (tbl_pmap_we),
      .tbl_pmap_addr   (tbl_pmap_addr),
      .tbl_pmap_wdata  (tbl_pmap_wdata),
      .tbl_pmap_ack    (tbl_pmap_ack),
      .tbl_pmap_rdata  (tbl_pmap_rdata),
      .tbl_sig_req     (tbl_sig_req),
      .tbl_sig_we      (tbl_sig_we),
      .tbl_sig_addr    (tbl_sig_addr),
      .tbl_sig_wdata   (tbl_sig_wdata),
      .tbl_sig_ack     (tbl_sig_ack),
      .tbl_sig_rdata   (tbl_sig_rdata),
      .fe_ovf          (fe_ovf),
      .sig_index       (sig_index),
      .pre_cap_frac    (pre_cap_frac),
      .pre_busy_miss   (pre_busy_miss),
      .sig_done        (sig_done),
      .sig_s1          (sig_s1),
      .sig_s2          (sig_s2),
      .sig_dist1       (sig_dist1),
      .sig_dist2       (sig_dist2),
      .sig_int_offset  (sig_int_offset),
      .sig_size_log2   (sig_size_log2),
      .sig_strong      (sig_strong),
      .sig_size_ok     (sig_size_ok),
      .gi_frac_valid   (gi_frac_valid),
      .gi_frac_word    (gi_frac_word),
      .gi_fft_log2     (gi_fft_log2),
      .gi_guard_entry  (gi_guard_entry),
      .gi_guard_len    (gi_guard_len),
      .gi_nsym         (gi_nsym),
      .gi_known        (gi_known),
      .sync_state      (sync_state),
      .sync_lock       (sync_lock),
      .sync_lock_lost  (sync_lock_lost),
      .sync_frame      (sync_frame),
      .sync_pre_miss   (sync_pre_miss),
      .out_sym_end     (m_axis_tvalid & m_axis_tready & m_axis_tlast),
      .trk_freq_word   (trk_freq_word),
      .trk_phase_word  (trk_phase_word),
      .trk_rate_word   (trk_rate_word),
      .trk_search_done (trk_search_done),
      .trk_cp_no_pair  (trk_cp_no_pair),
      .trk_int_offset  (trk_int_offset),
      .pmap_count_err  (pmap_count_err),
      .pmap_cfg_err    (pmap_cfg_err),
      .pmap_cfg_cause  (pmap_cfg_cause),
      .chest_cfg_err   (chest_cfg_err),
      .fdi_drop_sym    (fdi_drop_sym),
      .fdi_drop_cells  (fdi_drop_cells),
      .fdi_count_err   (fdi_count_err),
      .fdi_cfg_err     (fdi_cfg_err),
      .trk_mer         (trk_mer),
      .trk_mer_valid   (trk_mer_valid),
      .sync_lock_cause (sync_lock_cause)
  );

  dln_fe u_fe (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .sw_rst        (sw_rst),
      .in_valid      (in_valid),
      .in_i          (in_i),
      .in_q          (in_q),
      .trk_freq_word (trk_freq_word),
      .trk_phase_word(trk_phase_word),
      .trk_rate_word (trk_rate_word),
      .sync_tracking (sync_tracking),
      .sync_fe_update(sync_fe_update),
      .sync_fe_sample(sync_fe_sample),
      .fe_valid      (fe_valid),
      .fe_i          (fe_i),
      .fe_q          (fe_q),
      .fe_index      (fe_index),
      .fe_ovf        (fe_ovf)
  );

  dln_pre u_pre (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .fe_valid       (fe_valid),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .fe_index       (fe_index),
      .fft_cap_en     (fft_cap_en),
      .fft_cap_we     (fft_cap_we),
      .fft_cap_addr   (fft_cap_addr),
      .fft_cap_wdata  (fft_cap_wdata),
      .sig_cap_en     (sig_cap_en),
      .sig_cap_addr   (sig_cap_addr),
      .cap_rdata      (cap_rdata),
      .fft_pre_active (fft_pre_active),
      .sig_cap_release(sig_cap_release),
      .pre_peak       (pre_peak),
      .pre_peak_index (pre_peak_index),
      .pre_busy_miss  (pre_busy_miss),
      .pre_cap_ready  (pre_cap_ready),
      .pre_cap_index  (pre_cap_index),
      .pre_cap_frac   (pre_cap_frac)
  );

  dln_sig #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_sig (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .sync_tracking  (sync_tracking),
      .sync_stop      (sync_stop),
      .tbl_req        (tbl_sig_req),
      .tbl_we         (tbl_sig_we),
      .tbl_addr       (tbl_sig_addr),
      .tbl_wdata      (tbl_sig_wdata),
      .tbl_ack        (tbl_sig_ack),
      .tbl_rdata      (tbl_sig_rdata),
      .pre_cap_ready  (pre_cap_ready),
      .pre_cap_index  (pre_cap_index),
      .pre_cap_frac   (pre_cap_frac),
      .sig_fft_req    (sig_fft_req),
      .fft_pre_done   (fft_pre_done),
      .fft_pre_exp    (fft_pre_exp),
      .sig_cap_en     (sig_cap_en),
      .sig_cap_addr   (sig_cap_addr),
      .cap_rdata      (cap_rdata),
      .sig_cap_release(sig_cap_release),
      .sig_done       (sig_done),
      .sig_s1         (sig_s1),
      .sig_s2         (sig_s2),
      .sig_dist1      (sig_dist1),
      .sig_dist2      (sig_dist2),
      .sig_int_offset (sig_int_offset),
      .sig_size_log2  (sig_size_log2),
      .sig_strong     (sig_strong),
      .sig_size_ok    (sig_size_ok),
      .sig_index      (sig_index),
      .sig_frac_word  (sig_frac_word)
  );

  dln_gi #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_gi (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .fe_valid       (fe_valid),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .fe_index       (fe_index),
      .sig_done       (sig_done),
      .sig_strong     (sig_strong),
      .sig_size_ok    (sig_size_ok),
      .sig_size_log2  (sig_size_log2),
      .sig_index      (sig_index),
      .sync_tracking  (sync_tracking),
      .sync_stop      (sync_stop),
      .gi_dl_en       (gi_dl_en),
      .gi_dl_we       (gi_dl_we),
      .gi_dl_addr     (gi_dl_addr),
      .gi_dl_wdata    (gi_dl_wdata),
      .fft_dl_rdata   (fft_dl_rdata),
      .fft_dl_ready   (fft_dl_ready),
      .gi_peak        (gi_peak),
      .gi_peak_index  (gi_peak_index),
      .gi_frac_valid  (gi_frac_valid),
      .gi_frac_word   (gi_frac_word),
      .gi_centroid    (gi_centroid),
      .gi_fft_log2    (gi_fft_log2),
      .gi_guard_entry (gi_guard_entry),
      .gi_guard_len   (gi_guard_len),
      .gi_nsym        (gi_nsym),
      .gi_known       (gi_known),
      .gi_param_change(gi_param_change)
  );

  dln_sync #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_sync (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sw_rst         (sw_rst),
      .cfg_acq        (cfg_acq),
      .fe_valid       (fe_valid),
      .fe_i           (fe_i),
      .fe_q           (fe_q),
      .fe_index       (fe_index),
      .pre_peak       (pre_peak),
      .pre_peak_index (pre_peak_index),
      .pre_busy_miss  (pre_busy_miss),
      .sig_done       (sig_done),
      .sig_strong     (sig_strong),
      .sig_size_ok    (sig_size_ok),
      .sig_size_log2  (sig_size_log2),
      .sig_index      (sig_index),
      .gi_peak        (gi_peak),
      .gi_peak_index  (gi_peak_index),
      .gi_fft_log2    (gi_fft_log2),
      .gi_guard_len   (gi_guard_len),
      .gi_nsym        (gi_nsym),
      .gi_known       (gi_known),
      .gi_param_change(gi_param_change),
      .trk_search_done(trk_search_done),
      .trk_cp_no_pair (trk_cp_no_pair),
      .trk_mer_loss   (trk_mer_loss),
      .fft_drop       (fft_drop),
      .csr_bank_busy  (csr_bank_busy),
      .fft_slot_free  (fft_slot_free),
      .pmap_slot_free (pmap_slot_free),
      .chest_slot_free(chest_slot_free),
      .fdi_slot_free  (fdi_slot_free),
      .sync_fill_valid(sync_fill_valid),
      .sync_fill_addr (sync_fill_addr),
      .sync_fill_data (sync_fill_data),
      .sync_fill_done (sync_fill_done),
      .sync_fill_desc (sync_fill_desc),
      .sync_tracking  (sync_tracking),
      .sync_fe_update (sync_fe_update),
      .sync_fe_sample (sync_fe_sample),
      .sync_rate_valid(sync_rate_valid),
      .sync_rate_est  (sync_rate_est),
      .sync_adopt     (sync_adopt),
      .sync_adopt_bank(sync_adopt_bank),
      .sync_tag       (sync_tag),
      .sync_tag_bank  (sync_tag_bank),
      .sync_open      (sync_open),
      .sync_discard   (sync_discard),
      .sync_miss_hold (sync_miss_hold),
      .sync_miss_discard(sync_miss_discard),
      .sync_slot_cancel(sync_slot_cancel),
      .sync_frame     (sync_frame),
      .sync_pre_miss  (sync_pre_miss),
      .sync_state     (sync_state),
      .sync_lock      (sync_lock),
      .sync_lock_lost (sync_lock_lost),
      .sync_lock_cause(sync_lock_cause),
      .sync_stop      (sync_stop)
  );

  dln_fft #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_fft (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sw_rst         (sw_rst),
      .sync_tracking  (sync_tracking),
      .sync_fill_valid(sync_fill_valid),
      .sync_fill_addr (sync_fill_addr),
      .sync_fill_data (sync_fill_data),
      .sync_fill_done (sync_fill_done),
      .sync_fill_desc (sync_fill_desc),
      .sync_open      (sync_open),
      .sync_discard   (sync_discard),
      .sync_miss_hold (sync_miss_hold),
      .sync_miss_discard(sync_miss_discard),
      .sync_slot_cancel(sync_slot_cancel),
      .pmap_own       (pmap_own),
      .gi_dl_en       (gi_dl_en),
      .gi_dl_we       (gi_dl_we),
      .gi_dl_addr     (gi_dl_addr),
      .gi_dl_wdata    (gi_dl_wdata),
      .fft_dl_rdata   (fft_dl_rdata),
      .fft_dl_ready   (fft_dl_ready),
      .sig_fft_req    (sig_fft_req),
      .fft_pre_active (fft_pre_active),
      .fft_pre_done   (fft_pre_done),
      .fft_pre_exp    (fft_pre_exp),
      .fft_cap_en     (fft_cap_en),
      .fft_cap_we     (fft_cap_we),
      .fft_cap_addr   (fft_cap_addr),
      .fft_cap_wdata  (fft_cap_wdata),
      .cap_rdata      (cap_rdata),
      .fft_work_valid (fft_work_valid),
      .fft_work_desc  (fft_work_desc),
      .fft_work_abort (fft_work_abort),
      .fft_rd_en      (fft_rd_en),
      .fft_rd_addr    (fft_rd_addr),
      .fft_rd_data    (fft_rd_data),
      .work_done      (pmap_work_done | trk_work_done),
      .fft_drop       (fft_drop),
      .fft_tag        (fft_tag),
      .fft_tag_bank   (fft_tag_bank),
      .fft_untag      (fft_untag),
      .fft_take       (fft_take),
      .fft_slot_free  (fft_slot_free)
  );

  dln_pmap #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_pmap (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .sw_rst           (sw_rst),
      .cfg_sym0         (cfg_sym0),
      .cfg_sym1         (cfg_sym1),
      .tbl_req          (tbl_pmap_req),
      .tbl_we           (tbl_pmap_we),
      .tbl_addr         (tbl_pmap_addr),
      .tbl_wdata        (tbl_pmap_wdata),
      .tbl_ack          (tbl_pmap_ack),
      .tbl_rdata        (tbl_pmap_rdata),
      .fft_work_valid   (fft_work_valid),
      .fft_work_desc    (fft_work_desc),
      .fft_work_abort   (fft_work_abort),
      .fft_drop         (fft_drop),
      .fft_take         (fft_take),
      .sync_slot_cancel (sync_slot_cancel),
      .fft_rd_en        (fft_rd_en),
      .fft_rd_addr      (fft_rd_addr),
      .fft_rd_data      (fft_rd_data),
      .pmap_work_done   (pmap_work_done),
      .sync_fill_valid  (sync_fill_valid),
      .sync_fill_addr   (sync_fill_addr),
      .trk_search_active(trk_search_active),
      .trk_rd_en        (trk_rd_en),
      .trk_rd_addr      (trk_rd_addr),
      .trk_cp_en        (trk_cp_en),
      .trk_cp_addr      (trk_cp_addr),
      .pmap_cp_data     (pmap_cp_data),
      .pm_valid         (pm_valid),
      .pm_ready         (pm_ready),
      .pm_cell          (pm_cell),
      .pm_type          (pm_type),
      .pm_ref           (pm_ref),
      .pm_boost         (pm_boost),
      .pm_carrier       (pm_carrier),
      .pm_first         (pm_first),
      .pm_last          (pm_last),
      .pm_abort         (pm_abort),
      .pm_desc          (pm_desc),
      .pmap_late        (pmap_late),
      .pmap_late_sym    (pmap_late_sym),
      .pmap_drop_sym    (pmap_drop_sym),
      .pmap_drop_end    (pmap_drop_end),
      .pmap_drop_cells  (pmap_drop_cells),
      .pmap_drop_bank   (pmap_drop_bank),
      .pmap_drop_held   (pmap_drop_held),
      .pmap_count_err   (pmap_count_err),
      .pmap_cfg_err     (pmap_cfg_err),
      .pmap_cfg_bank    (pmap_cfg_bank),
      .pmap_cfg_cause   (pmap_cfg_cause),
      .pmap_own         (pmap_own),
      .pmap_slot_free   (pmap_slot_free)
  );

  dln_chest #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_chest (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .sw_rst        (sw_rst),
      .cfg_sym0      (cfg_sym0),
      .cfg_sym1      (cfg_sym1),
      .pm_valid      (pm_valid),
      .pm_ready      (pm_ready),
      .pm_cell       (pm_cell),
      .pm_type       (pm_type),
      .pm_ref        (pm_ref),
      .pm_boost      (pm_boost),
      .pm_carrier    (pm_carrier),
      .pm_first      (pm_first),
      .pm_last       (pm_last),
      .pm_abort      (pm_abort),
      .pm_desc       (pm_desc),
      .ch_valid      (ch_valid),
      .ch_ready      (ch_ready),
      .ch_i          (ch_i),
      .ch_q          (ch_q),
      .ch_csi        (ch_csi),
      .ch_first      (ch_first),
      .ch_last       (ch_last),
      .ch_abort      (ch_abort),
      .ch_empty      (ch_empty),
      .ch_desc       (ch_desc),
      .ch_tap_valid  (ch_tap_valid),
      .ch_tap_carrier(ch_tap_carrier),
      .ch_tap_est    (ch_tap_est),
      .ch_tap_first  (ch_tap_first),
      .ch_tap_last   (ch_tap_last),
      .ch_tap_desc   (ch_tap_desc),
      .ch_tap_loop   (ch_tap_loop),
      .chest_cfg_err (chest_cfg_err),
      .chest_slot_free(chest_slot_free)
  );

  dln_trk #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_trk (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .sw_rst           (sw_rst),
      .cfg_acq          (cfg_acq),
      .cfg_sym0         (cfg_sym0),
      .cfg_sym1         (cfg_sym1),
      .sig_done         (sig_done),
      .sig_strong       (sig_strong),
      .sig_size_ok      (sig_size_ok),
      .sig_int_offset   (sig_int_offset),
      .sig_frac_word    (sig_frac_word),
      .gi_frac_valid    (gi_frac_valid),
      .gi_frac_word     (gi_frac_word),
      .gi_centroid      (gi_centroid),
      .sync_rate_valid  (sync_rate_valid),
      .sync_rate_est    (sync_rate_est),
      .sync_state       (sync_state),
      .sync_tracking    (sync_tracking),
      .fft_work_valid   (fft_work_valid),
      .fft_work_desc    (fft_work_desc),
      .fft_rd_data      (fft_rd_data),
      .trk_search_active(trk_search_active),
      .trk_rd_en        (trk_rd_en),
      .trk_rd_addr      (trk_rd_addr),
      .trk_cp_en        (trk_cp_en),
      .trk_cp_addr      (trk_cp_addr),
      .pmap_cp_data     (pmap_cp_data),
      .trk_work_done    (trk_work_done),
      .ch_tap_valid     (ch_tap_valid),
      .ch_tap_carrier   (ch_tap_carrier),
      .ch_tap_est       (ch_tap_est),
      .ch_tap_first     (ch_tap_first),
      .ch_tap_last      (ch_tap_last),
      .ch_tap_desc      (ch_tap_desc),
      .ch_tap_loop      (ch_tap_loop),
      .trk_freq_word    (trk_freq_word),
      .trk_phase_word   (trk_phase_word),
      .trk_rate_word    (trk_rate_word),
      .trk_search_done  (trk_search_done),
      .trk_cp_no_pair   (trk_cp_no_pair),
      .trk_int_offset   (trk_int_offset),
      .trk_mer          (trk_mer),
      .trk_mer_valid    (trk_mer_valid),
      .trk_mer_loss     (trk_mer_loss)
  );

  dln_fdi #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_fdi (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .sw_rst         (sw_rst),
      .cfg_sym0       (cfg_sym0),
      .cfg_sym1       (cfg_sym1),
      .ch_valid       (ch_valid),
      .ch_ready       (ch_ready),
      .ch_i           (ch_i),
      .ch_q           (ch_q),
      .ch_csi         (ch_csi),
      .ch_first       (ch_first),
      .ch_last        (ch_last),
      .ch_abort       (ch_abort),
      .ch_empty       (ch_empty),
      .ch_desc        (ch_desc),
      .sync_stop      (sync_stop),
      .pmap_late      (pmap_late),
      .pmap_late_sym  (pmap_late_sym),
      .pmap_drop_sym  (pmap_drop_sym),
      .pmap_drop_cells(pmap_drop_cells),
      .sync_slot_cancel(sync_slot_cancel),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .fdi_drop_sym   (fdi_drop_sym),
      .fdi_drop_cells (fdi_drop_cells),
      .fdi_count_err  (fdi_count_err),
      .fdi_cfg_err    (fdi_cfg_err),
      .fdi_end        (fdi_end),
      .fdi_end_bank   (fdi_end_bank),
      .fdi_slot_free  (fdi_slot_free)
  );

endmodule
