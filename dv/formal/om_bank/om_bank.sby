[tasks]
undersized
headroom
tight
headroom_prove
clash_cover

[options]
undersized: mode bmc
undersized: depth 20
undersized: expect fail
headroom: mode bmc
headroom: depth 26
tight: mode bmc
tight: depth 40
tight: expect fail
headroom_prove: mode prove
clash_cover: mode cover
clash_cover: depth 30

[engines]
undersized: abc bmc3
headroom: abc bmc3
tight: abc bmc3
headroom_prove: abc pdr
clash_cover: smtbmc yices

[script]
undersized: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=1 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_resv.sv msf_om_alloc.sv fv_timebase.sv fv_om_bank.sv
tight: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=2 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_resv.sv msf_om_alloc.sv fv_timebase.sv fv_om_bank.sv
headroom: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=3 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_resv.sv msf_om_alloc.sv fv_timebase.sv fv_om_bank.sv
headroom_prove: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=3 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_resv.sv msf_om_alloc.sv fv_timebase.sv fv_om_bank.sv
clash_cover: read_slang -DSYNTHESIS -G CAP=4 -G ROWS=3 -G PLAN_W=4 --top fv_om_bank msf_pkg.sv msf_om_resv.sv msf_om_alloc.sv fv_timebase.sv fv_om_bank.sv
prep -top fv_om_bank

[files]
../../../rtl/common/msf_pkg.sv
../common/fv_timebase.sv
../../../rtl/output/msf_om_resv.sv
../../../rtl/output/msf_om_alloc.sv
fv_om_bank.sv
