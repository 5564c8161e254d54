// Allocator and ingress probe counters

package msf_perf_probe_pkg;

  // Port-slots seen by the allocator
  longint unsigned port_slots = 0;
  longint unsigned grants = 0;
  longint unsigned grants_busy = 0;
  longint unsigned grant_q_sum = 0;

  // Port-slots without a grant, by reason
  longint unsigned idle_unreported = 0;
  longint unsigned idle_in_flight = 0;
  longint unsigned idle_lone_flow = 0;
  longint unsigned idle_vomq_full = 0;

  // Ingress buffer
  longint unsigned threshold_drops = 0;
  longint unsigned full_drops = 0;
  longint unsigned backlog_sum = 0;
  longint unsigned backlog_samples = 0;

endpackage
