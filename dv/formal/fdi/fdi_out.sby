[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc boolector
cover: smtbmc boolector

[script]
read_slang --top dln_fdi_out_formal dln_ram_flops.v dln_ram_sp.v dln_fdi_out.v dln_fdi_out_formal.sv
prep -top dln_fdi_out_formal

[files]
dln_ram_flops.v ../../../rtl/common/dln_ram_flops.v
dln_ram_sp.v ../../../rtl/common/dln_ram_sp.v
dln_fdi_out.v ../../../rtl/fdi/dln_fdi_out.v
dln_fdi_out_formal.sv dln_fdi_out_formal.sv
