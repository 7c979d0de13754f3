// Channel estimator: pilot estimates, Dx-grid hold or time filter, and the equalizer feed
module dln_chest #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sw_rst,
    input  wire [32*18-1:0] cfg_sym0,
    input  wire [32*18-1:0] cfg_sym1,
    input  wire             pm_valid,
    output wire             pm_ready,
    input  wire [     23:0] pm_cell,
    input  wire [      2:0] pm_type,
    input  wire             pm_ref,
    input  wire [      1:0] pm_boost,
    input  wire [     14:0] pm_carrier,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             pm_first,        // symbols are framed by pm_last
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire             pm_last,
    input  wire             pm_abort,
    input  wire [     32:0] pm_desc,
    output wire             ch_valid,
    input  wire             ch_ready,
    output wire [     11:0] ch_i,
    output wire [     11:0] ch_q,
    output wire [      7:0] ch_csi,
    output wire             ch_first,
    output wire             ch_last,
    output wire             ch_abort,
    output wire             ch_empty,
    output wire [     32:0] ch_desc,
    output reg              ch_tap_valid,
    output reg  [     14:0] ch_tap_carrier,
    output reg  [     23:0] ch_tap_est,
    output reg              ch_tap_first,
    output reg              ch_tap_last,
    output reg  [     31:0] ch_tap_desc,
    output reg              ch_tap_loop,
    output reg              chest_cfg_err,
    output reg  [      6:0] chest_slot_free
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer GRID_AW = $clog2(DLN_GRID_MAX);
  localparam integer H_W = 16;  // estimate, two fraction bits
  localparam [20:0] GRID_MAX_WIDE = DLN_GRID_MAX[20:0];

  // front states
  localparam [2:0] FR_IDLE = 3'd0;
  localparam [2:0] FR_DIV_SPOFF = 3'd1;  // Ksp / Dx
  localparam [2:0] FR_DIV_PHASE = 3'd2;  // (Ksp / Dx) mod Dy
  localparam [2:0] FR_RUN = 3'd3;
  localparam [2:0] FR_SKIP = 3'd4;  // refused symbol

  // NETS BETWEEN SECTIONS
  wire fr_start;
  wire f2_push;
  wire sym_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire div_busy;  // the done pulse paces the setup
  wire sym_valid;  // the front never starts more symbols than the queue holds
  wire [2:0] sym_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // PHASE
  // Each carrier owns a two-cycle slot, so every multiplier serves two
  // products per carrier and the grid store reads in the even cycle and
  // writes in the odd one.
  reg chest_phase_q;

  // FRONT SYMBOL STATE
  reg [2:0] fr_state_q;
  reg [DLN_DESC_STREAM_W-1:0] fr_desc_q;
  reg [5:0] fr_dx_q;
  reg [4:0] fr_dy_q;
  reg [63:0] fr_boost_q;
  reg fr_p2_q;
  reg [4:0] fr_exp_q;
  reg [5:0] fr_kx_q;  // (k + Ksp) mod Dx
  reg [4:0] fr_phase_q;  // ((k + Ksp) / Dx) mod Dy
  reg [GRID_AW-1:0] fr_grid_q;
  reg [14:0] fr_carrier_q;
  reg fr_tap_first_q;
  reg [4:0] fr_exp_table_q[0:31];
  reg [31:0] fr_phase_ok_q;  // pilot phases whose grid entries are whole
  reg fr_sp_seen_q;
  reg [4:0] fr_sp_phase_q;
  reg fr_sp_ok_q;  // the symbol's own phase was usable at its start
  reg fr_cubic_q;
  reg fr_filter_q;
  reg [2:0] fr_shift_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DLN_SYM_W-1:0] pm_cfg = pm_desc[DLN_DESC_BANK] ? cfg_sym1 : cfg_sym0;  // a few fields
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] pm_dx = pm_cfg[32*DLN_S_PILOT+:6];
  wire [4:0] pm_dy = pm_cfg[32*DLN_S_PILOT+8+:5];
  wire [14:0] pm_carriers = pm_cfg[32*DLN_S_CARRIERS+16+:15];
  wire [20:0] pm_grid_span = GRID_MAX_WIDE * {15'd0, pm_dx};
  wire pm_cfg_bad = (pm_dx == 6'd0) || (pm_dy == 5'd0) || ({6'd0, pm_carriers} >= pm_grid_span);

  // DIVIDER
  wire div_start;
  wire [14:0] div_num;
  wire [5:0] div_den;
  wire div_done;
  wire [14:0] div_quot;
  wire [5:0] div_rem;

  assign div_start = (fr_start && !pm_cfg_bad) || ((fr_state_q == FR_DIV_SPOFF) && div_done);
  assign div_num   = (fr_state_q == FR_IDLE) ? pm_cfg[32*DLN_S_SPOFF+:15] : div_quot;
  assign div_den   = (fr_state_q == FR_IDLE) ? pm_dx : {1'b0, fr_dy_q};

  dln_chest_div #(
      .NUM_W(15),
      .DEN_W(6)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .clr        (sw_rst),
      .start      (div_start),
      .numerator  (div_num),
      .denominator(div_den),
      .busy       (div_busy),
      .done       (div_done),
      .quotient   (div_quot),
      .remainder  (div_rem)
  );

  // F1 CARRIER
  reg f1_valid_q;
  reg [23:0] f1_cell_q;
  reg [2:0] f1_type_q;
  reg f1_ref_q;
  reg [1:0] f1_boost_q;
  reg [14:0] f1_carrier_q;
  reg f1_last_q;
  reg f1_abort_q;
  reg f1_grid_q;
  reg [4:0] f1_phase_q;
  reg [GRID_AW-1:0] f1_index_q;
  reg signed [28:0] f1_ls_i_p;

  // F2 ANCHOR
  reg f2_valid_q;
  reg [23:0] f2_cell_q;
  reg [2:0] f2_type_q;
  reg f2_ref_q;
  reg [14:0] f2_carrier_q;
  reg f2_last_q;
  reg f2_abort_q;
  reg f2_grid_q;
  reg [4:0] f2_phase_q;
  reg [GRID_AW-1:0] f2_index_q;
  reg signed [28:0] f2_ls_i_q;
  reg signed [28:0] f2_ls_q_q;
  reg [31:0] f2_stored_q;
  reg signed [5:0] f2_exp_diff_q;
  reg f2_phase_ok_q;

  wire queue_valid;
  wire grid_write_pending;
  // A new symbol starts once the previous one has written the grid, so that
  // no read of the grid overtakes a write of the symbol before.
  wire fr_drained = !f1_valid_q && !f2_valid_q && !queue_valid && !grid_write_pending;
  assign fr_start = (fr_state_q == FR_IDLE) && pm_valid && fr_drained && sym_in_ready && !sw_rst;
  wire queue_in_ready;
  wire anchor_in_ready;
  wire        f1_pilot = (f1_type_q == DLN_CT_SP) || (f1_type_q == DLN_CT_CP) ||
      (f1_type_q == DLN_CT_EDGE) || (f1_type_q == DLN_CT_P2);
  wire        f2_pilot = (f2_type_q == DLN_CT_SP) || (f2_type_q == DLN_CT_CP) ||
      (f2_type_q == DLN_CT_EDGE) || (f2_type_q == DLN_CT_P2);
  // A symbol cut short leaves its pilot phase half rewritten, so that phase
  // is not used again until a whole symbol or a P2 symbol rewrites it.
  wire f2_held = !fr_p2_q && f2_grid_q && !f2_pilot && !f2_abort_q && f2_phase_ok_q;
  wire f2_sp = !fr_p2_q && f2_grid_q && (f2_type_q == DLN_CT_SP) && !f2_abort_q;
  wire f2_sp_first = f2_push && f2_sp && !fr_sp_seen_q;
  wire f2_sp_close = f2_push && f2_last_q && !f2_abort_q && fr_sp_seen_q;
  // After a P2 symbol that never arrived or was taken back, the grid may still
  // hold an earlier frame's estimates, so no phase is used until rewritten.
  wire grid_stale = (fr_start && pm_desc[DLN_DESC_REINIT]) || (f2_push && f2_abort_q && fr_p2_q);
  // Cubic segments need evenly spaced anchors, so continual pilots off the
  // grid (and all of them in P2 symbols) are no anchors in cubic mode.
  wire f2_cp_skip = fr_cubic_q && (f2_type_q == DLN_CT_CP) && (fr_p2_q || !f2_grid_q);
  // a last carrier that is no pilot still closes the interpolation
  wire f2_anchor = (f2_pilot && !f2_cp_skip) || f2_held || f2_abort_q || f2_last_q;
  assign f2_push = chest_phase_q && f2_valid_q && queue_in_ready && (!f2_anchor || anchor_in_ready);
  wire f1_move = chest_phase_q && f1_valid_q && (!f2_valid_q || f2_push);
  wire pm_take = chest_phase_q && (fr_state_q == FR_RUN) && (!f1_valid_q || f1_move) && !sw_rst;
  wire pm_skip = (fr_state_q == FR_SKIP) && !sw_rst;
  wire pm_beat = pm_take && pm_valid;

  assign pm_ready = pm_take || pm_skip;

  // LEAST-SQUARES PRODUCT
  // cell times 1/A, real part in the even cycle and imaginary in the odd one
  reg [15:0] f1_inv_boost;
  always @(*) begin
    case (f1_boost_q)
      2'd0: f1_inv_boost = fr_boost_q[15:0];
      2'd1: f1_inv_boost = fr_boost_q[31:16];
      2'd2: f1_inv_boost = fr_boost_q[47:32];
      default: f1_inv_boost = fr_boost_q[63:48];
    endcase
  end

  wire signed [11:0] ls_operand = chest_phase_q ? f1_cell_q[23:12] : f1_cell_q[11:0];
  wire signed [28:0] ls_product = ls_operand * $signed({1'b0, f1_inv_boost});

  // GRID STORE
  wire [31:0] grid_rdata;
  wire grid_rd = !chest_phase_q && f1_valid_q && !fr_p2_q && f1_grid_q && !f1_abort_q &&
      (!f1_pilot || (f1_type_q == DLN_CT_SP));
  wire grid_wr;
  wire [GRID_AW-1:0] grid_wr_index;
  wire [31:0] grid_wdata;

  dln_ram_sp #(
      .WIDTH(32),
      .DEPTH(DLN_GRID_MAX)
  ) u_grid (
      .clk  (clk),
      .en   (grid_rd || grid_wr),
      .we   (grid_wr),
      .addr (grid_wr ? grid_wr_index : f1_index_q),
      .wmask({32{1'b1}}),
      .wdata(grid_wdata),
      .rdata(grid_rdata)
  );

  // F2 ESTIMATE
  // The time filter starts from the stored estimate when the symbol's own
  // phase was usable at its start.
  wire f2_sp_usable = fr_sp_seen_q ? fr_sp_ok_q : f2_phase_ok_q;
  wire f2_filter = fr_filter_q && !fr_p2_q && (f2_type_q == DLN_CT_SP) && f2_sp_usable;
  wire signed [H_W-1:0] ls_h_i;
  wire signed [H_W-1:0] ls_h_q;
  wire signed [H_W-1:0] held_h_i;
  wire signed [H_W-1:0] held_h_q;
  wire signed [H_W-1:0] pilot_h_i;
  wire signed [H_W-1:0] pilot_h_q;

  dln_chest_pilot u_pilot (
      .ls_i     (f2_ls_i_q),
      .ls_q     (f2_ls_q_q),
      .ref_bit  (f2_ref_q),
      .stored   (f2_stored_q),
      .exp_diff (f2_exp_diff_q),
      .filter   (f2_filter),
      .shift    (fr_shift_q),
      .ls_h_i   (ls_h_i),
      .ls_h_q   (ls_h_q),
      .held_h_i (held_h_i),
      .held_h_q (held_h_q),
      .pilot_h_i(pilot_h_i),
      .pilot_h_q(pilot_h_q)
  );

  wire signed [H_W-1:0] f2_h_i = f2_pilot ? pilot_h_i : (f2_held ? held_h_i : {H_W{1'b0}});
  wire signed [H_W-1:0] f2_h_q = f2_pilot ? pilot_h_q : (f2_held ? held_h_q : {H_W{1'b0}});

  // estimate as a 12-bit mantissa, for the taps
  function automatic [11:0] mantissa12;
    input signed [H_W-1:0] value;
    reg signed [H_W:0] rounded;
    begin
      rounded = ($signed({value[H_W-1], value}) + 17'sd2) >>> 2;
      if (rounded > 17'sd2047) mantissa12 = 12'h7FF;
      else if (rounded < -17'sd2047) mantissa12 = 12'h801;
      else mantissa12 = rounded[11:0];
    end
  endfunction

  // SYMBOL DESCRIPTORS FOR THE EQUALIZER
  wire                         sym_pop;
  wire [DLN_DESC_STREAM_W-1:0] sym_head;

  dln_fifo #(
      .WIDTH(DLN_DESC_STREAM_W),
      .DEPTH(4)
  ) u_symbols (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (sw_rst),
      .in_valid  (fr_start && !pm_cfg_bad),
      .in_ready  (sym_in_ready),
      .in_data   (pm_desc),
      .out_valid (sym_valid),
      .out_ready (sym_pop),
      .out_data  (sym_head),
      .next_valid(),
      .next_data (),
      .count     (sym_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DLN_SYM_W-1:0] sym_cfg = sym_head[DLN_DESC_BANK] ? cfg_sym1 : cfg_sym0;  // CSI shift only
  /* verilator lint_on UNUSEDSIGNAL */

  // INTERPOLATOR
  wire                 eq_adv;
  wire                 item_valid;
  wire [         23:0] item_cell;
  wire [         15:0] item_h_i;
  wire [         15:0] item_h_q;
  wire                 item_data;
  wire                 item_first;
  wire                 item_end;
  wire                 item_abort;

  dln_chest_interp #(
      .GRID_AW(GRID_AW)
  ) u_interp (
      .clk          (clk),
      .rst_n        (rst_n),
      .sw_rst       (sw_rst),
      .phase        (chest_phase_q),
      .push         (f2_push),
      .push_anchor  (f2_anchor),
      .push_cell    (f2_cell_q),
      .push_data    ((f2_type_q == DLN_CT_DATA) && !f2_abort_q),
      .push_write   (!f2_abort_q && f2_grid_q && (fr_p2_q || (f2_type_q == DLN_CT_SP))),
      .push_last    (f2_last_q),
      .push_abort   (f2_abort_q),
      .push_cubic   (fr_cubic_q),
      .push_index   (f2_index_q),
      .push_carrier (f2_carrier_q),
      .push_h_i     (f2_h_i),
      .push_h_q     (f2_h_q),
      .queue_ready  (queue_in_ready),
      .anchor_ready (anchor_in_ready),
      .queue_busy   (queue_valid),
      .grid_wr      (grid_wr),
      .grid_wr_index(grid_wr_index),
      .grid_wdata   (grid_wdata),
      .write_pending(grid_write_pending),
      .adv          (eq_adv),
      .item_valid   (item_valid),
      .item_cell    (item_cell),
      .item_h_i     (item_h_i),
      .item_h_q     (item_h_q),
      .item_data    (item_data),
      .item_first   (item_first),
      .item_end     (item_end),
      .item_abort   (item_abort)
  );

  // EQUALIZER
  dln_chest_eq u_eq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sw_rst       (sw_rst),
      .phase        (chest_phase_q),
      .item_valid   (item_valid),
      .item_cell    (item_cell),
      .item_h_i     (item_h_i),
      .item_h_q     (item_h_q),
      .item_data    (item_data),
      .item_first   (item_first),
      .item_end     (item_end),
      .item_abort   (item_abort),
      .adv          (eq_adv),
      .sym_desc     (sym_head),
      .sym_csi_shift(sym_cfg[32*DLN_S_CHEST+8+:6]),
      .sym_pop      (sym_pop),
      .ch_valid     (ch_valid),
      .ch_ready     (ch_ready),
      .ch_i         (ch_i),
      .ch_q         (ch_q),
      .ch_csi       (ch_csi),
      .ch_first     (ch_first),
      .ch_last      (ch_last),
      .ch_abort     (ch_abort),
      .ch_empty     (ch_empty),
      .ch_desc      (ch_desc)
  );

  // SLOT RELEASE
  // A refused symbol never reaches fdi, so its slot ends with its last beat.
  wire [DLN_SLOTS-1:0] skip_slot_hot = {{(DLN_SLOTS - 1) {1'b0}}, 1'b1} <<
      fr_desc_q[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W];
  wire skip_end = pm_skip && pm_valid && pm_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_slot_free <= {DLN_SLOTS{1'b0}};
    end else begin
      chest_slot_free <= skip_end ? skip_slot_hot : {DLN_SLOTS{1'b0}};
    end
  end

  // FRONT CONTROL
  integer entry_e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_phase_q  <= 1'b0;
      fr_state_q     <= FR_IDLE;
      f1_valid_q     <= 1'b0;
      f2_valid_q     <= 1'b0;
      fr_tap_first_q <= 1'b0;
      ch_tap_valid   <= 1'b0;
      chest_cfg_err  <= 1'b0;
      fr_phase_ok_q  <= 32'd0;
      fr_sp_seen_q   <= 1'b0;
      fr_sp_phase_q  <= 5'd0;
      fr_sp_ok_q     <= 1'b0;
      fr_kx_q        <= 6'd0;
      fr_phase_q     <= 5'd0;
      fr_grid_q      <= {GRID_AW{1'b0}};
      fr_carrier_q   <= 15'd0;
    end else if (sw_rst) begin
      chest_phase_q  <= 1'b0;
      fr_state_q     <= FR_IDLE;
      f1_valid_q     <= 1'b0;
      f2_valid_q     <= 1'b0;
      fr_tap_first_q <= 1'b0;
      ch_tap_valid   <= 1'b0;
      chest_cfg_err  <= 1'b0;
      fr_phase_ok_q  <= 32'd0;
      fr_sp_seen_q   <= 1'b0;
      fr_sp_ok_q     <= 1'b0;
    end else begin
      chest_phase_q <= !chest_phase_q;
      chest_cfg_err <= 1'b0;
      ch_tap_valid  <= f2_push && f2_pilot && !f2_abort_q;

      case (fr_state_q)
        FR_IDLE: begin
          if (fr_start) begin
            if (pm_cfg_bad) begin
              chest_cfg_err <= 1'b1;
              fr_state_q    <= FR_SKIP;
            end else begin
              fr_state_q <= FR_DIV_SPOFF;
            end
          end
        end
        FR_DIV_SPOFF: begin
          if (div_done) begin
            fr_kx_q    <= div_rem;
            fr_state_q <= FR_DIV_PHASE;
          end
        end
        FR_DIV_PHASE: begin
          if (div_done) begin
            fr_phase_q <= div_rem[4:0];
            fr_state_q <= FR_RUN;
          end
        end
        FR_RUN: begin
          if (pm_beat && pm_last) begin
            fr_state_q <= FR_IDLE;
          end
        end
        FR_SKIP: begin
          if (pm_valid && pm_last) begin
            fr_state_q <= FR_IDLE;
          end
        end
        default: begin
          fr_state_q <= FR_IDLE;
        end
      endcase

      // GRID POSITION COUNTERS
      if (fr_start) begin
        fr_grid_q      <= {GRID_AW{1'b0}};
        fr_carrier_q   <= 15'd0;
        fr_tap_first_q <= 1'b1;
      end else if (pm_beat && !pm_abort) begin
        fr_carrier_q <= fr_carrier_q + 1'b1;
        if (fr_kx_q == 6'd0) begin
          fr_grid_q <= fr_grid_q + 1'b1;
        end
        if (fr_kx_q == fr_dx_q - 1'b1) begin
          fr_kx_q    <= 6'd0;
          fr_phase_q <= (fr_phase_q == fr_dy_q - 1'b1) ? 5'd0 : fr_phase_q + 1'b1;
        end else begin
          fr_kx_q <= fr_kx_q + 1'b1;
        end
      end
      if (f2_push && f2_pilot && !f2_abort_q) begin
        fr_tap_first_q <= 1'b0;
      end

      // PILOT PHASES
      if (fr_start) begin
        fr_sp_seen_q <= 1'b0;
      end else if (f2_sp_first) begin
        fr_sp_seen_q  <= 1'b1;
        fr_sp_phase_q <= f2_phase_q;
        fr_sp_ok_q    <= f2_phase_ok_q;
      end
      if (fr_state_q == FR_DIV_PHASE && div_done && fr_p2_q) begin
        fr_phase_ok_q <= 32'hFFFF_FFFF;
      end else if (grid_stale) begin
        fr_phase_ok_q <= 32'd0;
      end else if (f2_sp_first) begin
        fr_phase_ok_q[f2_phase_q] <= 1'b0;
      end else if (f2_sp_close) begin
        fr_phase_ok_q[fr_sp_phase_q] <= 1'b1;
      end

      // PIPELINE VALIDS
      if (pm_beat) begin
        f1_valid_q <= 1'b1;
      end else if (f1_move) begin
        f1_valid_q <= 1'b0;
      end
      if (f1_move) begin
        f2_valid_q <= 1'b1;
      end else if (f2_push) begin
        f2_valid_q <= 1'b0;
      end

    end
  end

  // SYMBOL SETTINGS AND DATA PATH
  always @(posedge clk) begin
    if (fr_start) begin
      fr_desc_q  <= pm_desc;
      fr_dx_q    <= pm_dx;
      fr_dy_q    <= pm_dy;
      fr_boost_q <= {pm_cfg[32*DLN_S_BOOST23+:32], pm_cfg[32*DLN_S_BOOST01+:32]};
      fr_p2_q    <= pm_desc[DLN_DESC_P2];
      fr_exp_q   <= pm_desc[DLN_DESC_EXP_LSB+:5];
      fr_cubic_q <= pm_cfg[32*DLN_S_CHEST];
      fr_filter_q <= (pm_cfg[32*DLN_S_CHEST+1+:2] == 2'd1);
      fr_shift_q <= pm_cfg[32*DLN_S_CHEST+4+:3];
    end

    // exponent of the symbol that last wrote each pilot phase of the grid
    if (fr_state_q == FR_DIV_PHASE && div_done && fr_p2_q) begin
      for (entry_e = 0; entry_e < 32; entry_e = entry_e + 1) begin
        fr_exp_table_q[entry_e] <= fr_exp_q;
      end
    end
    if (f2_sp_close) begin
      fr_exp_table_q[fr_sp_phase_q] <= fr_exp_q;
    end

    if (pm_beat) begin
      f1_cell_q    <= pm_cell;
      f1_type_q    <= pm_type;
      f1_ref_q     <= pm_ref;
      f1_boost_q   <= pm_boost;
      f1_carrier_q <= pm_abort ? fr_carrier_q : pm_carrier;
      f1_last_q    <= pm_last;
      f1_abort_q   <= pm_abort;
      f1_grid_q    <= (fr_kx_q == 6'd0);
      f1_phase_q   <= fr_phase_q;
      f1_index_q   <= fr_grid_q;
    end
    if (!chest_phase_q) begin
      f1_ls_i_p <= ls_product;
    end
    if (f1_move) begin
      f2_cell_q     <= f1_cell_q;
      f2_type_q     <= f1_type_q;
      f2_ref_q      <= f1_ref_q;
      f2_carrier_q  <= f1_carrier_q;
      f2_last_q     <= f1_last_q;
      f2_abort_q    <= f1_abort_q;
      f2_grid_q     <= f1_grid_q;
      f2_phase_q    <= f1_phase_q;
      f2_index_q    <= f1_index_q;
      f2_ls_i_q     <= f1_ls_i_p;
      f2_ls_q_q     <= ls_product;
      f2_stored_q   <= grid_rdata;
      f2_exp_diff_q <= $signed({1'b0, fr_exp_table_q[f1_phase_q]}) - $signed({1'b0, fr_exp_q});
      f2_phase_ok_q <= fr_phase_ok_q[f1_phase_q];
    end

    // TAPS
    if (f2_push) begin
      ch_tap_carrier <= f2_carrier_q;
      ch_tap_est     <= {mantissa12(ls_h_q), mantissa12(ls_h_i)};
      ch_tap_first   <= fr_tap_first_q;
      ch_tap_last    <= f2_last_q;
      ch_tap_desc    <= fr_desc_q[31:0];
      ch_tap_loop    <= (f2_type_q == DLN_CT_CP) && !f2_grid_q;
    end

  end

endmodule
