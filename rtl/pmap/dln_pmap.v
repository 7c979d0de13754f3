// Pilot mapper: carrier typing of the work buffer and the CP and TR tables
module dln_pmap #(
    parameter integer FFT_MAX_LOG2 = 15
) (
    input wire clk,
    input wire rst_n,
    input wire sw_rst,

    input wire [32*18-1:0] cfg_sym0,
    input wire [32*18-1:0] cfg_sym1,

    // TABLE PORT
    input  wire        tbl_req,
    input  wire        tbl_we,
    input  wire [15:0] tbl_addr,
    input  wire [31:0] tbl_wdata,
    output reg         tbl_ack,
    output reg  [31:0] tbl_rdata,

    // WORK BUFFER
    input  wire        fft_work_valid,
    input  wire [47:0] fft_work_desc,
    input  wire        fft_work_abort,
    input  wire        fft_drop,
    input  wire        fft_take,
    input  wire [ 6:0] sync_slot_cancel,
    output wire        fft_rd_en,
    output wire [14:0] fft_rd_addr,
    input  wire [23:0] fft_rd_data,
    output wire        pmap_work_done,

    // FILL OF THE OTHER BUFFER
    input wire        sync_fill_valid,
    input wire [14:0] sync_fill_addr,

    // INTEGER SEARCH ACCESS
    input  wire        trk_search_active,
    input  wire        trk_rd_en,
    input  wire [14:0] trk_rd_addr,
    input  wire        trk_cp_en,
    input  wire [10:0] trk_cp_addr,
    output reg  [15:0] pmap_cp_data,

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
    output wire [32:0] pm_desc,

    // EVENTS
    output wire        pmap_late,
    output wire [11:0] pmap_late_sym,
    output wire        pmap_drop_sym,
    output wire        pmap_drop_end,
    output wire [15:0] pmap_drop_cells,
    output wire        pmap_drop_bank,
    output wire        pmap_drop_held,
    output wire        pmap_count_err,
    output wire        pmap_cfg_err,
    output wire        pmap_cfg_bank,
    output wire [ 5:0] pmap_cfg_cause,

    // SYMBOLS IN FLIGHT
    output wire        pmap_own,
    output wire [ 6:0] pmap_slot_free
);

  `include "dln_defs.vh"
  `include "dln_regs.vh"
  `include "dln_limits.vh"

  localparam integer LIST_DEPTH = 4;
  localparam [3:0] TBL_URGENT = 4'd4;  // cycles a table request yields to the prefetch

  // SYMBOL SEQUENCER
  wire sym_rd_en;
  wire [14:0] sym_rd_addr;
  wire list_clr;
  wire [11:0] cp_length;
  wire [9:0] tr_length;
  wire cp_head_valid;
  wire [14:0] cp_head_carrier;
  wire cp_head_final;
  wire cp_head_pop;
  wire tr_head_valid;
  wire [14:0] tr_head_carrier;
  wire tr_head_final;
  wire tr_head_pop;

  // TABLE RAMS
  wire cp_ram_en;
  wire cp_ram_we;
  wire [DLN_CP_ADDR_W-1:0] cp_ram_addr;
  wire [15:0] cp_ram_wdata;
  wire [15:0] cp_ram_rdata;
  wire tr_ram_en;
  wire tr_ram_we;
  wire [DLN_TR_ADDR_W-1:0] tr_ram_addr;
  wire [15:0] tr_ram_wdata;
  wire [15:0] tr_ram_rdata;

  // LIST PREFETCH
  wire cp_list_req;
  wire [DLN_CP_ADDR_W-1:0] cp_list_addr;
  wire cp_list_grant;
  wire tr_list_req;
  wire [DLN_TR_ADDR_W-1:0] tr_list_addr;
  wire tr_list_grant;

  // TABLE ARBITRATION
  reg tbl_stage1_q;
  reg tbl_stage1_cp_q;
  reg tbl_stage1_tr_q;
  reg [3:0] tbl_wait_q;
  reg trk_cp_stage1_q;

  wire search = trk_search_active;
  wire tbl_is_cp = (tbl_addr[15:13] == DLN_TBL_CP_BASE[15:13]);
  wire tbl_is_tr = (tbl_addr[15:12] == DLN_TBL_TR_BASE[15:12]);
  wire tbl_open = tbl_req && !tbl_stage1_q && !tbl_ack;
  wire tbl_urgent = (tbl_wait_q >= TBL_URGENT);
  wire tbl_cp_grant = tbl_open && tbl_is_cp && (search ? !trk_cp_en : (!cp_list_req || tbl_urgent));
  wire tbl_tr_grant = tbl_open && tbl_is_tr && (!tr_list_req || tbl_urgent);
  wire tbl_none_grant = tbl_open && !tbl_is_cp && !tbl_is_tr;
  wire tbl_grant = tbl_cp_grant || tbl_tr_grant || tbl_none_grant;

  assign cp_list_grant = !search && cp_list_req && !tbl_cp_grant;
  assign tr_list_grant = tr_list_req && !tbl_tr_grant;

  wire cp_path_read = cp_list_grant || (search && trk_cp_en);

  assign cp_ram_en = tbl_cp_grant || cp_path_read;
  assign cp_ram_we = tbl_cp_grant && tbl_we;
  assign cp_ram_addr  = !cp_path_read ? tbl_addr[2+:DLN_CP_ADDR_W] :
                        search ? trk_cp_addr[DLN_CP_ADDR_W-1:0] : cp_list_addr;
  assign cp_ram_wdata = tbl_wdata[15:0];

  assign tr_ram_en = tbl_tr_grant || tr_list_grant;
  assign tr_ram_we = tbl_tr_grant && tbl_we;
  assign tr_ram_addr = tr_list_grant ? tr_list_addr : tbl_addr[2+:DLN_TR_ADDR_W];
  assign tr_ram_wdata = {1'b0, tbl_wdata[14:0]};

  // table answer two cycles after the grant
  // Reset at a clock edge: the grant that these flops decide reaches the CP and
  // TR RAM inputs, which must not move between the fall of rst_n and the next edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_stage1_q    <= 1'b0;
      tbl_stage1_cp_q <= 1'b0;
      tbl_stage1_tr_q <= 1'b0;
      tbl_wait_q      <= 4'd0;
      tbl_ack         <= 1'b0;
      tbl_rdata       <= 32'd0;
      trk_cp_stage1_q <= 1'b0;
      pmap_cp_data    <= 16'd0;
    end else begin
      tbl_stage1_q    <= tbl_grant;
      tbl_stage1_cp_q <= tbl_cp_grant && !tbl_we;
      tbl_stage1_tr_q <= tbl_tr_grant && !tbl_we;
      tbl_ack         <= tbl_stage1_q;
      if (tbl_stage1_q) begin
        tbl_rdata <= tbl_stage1_cp_q ? {16'd0, cp_ram_rdata} :
                     tbl_stage1_tr_q ? {17'd0, tr_ram_rdata[14:0]} : 32'd0;
      end
      if (tbl_grant || !tbl_open) begin
        tbl_wait_q <= 4'd0;
      end else if (!tbl_urgent) begin
        tbl_wait_q <= tbl_wait_q + 4'd1;
      end
      trk_cp_stage1_q <= search && trk_cp_en;
      if (trk_cp_stage1_q) begin
        pmap_cp_data <= cp_ram_rdata;
      end
    end
  end

  dln_ram_sp #(
      .WIDTH(16),
      .DEPTH(DLN_CP_MAX)
  ) u_cp_ram (
      .clk  (clk),
      .en   (cp_ram_en),
      .we   (cp_ram_we),
      .addr (cp_ram_addr),
      .wmask({16{1'b1}}),
      .wdata(cp_ram_wdata),
      .rdata(cp_ram_rdata)
  );

  // TR list is 4,096 bits in the small build, so the wrapper keeps it in flops
  dln_ram_sp #(
      .WIDTH(16),
      .DEPTH(DLN_TR_MAX)
  ) u_tr_ram (
      .clk  (clk),
      .en   (tr_ram_en),
      .we   (tr_ram_we),
      .addr (tr_ram_addr),
      .wmask({16{1'b1}}),
      .wdata(tr_ram_wdata),
      .rdata(tr_ram_rdata)
  );

  // LISTS
  dln_pmap_list #(
      .ADDR_W(DLN_CP_ADDR_W),
      .DEPTH (LIST_DEPTH)
  ) u_cp_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (list_clr),
      .length      (cp_length[DLN_CP_ADDR_W:0]),
      .rd_req      (cp_list_req),
      .rd_addr     (cp_list_addr),
      .rd_grant    (cp_list_grant),
      .rd_data     (cp_ram_rdata[14:0]),
      .head_valid  (cp_head_valid),
      .head_carrier(cp_head_carrier),
      .head_pop    (cp_head_pop),
      .head_final  (cp_head_final)
  );

  dln_pmap_list #(
      .ADDR_W(DLN_TR_ADDR_W),
      .DEPTH (LIST_DEPTH)
  ) u_tr_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .clr         (list_clr),
      .length      (tr_length[DLN_TR_ADDR_W:0]),
      .rd_req      (tr_list_req),
      .rd_addr     (tr_list_addr),
      .rd_grant    (tr_list_grant),
      .rd_data     (tr_ram_rdata[14:0]),
      .head_valid  (tr_head_valid),
      .head_carrier(tr_head_carrier),
      .head_pop    (tr_head_pop),
      .head_final  (tr_head_final)
  );

  // SYMBOL SEQUENCER
  dln_pmap_sym #(
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_sym (
      .clk            (clk),
      .rst_n          (rst_n),
      .sw_rst         (sw_rst),
      .cfg_sym0       (cfg_sym0),
      .cfg_sym1       (cfg_sym1),
      .fft_work_valid (fft_work_valid),
      .fft_work_desc  (fft_work_desc),
      .fft_work_abort (fft_work_abort),
      .fft_drop       (fft_drop),
      .fft_take       (fft_take),
      .slot_cancel    (sync_slot_cancel),
      .rd_en          (sym_rd_en),
      .rd_addr        (sym_rd_addr),
      .fft_rd_data    (fft_rd_data),
      .work_done      (pmap_work_done),
      .hold           (trk_search_active),
      .sync_fill_valid(sync_fill_valid),
      .sync_fill_addr (sync_fill_addr),
      .list_clr       (list_clr),
      .cp_length      (cp_length),
      .tr_length      (tr_length),
      .cp_head_valid  (cp_head_valid),
      .cp_head_carrier(cp_head_carrier),
      .cp_head_final  (cp_head_final),
      .cp_head_pop    (cp_head_pop),
      .tr_head_valid  (tr_head_valid),
      .tr_head_carrier(tr_head_carrier),
      .tr_head_final  (tr_head_final),
      .tr_head_pop    (tr_head_pop),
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
      .pm_desc        (pm_desc),
      .late           (pmap_late),
      .late_sym       (pmap_late_sym),
      .drop_sym       (pmap_drop_sym),
      .drop_end       (pmap_drop_end),
      .drop_cells     (pmap_drop_cells),
      .drop_bank      (pmap_drop_bank),
      .drop_held      (pmap_drop_held),
      .count_err      (pmap_count_err),
      .cfg_err        (pmap_cfg_err),
      .cfg_bank       (pmap_cfg_bank),
      .cfg_cause      (pmap_cfg_cause),
      .own            (pmap_own),
      .slot_free      (pmap_slot_free)
  );

  wire unused_tbl = &{1'b0, tbl_addr[1:0], tbl_addr[12:10], tbl_wdata[31:16], tr_ram_rdata[15], trk_cp_addr,
                      cp_length, tr_length};

  // READOUT PORT
  assign fft_rd_en   = search ? trk_rd_en : sym_rd_en;
  assign fft_rd_addr = search ? trk_rd_addr : sym_rd_addr;

endmodule
