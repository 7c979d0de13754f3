// Bound checker of the table of symbols in flight: one release per allocation, no overflow
module dln_slots_sva #(
    parameter int SLOTS  = 7,
    parameter int SLOT_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              sw_rst,
    input logic              sync_fill_done,
    input logic [      47:0] sync_fill_desc,
    input logic              fl_end,
    input logic              sl_full,
    input logic [ SLOTS-1:0] sl_used,
    input logic [ SLOTS-1:0] sl_cancel,
    input logic [ SLOTS-1:0] fft_slot_free,
    input logic [ SLOTS-1:0] pmap_slot_free,
    input logic [ SLOTS-1:0] chest_slot_free,
    input logic [ SLOTS-1:0] fdi_slot_free
);

  localparam int SLOT_LSB = 30;

  // MODEL OF THE ALLOCATIONS
  logic [SLOTS-1:0] model_used_q;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOTS-1:0] alloc_hot;
  logic [SLOTS-1:0] freed;
  int unsigned alloc_count_q;
  int unsigned release_count_q;
  int unsigned peak_q;

  assign alloc_slot = sync_fill_desc[SLOT_LSB+:SLOT_W];
  assign alloc_hot = sync_fill_done ? (SLOTS'(1) << alloc_slot) : '0;
  assign freed = fft_slot_free | pmap_slot_free | chest_slot_free | fdi_slot_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_used_q    <= '0;
      alloc_count_q   <= 0;
      release_count_q <= 0;
      peak_q          <= 0;
    end else if (sw_rst) begin
      model_used_q <= '0;
    end else begin
      model_used_q    <= (model_used_q & ~freed) | alloc_hot;
      alloc_count_q   <= alloc_count_q + (sync_fill_done ? 1 : 0);
      release_count_q <= release_count_q + $countones(freed);
      if ($countones((model_used_q & ~freed) | alloc_hot) > peak_q) begin
        peak_q <= $countones((model_used_q & ~freed) | alloc_hot);
      end
    end
  end

  // ONE RELEASE PER ALLOCATION
  slots_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst)
      sync_fill_done |-> (alloc_slot < SLOTS) && !model_used_q[alloc_slot])
  else $error("slots: slot %0d allocated while in use", alloc_slot);

  slots_release_fft :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst)
      (fft_slot_free & ~model_used_q) == '0)
  else $error("slots: fft released free slots %b", fft_slot_free & ~model_used_q);

  slots_release_pmap :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst)
      (pmap_slot_free & ~model_used_q) == '0)
  else $error("slots: pmap released free slots %b", pmap_slot_free & ~model_used_q);

  slots_release_chest :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst)
      (chest_slot_free & ~model_used_q) == '0)
  else $error("slots: chest released free slots %b", chest_slot_free & ~model_used_q);

  slots_release_fdi :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst)
      (fdi_slot_free & ~model_used_q) == '0)
  else $error("slots: fdi released free slots %b", fdi_slot_free & ~model_used_q);

  slots_release_single :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst)
      ((fft_slot_free & pmap_slot_free) | (fft_slot_free & chest_slot_free) |
       (fft_slot_free & fdi_slot_free) | (pmap_slot_free & chest_slot_free) |
       (pmap_slot_free & fdi_slot_free) | (chest_slot_free & fdi_slot_free)) == '0)
  else $error("slots: one slot released by two units in a cycle");

  slots_release_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) (freed & alloc_hot) == '0)
  else $error("slots: slot released in the cycle of its allocation");

  // TABLE
  slots_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) fl_end |-> !sl_full)
  else $error("slots: table full at a window's last sample");

  slots_table_model :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) sl_used == model_used_q)
  else $error("slots: table %b, allocations %b", sl_used, model_used_q);

  slots_cancel_used :
  assert property (@(posedge clk) disable iff (!rst_n || sw_rst) (sl_cancel & ~sl_used) == '0)
  else $error("slots: cancel bit on a free slot %b", sl_cancel & ~sl_used);

  cover_slots_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) sl_cancel != '0);

  cover_slots_four :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(sl_used) >= 4);

  // occupancy, for the depth's margin, printed on request only, since the
  // result line must come last
  final begin
    if ($test$plusargs("SLOT_REPORT"))
      $display("slots: %0d allocations, %0d releases, %0d in use at the end, at most %0d at once",
             alloc_count_q, release_count_q, $countones(model_used_q), peak_q);
  end

endmodule

bind dln_sync dln_slots_sva #(
    .SLOTS (DLN_SLOTS),
    .SLOT_W(DLN_DESC_SLOT_W)
) u_slots_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .sw_rst         (sw_rst),
    .sync_fill_done (sync_fill_done),
    .sync_fill_desc (sync_fill_desc),
    .fl_end         (fl_end),
    .sl_full        (sl_full),
    .sl_used        (sl_used),
    .sl_cancel      (sl_cancel),
    .fft_slot_free  (fft_slot_free),
    .pmap_slot_free (pmap_slot_free),
    .chest_slot_free(chest_slot_free),
    .fdi_slot_free  (fdi_slot_free)
);
