+incdir+rtl/include
rtl/common/dln_cordic.v
dv/unit/cordic/tb_cordic.sv
