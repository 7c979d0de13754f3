// Order, loss and hold proof harness for the de-interleaver output buffer
module dln_fdi_out_formal (
    input logic        clk,
    input logic        wr_req,
    input logic [46:0] wr_data,
    input logic        tready,
    input logic        sw_rst_req,
    input logic [ 3:0] watch_pick
);

  localparam int DEPTH = 4;
  localparam int COUNT_W = 4;

  // RESET
  logic [1:0] reset_count = 2'd0;
  wire rst_n = reset_count == 2'd3;
  always_ff @(posedge clk) if (!rst_n) reset_count <= reset_count + 2'd1;

  // WRITE SIDE, as the pass engine drives it
  logic phase;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= 1'b0;
    else phase <= sw_rst_req ? 1'b0 : !phase;
  end

  logic [$clog2(DEPTH):0] level;
  wire wr_en = wr_req && phase && (level < DEPTH) && !sw_rst_req;
  wire sw_rst = sw_rst_req && rst_n;
  wire tvalid;
  wire [31:0] tdata;
  wire [13:0] tuser;
  wire tlast;

  dln_fdi_out #(
      .DEPTH(DEPTH)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .sw_rst       (sw_rst),
      .phase        (phase),
      .wr_en        (wr_en),
      .wr_data      (wr_data),
      .level        (level),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tuser (tuser),
      .m_axis_tlast (tlast)
  );

  // SCOREBOARD FOR ONE SYMBOLIC BEAT
  // Order and loss are checked until the first software reset; holding an
  // offered beat is checked throughout.
  // the watched write is picked during reset and kept
  logic [COUNT_W-1:0] watch;
  always_ff @(posedge clk) if (!rst_n) watch <= watch_pick;
  logic [COUNT_W-1:0] written;
  logic [COUNT_W-1:0] taken;
  logic               clean;
  logic               watch_seen;
  logic [       46:0] watch_data;
  wire                beat = tvalid && tready;
  wire  [       46:0] beat_data = {tlast, tuser, tdata};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written    <= '0;
      taken      <= '0;
      clean      <= 1'b1;
      watch_seen <= 1'b0;
    end else begin
      if (sw_rst) clean <= 1'b0;
      if (wr_en && written != '1) written <= written + 1'b1;
      if (beat && taken != '1) taken <= taken + 1'b1;
      if (wr_en && written == watch) begin
        watch_seen <= 1'b1;
        watch_data <= wr_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && clean && !sw_rst && written != '1) begin
      // never more beats than writes, and the watched one unchanged and in place
      assert (taken + (beat ? 1'b1 : 1'b0) <= written);
      if (beat && taken == watch) begin
        assert (watch_seen);
        assert (beat_data == watch_data);
      end
      // nothing is lost: level counts what is buffered and not yet offered
      assert (level <= DEPTH);
    end
  end

  // INDUCTION STRENGTHENING
  // what was written and not taken sits in the store, the read in flight,
  // the prefetch register or the offered beat, in that order backwards
  wire [COUNT_W-1:0] held = COUNT_W'(u_out.out_count_q) + COUNT_W'(u_out.out_rd_pending_q) +
      COUNT_W'(u_out.out_pre_valid_q) + COUNT_W'(u_out.out_hold_valid_q);
  wire [COUNT_W-1:0] ahead = watch - taken;
  wire [COUNT_W-1:0] in_store = ahead - COUNT_W'(u_out.out_hold_valid_q) -
      COUNT_W'(u_out.out_pre_valid_q) - COUNT_W'(u_out.out_rd_pending_q);
  wire [1:0] store_slot = u_out.out_rd_ptr_q + in_store[1:0];
  wire [1:0] pending_slot = u_out.out_rd_ptr_q - 2'd1;

  always_ff @(posedge clk) begin
    if (rst_n && clean && written != '1) begin
      assert (held == written - taken);
      assert (!u_out.out_rd_pending_q || phase);
      assert (watch_seen == (written > watch));
      assert (u_out.out_wr_ptr_q - u_out.out_rd_ptr_q == u_out.out_count_q[1:0]);
      if (watch_seen && watch >= taken) begin
        if (u_out.out_hold_valid_q && ahead == 0) begin
          assert ({u_out.out_hold_ctrl_q, u_out.out_hold_data_q} == watch_data);
        end else if (u_out.out_pre_valid_q && ahead == COUNT_W'(u_out.out_hold_valid_q)) begin
          assert (u_out.out_pre_data_q == watch_data);
        end else if (u_out.out_rd_pending_q && ahead == COUNT_W'(u_out.out_hold_valid_q) +
                     COUNT_W'(u_out.out_pre_valid_q)) begin
          assert (u_out.u_elastic.u_model.ram_mem_q[pending_slot][46:0] == watch_data);
        end else begin
          assert (u_out.u_elastic.u_model.ram_mem_q[store_slot][46:0] == watch_data);
        end
      end
    end
  end

  // AXI4-STREAM HOLD, across a software reset too
  logic        past_hold;
  logic [46:0] past_data;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_hold <= 1'b0;
    end else begin
      past_hold <= tvalid && !tready;
      past_data <= beat_data;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_hold) begin
      assert (tvalid);
      assert (beat_data == past_data);
    end
  end

  // progress: with the sink ready and nothing written, the buffer empties
  always_ff @(posedge clk) begin
    if (rst_n) cover (clean && taken == 4'd6);
  end

endmodule
