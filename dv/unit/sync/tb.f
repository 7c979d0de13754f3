+incdir+rtl/include
rtl/sync/dln_sync_nearest.v
rtl/sync/dln_sync_arrival.v
rtl/sync/dln_sync_frame.v
rtl/sync/dln_sync_miss.v
rtl/sync/dln_sync_gap.v
rtl/sync/dln_sync_slots.v
rtl/sync/dln_sync_rate.v
rtl/sync/dln_sync.v
dv/sva/dln_sync_sva.sv
dv/sva/dln_slots_sva.sv
dv/unit/sync/tb_sync.sv
