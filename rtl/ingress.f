rtl/ingress/msf_ingress_rx.sv
rtl/ingress/msf_voq_mgr.sv
rtl/ingress/msf_ingress_sched.sv
