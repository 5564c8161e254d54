`verilator_config
// Compile each repeated block once to keep the build short
no_inline -module "msf_om_ctrl"
no_inline -module "msf_om_alloc"
no_inline -module "msf_om_resv"
no_inline -module "msf_om_slice"
no_inline -module "msf_om_word"
no_inline -module "msf_om_head"
no_inline -module "msf_om_rows"
no_inline -module "msf_om_aq"
no_inline -module "msf_hdr_dec"
no_inline -module "msf_hdr_enc"
no_inline -module "msf_beat_dec"
no_inline -module "msf_beat_enc"
