// Keep procedural loops rolled, since the testbench tasks are inlined at
// every call and unrolled loops make the C++ about three times larger
--unroll-count 1
-f rtl/common.f
-f rtl/output.f
dv/unit/credit_sched/tb.vlt
dv/unit/credit_sched/tb_lane_store_case.sv
dv/unit/credit_sched/tb_issue_check.sv
dv/unit/credit_sched/tb_credit_sched.sv
