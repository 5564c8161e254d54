-f rtl/common.f
-f rtl/output.f
dv/unit/credit_sched/tb.vlt
dv/unit/credit_sched/tb_lane_store_case.sv
dv/unit/credit_sched/tb_issue_check.sv
dv/unit/credit_sched/tb_credit_sched.sv
