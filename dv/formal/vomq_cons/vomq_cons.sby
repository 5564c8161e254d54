[tasks]
bmc
prove
bank
bank_prove

[options]
bmc: mode bmc
bmc: depth 44
prove: mode prove
bank_prove: mode prove
bank: mode bmc
bank: depth 30

[engines]
bmc: abc bmc3
prove: abc pdr
bank_prove: abc pdr
bank: abc bmc3

[script]
bmc: read_slang -DFORMAL -I. --top fv_vomq_cons msf_pkg.sv msf_secded_pkg.sv msf_secded_enc.sv msf_secded_dec.sv msf_hdr_enc.sv msf_hdr_dec.sv msf_beat_dec.sv msf_ram_sp.sv msf_rr_arb.sv msf_alloc_port.sv msf_alloc_occ.sv msf_alloc_slice.sv msf_slot_alloc.sv msf_vomq_bank.sv fv_timebase.sv fv_vomq_cons.sv
prove: read_slang -DFORMAL -I. --top fv_vomq_cons msf_pkg.sv msf_secded_pkg.sv msf_secded_enc.sv msf_secded_dec.sv msf_hdr_enc.sv msf_hdr_dec.sv msf_beat_dec.sv msf_ram_sp.sv msf_rr_arb.sv msf_alloc_port.sv msf_alloc_occ.sv msf_alloc_slice.sv msf_slot_alloc.sv msf_vomq_bank.sv fv_timebase.sv fv_vomq_cons.sv
bmc: prep -top fv_vomq_cons
prove: prep -top fv_vomq_cons
bank_prove: read_slang -DFORMAL --top fv_vomq_bank msf_pkg.sv msf_secded_pkg.sv msf_secded_enc.sv msf_secded_dec.sv msf_hdr_enc.sv msf_hdr_dec.sv msf_beat_dec.sv msf_ram_sp.sv msf_vomq_bank.sv fv_timebase.sv fv_vomq_bank.sv
bank: read_slang -DFORMAL --top fv_vomq_bank msf_pkg.sv msf_secded_pkg.sv msf_secded_enc.sv msf_secded_dec.sv msf_hdr_enc.sv msf_hdr_dec.sv msf_beat_dec.sv msf_ram_sp.sv msf_vomq_bank.sv fv_timebase.sv fv_vomq_bank.sv
bank_prove: prep -top fv_vomq_bank
bank: prep -top fv_vomq_bank

[files]
../../../rtl/common/msf_pkg.sv
../common/fv_timebase.sv
../../../rtl/common/msf_secded_pkg.sv
../../../rtl/common/msf_secded_enc.sv
../../../rtl/common/msf_secded_dec.sv
../../../rtl/common/msf_hdr_enc.sv
../../../rtl/common/msf_hdr_dec.sv
../../../rtl/common/msf_beat_dec.sv
../../../rtl/common/msf_ram_sp.sv
../../../rtl/common/msf_rr_arb.sv
../../../rtl/central/msf_alloc_port.sv
../../../rtl/central/msf_alloc_occ.sv
../../../rtl/central/msf_alloc_slice.sv
../../../rtl/central/msf_slot_alloc.sv
../../../rtl/central/msf_vomq_bank.sv
../common/fv_hold_rule.svh
fv_vomq_cons.sv
fv_vomq_bank.sv
