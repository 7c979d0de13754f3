+incdir+rtl/include
+define+DLN_TB_SMALL
rtl/csr/dln_csr_counter.v
rtl/csr/dln_csr.v
dv/sva/dln_apb_checker.sv
dv/sva/dln_csr_sva.sv
dv/unit/csr/tb_csr.sv
