+define+DLN_FFT_MAX_LOG2=13
+define+DLN_GATE_LEVEL
+incdir+dv/top
dv/top/dln_tb_if.sv
dv/top/dln_tb_pkg.sv
dv/top/dln_tb_env_pkg.sv
dv/top/tb.sv
