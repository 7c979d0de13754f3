// Nearer of two signed index distances, saturated, with its magnitude
module dln_sync_nearest #(
    parameter integer DIST_W = 18
) (
    input  wire [      31:0] diff_a,
    input  wire [      31:0] diff_b,
    output wire [DIST_W-1:0] distance,
    output wire [DIST_W-2:0] mag
);

  localparam [DIST_W-2:0] DIST_MAX = {(DIST_W - 1) {1'b1}};
  localparam [DIST_W-1:0] DIST_MIN = {1'b1, {(DIST_W - 1) {1'b0}}};

  wire [31:0] abs_a = diff_a[31] ? (~diff_a + 32'd1) : diff_a;
  wire [31:0] abs_b = diff_b[31] ? (~diff_b + 32'd1) : diff_b;
  wire pick_b = abs_b < abs_a;
  wire pick_neg = pick_b ? diff_b[31] : diff_a[31];
  wire [DIST_W-1:0] pick_low = pick_b ? diff_b[DIST_W-1:0] : diff_a[DIST_W-1:0];
  wire [31:0] pick_abs = pick_b ? abs_b : abs_a;
  wire pick_sat = |pick_abs[31:DIST_W-1];

  assign mag = pick_sat ? DIST_MAX : pick_abs[DIST_W-2:0];
  assign distance = pick_sat ? (pick_neg ? DIST_MIN : {1'b0, DIST_MAX}) : pick_low;

endmodule
