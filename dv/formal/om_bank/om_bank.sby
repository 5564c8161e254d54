[tasks]
exact_fit
headroom
headroom_prove

[options]
exact_fit: mode bmc
exact_fit: depth 24
exact_fit: expect fail
headroom: mode bmc
headroom: depth 26
headroom_prove: mode prove

[engines]
exact_fit: abc bmc3
headroom: abc bmc3
headroom_prove: abc pdr

[script]
exact_fit: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=2 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_alloc.sv fv_om_bank.sv
headroom: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=3 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_alloc.sv fv_om_bank.sv
headroom_prove: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=3 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_alloc.sv fv_om_bank.sv
prep -top fv_om_bank

[files]
../../../rtl/common/msf_pkg.sv
../../../rtl/output/msf_om_alloc.sv
fv_om_bank.sv
