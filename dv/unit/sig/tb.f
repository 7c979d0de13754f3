+incdir+rtl/include
rtl/common/dln_ram_flops.v
rtl/common/dln_ram_sp.v
rtl/sig/dln_sig.v
dv/sva/dln_sig_sva.sv
dv/sva/dln_table_ram_sva.sv
dv/unit/sig/tb_sig.sv
