+incdir+rtl/include
rtl/common/dln_ram_sp.v
rtl/common/dln_ram_flops.v
rtl/trk/dln_trk_search.v
rtl/trk/dln_trk.v
dv/sva/dln_trk_sva.sv
dv/unit/trk/tb_trk.sv
