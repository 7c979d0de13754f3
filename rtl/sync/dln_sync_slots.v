// Table of the symbols in flight, with a cancel bit per slot for take-backs
module dln_sync_slots #(
    parameter integer SLOTS  = 7,
    parameter integer SLOT_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire reserve,  // last sample of a window written
    input wire cut,  // the fill ends without its descriptor
    input wire alloc,  // descriptor leaves, the fill is complete
    input wire [SLOTS-1:0] release_mask,
    input wire [SLOTS-1:0] cancel_mask,

    output wire [SLOT_W-1:0] next_free,  // taken by the next reserve
    output wire [SLOT_W-1:0] next_slot,
    output wire              full,
    output wire [ SLOTS-1:0] used,
    output wire [ SLOTS-1:0] cancel
);

  reg  [ SLOTS-1:0] sl_used_q;
  reg  [ SLOTS-1:0] sl_cancel_q;

  // PENDING WINDOW
  // The slot is chosen at the window's last sample and taken two cycles later
  // with the descriptor. A take-back that meets the window in between is kept
  // for it, and the choice is dropped if the fill is cut meanwhile.
  reg               sl_pend_q;
  reg  [SLOT_W-1:0] sl_pend_slot_q;
  reg               sl_pend_cancel_q;

  // lowest free slot
  reg  [SLOT_W-1:0] free_slot;
  reg               free_any;
  integer i;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    free_any  = 1'b0;
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (!sl_used_q[i]) begin
        free_slot = i[SLOT_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  wire [SLOTS-1:0] pend_mask = {{(SLOTS - 1) {1'b0}}, sl_pend_q} << sl_pend_slot_q;
  wire [SLOTS-1:0] alloc_mask = alloc ? pend_mask : {SLOTS{1'b0}};
  wire             pend_hit = |(pend_mask & cancel_mask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_used_q        <= {SLOTS{1'b0}};
      sl_cancel_q      <= {SLOTS{1'b0}};
      sl_pend_q        <= 1'b0;
      sl_pend_slot_q   <= {SLOT_W{1'b0}};
      sl_pend_cancel_q <= 1'b0;
    end else if (clear) begin
      sl_used_q        <= {SLOTS{1'b0}};
      sl_cancel_q      <= {SLOTS{1'b0}};
      sl_pend_q        <= 1'b0;
      sl_pend_cancel_q <= 1'b0;
    end else begin
      sl_used_q   <= (sl_used_q & ~release_mask) | alloc_mask;
      sl_cancel_q <= ((sl_cancel_q | (cancel_mask & sl_used_q)) & ~release_mask) |
          ((sl_pend_cancel_q | pend_hit) ? alloc_mask : {SLOTS{1'b0}});

      if (alloc || cut) begin
        sl_pend_q        <= 1'b0;
        sl_pend_cancel_q <= 1'b0;
      end else if (reserve) begin
        sl_pend_q        <= free_any;
        sl_pend_slot_q   <= free_slot;
        sl_pend_cancel_q <= 1'b0;
      end else if (pend_hit) begin
        sl_pend_cancel_q <= 1'b1;
      end
    end
  end

  assign next_free = free_slot;
  assign next_slot = sl_pend_slot_q;
  assign full      = reserve & ~free_any;
  assign used      = sl_used_q;
  assign cancel    = sl_cancel_q;

endmodule
