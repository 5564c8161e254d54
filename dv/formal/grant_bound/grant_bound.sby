[tasks]
override
bound

[options]
mode bmc
override: depth 76
bound: depth 118

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top fv_grant_bound msf_pkg.sv msf_rr_arb.sv msf_alloc_port.sv msf_alloc_occ.sv msf_alloc_slice.sv msf_slot_alloc.sv fv_timebase.sv fv_grant_bound.sv
prep -top fv_grant_bound

[files]
../../../rtl/common/msf_pkg.sv
../common/fv_timebase.sv
../../../rtl/common/msf_rr_arb.sv
../../../rtl/central/msf_alloc_port.sv
../../../rtl/central/msf_alloc_occ.sv
../../../rtl/central/msf_alloc_slice.sv
../../../rtl/central/msf_slot_alloc.sv
fv_grant_bound.sv
