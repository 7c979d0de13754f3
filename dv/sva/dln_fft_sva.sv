// Bank, alternation and ownership checks for dln_fft, bound into every instance.
module dln_fft_sva #(
    parameter int FFT_MAX_LOG2 = 15
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 sw_rst,
    input logic        [                   1:0] mode,
    input logic        [                   1:0] work_state,
    input logic                                 fill_sel,
    input logic                                 fill_valid,
    input logic                                 fill_buf,
    input logic                                 swap,
    input logic        [                   7:0] src_fill,
    input logic        [                   7:0] src_port,
    input logic        [                   7:0] src_engine,
    input logic                                 port_valid,
    input logic                                 port_dl,
    input logic                                 port_buf,
    input logic                                 eng_busy,
    input logic                                 eng_pre_mode,
    input logic                                 eng_done,
    input logic signed [                   6:0] eng_exp_acc,
    input logic        [                   3:0] eng_bank_en,
    input logic                                 eng_bank_we,
    input logic        [4*(FFT_MAX_LOG2-3)-1:0] eng_bank_addr,
    input logic        [                   2:0] eng_state,
    input logic        [                   2:0] eng_type,
    input logic signed [                   4:0] eng_s,
    input logic        [                   3:0] eng_log2,
    input logic                                 fft_work_valid,
    input logic        [                  47:0] work_desc,
    input logic        [                   1:0] sync_open,
    input logic                                 fft_tag,
    input logic                                 fft_work_abort,
    input logic                                 fft_drop,
    input logic                                 fft_take,
    input logic                                 take_now,
    input logic                                 take_abort,
    input logic                                 sync_miss_hold,
    input logic                                 work_done,
    input logic                                 fft_pre_active,
    input logic                                 fft_pre_done,
    input logic        [                   3:0] fft_cap_en
);

  localparam int BANK_AW = FFT_MAX_LOG2 - 3;
  localparam int WORDS = 1 << (FFT_MAX_LOG2 - 1);
  localparam logic [1:0] MODE_DL = 2'd0;
  localparam logic [1:0] MODE_TRACK = 2'd1;
  localparam logic [1:0] MODE_DRAIN = 2'd2;
  localparam logic [1:0] WORK_EMPTY = 2'd0;
  localparam logic [1:0] WORK_TRANSFORM = 2'd2;
  localparam logic [1:0] WORK_VALID = 2'd3;
  localparam logic [2:0] PASS_R4 = 3'd0;
  localparam logic [2:0] PASS_PRE = 3'd3;
  localparam logic [2:0] PASS_SCAN = 3'd4;
  localparam logic [2:0] ENG_SETUP = 3'd1;

  function automatic int digit_sum(input longint value);
    int sum = 0;
    for (int d = 0; d < 16; d++) sum += int'((value >> (2 * d)) & 3);
    return sum & 3;
  endfunction

  // Each bank's address, completed by the low digit that puts the word in
  // that bank, must give the four words of one butterfly pair.
  function automatic bit group_ok(input logic [4*(FFT_MAX_LOG2-3)-1:0] addr,
                                  input logic [2:0] ptype, input logic signed [4:0] s);
    int word [4];
    int z;
    int seen;
    int base;
    z = (ptype == PASS_R4) ? int'(s) - 1 : (ptype == PASS_PRE) ? int'(s) : 0;
    seen = 0;
    for (int k = 0; k < 4; k++) begin
      int high;
      high = int'(addr[BANK_AW*k+:BANK_AW]);
      word[k] = (high << 2) | ((k - digit_sum(high)) & 3);
    end
    base = word[0] & ~(3 << z);
    for (int k = 0; k < 4; k++) begin
      if ((word[k] & ~(3 << z)) != base) return 1'b0;
      seen |= 1 << ((word[k] >> z) & 3);
    end
    return seen == 15;
  endfunction

  // AUXILIARY STATE
  logic eng_read_q;
  logic eng_write_q;
  logic [1:0] mode_q;
  bit read_map[WORDS];
  bit write_map[WORDS];
  int pass_reads;
  int pass_writes;

  logic [1:0] waits_q;  // preambles started while the work symbol was pending
  localparam logic [1:0] WORK_PENDING = 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waits_q <= '0;
    end else if (sw_rst || work_state != WORK_PENDING) begin
      waits_q <= '0;
    end else if ($rose(fft_pre_active) && waits_q != 2'd3) begin
      waits_q <= waits_q + 2'd1;
    end
  end

  wire eng_access = |eng_bank_en;
  wire eng_read = eng_access && !eng_bank_we;
  wire eng_write = eng_access && eng_bank_we;
  wire sym_access = eng_access && !eng_pre_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_read_q  <= 1'b0;
      eng_write_q <= 1'b0;
      mode_q      <= MODE_DL;
    end else begin
      eng_read_q  <= eng_read && eng_type != PASS_SCAN;
      eng_write_q <= eng_write;
      mode_q      <= mode;
    end
  end

  // every word of a symbol pass is read once and written once
  always @(posedge clk) begin
    if (!rst_n || sw_rst || eng_state == ENG_SETUP || eng_done || !eng_busy) begin
      if (rst_n && !sw_rst && (eng_state == ENG_SETUP || eng_done) && pass_reads != 0) begin
        a_pass_complete :
        assert (pass_reads == (1 << (eng_log2 - 1)) && pass_writes == pass_reads)
        else $error("pass touched %0d words on read and %0d on write", pass_reads, pass_writes);
      end
      if (pass_reads != 0 || pass_writes != 0) begin
        foreach (read_map[w]) begin
          read_map[w]  = 1'b0;
          write_map[w] = 1'b0;
        end
      end
      pass_reads  = 0;
      pass_writes = 0;
    end else if (sym_access) begin
      for (int k = 0; k < 4; k++) begin
        int high;
        int w;
        high = int'(eng_bank_addr[BANK_AW*k+:BANK_AW]);
        w = (high << 2) | ((k - digit_sum(high)) & 3);
        if (eng_bank_we) begin
          a_write_once :
          assert (!write_map[w] && read_map[w])
          else $error("word %0d written twice or before its read", w);
          write_map[w] = 1'b1;
          pass_writes++;
        end else begin
          a_read_once :
          assert (!read_map[w])
          else $error("word %0d read twice in one pass", w);
          read_map[w] = 1'b1;
          pass_reads++;
        end
      end
    end
  end

  // BANKS
  genvar b;
  generate
    for (b = 0; b < 8; b++) begin : g_bank
      a_one_source :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {src_fill[b], src_port[b], src_engine[b]}
      ));
    end
  endgenerate

  a_four_banks :
  assert property (@(posedge clk) disable iff (!rst_n) eng_access |-> eng_bank_en == 4'hf);
  a_pair_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_access && eng_type != PASS_SCAN |-> group_ok(
      eng_bank_addr, eng_type, eng_s
  ));

  // ALTERNATION
  // Disable clauses take the software reset at its sampled value, so that both simulators leave out
  // the cycle it acts in. One of them reads a plain clause after the clock edge, where that cycle is checked.
  a_read_then_write :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) eng_read_q |-> !eng_read);
  a_write_then_read :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) eng_write_q |-> !eng_write);

  // OWNERSHIP
  a_fill_owns :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_buf == fill_sel);
  a_engine_owns :
  assert property (@(posedge clk) disable iff (!rst_n) sym_access |-> work_state == WORK_TRANSFORM);
  a_readout_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_valid && !port_dl |-> port_buf != fill_sel && mode != MODE_DL);
  a_delay_line_owns :
  assert property (@(posedge clk) disable iff (!rst_n) port_valid && port_dl |-> mode_q == MODE_DL);
  a_fill_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) fill_valid |-> mode_q == MODE_TRACK);
  a_capture_only_active :
  assert property (@(posedge clk) disable iff (!rst_n) |fft_cap_en |-> fft_pre_active);

  // WORK BUFFER HAND-OFF
  // as a_req_held in sig, the edge a software reset acts on is left out
  a_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
      fft_work_valid && !work_done && !swap && !take_abort |=> fft_work_valid);
  a_abort_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fft_work_abort |-> (fft_drop || fft_take) && !fft_work_valid);
  a_take_aborts :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) fft_take |-> fft_work_abort && !fft_drop);
  c_take_abort :
  cover property (@(posedge clk) disable iff (!rst_n) fft_take);
  a_drop_only_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) fft_drop |-> $past(swap));
  a_delay_line_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == MODE_DL && mode_q == MODE_DRAIN |-> $past(
      work_state
  ) == WORK_EMPTY || $past(
      sw_rst
  ));
  a_tracking_ends_by_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode == MODE_DL && mode_q == MODE_TRACK |-> $past(
      sw_rst
  ));

  // HELD SYMBOL
  a_held_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) work_desc[27] |-> !fft_work_valid);
  a_held_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) !(work_desc[27] && work_desc[25]));
  wire work_open = sync_open[work_desc[15]];
  a_release_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst))
      $fell(work_desc[27]) && !$past(swap) |-> $past(take_now) || !$past(work_open) && !$past(sync_miss_hold));
  a_tag_not_at_swap :
  assert property (@(posedge clk) disable iff (!rst_n) fft_tag |-> !$past(swap));
  c_held_released :
  cover property (@(posedge clk) fft_tag);
  c_held_dropped :
  cover property (@(posedge clk) swap && work_desc[27]);

  // PREAMBLE AND EXPONENT
  a_symbol_waits_one_preamble :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) waits_q <= 2'd1);
  a_pre_done_ends :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) fft_pre_done |-> !fft_pre_active);
  // a software reset ends the preamble transform without its done strobe, so the cycle after it is left out
  a_pre_active_until_done :
  assert property (@(posedge clk) disable iff (!rst_n || $sampled(sw_rst)) $fell(
      fft_pre_active
  ) && !$past(
      sw_rst
  ) |-> fft_pre_done);
  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n) eng_done |-> eng_exp_acc >= 0 && eng_exp_acc <= 31);

  c_abort :
  cover property (@(posedge clk) fft_work_abort);
  c_drop_in_transform :
  cover property (@(posedge clk) swap && work_state == WORK_TRANSFORM);
  c_drain :
  cover property (@(posedge clk) mode == MODE_DL && mode_q == MODE_DRAIN);

