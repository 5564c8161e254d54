[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 20
bmc: mode bmc
bmc: depth 40

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_clos_perm msf_pkg.sv msf_clos_xbar_slice.sv msf_clos_xbar.sv msf_clos_sel_lookup.sv msf_clos_lane_dly.sv msf_clos_core.sv fv_timebase.sv fv_clos_perm.sv
prep -top fv_clos_perm

[files]
../../../rtl/common/msf_pkg.sv
../common/fv_timebase.sv
../../../rtl/central/msf_clos_xbar_slice.sv
../../../rtl/central/msf_clos_xbar.sv
../../../rtl/central/msf_clos_sel_lookup.sv
../../../rtl/central/msf_clos_lane_dly.sv
../../../rtl/central/msf_clos_core.sv
fv_clos_perm.sv
