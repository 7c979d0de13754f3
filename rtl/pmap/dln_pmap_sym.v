// Symbol sequencer of the pilot mapper: setup, carrier typing and readout
module dln_pmap_sym #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    input wire [32*18-1:0] cfg_sym0,
    input wire [32*18-1:0] cfg_sym1,

    // WORK BUFFER
    input  wire        fft_work_valid,
    input  wire [47:0] fft_work_desc,
    input  wire        fft_work_abort,
    input  wire        fft_drop,
    input  wire        fft_take,
    input  wire [ 6:0] slot_cancel,
    output wire        rd_en,
    output wire [14:0] rd_addr,
    input  wire [23:0] fft_rd_data,
    output wire        work_done,
    input  wire        hold,

    // FILL OF THE OTHER BUFFER
    input wire        sync_fill_valid,
    input wire [14:0] sync_fill_addr,

    // LISTS
    output reg         list_clr,
    output reg  [11:0] cp_length,
    output reg  [ 9:0] tr_length,
    input  wire        cp_head_valid,
    input  wire [14:0] cp_head_carrier,
    input  wire        cp_head_final,
    output wire        cp_head_pop,
    input  wire        tr_head_valid,
    input  wire [14:0] tr_head_carrier,
    input  wire        tr_head_final,
    output wire        tr_head_pop,

    // CARRIER STREAM
    output wire        pm_valid,
    input  wire        pm_ready,
    output wire [23:0] pm_cell,
    output wire [ 2:0] pm_type,
    output wire        pm_ref,
    output wire [ 1:0] pm_boost,
    output wire [14:0] pm_carrier,
    output wire        pm_first,
    output wire        pm_last,
    output wire        pm_abort,
    output reg  [32:0] pm_desc,
    output wire        late,
    output wire [11:0] late_sym,

    // EVENTS
    output reg        drop_sym,
    output reg        drop_end,
    output reg [15:0] drop_cells,
    output reg        drop_bank,
    output reg        drop_held,
    output reg        count_err,
    output reg        cfg_err,
    output reg        cfg_bank,
    output reg [ 5:0] cfg_cause,

    // SYMBOLS IN FLIGHT
    output wire       own,  // the work buffer's symbol is taken here
    output reg  [6:0] slot_free
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_SETUP = 4'd2;
  localparam [3:0] ST_CHECK = 4'd3;
  localparam [3:0] ST_PN = 4'd6;
  localparam [3:0] ST_ALIGN = 4'd7;
  localparam [3:0] ST_RUN = 4'd8;
  localparam [3:0] ST_DRAIN = 4'd9;
  localparam [3:0] ST_ABORT = 4'd10;
  localparam [3:0] ST_RELEASE = 4'd11;

  localparam integer OUT_DEPTH = 16;
  localparam integer OUT_COUNT_W = 5;
  localparam integer PIPE_LEN = DLN_RD_LAT + 1;
  localparam integer TURN_ITER = 12;
  localparam integer TURN_LAT = (TURN_ITER + 1) / 2 + 2;  // CORDIC stages, input and output
  localparam integer META_W = 23;

  // field positions
  localparam integer W_PILOT = 32 * DLN_S_PILOT;
  localparam integer W_CARRIERS = 32 * DLN_S_CARRIERS;
  localparam integer W_SPOFF = 32 * DLN_S_SPOFF;
  localparam integer W_CELLS = 32 * DLN_S_CELLS;
  localparam integer W_TABLES = 32 * DLN_S_TABLES;
  localparam integer W_PRBS = 32 * DLN_S_PRBS;
  localparam integer W_PN = 32 * DLN_S_PN;
  localparam integer W_LFSR = 32 * DLN_S_LFSR_LEN;


  reg [3:0] sym_state_q;
  reg done_q;

  // A release that meets the swap's abort is held back, because the swap
  // has already taken the buffer.
  assign work_done = done_q && !fft_work_abort;

  // SYMBOL PARAMETERS
  reg [DLN_DESC_W-1:0] sym_desc_q;
  reg sym_p2_q;
  reg [11:0] sym_index_q;
  reg [5:0] sym_dx_q;
  reg [4:0] sym_dy_q;
  reg [5:0] sym_dp2_q;
  reg sym_tr_en_q;
  reg [14:0] sym_k0_q;
  reg [14:0] sym_c_q;
  reg [14:0] sym_ksp_q;
  reg [14:0] sym_cells_q;
  reg [14:0] sym_cells_data_q;
  reg [14:0] sym_cells_p2_q;
  reg [11:0] sym_cp_len_q;
  reg [9:0] sym_tr_len_q;
  reg [15:0] sym_prbs_taps_q;
  reg [15:0] sym_prbs_init_q;
  reg [4:0] sym_prbs_len_q;
  reg [15:0] sym_pn_taps_q;
  reg [15:0] sym_pn_init_q;
  reg [4:0] sym_pn_len_q;

  // GRID ARITHMETIC
  wire setup_done;
  wire [6:0] grid_period_q;  // Dx * Dy, at most 64 when it is used
  wire [6:0] grid_ksp_mod_q;  // Ksp mod (Dx * Dy)
  wire [6:0] grid_target_q;  // Dx * (l mod Dy)
  wire check_cells;
  wire check_pilot;
  wire check_grid;
  wire check_table;

  // PN STATE
  reg [15:0] pn_state_q;
  reg [11:0] pn_index_q;
  reg pn_ok_q;
  reg [36:0] pn_config_q;  // taps, initial state and length in use
  wire pn_out_bit;
  wire [36:0] pn_config = {sym_pn_taps_q, sym_pn_init_q, sym_pn_len_q};
  wire [15:0] pn_next_state;

  // CARRIER STATE
  reg [14:0] car_k_q;
  reg [6:0] car_sp_phase_q;
  reg [5:0] car_p2_phase_q;
  reg [15:0] car_prbs_q;
  reg [14:0] car_data_count_q;
  reg car_pushed_q;
  wire prbs_out_bit;
  wire [15:0] prbs_next_state;

  // READOUT
  wire pipe_empty;
  wire pipe_push;
  wire pipe_push_data;
  wire out_in_ready;
  wire [OUT_COUNT_W-1:0] out_count;
  wire out_valid;
  reg abort_push;
  reg abort_pending_q;  // taken back before the first carrier
  wire abort_early = (sym_state_q == ST_LOAD) || (sym_state_q == ST_SETUP) || (sym_state_q == ST_CHECK) ||
                     (sym_state_q == ST_PN) || (sym_state_q == ST_ALIGN);
  reg buffer_gone_q;  // the symbol's buffer has left since it started
  reg sym_closed_q;  // every carrier pushed, or released without a stream
  reg [15:0] push_data_q;  // data carriers pushed

  // DROP ACCOUNTING
  // Every symbol that fft takes back is counted here, once, whether or not
  // it reached the sequencer. A symbol whose extra data cell is already on
  // the stream is left to fdi, which counts it as a mismatch.
  reg [DLN_DESC_W-1:0] drop_desc_q;  // descriptor before the swap

  // GRID RE-INITIALIZATION
  // A P2 symbol dropped before its readout started never reaches chest, so
  // the next symbol on the stream tells chest that its grid is stale.
  reg grid_stale_q;

  // UNREAD SYMBOLS
  // A discarded symbol is released without a readout, unless it is marked
  // warm, whose carriers go through for the loops and end at fdi. A warm
  // symbol reports no count mismatch, since no cell of it is output.
  wire sym_warm = sym_desc_q[DLN_DESC_DISCARD] && sym_desc_q[DLN_DESC_WARM];
  wire sym_unread = sym_desc_q[DLN_DESC_DISCARD] && !sym_warm;
  wire work_unread = fft_work_desc[DLN_DESC_DISCARD] && !fft_work_desc[DLN_DESC_WARM];

  // BANK SELECT
  wire load_bank = fft_work_desc[DLN_DESC_BANK];
  wire [DLN_SYM_W-1:0] load_cfg = load_bank ? cfg_sym1 : cfg_sym0;

  // generators
  dln_pmap_lfsr u_pn_step (
      .state     (pn_state_q),
      .taps      (sym_pn_taps_q),
      .length    (sym_pn_len_q),
      .out_bit   (pn_out_bit),
      .next_state(pn_next_state)
  );

  dln_pmap_lfsr u_prbs_step (
      .state     (car_prbs_q),
      .taps      (sym_prbs_taps_q),
      .length    (sym_prbs_len_q),
      .out_bit   (prbs_out_bit),
      .next_state(prbs_next_state)
  );

  // LFSR MASK
  function [15:0] lfsr_mask;
    input [4:0] length;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1) begin
        lfsr_mask[bit_index] = (bit_index < length);
      end
    end
  endfunction

  // SYMBOL SETUP
  dln_pmap_setup #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .sw_rst      (sw_rst),
      .start       (sym_state_q == ST_LOAD),
      .dx          (sym_dx_q),
      .dy          (sym_dy_q),
      .ksp         (sym_ksp_q),
      .index       (sym_index_q),
      .carriers    (sym_c_q),
      .cells_data  (sym_cells_data_q),
      .cells_p2    (sym_cells_p2_q),
      .cp_len      (sym_cp_len_q),
      .tr_len      (sym_tr_len_q),
      .done        (setup_done),
      .grid_period (grid_period_q),
      .grid_ksp_mod(grid_ksp_mod_q),
      .grid_target (grid_target_q),
      .check_cells (check_cells),
      .check_pilot (check_pilot),
      .check_grid  (check_grid),
      .check_table (check_table)
  );

  // A symbol with no carrier or no programmed cell can give fdi no beat to end on.
  wire check_empty = (sym_c_q == 15'd0) || (sym_cells_q == 15'd0);
  wire check_any = check_cells || check_empty || check_pilot || check_grid || check_table;

  // ISSUE DECISION
  // FIFO room for every carrier in flight, so the stream keeps one carrier
  // per cycle through the turn's latency
  wire turn_ready;
  wire [OUT_COUNT_W-1:0] pipe_count;
  wire out_credit = ({1'b0, out_count} + {1'b0, pipe_count}) < OUT_DEPTH[OUT_COUNT_W:0];
  wire cp_ready = cp_head_valid || cp_head_final;
  wire tr_ready = tr_head_valid || tr_head_final;
  wire        car_issue = (sym_state_q == ST_RUN) && !hold && !fft_work_abort && out_credit &&
                          cp_ready && tr_ready && turn_ready;
  wire car_cp_hit = cp_head_valid && (cp_head_carrier == car_k_q);
  wire car_tr_hit = tr_head_valid && (tr_head_carrier == car_k_q);
  wire car_first = (car_k_q == 15'd0);
  wire car_last = (car_k_q == sym_c_q - 15'd1);
  wire car_sp_hit = (car_sp_phase_q == grid_target_q);
  wire car_p2_hit = (sym_dp2_q != 6'd0) && (car_p2_phase_q == 6'd0);
  wire [2:0] car_type;
  wire [1:0] car_boost;

  dln_pmap_type u_type (
      .p2      (sym_p2_q),
      .first   (car_first),
      .last    (car_last),
      .sp_hit  (car_sp_hit),
      .p2_hit  (car_p2_hit),
      .cp_hit  (car_cp_hit),
      .tr_hit  (car_tr_hit),
      .car_type(car_type),
      .boost   (car_boost)
  );

  wire car_is_data = (car_type == DLN_CT_DATA);
  wire car_ref = prbs_out_bit ^ pn_out_bit;
  wire [META_W-1:0] car_meta = {car_last, car_first, car_k_q, car_boost, car_ref, car_type};
  wire [14:0] car_count_next = car_data_count_q + {14'd0, car_is_data};
  wire [6:0]          car_sp_next = (car_sp_phase_q + 7'd1 == grid_period_q[6:0]) ? 7'd0 :
                                    car_sp_phase_q + 7'd1;
  wire [5:0] car_p2_next = (car_p2_phase_q + 6'd1 == sym_dp2_q) ? 6'd0 : car_p2_phase_q + 6'd1;

  assign cp_head_pop = car_issue && car_cp_hit;
  assign tr_head_pop = car_issue && car_tr_hit;


  // DROP DECISION
  wire [29:0] drop_cells_pair = drop_desc_q[DLN_DESC_BANK] ?
                                {cfg_sym1[W_CELLS+16+:15], cfg_sym1[W_CELLS+0+:15]} :
                                {cfg_sym0[W_CELLS+16+:15], cfg_sym0[W_CELLS+0+:15]};
  wire [14:0] drop_cells_other = drop_desc_q[DLN_DESC_P2] ? drop_cells_pair[29:15] :
                                 drop_cells_pair[14:0];
  wire drop_own = fft_work_abort && (sym_state_q != ST_IDLE) && !buffer_gone_q;
  wire drop_closed = sym_closed_q || ((sym_state_q == ST_DRAIN) && pipe_empty);
  // chest holds back the newest data cell and drops it at an abort, so fdi
  // sees an extra cell, and ends the symbol there, only once two are pushed.
  wire drop_excess = (push_data_q > {1'b0, sym_cells_q} + 16'd1);
  wire drop_ended = fft_drop && (drop_own ?
                    (!drop_closed && !drop_excess && !sym_desc_q[DLN_DESC_DISCARD]) :
                    !drop_desc_q[DLN_DESC_DISCARD]);

  // The cancel bit of the dropped symbol's slot marks a take-back that met
  // the swap, which is no drop either.
  localparam integer SLOT_SPAN = 1 << DLN_DESC_SLOT_W;
  wire [SLOT_SPAN-1:0] cancel_all = {{(SLOT_SPAN - DLN_SLOTS) {1'b0}}, slot_cancel};
  wire [DLN_DESC_SLOT_W-1:0] sym_slot = sym_desc_q[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W];
  wire [DLN_DESC_SLOT_W-1:0] drop_slot = drop_desc_q[DLN_DESC_SLOT_LSB+:DLN_DESC_SLOT_W];
  wire drop_cancel = drop_own ? cancel_all[sym_slot] : cancel_all[drop_slot];
  wire drop_count = drop_ended && !drop_cancel;

  // A warm symbol or one taken back is not counted, but its bank's use ends
  // here unless its last carrier, or for one taken back an extra data cell,
  // is already on the stream to fdi, which then ends it.
  wire drop_desc_warm = drop_desc_q[DLN_DESC_DISCARD] && drop_desc_q[DLN_DESC_WARM];
  wire drop_quiet = (fft_drop || fft_take) &&
                    (drop_own ? (!drop_closed && (sym_warm || (fft_take && !drop_excess))) :
                                (drop_desc_warm || fft_take));
  wire drop_any = drop_ended || drop_quiet;

  wire p2_unread_drop = drop_ended && !drop_own && drop_desc_q[DLN_DESC_P2];
  wire stream_load = (sym_state_q == ST_ALIGN) && pipe_empty && !out_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_stale_q <= 1'b0;
    end else if (sw_rst) begin
      grid_stale_q <= 1'b0;
    end else if (p2_unread_drop) begin
      grid_stale_q <= 1'b1;
    end else if (stream_load) begin
      grid_stale_q <= 1'b0;
    end
  end

  // bank of a dropped symbol, and whether sync had released it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_bank <= 1'b0;
      drop_held <= 1'b0;
    end else if (drop_any) begin
      drop_bank <= drop_own ? sym_desc_q[DLN_DESC_BANK] : drop_desc_q[DLN_DESC_BANK];
      drop_held <= !drop_own && drop_desc_q[DLN_DESC_HOLD];
    end
  end

  // SLOT RELEASE
  // A symbol taken here that never reaches the stream ends here. Once its
  // stream has begun, chest or fdi releases it.
  wire [DLN_SLOTS-1:0] sym_slot_hot = {{(DLN_SLOTS - 1) {1'b0}}, 1'b1} << sym_slot;
  wire unread_end = (sym_state_q == ST_LOAD) && sym_unread;
  wire refused_end = (sym_state_q == ST_CHECK) && check_any && !fft_work_abort;

  assign own = ((sym_state_q != ST_IDLE) && !buffer_gone_q) ||
      ((sym_state_q == ST_IDLE) && fft_work_valid && !hold);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free <= {DLN_SLOTS{1'b0}};
    end else if (sw_rst) begin
      slot_free <= {DLN_SLOTS{1'b0}};
    end else begin
      slot_free <= (unread_end || refused_end) ? sym_slot_hot : {DLN_SLOTS{1'b0}};
    end
  end

  // LIST SETUP
  // Reset at a clock edge: the lists' clear and lengths reach the CP and TR RAM
  // inputs, which must not move between the fall of rst_n and the next edge.
  wire list_load = (sym_state_q == ST_CHECK) && !check_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      list_clr  <= 1'b1;
      cp_length <= 12'd0;
      tr_length <= 10'd0;
    end else if (sw_rst) begin
      list_clr <= 1'b1;
    end else begin
      list_clr <= list_load;
      if (list_load) begin
        cp_length <= sym_cp_len_q;
        tr_length <= sym_tr_en_q ? sym_tr_len_q : 10'd0;
      end
    end
  end

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_state_q      <= ST_IDLE;
      sym_desc_q       <= {DLN_DESC_W{1'b0}};
      sym_p2_q         <= 1'b0;
      sym_index_q      <= 12'd0;
      sym_dx_q         <= 6'd0;
      sym_dy_q         <= 5'd0;
      sym_dp2_q        <= 6'd0;
      sym_tr_en_q      <= 1'b0;
      sym_k0_q         <= 15'd0;
      sym_c_q          <= 15'd0;
      sym_ksp_q        <= 15'd0;
      sym_cells_q      <= 15'd0;
      sym_cells_data_q <= 15'd0;
      sym_cells_p2_q   <= 15'd0;
      sym_cp_len_q     <= 12'd0;
      sym_tr_len_q     <= 10'd0;
      sym_prbs_taps_q  <= 16'd0;
      sym_prbs_init_q  <= 16'd0;
      sym_prbs_len_q   <= 5'd0;
      sym_pn_taps_q    <= 16'd0;
      sym_pn_init_q    <= 16'd0;
      sym_pn_len_q     <= 5'd0;
      pn_state_q       <= 16'd0;
      pn_index_q       <= 12'd0;
      pn_ok_q          <= 1'b0;
      pn_config_q      <= 37'd0;
      car_k_q          <= 15'd0;
      car_sp_phase_q   <= 7'd0;
      car_p2_phase_q   <= 6'd0;
      car_prbs_q       <= 16'd0;
      car_data_count_q <= 15'd0;
      car_pushed_q     <= 1'b0;
      pm_desc          <= {DLN_DESC_STREAM_W{1'b0}};
      done_q           <= 1'b0;
      count_err        <= 1'b0;
      cfg_err          <= 1'b0;
      cfg_bank         <= 1'b0;
      cfg_cause        <= 6'd0;
      abort_push       <= 1'b0;
      abort_pending_q  <= 1'b0;
      buffer_gone_q    <= 1'b0;
      sym_closed_q     <= 1'b0;
      push_data_q      <= 16'd0;
      drop_desc_q      <= {DLN_DESC_W{1'b0}};
      drop_sym         <= 1'b0;
      drop_end         <= 1'b0;
      drop_cells       <= 16'd0;
    end else if (sw_rst) begin
      sym_state_q     <= ST_IDLE;
      pn_ok_q         <= 1'b0;
      done_q          <= 1'b0;
      count_err       <= 1'b0;
      cfg_err         <= 1'b0;
      cfg_cause       <= 6'd0;
      abort_push      <= 1'b0;
      abort_pending_q <= 1'b0;
      drop_sym        <= 1'b0;
      drop_end        <= 1'b0;
    end else begin
      done_q     <= 1'b0;
      count_err  <= 1'b0;
      cfg_err    <= 1'b0;
      cfg_cause  <= 6'd0;
      abort_push <= 1'b0;
      if (!fft_work_valid) begin
        buffer_gone_q <= 1'b1;
      end

      // drops
      drop_desc_q <= fft_work_desc;
      drop_sym    <= drop_count;
      drop_end    <= drop_any;
      if (drop_count) begin
        drop_cells <= {1'b0, drop_own ? sym_cells_q : drop_cells_other};
      end
      if (pipe_push && pipe_push_data) begin
        push_data_q <= push_data_q + 16'd1;
      end

      case (sym_state_q)
        ST_IDLE: begin
          if (fft_work_valid && !hold) begin
            sym_desc_q <= fft_work_desc;
            sym_p2_q <= fft_work_desc[DLN_DESC_P2];
            sym_index_q <= fft_work_desc[DLN_DESC_SYM_LSB+:DLN_SYMIDX_W];
            sym_dx_q <= load_cfg[W_PILOT+0+:6];
            sym_dy_q <= load_cfg[W_PILOT+8+:5];
            sym_dp2_q <= load_cfg[W_PILOT+16+:6];
            sym_tr_en_q <= load_cfg[W_PILOT+24];
            sym_k0_q <= load_cfg[W_CARRIERS+0+:15];
            sym_c_q <= load_cfg[W_CARRIERS+16+:15];
            sym_ksp_q <= load_cfg[W_SPOFF+0+:15];
            sym_cells_q      <= fft_work_desc[DLN_DESC_P2] ? load_cfg[W_CELLS+16+:15] :
                                load_cfg[W_CELLS+0+:15];
            sym_cells_data_q <= load_cfg[W_CELLS+0+:15];
            sym_cells_p2_q <= load_cfg[W_CELLS+16+:15];
            sym_cp_len_q <= load_cfg[W_TABLES+0+:12];
            sym_tr_len_q <= load_cfg[W_TABLES+16+:10];
            sym_prbs_taps_q <= load_cfg[W_PRBS+0+:16];
            sym_prbs_init_q <= load_cfg[W_PRBS+16+:16];
            sym_prbs_len_q <= load_cfg[W_LFSR+0+:5];
            sym_pn_taps_q <= load_cfg[W_PN+0+:16];
            sym_pn_init_q <= load_cfg[W_PN+16+:16];
            sym_pn_len_q <= load_cfg[W_LFSR+8+:5];
            car_k_q <= 15'd0;
            buffer_gone_q <= 1'b0;
            sym_closed_q <= 1'b0;
            push_data_q <= 16'd0;
            sym_state_q <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (sym_unread) begin
            done_q       <= !fft_work_abort;
            sym_closed_q <= 1'b1;
            sym_state_q  <= ST_RELEASE;
          end else begin
            sym_state_q <= ST_SETUP;
          end
        end

        ST_SETUP: begin
          if (setup_done) begin
            sym_state_q <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          // A swap's abort in this cycle drops the symbol instead, and the
          // drop ends its bank use, so the refusal is not reported.
          if (check_any) begin
            if (!fft_work_abort) begin
              cfg_err                     <= 1'b1;
              cfg_bank                    <= sym_desc_q[DLN_DESC_BANK];
              cfg_cause[DLN_CFGERR_CELLS] <= check_cells || check_empty;
              cfg_cause[DLN_CFGERR_GRID]  <= check_grid;
              cfg_cause[DLN_CFGERR_TABLE] <= check_table;
              cfg_cause[DLN_CFGERR_PILOT] <= check_pilot;
              done_q                      <= 1'b1;
              sym_closed_q                <= 1'b1;
              sym_state_q                 <= ST_RELEASE;
            end
          end else begin
            sym_state_q <= ST_PN;
            // The state only moves forward, and a symbol may be skipped, so it restarts
            // for an earlier symbol or for a generator that is not the one it holds.
            if (!pn_ok_q || (sym_index_q < pn_index_q) || (pn_config_q != pn_config)) begin
              pn_state_q  <= sym_pn_init_q & lfsr_mask(sym_pn_len_q);
              pn_index_q  <= 12'd0;
              pn_ok_q     <= 1'b1;
              pn_config_q <= pn_config;
            end
          end
        end

        // PN forward to the symbol index
        ST_PN: begin
          if (pn_index_q != sym_index_q) begin
            pn_state_q <= pn_next_state;
            pn_index_q <= pn_index_q + 12'd1;
          end else begin
            sym_state_q <= ST_ALIGN;
          end
        end

        // previous symbol leaves the stream before the descriptor changes
        ST_ALIGN: begin
          car_k_q          <= 15'd0;
          car_sp_phase_q   <= grid_ksp_mod_q;
          car_p2_phase_q   <= 6'd0;
          car_prbs_q       <= sym_prbs_init_q & lfsr_mask(sym_prbs_len_q);
          car_data_count_q <= 15'd0;
          car_pushed_q     <= 1'b0;
          push_data_q      <= 16'd0;
          if (stream_load) begin
            pm_desc <= sym_desc_q[DLN_DESC_STREAM_W-1:0];
            pm_desc[DLN_DESC_REINIT] <= grid_stale_q;
            if (abort_pending_q) begin
              abort_pending_q <= 1'b0;
              sym_state_q     <= ST_ABORT;
            end else begin
              sym_state_q <= ST_RUN;
            end
          end
        end

        ST_RUN: begin
          if (car_issue) begin
            car_k_q          <= car_k_q + 15'd1;
            car_sp_phase_q   <= car_sp_next;
            car_p2_phase_q   <= car_p2_next;
            car_prbs_q       <= prbs_next_state;
            car_data_count_q <= car_count_next;
            if (car_last) begin
              count_err   <= (car_count_next != sym_cells_q) && !sym_warm;
              sym_state_q <= ST_DRAIN;
            end
          end
        end

        // a complete symbol whose buffer was taken at this moment is not released
        ST_DRAIN: begin
          if (pipe_empty) begin
            done_q       <= !fft_work_abort;
            sym_closed_q <= 1'b1;
            sym_state_q  <= ST_RELEASE;
          end
        end

        ST_ABORT: begin
          if (out_in_ready) begin
            abort_push  <= 1'b1;
            sym_state_q <= ST_RELEASE;
          end
        end

        // The next buffer can be valid already when a long stall held the abort beat back.
        ST_RELEASE: begin
          if ((buffer_gone_q || !fft_work_valid) && !abort_push) begin
            sym_state_q <= ST_IDLE;
          end
        end

        default: begin
          sym_state_q <= ST_IDLE;
        end
      endcase

      if (pipe_push) begin
        car_pushed_q <= 1'b1;
      end

      // ABORT
      // A symbol taken back before its first carrier still ends with an abort
      // beat, so that chest and fdi see it end. The drop is counted above.
      if (fft_work_abort && !done_q) begin
        if ((sym_state_q == ST_RUN) || ((sym_state_q == ST_DRAIN) && !pipe_empty)) begin
          sym_state_q <= ST_ABORT;
        end else if (abort_early && !sym_unread) begin
          abort_pending_q <= 1'b1;
          sym_state_q     <= ST_ALIGN;
        end else if ((sym_state_q == ST_IDLE) && fft_work_valid &&
                     !work_unread) begin
          sym_desc_q      <= fft_work_desc;
          abort_pending_q <= 1'b1;
          sym_state_q     <= ST_ALIGN;
        end else if ((sym_state_q != ST_IDLE) && (sym_state_q != ST_ABORT) &&
                     (sym_state_q != ST_RELEASE)) begin
          sym_state_q <= ST_RELEASE;
        end
      end
    end
  end

  // READOUT AND STREAM
  // Only a symbol past its checks, whose readout feeds the stream, can be
  // found late. The check starts in ST_PN, ahead of the carrier setup in
  // ST_ALIGN, so the carrier count is cleared when the symbol is loaded.
  wire late_check = (sym_state_q == ST_PN) || (sym_state_q == ST_ALIGN) || (sym_state_q == ST_RUN);

  dln_pmap_read #(
      .PIPE_LEN(PIPE_LEN),
      .TURN_ITER(TURN_ITER),
      .TURN_LAT(TURN_LAT),
      .META_W(META_W),
      .OUT_DEPTH(OUT_DEPTH),
      .OUT_COUNT_W(OUT_COUNT_W)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (sw_rst),
      .fft_work_abort (fft_work_abort),
      .car_issue      (car_issue),
      .car_meta       (car_meta),
      .car_addr       (sym_k0_q + car_k_q),
      .rd_en          (rd_en),
      .rd_addr        (rd_addr),
      .fft_rd_data    (fft_rd_data),
      .turn_start     (sym_state_q == ST_LOAD),
      .turn_shift     (sym_desc_q[DLN_DESC_SHIFT_LSB+:DLN_DESC_SHIFT_W]),
      .turn_log2      (sym_desc_q[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W]),
      .turn_first     (sym_k0_q),
      .turn_ready     (turn_ready),
      .pipe_empty     (pipe_empty),
      .pipe_count     (pipe_count),
      .pipe_push      (pipe_push),
      .pipe_push_data (pipe_push_data),
      .abort_push     (abort_push),
      .abort_first    (!car_pushed_q),
      .out_in_ready   (out_in_ready),
      .out_valid      (out_valid),
      .out_count      (out_count),
      .pm_valid       (pm_valid),
      .pm_ready       (pm_ready),
      .pm_cell        (pm_cell),
      .pm_type        (pm_type),
      .pm_ref         (pm_ref),
      .pm_boost       (pm_boost),
      .pm_carrier     (pm_carrier),
      .pm_first       (pm_first),
      .pm_last        (pm_last),
      .pm_abort       (pm_abort),
      .check_run      (late_check),
      .check_start    (sym_state_q == ST_LOAD),
      .check_log2     (sym_desc_q[DLN_DESC_LOG2_LSB+:DLN_DESC_LOG2_W]),
      .check_carriers (sym_c_q),
      .check_read     (car_k_q),
      .check_sym      (sym_index_q),
      .sync_fill_valid(sync_fill_valid),
      .sync_fill_addr (sync_fill_addr),
      .late           (late),
      .late_sym       (late_sym)
  );

endmodule
