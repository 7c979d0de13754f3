// APB4 protocol checker for the dln_top control port.
module dln_apb_checker #(
    parameter int MAX_WAIT = 16
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic        m_axis_tvalid
);

  // ADDRESS CLASSES
  function automatic logic is_register(input logic [15:0] addr);
    logic [15:0] word;
    word = {addr[15:2], 2'b00};
    is_register = (word <= 16'h0010) ||
                  (word >= 16'h0040 && word <= 16'h007C) ||
                  (word >= 16'h0100 && word <= 16'h0140) ||
                  (word >= 16'h0200 && word <= 16'h0230) ||
                  (word >= 16'h0240 && word <= 16'h0268);
  endfunction

  // a CTRL write takes one wait state more than other register accesses
  function automatic logic is_ctrl_write(input logic [15:0] addr, input logic write);
    is_ctrl_write = write && ({addr[15:2], 2'b00} == 16'h0004);
  endfunction

  // AUXILIARY STATE
  logic        setup_q;  // previous cycle was a setup phase
  logic        stall_q;  // previous cycle was an access phase without pready
  logic [ 4:0] wait_count_q;  // stalled access cycles of this transfer
  logic [15:0] paddr_q;
  logic        pwrite_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;
  logic [ 2:0] pprot_q;
  logic [ 1:0] release_edges_q;  // rising edges since rst_n rose, saturating
  logic        window_setup_q;  // previous cycle was a setup phase in the reset window
  logic        window_stall_q;  // previous cycle stalled a register access of the reset window
  logic        window_transfer_q;  // the current transfer's setup phase lay in the reset window

  // The first rising edge of a run is left out of the reset check, because a simulation that
  // starts from random state applies the reset on that edge.
  logic        first_edge_q = 1'b0;
  always_ff @(posedge clk) first_edge_q <= 1'b1;

  wire [55:0] request = {paddr, pwrite, pwdata, pstrb, pprot};
  wire setup = psel && !penable;
  wire access = psel && penable;
  wire stall = access && !pready;
  wire complete = access && pready;
  wire first_access = access && setup_q;

  // The setup phases sampled on the second and third rising edges after rst_n rises lie in the
  // first two cycles after the release, where a register access may take one wait state.
  wire reset_window = (release_edges_q == 2'd1) || (release_edges_q == 2'd2);
  wire window_first_stall = first_access && window_setup_q && is_register(paddr) && !is_ctrl_write(paddr, pwrite) &&
      !pready;
  wire ctrl_access = access && is_ctrl_write(paddr, pwrite);
  wire request_stable = (paddr == paddr_q) && (pwrite == pwrite_q) && (pwdata == pwdata_q) &&
      (pstrb == pstrb_q) && (pprot == pprot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q         <= 1'b0;
      stall_q         <= 1'b0;
      wait_count_q    <= '0;
      release_edges_q <= '0;
      window_setup_q  <= 1'b0;
      window_stall_q  <= 1'b0;
      window_transfer_q <= 1'b0;
      paddr_q         <= '0;
      pwrite_q        <= 1'b0;
      pwdata_q        <= '0;
      pstrb_q         <= '0;
      pprot_q         <= '0;
    end else begin
      setup_q        <= setup;
      stall_q        <= stall;
      window_setup_q <= setup && reset_window;
      window_stall_q <= window_first_stall;
      if (setup) window_transfer_q <= reset_window;
      paddr_q        <= paddr;
      pwrite_q       <= pwrite;
      pwdata_q       <= pwdata;
      pstrb_q        <= pstrb;
      pprot_q        <= pprot;
      if (release_edges_q != 2'd3) release_edges_q <= release_edges_q + 2'd1;
      if (stall) begin
        if (wait_count_q != 5'h1F) wait_count_q <= wait_count_q + 5'd1;
      end else begin
        wait_count_q <= '0;
      end
    end
  end

`ifdef FORMAL
  // A proof starts in reset.
  logic formal_started = 1'b0;
  always_ff @(posedge clk) formal_started <= 1'b1;

  req_reset_first :
  assume property (@(posedge clk) formal_started || !rst_n);

`ifdef DLN_APB_RESET_GAP
  // The first setup phase falls no earlier than cycle DLN_APB_RESET_GAP after the release: 1 and
  // 2 start inside the reset window, 3 starts just after it.
  req_reset_gap :
  assume property (@(posedge clk) (release_edges_q >= 2'(`DLN_APB_RESET_GAP)) || !psel);
`endif

  // Both a wait state inside the reset window and a completed access after it are reachable.
  reach_window_wait :
  cover property (@(posedge clk) rst_n && window_stall_q && pready);

  reach_access_after_window :
  cover property (@(posedge clk) rst_n && (release_edges_q == 2'd3) && setup_q && access && pready);
`endif

  // ONE-EXPRESSION FORM
  // Each rule is one expression; requester rules are assumptions for a proof.
  wire rule_enable_needs_select = !penable || psel;
  wire rule_setup_then_access = !setup_q || (access && request_stable);
  wire rule_stable_while_stalled = !stall_q || (access && request_stable);
  wire rule_access_after_setup = !access || setup_q || stall_q;
  wire rule_no_strobe_on_read = !psel || pwrite || (pstrb == 4'h0);
  wire rule_no_setup_at_release = !setup || (release_edges_q != 2'd0);
  wire rule_register_no_wait = !first_access || !is_register(paddr) || is_ctrl_write(paddr, pwrite) || pready ||
      window_setup_q;
  // a CTRL write completes with exactly one wait state, or with one or two in the reset window
  wire rule_ctrl_one_wait = !ctrl_access || ((wait_count_q == 5'd0) ? !pready :
                                             (wait_count_q == 5'd1) ? (pready || window_transfer_q) : pready);
  wire rule_window_one_wait = !window_stall_q || pready;
  wire rule_wait_bound = !stall || (wait_count_q != 5'(MAX_WAIT));
  wire rule_error_read_zero = !complete || pwrite || !pslverr || (prdata == 32'h0);
  wire rule_quiet_in_reset = !first_edge_q || (!pready && !pslverr && !irq && !m_axis_tvalid);

`ifdef FORMAL
  req_enable_needs_select :
  assume property (@(posedge clk) !rst_n || rule_enable_needs_select);

  req_setup_then_access :
  assume property (@(posedge clk) !rst_n || rule_setup_then_access);

  req_stable_while_stalled :
  assume property (@(posedge clk) !rst_n || rule_stable_while_stalled);

  req_access_after_setup :
  assume property (@(posedge clk) !rst_n || rule_access_after_setup);

  req_no_strobe_on_read :
  assume property (@(posedge clk) !rst_n || rule_no_strobe_on_read);

  req_no_setup_at_release :
  assume property (@(posedge clk) !rst_n || rule_no_setup_at_release);

  resp_register_no_wait :
  assert property (@(posedge clk) !rst_n || rule_register_no_wait);

  resp_window_one_wait :
  assert property (@(posedge clk) !rst_n || rule_window_one_wait);

  resp_ctrl_one_wait :
  assert property (@(posedge clk) !rst_n || rule_ctrl_one_wait);

  resp_wait_bound :
  assert property (@(posedge clk) !rst_n || rule_wait_bound);

  resp_error_read_zero :
  assert property (@(posedge clk) !rst_n || rule_error_read_zero);

  resp_quiet_in_reset :
  assert property (@(posedge clk) rst_n || rule_quiet_in_reset);
`else
  int unsigned fail_count = 0;

  req_enable_needs_select :
  assert property (@(posedge clk) !rst_n || rule_enable_needs_select)
  else begin
    fail_count++;
    $error("APB: penable without psel");
  end

  req_setup_then_access :
  assert property (@(posedge clk) !rst_n || rule_setup_then_access)
  else begin
    fail_count++;
    $error("APB: setup phase not followed by the same request's access phase");
  end

  req_stable_while_stalled :
  assert property (@(posedge clk) !rst_n || rule_stable_while_stalled)
  else begin
    fail_count++;
    $error("APB: request changed or dropped during a wait state");
  end

  req_access_after_setup :
  assert property (@(posedge clk) !rst_n || rule_access_after_setup)
  else begin
    fail_count++;
    $error("APB: access phase without a setup phase");
  end

  req_no_strobe_on_read :
  assert property (@(posedge clk) !rst_n || rule_no_strobe_on_read)
  else begin
    fail_count++;
    $error("APB: pstrb not zero on a read");
  end

  req_no_setup_at_release :
  assert property (@(posedge clk) !rst_n || rule_no_setup_at_release)
  else begin
    fail_count++;
    $error("APB: setup phase in the cycle in which rst_n rises");
  end

  resp_register_no_wait :
  assert property (@(posedge clk) !rst_n || rule_register_no_wait)
  else begin
    fail_count++;
    $error("APB: wait state on a register access");
  end

  resp_window_one_wait :
  assert property (@(posedge clk) !rst_n || rule_window_one_wait)
  else begin
    fail_count++;
    $error("APB: more than one wait state on a register access in the reset window");
  end

  resp_ctrl_one_wait :
  assert property (@(posedge clk) !rst_n || rule_ctrl_one_wait)
  else begin
    fail_count++;
    $error("APB: CTRL write not completed after its one wait state");
  end

  resp_wait_bound :
  assert property (@(posedge clk) !rst_n || rule_wait_bound)
  else begin
    fail_count++;
    $error("APB: access longer than the wait-state bound");
  end

  resp_error_read_zero :
  assert property (@(posedge clk) !rst_n || rule_error_read_zero)
  else begin
    fail_count++;
    $error("APB: failed read returned nonzero data");
  end

  resp_quiet_in_reset :
  assert property (@(posedge clk) rst_n || rule_quiet_in_reset)
  else begin
    fail_count++;
    $error("APB: pready, pslverr, irq or m_axis_tvalid high during reset");
  end
`endif

`ifndef FORMAL
  // CONCURRENT FORM
  int unsigned seq_fail_count = 0;

  sva_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else begin
    seq_fail_count++;
    $error("APB SVA: penable without psel");
  end

  sva_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && !penable) |=> (psel && penable && $stable(request)))
  else begin
    seq_fail_count++;
    $error("APB SVA: setup phase not followed by the same request's access phase");
  end

  sva_stable_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && !pready) |=> (psel && penable && $stable(request)))
  else begin
    seq_fail_count++;
    $error("APB SVA: request changed or dropped during a wait state");
  end

  sva_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable) |-> $past(psel && !penable) || $past(psel && penable && !pready))
  else begin
    seq_fail_count++;
    $error("APB SVA: access phase without a setup phase");
  end

  sva_no_strobe_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !pwrite) |-> (pstrb == 4'h0))
  else begin
    seq_fail_count++;
    $error("APB SVA: pstrb not zero on a read");
  end

  sva_no_setup_at_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && !penable) |-> (release_edges_q != 2'd0))
  else begin
    seq_fail_count++;
    $error("APB SVA: setup phase in the cycle in which rst_n rises");
  end

  sva_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown({penable, pwrite, paddr}))
  else begin
    seq_fail_count++;
    $error("APB SVA: unknown request");
  end

  sva_response_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable) |-> !$isunknown(pready) && (!pready || !$isunknown(pslverr)))
  else begin
    seq_fail_count++;
    $error("APB SVA: unknown pready or pslverr in an access phase");
  end

  sva_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pready && !pwrite) |-> !$isunknown(prdata))
  else begin
    seq_fail_count++;
    $error("APB SVA: unknown read data");
  end

  sva_register_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((psel && !penable && !reset_window) ##1 (psel && penable && is_register(paddr) && !is_ctrl_write(paddr, pwrite)))
      |-> pready)
  else begin
    seq_fail_count++;
    $error("APB SVA: wait state on a register access");
  end

  sva_window_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((psel && !penable && reset_window) ##1 (psel && penable && is_register(paddr))) |->
      ##[0:1] pready)
  else begin
    seq_fail_count++;
    $error("APB SVA: more than one wait state on a register access in the reset window");
  end

  sva_ctrl_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((psel && !penable && !reset_window) ##1 (psel && penable && is_ctrl_write(paddr, pwrite)))
      |-> !pready ##1 pready)
  else begin
    seq_fail_count++;
    $error("APB SVA: CTRL write without exactly one wait state");
  end

  sva_ctrl_window_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((psel && !penable && reset_window) ##1 (psel && penable && is_ctrl_write(paddr, pwrite))) |->
      !pready ##[1:2] pready)
  else begin
    seq_fail_count++;
    $error("APB SVA: CTRL write in the reset window without one or two wait states");
  end

  sva_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && !penable) |-> ##[1:MAX_WAIT+1] (psel && penable && pready))
  else begin
    seq_fail_count++;
    $error("APB SVA: access longer than the wait-state bound");
  end

  sva_error_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (psel && penable && pready && !pwrite && pslverr) |-> (prdata == 32'h0))
  else begin
    seq_fail_count++;
    $error("APB SVA: failed read returned nonzero data");
  end

  sva_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n && first_edge_q) |-> !pready && !pslverr && !irq && !m_axis_tvalid)
  else begin
    seq_fail_count++;
    $error("APB SVA: pready, pslverr, irq or m_axis_tvalid high during reset");
  end

  sva_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq, m_axis_tvalid}))
  else begin
    seq_fail_count++;
    $error("APB SVA: unknown irq or m_axis_tvalid");
  end

  // COVER
  cover_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  cover_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

  cover_window_wait :
  cover property (@(posedge clk) disable iff (!rst_n) window_first_stall);

  cover_ctrl_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_access && !pready);
`endif

endmodule
