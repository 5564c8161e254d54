dv/perf/probe/msf_perf_probe_pkg.sv
dv/perf/probe/msf_alloc_probe.sv
dv/perf/probe/msf_ingress_probe.sv
dv/perf/probe/msf_sched_probe.sv
dv/perf/probe/msf_output_probe.sv
dv/perf/probe/msf_share_probe.sv
dv/perf/probe/msf_perf_report.sv
dv/perf/probe/msf_perf_bind.sv
