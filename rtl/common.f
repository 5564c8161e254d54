rtl/common/msf_pkg.sv
rtl/common/msf_secded_pkg.sv
rtl/common/msf_secded_enc.sv
rtl/common/msf_secded_dec.sv
rtl/common/msf_hdr_enc.sv
rtl/common/msf_hdr_dec.sv
rtl/common/msf_beat_enc.sv
rtl/common/msf_beat_dec.sv
rtl/common/msf_ram_sp.sv
rtl/common/msf_ram_1r1w.sv
rtl/common/msf_rst_sync.sv
rtl/common/msf_fifo.sv
rtl/common/msf_rr_arb.sv
