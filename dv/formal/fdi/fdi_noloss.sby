[tasks]
ready
burst
throttle
random
stall

[options]
ready: mode bmc
ready: depth 280
burst: mode bmc
burst: depth 352
throttle: mode bmc
throttle: depth 418
random: mode bmc
random: depth 328
stall: mode bmc
stall: depth 184

[engines]
abc bmc3

[script]
ready: read_slang -D DLN_FORMAL_READY -I include --top dln_fdi_formal dln_fifo.v dln_ram_flops.v dln_ram_sp.v dln_fdi_gen.v dln_fdi_out.v dln_fdi.v dln_fdi_formal.sv
burst: read_slang -D DLN_FORMAL_BURST -D DLN_FORMAL_SINK_END=344 -I include --top dln_fdi_formal dln_fifo.v dln_ram_flops.v dln_ram_sp.v dln_fdi_gen.v dln_fdi_out.v dln_fdi.v dln_fdi_formal.sv
throttle: read_slang -D DLN_FORMAL_THROTTLE -D DLN_FORMAL_SINK_END=410 -I include --top dln_fdi_formal dln_fifo.v dln_ram_flops.v dln_ram_sp.v dln_fdi_gen.v dln_fdi_out.v dln_fdi.v dln_fdi_formal.sv
random: read_slang -D DLN_FORMAL_RANDOM -D DLN_FORMAL_SINK_END=320 -I include --top dln_fdi_formal dln_fifo.v dln_ram_flops.v dln_ram_sp.v dln_fdi_gen.v dln_fdi_out.v dln_fdi.v dln_fdi_formal.sv
stall: read_slang -I include --top dln_fdi_formal dln_fifo.v dln_ram_flops.v dln_ram_sp.v dln_fdi_gen.v dln_fdi_out.v dln_fdi.v dln_fdi_formal.sv
prep -top dln_fdi_formal

[files]
include/dln_defs.vh ../../../rtl/include/dln_defs.vh
include/dln_regs.vh ../../../rtl/include/dln_regs.vh
include/dln_limits.vh ../../../rtl/include/dln_limits.vh
dln_fifo.v ../../../rtl/common/dln_fifo.v
dln_ram_flops.v ../../../rtl/common/dln_ram_flops.v
dln_ram_sp.v ../../../rtl/common/dln_ram_sp.v
dln_fdi_gen.v ../../../rtl/fdi/dln_fdi_gen.v
dln_fdi_out.v ../../../rtl/fdi/dln_fdi_out.v
dln_fdi.v ../../../rtl/fdi/dln_fdi.v
dln_fdi_formal.sv dln_fdi_formal.sv
