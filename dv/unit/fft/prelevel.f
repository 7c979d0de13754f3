+incdir+rtl/include
rtl/common/dln_ram_flops.v
rtl/common/dln_ram_sp.v
rtl/common/dln_cordic.v
rtl/fft/dln_fft_butterfly.v
rtl/fft/dln_fft_engine.v
rtl/fft/dln_fft.v
dv/sva/dln_fft_sva.sv
dv/unit/fft/tb_fft_prelevel.sv
