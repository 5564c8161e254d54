`verilator_config

// Keep the units that repeat across ports, central points and OMs as shared
// classes. Flattened, the 64-port fabric compiles as a few very large files
// that take hours; shared, it splits into about 900 small ones.
no_inline -module "msf_ingress_rx"
no_inline -module "msf_voq_mgr"
no_inline -module "msf_ingress_sched"
no_inline -module "msf_egress"
no_inline -module "msf_vomq_bank"
no_inline -module "msf_alloc_slice"
no_inline -module "msf_om"
no_inline -module "msf_credit_sched"
