[tasks]
release
second
settled
reach

[options]
release: mode bmc
second: mode bmc
settled: mode bmc
reach: mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
release: read_slang -D FORMAL -D DLN_APB_RESET_GAP=1 -f rtl/dln_small.f dln_apb_checker.sv dln_apb_bind.sv --top dln_top
second: read_slang -D FORMAL -D DLN_APB_RESET_GAP=2 -f rtl/dln_small.f dln_apb_checker.sv dln_apb_bind.sv --top dln_top
settled: read_slang -D FORMAL -D DLN_APB_RESET_GAP=3 -f rtl/dln_small.f dln_apb_checker.sv dln_apb_bind.sv --top dln_top
reach: read_slang -D FORMAL -D DLN_APB_RESET_GAP=1 -f rtl/dln_small.f dln_apb_checker.sv dln_apb_bind.sv --top dln_top
prep -top dln_top
async2sync

[files]
rtl ../../../rtl
../../sva/dln_apb_checker.sv
dln_apb_bind.sv
