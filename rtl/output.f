rtl/output/msf_om.sv
rtl/output/msf_credit_sched.sv
rtl/output/msf_egress.sv
