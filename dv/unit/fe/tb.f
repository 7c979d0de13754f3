+incdir+rtl/include
+incdir+rtl/fe
rtl/common/dln_fifo.v
rtl/common/dln_cordic.v
rtl/fe/dln_fe_farrow.v
rtl/fe/dln_fe.v
dv/sva/dln_fe_sva.sv
dv/unit/fe/tb_fe.sv
