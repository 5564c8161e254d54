-f rtl/common.f
rtl/output/msf_egress.sv
dv/unit/egress/tb_egress.sv
