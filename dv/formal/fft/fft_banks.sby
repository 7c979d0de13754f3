[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 200

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -I include --top dln_fft_banks_formal dln_cordic.v dln_fft_butterfly.v dln_fft_engine.v dln_fft_banks_formal.sv
prep -top dln_fft_banks_formal

[files]
include/dln_defs.vh ../../../rtl/include/dln_defs.vh
include/dln_leading_one.vh ../../../rtl/include/dln_leading_one.vh
dln_cordic.v ../../../rtl/common/dln_cordic.v
dln_fft_engine.v ../../../rtl/fft/dln_fft_engine.v
dln_fft_butterfly.v ../../../rtl/fft/dln_fft_butterfly.v
dln_fft_banks_formal.sv dln_fft_banks_formal.sv
