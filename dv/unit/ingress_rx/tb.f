-f rtl/common.f
rtl/ingress/msf_link_check.sv
rtl/ingress/msf_ingress_rx.sv
dv/unit/ingress_rx/tb_ingress_rx.sv
