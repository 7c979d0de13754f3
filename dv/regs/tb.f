-f rtl/dln_large.f
+define+TB_FFT_MAX_LOG2=15
dv/sva/dln_apb_checker.sv
dv/sva/dln_table_ram_sva.sv
dv/regs/tb_regs.sv
