+incdir+rtl/include
rtl/common/dln_cordic.v
rtl/gi/dln_gi_corr.v
rtl/gi/dln_gi.v
dv/sva/dln_gi_sva.sv
dv/unit/gi/tb_gi.sv
