// Checker that a table RAM's inputs hold from a fall of rst_n to the next clock edge.
module dln_table_ram_sva #(
    parameter int WIDTH  = 16,
    parameter int ADDR_W = 11
) (
    input logic              clk,
    input logic              rst_n,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wmask,
    input logic [ WIDTH-1:0] wdata
);

  localparam int PORT_W = 2 + ADDR_W + 2 * WIDTH;

  logic [PORT_W-1:0] port;
  assign port = {en, we, addr, wmask, wdata};

  // EDGE AND FALL BOOKKEEPING
  // Both counters are written with nonblocking assignments, so a fall in the
  // time step of an edge reads the count from before that edge and is never
  // taken as a fall between two edges.
  longint unsigned   edge_count = 0;
  longint unsigned   fall_count = '1;
  logic [PORT_W-1:0] fall_port;

  always @(posedge clk) edge_count <= edge_count + 1;

  // The async-reset flops have not updated yet when this block runs, so the
  // port is taken as it was before the fall.
  always @(negedge rst_n) begin
    fall_count <= edge_count;
    fall_port  <= port;
  end

  // PROPERTY
  a_port_held_at_reset :
  assert property (@(posedge clk) (fall_count == edge_count) |-> (port === fall_port))
  else
    $error(
        "table RAM input moved after rst_n fell: en %b we %b addr 0x%0h data 0x%0h, was en %b we %b addr 0x%0h data 0x%0h",
        en,
        we,
        addr,
        wdata,
        fall_port[PORT_W-1],
        fall_port[PORT_W-2],
        fall_port[2*WIDTH+:ADDR_W],
        fall_port[0+:WIDTH]
    );

  c_fall_between_edges :
  cover property (@(posedge clk) (fall_count == edge_count) && fall_port[PORT_W-1]);

endmodule

bind dln_pmap dln_table_ram_sva #(
    .WIDTH (16),
    .ADDR_W(DLN_CP_ADDR_W)
) u_cp_ram_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (u_cp_ram.en),
    .we   (u_cp_ram.we),
    .addr (u_cp_ram.addr),
    .wmask(u_cp_ram.wmask),
    .wdata(u_cp_ram.wdata)
);

bind dln_pmap dln_table_ram_sva #(
    .WIDTH (16),
    .ADDR_W(DLN_TR_ADDR_W)
) u_tr_ram_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (u_tr_ram.en),
    .we   (u_tr_ram.we),
    .addr (u_tr_ram.addr),
    .wmask(u_tr_ram.wmask),
    .wdata(u_tr_ram.wdata)
);

bind dln_sig dln_table_ram_sva #(
    .WIDTH (SIG_W),
    .ADDR_W(SIG_ADDR_W)
) u_sig_ram_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (u_sig_ram.en),
    .we   (u_sig_ram.we),
    .addr (u_sig_ram.addr),
    .wmask(u_sig_ram.wmask),
    .wdata(u_sig_ram.wdata)
);

// the preamble carrier map is a flop array written in 32-bit words
bind dln_sig dln_table_ram_sva #(
    .WIDTH (32),
    .ADDR_W(5)
) u_map_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (tbl_grant && tbl_is_map),
    .we   (tbl_grant && tbl_is_map && tbl_we),
    .addr (tbl_addr[6:2]),
    .wmask({32{1'b1}}),
    .wdata(tbl_wdata)
);
