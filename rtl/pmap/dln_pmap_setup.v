// Pilot mapper symbol setup: Dx * Dy, Ksp mod (Dx * Dy), Dx * (l mod Dy) and the limit checks
module dln_pmap_setup #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        sw_rst,
    input  wire        start,
    input  wire [ 5:0] dx,
    input  wire [ 4:0] dy,
    input  wire [14:0] ksp,
    input  wire [11:0] index,
    input  wire [14:0] carriers,
    input  wire [14:0] cells_data,
    input  wire [14:0] cells_p2,
    input  wire [11:0] cp_len,
    input  wire [ 9:0] tr_len,
    output reg         done,
    output wire [ 6:0] grid_period,   // Dx * Dy
    output reg  [ 6:0] grid_ksp_mod,  // Ksp mod (Dx * Dy)
    output reg  [ 6:0] grid_target,   // Dx * (l mod Dy)
    output wire        check_cells,
    output wire        check_pilot,
    output wire        check_grid,
    output wire        check_table
);

  `include "dln_limits.vh"

  localparam integer PILOT_MAX = 64;
  localparam [3:0] DY_LAST = 4'd4;  // serial steps, one per bit
  localparam [3:0] KSP_LAST = 4'd14;
  localparam [3:0] SYM_LAST = 4'd11;
  localparam [14:0] CMAX = DLN_CMAX[14:0];
  localparam [11:0] CP_MAX = DLN_CP_MAX[11:0];
  localparam [9:0] TR_MAX = DLN_TR_MAX[9:0];
  localparam [12:0] GRID_MAX = DLN_GRID_MAX[12:0];

  // states
  localparam [1:0] SU_IDLE = 2'd0;
  localparam [1:0] SU_MUL = 2'd1;
  localparam [1:0] SU_KSP = 2'd2;
  localparam [1:0] SU_LMOD = 2'd3;

  reg [ 1:0] setup_state_q;
  reg [10:0] period_q;

  assign grid_period = period_q[6:0];
  reg [3:0] setup_step_q;

  // GRID STORE LIMIT
  // Dx times the grid size, as shifts and adds of the constant's set bits.
  function [19:0] grid_limit;
    input [5:0] spacing;
    integer bit_index;
    begin
      grid_limit = 20'd0;
      for (bit_index = 0; bit_index < 13; bit_index = bit_index + 1) begin
        if (GRID_MAX[bit_index]) begin
          grid_limit = grid_limit + ({14'd0, spacing} << bit_index);
        end
      end
    end
  endfunction

  // CONFIGURATION CHECKS
  wire [19:0] check_grid_limit = grid_limit(dx);

  assign check_cells = (cells_data > CMAX) || (cells_p2 > CMAX);
  assign check_pilot = (dx == 6'd0) || (dy == 5'd0) || (period_q > PILOT_MAX[10:0]);
  assign check_grid  = (dx != 6'd0) && ({5'd0, carriers} >= check_grid_limit);
  assign check_table = (cp_len > CP_MAX) || (tr_len > TR_MAX);

  // SERIAL REMAINDER STEPS
  // padded to a power of two so that every step index is in range
  wire [15:0] ksp_bits = {1'b0, ksp};
  wire [15:0] index_bits = {4'd0, index};
  wire [7:0] dy_bits = {3'd0, dy};
  wire [7:0] ksp_shifted = {grid_ksp_mod, ksp_bits[4'd14-setup_step_q]};
  wire [ 7:0] ksp_reduced = (ksp_shifted >= {1'b0, period_q[6:0]}) ?
                            ksp_shifted - {1'b0, period_q[6:0]} : ksp_shifted;
  wire [ 7:0] lmod_shifted = {grid_target, 1'b0} +
                             (index_bits[4'd11-setup_step_q] ? {2'b00, dx} : 8'd0);
  wire [ 7:0] lmod_reduced = (lmod_shifted >= {1'b0, period_q[6:0]}) ?
                             lmod_shifted - {1'b0, period_q[6:0]} : lmod_shifted;
  wire unused_reduced = ksp_reduced[7] | lmod_reduced[7];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_state_q <= SU_IDLE;
      setup_step_q  <= 4'd0;
      done          <= 1'b0;
      period_q      <= 11'd0;
      grid_ksp_mod  <= 7'd0;
      grid_target   <= 7'd0;
    end else if (sw_rst) begin
      setup_state_q <= SU_IDLE;
      setup_step_q  <= 4'd0;
      done          <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        period_q      <= 11'd0;
        grid_ksp_mod  <= 7'd0;
        grid_target   <= 7'd0;
        setup_step_q  <= 4'd0;
        setup_state_q <= SU_MUL;
      end else begin
        case (setup_state_q)
          // one bit of Dy per cycle
          SU_MUL: begin
            if (dy_bits[setup_step_q[2:0]]) begin
              period_q <= period_q + ({5'd0, dx} << setup_step_q[2:0]);
            end
            if (setup_step_q == DY_LAST) begin
              setup_step_q  <= 4'd0;
              setup_state_q <= SU_KSP;
            end else begin
              setup_step_q <= setup_step_q + 4'd1;
            end
          end

          // restoring remainder, one bit of Ksp per cycle
          SU_KSP: begin
            grid_ksp_mod <= ksp_reduced[6:0];
            if (setup_step_q == KSP_LAST) begin
              setup_step_q  <= 4'd0;
              setup_state_q <= SU_LMOD;
            end else begin
              setup_step_q <= setup_step_q + 4'd1;
            end
          end

          // Dx * (l mod Dy) as (Dx * l) mod (Dx * Dy)
          SU_LMOD: begin
            grid_target <= lmod_reduced[6:0];
            if (setup_step_q == SYM_LAST) begin
              setup_step_q  <= 4'd0;
              setup_state_q <= SU_IDLE;
              done          <= 1'b1;
            end else begin
              setup_step_q <= setup_step_q + 4'd1;
            end
          end

          default: begin
            setup_state_q <= SU_IDLE;
          end
        endcase
      end
    end
  end

endmodule
