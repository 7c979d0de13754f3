-f rtl/dln_large.f
+incdir+dv/top
dv/top/dln_tb_if.sv
dv/top/dln_tb_pkg.sv
dv/top/dln_tb_env_pkg.sv
dv/top/tb.sv
