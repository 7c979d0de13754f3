// Frequency interpolation between anchors, linear or Catmull-Rom, by Horner's rule
module dln_chest_interp #(
    parameter integer GRID_AW = 13
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               sw_rst,
    input  wire               phase,
    // carriers from the front, with the estimate of each anchor
    input  wire               push,
    input  wire               push_anchor,
    input  wire [       23:0] push_cell,
    input  wire               push_data,
    input  wire               push_write,
    input  wire               push_last,
    input  wire               push_abort,
    input  wire               push_cubic,
    input  wire [GRID_AW-1:0] push_index,
    input  wire [       14:0] push_carrier,
    input  wire [       15:0] push_h_i,
    input  wire [       15:0] push_h_q,
    output wire               queue_ready,
    output wire               anchor_ready,
    output wire               queue_busy,
    // grid store writes
    output wire               grid_wr,
    output wire [GRID_AW-1:0] grid_wr_index,
    output wire [       31:0] grid_wdata,
    output wire               write_pending,
    // items to the equalizer, taken when adv is high
    input  wire               adv,
    output wire               item_valid,
    output wire [       23:0] item_cell,
    output wire [       15:0] item_h_i,
    output wire [       15:0] item_h_q,
    output wire               item_data,
    output wire               item_first,
    output wire               item_end,
    output wire               item_abort
);

  localparam integer H_W = 16;  // estimate, two fraction bits
  localparam integer T_W = 17;  // t in [0, 1), all fraction bits
  localparam integer C_W = 18;  // multiplier operand
  localparam integer CUBIC_MAX = 31;  // widest cubic segment, two fit the queue
  localparam signed [C_W+3:0] C_HIGH = 131071;
  localparam signed [C_W+3:0] C_LOW = -131071;
  localparam signed [C_W+3:0] H_HIGH = 32767;
  localparam signed [C_W+3:0] H_LOW = -32767;
  localparam signed [36:0] PRODUCT_ROUND = 37'sd65536;

  localparam integer QUEUE_DEPTH = 64;  // above the widest pilot gap, 63
  localparam integer QUEUE_W = 24 + 6 + GRID_AW;
  localparam integer ANCHOR_W = 1 + 15 + 2 * H_W;

  // FLAGS CARRIED WITH AN ITEM
  localparam integer FL_DATA = 0;
  localparam integer FL_FIRST = 1;
  localparam integer FL_END = 2;
  localparam integer FL_ABORT = 3;
  localparam integer FL_WRITE = 4;
  localparam integer FL_W = 5;

  // round(2^17 / d); distances of 0 and 1 leave no carrier to fill
  wire [T_W-1:0] interp_recip[0:127];
  genvar recip_g;
  generate
    for (recip_g = 0; recip_g < 128; recip_g = recip_g + 1) begin : g_recip
      localparam integer RECIP = (recip_g < 2) ? 0 : (((1 << 18) / recip_g + 1) >> 1);
      assign interp_recip[recip_g] = RECIP[T_W-1:0];
    end
  endgenerate

  function automatic signed [C_W-1:0] sat_operand;
    input signed [C_W+3:0] value;
    begin
      if (value > C_HIGH) sat_operand = C_HIGH[C_W-1:0];
      else if (value < C_LOW) sat_operand = C_LOW[C_W-1:0];
      else sat_operand = value[C_W-1:0];
    end
  endfunction

  // t times an operand, rounded, t's fraction removed
  function automatic signed [C_W+1:0] scaled;
    input signed [35:0] product;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [36:0] rounded;  // sign copies above the result
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rounded = ($signed({product[35], product}) + PRODUCT_ROUND) >>> T_W;
      scaled  = rounded[C_W+1:0];
    end
  endfunction

  // QUEUES
  // carriers wait in order until the anchors their segment needs are known
  wire                         queue_valid;
  wire                         queue_pop;
  wire [          QUEUE_W-1:0] queue_head;
  wire                         anchor_valid;
  wire                         anchor_pop;
  wire [         ANCHOR_W-1:0] anchor_head;
  wire                         after_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         ANCHOR_W-1:0] after_head;  // its final flag is not needed
  wire [$clog2(QUEUE_DEPTH):0] queue_count;
  wire [$clog2(QUEUE_DEPTH):0] anchor_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dln_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clr(sw_rst),
      .in_valid(push),
      .in_ready(queue_ready),
      .in_data({
        push_index, push_cubic, push_abort, push_last, push_write, push_data, push_anchor, push_cell
      }),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head),
      .next_valid(),
      .next_data(),
      .count(queue_count)
  );

  dln_fifo #(
      .WIDTH(ANCHOR_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_anchors (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (sw_rst),
      .in_valid  (push && push_anchor),
      .in_ready  (anchor_ready),
      .in_data   ({push_last || push_abort, push_carrier, push_h_q, push_h_i}),
      .out_valid (anchor_valid),
      .out_ready (anchor_pop),
      .out_data  (anchor_head),
      .next_valid(after_valid),
      .next_data (after_head),
      .count     (anchor_count)
  );

  assign queue_busy = queue_valid;

  wire [23:0] queue_cell = queue_head[23:0];
  wire queue_anchor = queue_head[24];
  wire queue_data = queue_head[25];
  wire queue_write = queue_head[26];
  wire queue_last = queue_head[27];
  wire queue_abort = queue_head[28];
  wire queue_cubic = queue_head[29];
  wire [GRID_AW-1:0] queue_index = queue_head[30+:GRID_AW];
  wire queue_full = !queue_ready;
  wire anchor_final = anchor_head[ANCHOR_W-1];
  wire [14:0] anchor_carrier = anchor_head[2*H_W+:15];
  wire [H_W-1:0] anchor_h_i = anchor_head[0+:H_W];
  wire [H_W-1:0] anchor_h_q = anchor_head[H_W+:H_W];
  wire [14:0] after_carrier = after_head[2*H_W+:15];
  wire [H_W-1:0] after_h_i = after_head[0+:H_W];
  wire [H_W-1:0] after_h_q = after_head[H_W+:H_W];

  // ANCHORS AROUND THE SEGMENT
  // a0 and a1 are the two anchors behind the queue head, a2 and a3 the
  // anchor queue's head and the entry after it
  reg a0_valid_q;
  reg [14:0] a0_carrier_q;
  reg signed [H_W-1:0] a0_i_q;
  reg signed [H_W-1:0] a0_q_q;
  reg a1_valid_q;
  reg a1_final_q;
  reg [14:0] a1_carrier_q;
  reg signed [H_W-1:0] a1_i_q;
  reg signed [H_W-1:0] a1_q_q;

  // SEGMENT IN USE
  reg segment_valid_q;
  reg [T_W-1:0] segment_t_q;
  reg [T_W-1:0] segment_step_q;
  reg signed [C_W-1:0] segment_c1_i_q;
  reg signed [C_W-1:0] segment_c1_q_q;
  reg signed [C_W+1:0] segment_c2_i_q;
  reg signed [C_W+1:0] segment_c2_q_q;
  reg signed [C_W-1:0] segment_c3_i_q;
  reg signed [C_W-1:0] segment_c3_q_q;
  reg first_q;

  // SEGMENT DECISION
  wire [14:0] span_next = anchor_carrier - a1_carrier_q;
  wire [14:0] span_before = a1_carrier_q - a0_carrier_q;
  wire [14:0] span_after = after_carrier - anchor_carrier;
  wire spacing_even = a0_valid_q && a1_valid_q && !anchor_final && (span_before == span_next) &&
      (span_next <= CUBIC_MAX[14:0]);
  // The anchor after a2 may lie up to 64 carriers beyond it, past the queue's
  // reach, so a full queue without it decides a linear segment. The queue
  // then holds every carrier up to a2 + D, since 2 * CUBIC_MAX < QUEUE_DEPTH.
  wire cubic_wait = queue_cubic && spacing_even && !after_valid && !queue_full;
  wire cubic_go = queue_cubic && spacing_even && after_valid && (span_after == span_next);
  wire [6:0] span_index = (span_next > 15'd127) ? 7'd127 : span_next[6:0];

  // A gap wider than the queue (P2 spacing of 0, say) would stall the front
  // for good, so a full queue moves on with the last estimate held flat.
  wire stuck = queue_valid && !queue_anchor && !anchor_valid && queue_full;
  wire b0_ready = queue_valid && (queue_anchor ? anchor_valid :
      (stuck || (anchor_valid && (segment_valid_q || !cubic_wait))));
  wire b0_go = adv && b0_ready;

  assign queue_pop  = b0_go;
  assign anchor_pop = b0_go && queue_anchor;

  // COEFFICIENTS
  // 2 H(t) = 2 H1 + t (c1 + t (c2 + t c3)), with H0 to H3 at a0 to a3
  wire signed [C_W+3:0] h0_i = {{6{a0_i_q[H_W-1]}}, a0_i_q};
  wire signed [C_W+3:0] h0_q = {{6{a0_q_q[H_W-1]}}, a0_q_q};
  wire signed [C_W+3:0] h1_i = {{6{a1_i_q[H_W-1]}}, a1_i_q};
  wire signed [C_W+3:0] h1_q = {{6{a1_q_q[H_W-1]}}, a1_q_q};
  wire signed [C_W+3:0] h2_i = {{6{anchor_h_i[H_W-1]}}, anchor_h_i};
  wire signed [C_W+3:0] h2_q = {{6{anchor_h_q[H_W-1]}}, anchor_h_q};
  wire signed [C_W+3:0] h3_i = {{6{after_h_i[H_W-1]}}, after_h_i};
  wire signed [C_W+3:0] h3_q = {{6{after_h_q[H_W-1]}}, after_h_q};
  wire signed [C_W+3:0] cubic_c1_i = h2_i - h0_i;
  wire signed [C_W+3:0] cubic_c1_q = h2_q - h0_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [C_W+3:0] cubic_c2_i = (h0_i <<< 1) - (h1_i <<< 2) - h1_i + (h2_i <<< 2) - h3_i;  // 20 bits
  wire signed [C_W+3:0] cubic_c2_q = (h0_q <<< 1) - (h1_q <<< 2) - h1_q + (h2_q <<< 2) - h3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [C_W+3:0] cubic_c3_i = h3_i - h0_i + (h1_i <<< 1) + h1_i - (h2_i <<< 1) - h2_i;
  wire signed [C_W+3:0] cubic_c3_q = h3_q - h0_q + (h1_q <<< 1) + h1_q - (h2_q <<< 1) - h2_q;
  wire signed [C_W+3:0] linear_c1_i = (h2_i - h1_i) <<< 1;
  wire signed [C_W+3:0] linear_c1_q = (h2_q - h1_q) <<< 1;

  wire signed [C_W-1:0] new_c1_i = sat_operand(cubic_go ? cubic_c1_i : linear_c1_i);
  wire signed [C_W-1:0] new_c1_q = sat_operand(cubic_go ? cubic_c1_q : linear_c1_q);
  wire signed [C_W+1:0] new_c2_i = cubic_go ? cubic_c2_i[C_W+1:0] : {(C_W + 2) {1'b0}};
  wire signed [C_W+1:0] new_c2_q = cubic_go ? cubic_c2_q[C_W+1:0] : {(C_W + 2) {1'b0}};
  wire signed [C_W-1:0] new_c3_i = cubic_go ? sat_operand(cubic_c3_i) : {C_W{1'b0}};
  wire signed [C_W-1:0] new_c3_q = cubic_go ? sat_operand(cubic_c3_q) : {C_W{1'b0}};
  wire [T_W-1:0] new_step = interp_recip[span_index];

  // B0 ITEM
  wire b0_fill = !queue_anchor && !stuck;
  wire b0_start = b0_fill && !segment_valid_q;
  wire [T_W-1:0] b0_t = !b0_fill ? {T_W{1'b0}} : (b0_start ? new_step : segment_t_q + segment_step_q);
  wire signed [H_W-1:0] b0_h1_i = queue_anchor ? anchor_h_i : a1_i_q;
  wire signed [H_W-1:0] b0_h1_q = queue_anchor ? anchor_h_q : a1_q_q;
  wire signed [C_W-1:0] b0_c1_i = !b0_fill ? {C_W{1'b0}} : (b0_start ? new_c1_i : segment_c1_i_q);
  wire signed [C_W-1:0] b0_c1_q = !b0_fill ? {C_W{1'b0}} : (b0_start ? new_c1_q : segment_c1_q_q);
  wire signed [C_W+1:0] b0_c2_i = !b0_fill ? {(C_W + 2) {1'b0}} : (b0_start ? new_c2_i : segment_c2_i_q);
  wire signed [C_W+1:0] b0_c2_q = !b0_fill ? {(C_W + 2) {1'b0}} : (b0_start ? new_c2_q : segment_c2_q_q);
  wire signed [C_W-1:0] b0_c3_i = !b0_fill ? {C_W{1'b0}} : (b0_start ? new_c3_i : segment_c3_i_q);
  wire signed [C_W-1:0] b0_c3_q = !b0_fill ? {C_W{1'b0}} : (b0_start ? new_c3_q : segment_c3_q_q);
  wire b0_keep = queue_data || queue_last || queue_abort || queue_write;
  wire [FL_W-1:0] b0_flags = {queue_write, queue_abort, queue_last, first_q, queue_data};

  // STAGE REGISTERS
  // p0 coefficients and t, p1 u = c2 + t c3, p2 v = c1 + t u, p3 H
  reg p0_valid_q;
  reg [FL_W-1:0] p0_flags_q;
  reg [23:0] p0_cell_q;
  reg [GRID_AW-1:0] p0_index_q;
  reg [T_W-1:0] p0_t_q;
  reg signed [H_W-1:0] p0_h1_i_q;
  reg signed [H_W-1:0] p0_h1_q_q;
  reg signed [C_W-1:0] p0_c1_i_q;
  reg signed [C_W-1:0] p0_c1_q_q;
  reg signed [C_W+1:0] p0_c2_i_q;
  reg signed [C_W+1:0] p0_c2_q_q;
  reg signed [C_W-1:0] p0_c3_i_q;
  reg signed [C_W-1:0] p0_c3_q_q;

  reg p1_valid_q;
  reg [FL_W-1:0] p1_flags_q;
  reg [23:0] p1_cell_q;
  reg [GRID_AW-1:0] p1_index_q;
  reg [T_W-1:0] p1_t_q;
  reg signed [H_W-1:0] p1_h1_i_q;
  reg signed [H_W-1:0] p1_h1_q_q;
  reg signed [C_W-1:0] p1_c1_i_q;
  reg signed [C_W-1:0] p1_c1_q_q;
  reg signed [C_W-1:0] p1_u_i_q;
  reg signed [C_W-1:0] p1_u_q_q;

  reg p2_valid_q;
  reg [FL_W-1:0] p2_flags_q;
  reg [23:0] p2_cell_q;
  reg [GRID_AW-1:0] p2_index_q;
  reg [T_W-1:0] p2_t_q;
  reg signed [H_W-1:0] p2_h1_i_q;
  reg signed [H_W-1:0] p2_h1_q_q;
  reg signed [C_W-1:0] p2_v_i_q;
  reg signed [C_W-1:0] p2_v_q_q;

  reg p3_valid_q;
  reg [FL_W-1:0] p3_flags_q;
  reg [23:0] p3_cell_q;
  reg [GRID_AW-1:0] p3_index_q;
  reg signed [H_W-1:0] p3_h_i_q;
  reg signed [H_W-1:0] p3_h_q_q;

  // real parts are multiplied in the even cycle, imaginary parts in the odd one
  reg signed [35:0] p1_product_i_p;
  reg signed [35:0] p2_product_i_p;
  reg signed [35:0] p3_product_i_p;

  // HORNER STAGES
  wire signed [C_W-1:0] t1_operand = phase ? p0_c3_q_q : p0_c3_i_q;
  wire signed [35:0] t1_product = $signed({1'b0, p0_t_q}) * t1_operand;
  wire signed [C_W+1:0] t1_even = scaled(p1_product_i_p);
  wire signed [C_W+1:0] t1_odd = scaled(t1_product);
  wire signed [C_W+3:0] u_i = {{2{p0_c2_i_q[C_W+1]}}, p0_c2_i_q} + {{2{t1_even[C_W+1]}}, t1_even};
  wire signed [C_W+3:0] u_q = {{2{p0_c2_q_q[C_W+1]}}, p0_c2_q_q} + {{2{t1_odd[C_W+1]}}, t1_odd};

  wire signed [C_W-1:0] t2_operand = phase ? p1_u_q_q : p1_u_i_q;
  wire signed [35:0] t2_product = $signed({1'b0, p1_t_q}) * t2_operand;
  wire signed [C_W+1:0] t2_even = scaled(p2_product_i_p);
  wire signed [C_W+1:0] t2_odd = scaled(t2_product);
  wire signed [C_W+3:0] v_i = {{4{p1_c1_i_q[C_W-1]}}, p1_c1_i_q} + {{2{t2_even[C_W+1]}}, t2_even};
  wire signed [C_W+3:0] v_q = {{4{p1_c1_q_q[C_W-1]}}, p1_c1_q_q} + {{2{t2_odd[C_W+1]}}, t2_odd};

  wire signed [C_W-1:0] t3_operand = phase ? p2_v_q_q : p2_v_i_q;
  wire signed [35:0] t3_product = $signed({1'b0, p2_t_q}) * t3_operand;
  wire signed [C_W+1:0] t3_even = scaled(p3_product_i_p);
  wire signed [C_W+1:0] t3_odd = scaled(t3_product);
  wire signed [C_W+3:0] w_i = {{5{p2_h1_i_q[H_W-1]}}, p2_h1_i_q, 1'b0} + {{2{t3_even[C_W+1]}}, t3_even};
  wire signed [C_W+3:0] w_q = {{5{p2_h1_q_q[H_W-1]}}, p2_h1_q_q, 1'b0} + {{2{t3_odd[C_W+1]}}, t3_odd};

  // half of the sum, rounded to nearest with ties to even, saturated
  function automatic signed [H_W-1:0] half_sat;
    input signed [C_W+3:0] twice;
    reg signed [C_W+3:0] half;
    begin
      half = (twice + $signed({{(C_W + 3) {1'b0}}, twice[1]})) >>> 1;
      if (half > H_HIGH) half_sat = H_HIGH[H_W-1:0];
      else if (half < H_LOW) half_sat = H_LOW[H_W-1:0];
      else half_sat = half[H_W-1:0];
    end
  endfunction

  // OUTPUTS
  assign item_valid = p3_valid_q && (p3_flags_q[FL_DATA] || p3_flags_q[FL_END] || p3_flags_q[FL_ABORT]);
  assign item_cell = p3_cell_q;
  assign item_h_i = p3_h_i_q;
  assign item_h_q = p3_h_q_q;
  assign item_data = p3_flags_q[FL_DATA];
  assign item_first = p3_flags_q[FL_FIRST];
  assign item_end = p3_flags_q[FL_END];
  assign item_abort = p3_flags_q[FL_ABORT];

  assign grid_wr = adv && p3_valid_q && p3_flags_q[FL_WRITE];
  assign grid_wr_index = p3_index_q;
  assign grid_wdata = {p3_h_q_q, p3_h_i_q};
  assign write_pending = (p0_valid_q && p0_flags_q[FL_WRITE]) ||
      (p1_valid_q && p1_flags_q[FL_WRITE]) || (p2_valid_q && p2_flags_q[FL_WRITE]) ||
      (p3_valid_q && p3_flags_q[FL_WRITE]);

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid_q      <= 1'b0;
      a1_valid_q      <= 1'b0;
      a1_final_q      <= 1'b0;
      segment_valid_q <= 1'b0;
      first_q         <= 1'b1;
      p0_valid_q      <= 1'b0;
      p1_valid_q      <= 1'b0;
      p2_valid_q      <= 1'b0;
      p3_valid_q      <= 1'b0;
    end else if (sw_rst) begin
      a0_valid_q      <= 1'b0;
      a1_valid_q      <= 1'b0;
      a1_final_q      <= 1'b0;
      segment_valid_q <= 1'b0;
      first_q         <= 1'b1;
      p0_valid_q      <= 1'b0;
      p1_valid_q      <= 1'b0;
      p2_valid_q      <= 1'b0;
      p3_valid_q      <= 1'b0;
    end else begin
      if (b0_go) begin
        if (queue_anchor) begin
          a0_valid_q <= a1_valid_q && !a1_final_q;
          a1_valid_q <= 1'b1;
          a1_final_q <= anchor_final;
          segment_valid_q <= 1'b0;
        end else if (!stuck) begin
          segment_valid_q <= 1'b1;
        end
        if (queue_last || queue_abort) begin
          first_q <= 1'b1;
        end else if (queue_data) begin
          first_q <= 1'b0;
        end
      end
      if (adv) begin
        p0_valid_q <= b0_go && b0_keep;
        p1_valid_q <= p0_valid_q;
        p2_valid_q <= p1_valid_q;
        p3_valid_q <= p2_valid_q;
      end
    end
  end

  // DATA PATH
  always @(posedge clk) begin
    if (b0_go) begin
      if (queue_anchor) begin
        a0_carrier_q <= a1_carrier_q;
        a0_i_q       <= a1_i_q;
        a0_q_q       <= a1_q_q;
        a1_carrier_q <= anchor_carrier;
        a1_i_q       <= anchor_h_i;
        a1_q_q       <= anchor_h_q;
      end else if (!stuck) begin
        segment_t_q <= b0_t;
        if (b0_start) begin
          segment_step_q <= new_step;
          segment_c1_i_q <= new_c1_i;
          segment_c1_q_q <= new_c1_q;
          segment_c2_i_q <= new_c2_i;
          segment_c2_q_q <= new_c2_q;
          segment_c3_i_q <= new_c3_i;
          segment_c3_q_q <= new_c3_q;
        end
      end
    end

    if (!phase) begin
      p1_product_i_p <= t1_product;
      p2_product_i_p <= t2_product;
      p3_product_i_p <= t3_product;
    end

    if (adv) begin
      p0_flags_q <= b0_flags;
      p0_cell_q  <= queue_cell;
      p0_index_q <= queue_index;
      p0_t_q     <= b0_t;
      p0_h1_i_q  <= b0_h1_i;
      p0_h1_q_q  <= b0_h1_q;
      p0_c1_i_q  <= b0_c1_i;
      p0_c1_q_q  <= b0_c1_q;
      p0_c2_i_q  <= b0_c2_i;
      p0_c2_q_q  <= b0_c2_q;
      p0_c3_i_q  <= b0_c3_i;
      p0_c3_q_q  <= b0_c3_q;

      p1_flags_q <= p0_flags_q;
      p1_cell_q  <= p0_cell_q;
      p1_index_q <= p0_index_q;
      p1_t_q     <= p0_t_q;
      p1_h1_i_q  <= p0_h1_i_q;
      p1_h1_q_q  <= p0_h1_q_q;
      p1_c1_i_q  <= p0_c1_i_q;
      p1_c1_q_q  <= p0_c1_q_q;
      p1_u_i_q   <= sat_operand(u_i);
      p1_u_q_q   <= sat_operand(u_q);

      p2_flags_q <= p1_flags_q;
      p2_cell_q  <= p1_cell_q;
      p2_index_q <= p1_index_q;
      p2_t_q     <= p1_t_q;
      p2_h1_i_q  <= p1_h1_i_q;
      p2_h1_q_q  <= p1_h1_q_q;
      p2_v_i_q   <= sat_operand(v_i);
      p2_v_q_q   <= sat_operand(v_q);

      p3_flags_q <= p2_flags_q;
      p3_cell_q  <= p2_cell_q;
      p3_index_q <= p2_index_q;
      p3_h_i_q   <= half_sat(w_i);
      p3_h_q_q   <= half_sat(w_q);
    end
  end

endmodule
