// Window positions and offset words taken from the core, for the reference receiver
module dln_tb_decisions (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_rst,
    input logic        in_valid,
    input logic        fe_valid,
    input logic [11:0] fe_i,
    input logic [11:0] fe_q,
    input logic [31:0] fe_index,
    input logic        sync_fill_valid,
    input logic [14:0] sync_fill_addr,
    input logic [23:0] sync_fill_data,
    input logic        sync_fill_done,
    input logic [47:0] sync_fill_desc,
    input logic        sync_tracking,
    input logic        sync_fe_update,
    input logic [15:0] sync_fe_sample,
    input logic [31:0] trk_freq_word,
    input logic [15:0] trk_phase_word,
    input logic [23:0] trk_rate_word
);
  import dln_tb_pkg::*;
`include "dln_defs.vh"

  localparam int RECENT = 4;  // front-end samples kept to find the one a fill write carries

  longint  taken;  // input samples offered since time 0, the driver's index of the next one
  bit      epoch_open;  // the next counted sample is input sample 0 of the core
  bit      tracking_q;
  int      window_start;
  bit      window_open;
  logic [31:0] recent_index[RECENT];
  logic [23:0] recent_data[RECENT];
  int      recent_count;

  initial begin
    dln_decisions::present = 1;
    taken = 0;
    epoch_open = 0;
    tracking_q = 0;
    window_open = 0;
    recent_count = 0;
  end

  // Samples are counted by the core from the first one taken after a reset, a software reset or the
  // setting of ENABLE. sw_rst is high in the cycle of a software reset and while ENABLE is 0, which it
  // leaves in the wait cycle of the write that sets it, so the core takes exactly the samples without it.
  always @(posedge clk) begin
    if (!rst_n) epoch_open <= 1;
    else begin
      if (in_valid && !sw_rst && epoch_open) begin
        dln_decisions::new_epoch(taken);
        epoch_open <= 0;
      end
      if (sw_rst) epoch_open <= 1;
    end
    if (in_valid) taken <= taken + 1;
  end

  // FRONT-END SAMPLES AND FILL
  always @(posedge clk) begin
    if (rst_n && fe_valid) begin
      for (int i = RECENT - 1; i > 0; i--) begin
        recent_index[i] <= recent_index[i-1];
        recent_data[i]  <= recent_data[i-1];
      end
      recent_index[0] <= fe_index;
      recent_data[0]  <= {fe_q, fe_i};
      dln_decisions::fe_sample(int'(fe_index), int'({fe_q, fe_i}), trk_freq_word, 32'(trk_phase_word),
                               32'(trk_rate_word));
      if (recent_count < RECENT) recent_count <= recent_count + 1;
    end
    if (!rst_n || sw_rst) window_open <= 0;
    else begin
      if (sync_fill_valid && sync_fill_addr == 0) begin
        int found;
        found = -2;
        for (int i = RECENT - 1; i >= 0; i--)
          if (i < recent_count && recent_data[i] == sync_fill_data) found = i;
        if (fe_valid && {fe_q, fe_i} == sync_fill_data) found = -1;
        if (found == -2) tb_error("decisions: fill address 0 carries no recent front-end sample", "window");
        else begin
          window_start <= (found < 0) ? int'(fe_index) : int'(recent_index[found]);
          window_open  <= 1;
        end
      end
      if (sync_fill_done && window_open) begin
        dln_decisions::add_window(window_start, int'(sync_fill_desc[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]),
                                  int'(sync_fill_desc[DLN_DESC_SYM_LSB+:12]), sync_fill_desc[DLN_DESC_P2],
                                  int'(sync_fill_desc[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W]), sync_fill_desc[DLN_DESC_WARM],
                                  sync_fill_desc[DLN_DESC_DISCARD]);
        window_open <= 0;
      end
    end
  end

  // WORDS TOWARD THE FRONT END
  // The words in force when tracking starts are those of the front end at that edge; from then on the front
  // end takes them only at an update.
  always @(posedge clk) begin
    if (!rst_n) tracking_q <= 0;
    else begin
      if (sync_tracking && !tracking_q)
        dln_decisions::add_update(1, int'(recent_index[0]), taken + longint'(in_valid), 0, trk_freq_word,
                                  trk_phase_word, trk_rate_word);
      if (sync_fe_update && sync_tracking)
        dln_decisions::add_update(0, int'(recent_index[0]), taken + longint'(in_valid), int'(sync_fe_sample),
                                  trk_freq_word, trk_phase_word, trk_rate_word);
      tracking_q <= sync_tracking;
    end
  end
endmodule

`ifndef DLN_GATE_LEVEL
bind dln_top dln_tb_decisions u_tb_decisions (
    .clk            (clk),
    .rst_n          (rst_n),
    .sw_rst         (sw_rst),
    .in_valid       (in_valid),
    .fe_valid       (fe_valid),
    .fe_i           (fe_i),
    .fe_q           (fe_q),
    .fe_index       (fe_index),
    .sync_fill_valid(sync_fill_valid),
    .sync_fill_addr (sync_fill_addr),
    .sync_fill_data (sync_fill_data),
    .sync_fill_done (sync_fill_done),
    .sync_fill_desc (sync_fill_desc),
    .sync_tracking  (sync_tracking),
    .sync_fe_update (sync_fe_update),
    .sync_fe_sample (sync_fe_sample),
    .trk_freq_word  (trk_freq_word),
    .trk_phase_word (trk_phase_word),
    .trk_rate_word  (trk_rate_word)
);
`endif
