// Look-ahead prefetch of one carrier list from its table RAM
module dln_pmap_list #(
    parameter integer ADDR_W = 11,
    parameter integer DEPTH  = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clr,

    // LIST SETUP
    input wire [ADDR_W:0] length,

    // TABLE RAM
    output wire              rd_req,
    output wire [ADDR_W-1:0] rd_addr,
    input  wire              rd_grant,
    input  wire [      14:0] rd_data,

    // HEAD
    output wire        head_valid,
    output wire [14:0] head_carrier,
    input  wire        head_pop,
    output wire        head_final
);

  localparam integer COUNT_W = $clog2(DEPTH) + 1;

  reg  [   ADDR_W:0] list_index_q;
  reg                list_inflight_q;
  reg  [COUNT_W-1:0] list_held_q;  // entries in the FIFO and the read in flight
  wire [COUNT_W-1:0] list_count;
  wire               list_in_ready;
  wire               list_space;
  wire               list_pop = head_valid && head_pop;

  // REQUEST
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH[COUNT_W-1:0];

  assign list_space = (list_held_q < DEPTH_COUNT);
  assign rd_req = !clr && (list_index_q < length) && list_space;
  assign rd_addr = list_index_q[ADDR_W-1:0];

  // Reset at a clock edge: the request and address reach the table RAM, whose
  // inputs must not move between the fall of rst_n and the next edge.
  always @(posedge clk) begin
    if (!rst_n || clr) begin
      list_index_q    <= {(ADDR_W + 1) {1'b0}};
      list_inflight_q <= 1'b0;
      list_held_q     <= {COUNT_W{1'b0}};
    end else begin
      list_inflight_q <= rd_grant;
      if (rd_grant) begin
        list_index_q <= list_index_q + 1'b1;
      end
      if (rd_grant && !list_pop) begin
        list_held_q <= list_held_q + 1'b1;
      end else if (list_pop && !rd_grant) begin
        list_held_q <= list_held_q - 1'b1;
      end
    end
  end

  // LOOK-AHEAD FIFO
  dln_fifo #(
      .WIDTH(15),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clr       (clr),
      .in_valid  (list_inflight_q),
      .in_ready  (list_in_ready),
      .in_data   (rd_data),
      .out_valid (head_valid),
      .out_ready (head_pop),
      .out_data  (head_carrier),
      .next_valid(),
      .next_data (),
      .count     (list_count)
  );

  // prefetch never exceeds the depth, and the occupancy is counted above
  wire unused_fifo = &{1'b0, list_in_ready, list_count};

  assign head_final = !head_valid && !list_inflight_q && (list_index_q >= length);

endmodule
