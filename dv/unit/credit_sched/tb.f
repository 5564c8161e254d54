-f rtl/common.f
dv/unit/credit_sched/tb.vlt
rtl/output/msf_credit_out.sv
rtl/output/msf_credit_lane.sv
rtl/output/msf_credit_sched.sv
dv/unit/credit_sched/tb_credit_sched.sv