endmodule

bind dln_fft dln_fft_sva #(
    .FFT_MAX_LOG2(FFT_MAX_LOG2)
) u_fft_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .sw_rst        (sw_rst),
    .mode          (fft_mode_q),
    .work_state    (fft_work_state_q),
    .fill_sel      (fft_fill_sel_q),
    .work_desc     (fft_work_desc_q),
    .sync_open     (sync_open),
    .fft_tag       (fft_tag),
    .fill_valid    (fill_valid_q),
    .fill_buf      (fill_buf_q),
    .swap          (swap),
    .src_fill      (src_fill),
    .src_port      (src_port),
    .src_engine    (src_engine),
    .port_valid    (acc_valid_s1),
    .port_dl       (acc_dl_s1),
    .port_buf      (acc_buf_s1),
    .eng_busy      (eng_busy),
    .eng_pre_mode  (eng_pre_mode),
    .eng_done      (eng_done),
    .eng_exp_acc   (u_engine.eng_exp_q),
    .eng_bank_en   (eng_bank_en),
    .eng_bank_we   (eng_bank_we),
    .eng_bank_addr (eng_bank_addr),
    .eng_state     (u_engine.eng_state_q),
    .eng_type      (u_engine.eng_type_q),
    .eng_s         (u_engine.eng_s_q),
    .eng_log2      (u_engine.eng_log2_q),
    .fft_work_valid(fft_work_valid),
    .fft_work_abort(fft_work_abort),
    .fft_drop      (fft_drop),
    .fft_take      (fft_take),
    .take_now      (take_now),
    .take_abort    (take_abort),
    .sync_miss_hold(sync_miss_hold),
    .work_done     (work_done),
    .fft_pre_active(fft_pre_active),
    .fft_pre_done  (fft_pre_done),
    .fft_cap_en    (fft_cap_en)
);
