+incdir+rtl/include
+incdir+rtl/fe
+define+DLN_FFT_MAX_LOG2=15
rtl/common/dln_cordic.v
rtl/common/dln_fifo.v
rtl/common/dln_ram_flops.v
rtl/common/dln_ram_sp.v
rtl/common/dln_rst_sync.v
rtl/common/dln_serial_product.v
rtl/fe/dln_fe.v
rtl/fe/dln_fe_farrow.v
rtl/pre/dln_pre.v
rtl/pre/dln_pre_banks.v
rtl/pre/dln_pre_cmul.v
rtl/pre/dln_pre_detect.v
rtl/sig/dln_sig.v
rtl/gi/dln_gi.v
rtl/gi/dln_gi_corr.v
rtl/sync/dln_sync.v
rtl/sync/dln_sync_rate.v
rtl/sync/dln_sync_nearest.v
rtl/sync/dln_sync_arrival.v
rtl/sync/dln_sync_frame.v
rtl/sync/dln_sync_miss.v
rtl/sync/dln_sync_gap.v
rtl/sync/dln_sync_slots.v
rtl/fft/dln_fft.v
rtl/fft/dln_fft_butterfly.v
rtl/fft/dln_fft_engine.v
rtl/pmap/dln_pmap.v
rtl/pmap/dln_pmap_lfsr.v
rtl/pmap/dln_pmap_list.v
rtl/pmap/dln_pmap_read.v
rtl/pmap/dln_pmap_setup.v
rtl/pmap/dln_pmap_turn.v
rtl/pmap/dln_pmap_type.v
rtl/pmap/dln_pmap_sym.v
rtl/chest/dln_chest.v
rtl/chest/dln_chest_div.v
rtl/chest/dln_chest_eq.v
rtl/chest/dln_chest_interp.v
rtl/chest/dln_chest_pilot.v
rtl/trk/dln_trk.v
rtl/trk/dln_trk_turn.v
rtl/trk/dln_trk_search.v
rtl/trk/dln_trk_pair.v
rtl/trk/dln_trk_eval.v
rtl/trk/dln_trk_mer.v
rtl/fdi/dln_fdi.v
rtl/fdi/dln_fdi_gen.v
rtl/fdi/dln_fdi_out.v
rtl/csr/dln_csr.v
rtl/csr/dln_csr_counter.v
rtl/dln_top.v
