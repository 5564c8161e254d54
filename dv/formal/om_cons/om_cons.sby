[tasks]
full

[options]
full: mode bmc
full: depth 24

[engines]
full: abc bmc3

[script]
full: read_slang -DFORMAL --top fv_om_cons msf_pkg.sv msf_secded_pkg.sv msf_secded_enc.sv msf_secded_dec.sv msf_hdr_enc.sv msf_hdr_dec.sv msf_beat_enc.sv msf_beat_dec.sv msf_ram_sp.sv msf_ram_1r1w.sv msf_om_alloc.sv msf_om_resv.sv msf_om_rows.sv msf_om_aq.sv msf_om_ctrl.sv msf_om_slice.sv msf_om_word.sv msf_om_head.sv msf_om_data.sv msf_om.sv fv_timebase.sv fv_om_cons.sv
prep -top fv_om_cons

[files]
../../../rtl/common/msf_pkg.sv
../common/fv_timebase.sv
../../../rtl/common/msf_secded_pkg.sv
../../../rtl/common/msf_secded_enc.sv
../../../rtl/common/msf_secded_dec.sv
../../../rtl/common/msf_hdr_enc.sv
../../../rtl/common/msf_hdr_dec.sv
../../../rtl/common/msf_beat_enc.sv
../../../rtl/common/msf_beat_dec.sv
../../../rtl/common/msf_ram_sp.sv
../../../rtl/common/msf_ram_1r1w.sv
../../../rtl/output/msf_om_alloc.sv
../../../rtl/output/msf_om_resv.sv
../../../rtl/output/msf_om_aq.sv
../../../rtl/output/msf_om_rows.sv
../../../rtl/output/msf_om_ctrl.sv
../../../rtl/output/msf_om_slice.sv
../../../rtl/output/msf_om_word.sv
../../../rtl/output/msf_om_head.sv
../../../rtl/output/msf_om_data.sv
../../../rtl/output/msf_om.sv
fv_om_cons.sv
