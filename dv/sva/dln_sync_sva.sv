// Bound checker of dln_sync: fill order, update placement, tracking strobes
module dln_sync_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        sw_rst,
    input logic        sync_fill_valid,
    input logic [14:0] sync_fill_addr,
    input logic        sync_fill_done,
    input logic [47:0] sync_fill_desc,
    input logic        sync_tracking,
    input logic        sync_fe_update,
    input logic [15:0] sync_fe_sample,
    input logic [31:0] smp_index_q,
    input logic        sync_rate_valid,
    input logic        sync_adopt,
    input logic        sync_adopt_bank,
    input logic [ 1:0] csr_bank_busy,
    input logic [ 1:0] sync_open,
    input logic [ 1:0] sync_discard,
    input logic        sync_tag,
    input logic [ 2:0] sync_state,
    input logic        sync_lock,
    input logic        sync_lock_lost,
    input logic        sync_stop,
    input logic [17:0] geo_n_q
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_OFFSET = 3'd5;
  localparam logic [2:0] ST_TRACK = 3'd6;

  // AUXILIARY STATE
  logic        in_window_q;  // a window has started and not completed
  logic [14:0] last_addr_q;
  logic        rate_seen_q;  // rate delivered since tracking rose
  logic        filled_q;  // a window written since tracking rose

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_window_q <= 1'b0;
      last_addr_q <= '0;
      rate_seen_q <= 1'b0;
      filled_q    <= 1'b0;
    end else begin
      if (sync_fill_valid) begin
        in_window_q <= 1'b1;
        last_addr_q <= sync_fill_addr;
      end
      if (sync_fill_done || !sync_tracking || sw_rst) begin
        in_window_q <= 1'b0;
      end
      if (!sync_tracking || sw_rst) begin
        rate_seen_q <= 1'b0;
        filled_q    <= 1'b0;
      end else begin
        if (sync_rate_valid) rate_seen_q <= 1'b1;
        if (sync_fill_valid) filled_q <= 1'b1;
      end
    end
  end

  // FILL ORDER
  sync_fill_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fill_valid || sync_fill_done |-> sync_tracking)
  else $error("sync: fill outside tracking");

  sync_fill_start_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fill_valid && !in_window_q |-> sync_fill_addr == 0)
  else $error("sync: window did not start at address 0");

  sync_fill_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_fill_valid && in_window_q |-> sync_fill_addr == last_addr_q + 15'd1)
  else $error("sync: fill address skipped");

  sync_fill_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fill_done |-> in_window_q)
  else $error("sync: fill done without an open window");

  sync_fill_done_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_fill_done |-> ({3'b0, last_addr_q} == geo_n_q - 18'd1))
  else $error("sync: fill done before the last address, last %0d", last_addr_q);

  sync_fill_done_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fill_done |-> $past(sync_fill_valid))
  else $error("sync: fill done not right after the last fill");

  sync_rate_before_fill :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fill_valid && !filled_q |-> rate_seen_q)
  else $error("sync: first fill before the rate estimate");

  // UPDATE SAMPLES OUTSIDE WINDOWS
  // The named sample lies at least 62 samples ahead, so the front end can find its input
  // sample in time, and no window writes it.
  logic        named_q;
  logic [15:0] named_sample_q;
  wire  [15:0] named_lead = sync_fe_sample - smp_index_q[15:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      named_q        <= 1'b0;
      named_sample_q <= '0;
    end else if (sw_rst || !sync_tracking) begin
      named_q <= 1'b0;
    end else if (sync_fe_update) begin
      named_q        <= 1'b1;
      named_sample_q <= sync_fe_sample;
    end
  end

  sync_update_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fe_update |-> sync_tracking)
  else $error("sync: fe update outside tracking");

  sync_update_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_fe_update |-> !named_lead[15] && (named_lead >= 16'd62))
  else $error("sync: update sample %0d named only %0d samples ahead", sync_fe_sample, named_lead);

  sync_update_outside_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      named_q && sync_fill_valid |-> $past(smp_index_q[15:0]) != named_sample_q)
  else $error("sync: update sample %0d written into an FFT window", named_sample_q);

  cover_update :
  cover property (@(posedge clk) disable iff (!rst_n) sync_fe_update && in_window_q);

  // TRACKING STROBES
  sync_lock_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) sync_lock |-> sync_tracking)
  else $error("sync: lock outside tracking");

  sync_lock_after_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) sync_tracking && !sync_lock |-> $rose(sync_tracking))
  else $error("sync: tracking without lock past its first cycle");

  sync_stop_with_lost :
  assert property (@(posedge clk) disable iff (!rst_n) sync_stop == sync_lock_lost)
  else $error("sync: stop and lock-lost differ");

  sync_stop_ends_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) sync_stop |-> !sync_tracking && $past(
      sync_tracking
  ))
  else $error("sync: stop without an end of tracking");

  sync_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sync_stop |=> !sync_stop)
  else $error("sync: stop longer than one cycle");

  sync_adopt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sync_adopt |=> !sync_adopt)
  else $error("sync: adopt longer than one cycle");

  sync_state_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sw_rst |=> sync_state == ST_IDLE)
  else $error("sync: state not IDLE after a software reset");

  sync_state_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) sync_tracking && $past(
      sync_tracking
  ) |-> sync_state == ST_OFFSET || sync_state == ST_TRACK)
  else $error("sync: tracking without state OFFSET or TRACK");

  // DESCRIPTOR FIELDS
  sync_desc_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_fill_done |-> sync_fill_desc[13] == (sync_fill_desc[11:0] == 12'd0))
  else $error("sync: FIRST flag disagrees with the symbol index");

  sync_desc_exponent_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fill_done |-> sync_fill_desc[24:20] == 5'd0)
  else $error("sync: exponent field not zero");

  // HOLD AND BANKS
  sync_hold_not_discard :
  assert property (@(posedge clk) disable iff (!rst_n) sync_fill_done |-> !(sync_fill_desc[27] && sync_fill_desc[25]))
  else $error("sync: descriptor both held and discarded");

  sync_tag_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_tag |-> sync_fill_done && !sync_fill_desc[27] && (!sync_fill_desc[25] || sync_fill_desc[29]))
  else $error("sync: tag without a descriptor to read out");

  sync_adopt_free :
  assert property (@(posedge clk) disable iff (!rst_n) sync_adopt |-> !csr_bank_busy[sync_adopt_bank])
  else $error("sync: adoption into a bank in use");

  sync_open_or_discard :
  assert property (@(posedge clk) disable iff (!rst_n) (sync_open & sync_discard) == 2'b00)
  else $error("sync: a frame record both open and discarded");

  sync_open_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n) !sync_tracking && !$past(sync_tracking) |-> sync_open == 2'b00)
  else $error("sync: frame record open outside tracking");

  cover_held_descriptor :
  cover property (@(posedge clk) disable iff (!rst_n) sync_fill_done && sync_fill_desc[27]);

  cover_two_open :
  cover property (@(posedge clk) disable iff (!rst_n) sync_open == 2'b11);

  cover_fill_done :
  cover property (@(posedge clk) disable iff (!rst_n) sync_fill_done);

  cover_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) sync_lock_lost);

endmodule

bind dln_sync dln_sync_sva u_sync_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .sw_rst         (sw_rst),
    .sync_fill_valid(sync_fill_valid),
    .sync_fill_addr (sync_fill_addr),
    .sync_fill_done (sync_fill_done),
    .sync_fill_desc (sync_fill_desc),
    .sync_tracking  (sync_tracking),
    .sync_fe_update (sync_fe_update),
    .sync_fe_sample (sync_fe_sample),
    .smp_index_q    (smp_index_q),
    .sync_rate_valid(sync_rate_valid),
    .sync_adopt     (sync_adopt),
    .sync_adopt_bank(sync_adopt_bank),
    .csr_bank_busy  (csr_bank_busy),
    .sync_open      (sync_open),
    .sync_discard   (sync_discard),
    .sync_tag       (sync_tag),
    .sync_state     (sync_state),
    .sync_lock      (sync_lock),
    .sync_lock_lost (sync_lock_lost),
    .sync_stop      (sync_stop),
    .geo_n_q        (geo_n_q)
);
