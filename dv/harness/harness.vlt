`verilator_config

// Keep the per-port, per-point and per-OM units of the 64-port build as shared
// classes. Inlined, the fabric flattens into one root module that needs more
// than 11 GB to verilate and about 750 C++ files to compile.
no_inline -module "msf_ingress_rx"
no_inline -module "msf_voq_mgr"
no_inline -module "msf_ingress_sched"
no_inline -module "msf_egress"
no_inline -module "msf_vomq_bank"
no_inline -module "msf_alloc_slice"
no_inline -module "msf_alloc_port"
no_inline -module "msf_om"
no_inline -module "msf_credit_sched"
