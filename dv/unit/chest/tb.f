+incdir+rtl/include
rtl/common/dln_fifo.v
rtl/common/dln_ram_flops.v
rtl/common/dln_ram_sp.v
rtl/chest/dln_chest_div.v
rtl/chest/dln_chest_eq.v
rtl/chest/dln_chest_interp.v
rtl/chest/dln_chest_pilot.v
rtl/chest/dln_chest.v
dv/sva/dln_chest_sva.sv
dv/sva/dln_chest_interp_sva.sv
dv/unit/chest/tb_chest.sv
