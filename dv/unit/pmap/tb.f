+incdir+rtl/include
rtl/common/dln_fifo.v
rtl/common/dln_cordic.v
rtl/common/dln_serial_product.v
rtl/common/dln_ram_sp.v
rtl/common/dln_ram_flops.v
rtl/pmap/dln_pmap_lfsr.v
rtl/pmap/dln_pmap_list.v
rtl/pmap/dln_pmap_read.v
rtl/pmap/dln_pmap_turn.v
rtl/pmap/dln_pmap_setup.v
rtl/pmap/dln_pmap_type.v
rtl/pmap/dln_pmap_sym.v
rtl/pmap/dln_pmap.v
dv/sva/dln_pmap_sva.sv
dv/sva/dln_serial_product_sva.sv
dv/sva/dln_table_ram_sva.sv
dv/unit/pmap/tb_pmap.sv
