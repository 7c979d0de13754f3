+incdir+rtl/include
rtl/common/dln_fifo.v
rtl/common/dln_ram_flops.v
rtl/common/dln_ram_sp.v
rtl/fdi/dln_fdi_gen.v
rtl/fdi/dln_fdi_out.v
rtl/fdi/dln_fdi.v
dv/sva/dln_fdi_sva.sv
dv/unit/fdi/tb_fdi.sv
