+incdir+dv/top
dv/top/dln_tb_if.sv
dv/top/dln_tb_pkg.sv
dv/top/dln_tb_env_pkg.sv
dv/sva/dln_chest_interp_sva.sv
dv/sva/dln_chest_sva.sv
dv/sva/dln_csr_sva.sv
dv/sva/dln_fdi_sva.sv
dv/sva/dln_fe_sva.sv
dv/sva/dln_fft_sva.sv
dv/sva/dln_gi_sva.sv
dv/sva/dln_pmap_sva.sv
dv/sva/dln_pre_sva.sv
dv/sva/dln_serial_product_sva.sv
dv/sva/dln_sig_sva.sv
dv/sva/dln_sig_engine_sva.sv
dv/sva/dln_sync_sva.sv
dv/sva/dln_slots_sva.sv
dv/sva/dln_trk_sva.sv
dv/sva/dln_table_ram_sva.sv
dv/top/dln_tb_decisions.sv
dv/top/tb.sv
