// Allocator, ingress and output probe counters

package msf_perf_probe_pkg;

  localparam int unsigned MAX_PORTS = 64;
  localparam int unsigned MAX_OMS = 8;
  localparam int unsigned CLASSES = 4;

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

  // Pair codes of the last decision, as the slot-level model orders them
  typedef enum int {
    PAIR_GRANTED,
    PAIR_RANKING,
    PAIR_CLASS,
    PAIR_RULE,
    PAIR_FULL,
    PAIR_INFLIGHT,
    PAIR_UNREPORTED,
    PAIR_CODES
  } pair_code_e;

  // Port reasons without a grant
  typedef enum int {
    DEC_GRANT,
    DEC_UNREPORTED,
    DEC_INFLIGHT,
    DEC_RULE,
    DEC_FULL
  } decision_e;

  // Last decision per port
  bit         dec_seen[MAX_PORTS];
  decision_e  dec_reason[MAX_PORTS];
  pair_code_e pair_code[MAX_PORTS][MAX_OMS][CLASSES];

  // Credited and released VOQs per port, VOQ index destination x 4 + class
  bit [MAX_PORTS*CLASSES-1:0] credited[MAX_PORTS];
  bit [MAX_PORTS*CLASSES-1:0] released[MAX_PORTS];
  bit void_seen[MAX_PORTS];

  // Cells per output at each stage, counted from the events
  longint unsigned accepted[MAX_PORTS];
  longint unsigned launched[MAX_PORTS];
  longint unsigned arrived[MAX_PORTS];
  longint unsigned sent[MAX_PORTS];
  bit sent_seen[MAX_PORTS];

  // Credit schedulers
  int unsigned outstanding[MAX_PORTS];
  int unsigned credit_cap = 0;
  bit requests_pending[MAX_PORTS];

  // Output-slots idle while cells wait, by first reason and by presence
  longint unsigned out_slots = 0;
  longint unsigned out_waiting = 0;
  longint unsigned out_first[7];
  longint unsigned out_present[7];
  longint unsigned ungranted[PAIR_CODES];
  longint unsigned out_cap_pending = 0;

  // Share counts of the credit schedulers, per output-slot and per grant
  longint unsigned share_slots = 0;
  longint unsigned share_holders_all = 0;
  longint unsigned share_max_all = 0;
  longint unsigned share_cap_slots = 0;
  longint unsigned share_holders_cap = 0;
  longint unsigned share_counted_cap = 0;
  longint unsigned share_max_cap = 0;
  longint unsigned share_over_cap = 0;
  longint unsigned share_parked_cap = 0;
  longint unsigned share_grants = 0;
  longint unsigned share_grants_over = 0;
  longint unsigned share_grants_fair = 0;
  longint unsigned share_grants_debt = 0;
  longint unsigned share_grants_stale = 0;

  // Issue of the credit schedulers, per output-slot with a candidate
  longint unsigned outstanding_sum = 0;
  longint unsigned egress_level_sum = 0;
  longint unsigned candidate_slots = 0;
  longint unsigned candidate_granted = 0;
  longint unsigned candidate_cap = 0;
  longint unsigned candidate_token = 0;
  longint unsigned candidate_other = 0;

  // Ports holding credited cells of an idle output with cells waiting
  longint unsigned credited_ports_cap = 0;
  longint unsigned credited_ports_waiting = 0;

  // Port-slots with a credited cell and no launch
  longint unsigned port_credited = 0;
  longint unsigned port_reason[6];

endpackage
