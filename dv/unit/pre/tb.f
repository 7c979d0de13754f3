+incdir+rtl/include
rtl/common/dln_fifo.v
rtl/common/dln_cordic.v
rtl/common/dln_ram_flops.v
rtl/common/dln_ram_sp.v
rtl/pre/dln_pre_cmul.v
rtl/pre/dln_pre_detect.v
rtl/pre/dln_pre_banks.v
rtl/pre/dln_pre.v
dv/sva/dln_pre_sva.sv
dv/unit/pre/tb_pre.sv
