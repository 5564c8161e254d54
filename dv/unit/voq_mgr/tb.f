-f rtl/common.f
rtl/ingress/msf_link_check.sv
rtl/ingress/msf_voq_table.sv
rtl/ingress/msf_voq_mgr.sv
dv/unit/voq_mgr/tb_voq_mgr.sv
