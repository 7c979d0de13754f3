+incdir+rtl/include
rtl/common/dln_ram_sp.v
rtl/common/dln_ram_flops.v
rtl/common/dln_serial_product.v
rtl/trk/dln_trk_turn.v
rtl/trk/dln_trk_search.v
rtl/trk/dln_trk_pair.v
rtl/trk/dln_trk_eval.v
rtl/trk/dln_trk_mer.v
rtl/common/dln_cordic.v
rtl/trk/dln_trk.v
dv/sva/dln_trk_sva.sv
dv/sva/dln_serial_product_sva.sv
dv/unit/trk/tb_trk.sv
