// Carrier type of the pilot mapper, by the first rule that matches
module dln_pmap_type (
    input  wire       p2,
    input  wire       first,
    input  wire       last,
    input  wire       sp_hit,
    input  wire       p2_hit,
    input  wire       cp_hit,
    input  wire       tr_hit,
    output reg  [2:0] car_type,
    output reg  [1:0] boost
);

  `include "dln_defs.vh"

  always @(*) begin
    car_type = DLN_CT_DATA;
    boost = 2'd0;
    if (p2) begin
      if (p2_hit || last) begin
        car_type = DLN_CT_P2;
        boost = DLN_BOOST_P2[1:0];
      end else if (cp_hit) begin
        car_type = DLN_CT_CP;
        boost = DLN_BOOST_CP[1:0];
      end else if (tr_hit) begin
        car_type = DLN_CT_TR;
      end
    end else begin
      if (first || last) begin
        car_type = DLN_CT_EDGE;
        boost = DLN_BOOST_EDGE[1:0];
      end else if (sp_hit) begin
        car_type = DLN_CT_SP;
        boost = DLN_BOOST_SP[1:0];
      end else if (cp_hit) begin
        car_type = DLN_CT_CP;
        boost = DLN_BOOST_CP[1:0];
      end else if (tr_hit) begin
        car_type = DLN_CT_TR;
      end
    end
  end

endmodule
