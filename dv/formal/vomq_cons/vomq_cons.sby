[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 44
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -DFORMAL -I. --top fv_vomq_cons msf_pkg.sv msf_secded_pkg.sv msf_secded_enc.sv msf_secded_dec.sv msf_hdr_enc.sv msf_hdr_dec.sv msf_beat_dec.sv msf_ram_sp.sv msf_alloc_port.sv msf_alloc_slice.sv msf_slot_alloc.sv msf_vomq_bank.sv fv_vomq_cons.sv
prep -top fv_vomq_cons

[files]
../../../rtl/common/msf_pkg.sv
../../../rtl/common/msf_secded_pkg.sv
../../../rtl/common/msf_secded_enc.sv
../../../rtl/common/msf_secded_dec.sv
../../../rtl/common/msf_hdr_enc.sv
../../../rtl/common/msf_hdr_dec.sv
../../../rtl/common/msf_beat_dec.sv
../../../rtl/common/msf_ram_sp.sv
../../../rtl/central/msf_alloc_port.sv
../../../rtl/central/msf_alloc_slice.sv
../../../rtl/central/msf_slot_alloc.sv
../../../rtl/central/msf_vomq_bank.sv
../common/fv_hold_rule.svh
fv_vomq_cons.sv
