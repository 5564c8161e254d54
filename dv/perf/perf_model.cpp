// Slot-level performance model of the cell fabric

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <thread>
#include <tuple>
#include <vector>

#include "msf_ref_model.h"

namespace {

int K = 8;
int N = K * K;
constexpr int NUM_CLS = 4;
constexpr int VOMQ_DEPTH = 32;
constexpr int IBUF_CELLS = 1024;
constexpr int CREDIT_CAP = 128;
constexpr int IDLE_LIMIT = 64;
constexpr int SHARE_MARK = 8;
constexpr int GRANT_LEAD = 5;
constexpr int ALLOC_AHEAD = 6;
constexpr int RPT_AHEAD = 7;
constexpr int LANE_LAT = 2;
constexpr int CNT_SAT = 3;
constexpr int MAX_DEPTH_STEP = 4;
constexpr int PLANE_FIELDS = 2;
constexpr int PLANE_DELTA_MAX = 15;

int mod(int64_t a, int b) { return static_cast<int>(((a % b) + b) % b); }

// Schedule variants of the IM stage
enum class Sched { FRAME, FRAME_IM, FRAME_XOR, PLAIN };

int frame_of(int64_t t) { return mod(t / K, K); }

int im_to_cim(Sched sched, int i, int s, int64_t t) {
  switch (sched) {
    case Sched::FRAME: return mod(s + t + frame_of(t), K);
    case Sched::FRAME_IM: return mod(s + t + frame_of(t) + i, K);
    case Sched::FRAME_XOR: return mod(s + t + (frame_of(t) ^ i), K);
    default: return mod(s + t, K);
  }
}

int cim_to_out(int i, int64_t t) { return mod(i + t, K); }
int com_to_om(int p, int64_t t) { return mod(p - t, K); }
int vomq_wait(int i, int j) { return mod(i - j - 1, K) + 1; }

// Allocator ranking variants
enum class Rank { SHORTEST, FIRST_FIT, SECOND_FLOW, DEPARTURE, FALLBACK };

struct Options {
  int classes = 1;
  int fallback_q = 1;
  bool fallback_single = false;
  int fallback_flows = 3;
  int age_tick = 0;
  bool waits = false;
  bool attribute = false;
  int idle_limit = IDLE_LIMIT;  // idle credits parked per output at most
  int request_window = 0;       // credited and requested cells per port at most, 0 for no limit
  int source_share = 0;         // credits per (source, output) short of the OM at most, 0 for no limit
  bool share_soft = false;      // over the share only when no source under it waits
  bool share_output = false;    // count the share until the cell leaves the output
  bool share_class = false;     // apply the soft share within each class only
  bool share_strict0 = false;   // class 0 strict over the share, then the weighted classes by share
  int share_owed = 0;           // with share_strict0: grants a weighted class may fall behind the turn
  int share_fair = 0;           // with share_strict0: every n-th grant of a class ignores the share
  bool share_stale = false;     // under flags from the counts before the previous slot's grant
  bool share_class_ptr = false; // with share_strict0: one source pointer per class
  int share_lag = 0;            // a count ends this many slots after the cell's departure
  int plane = 0;       // 0 one counter per message, 1 vector words
  int resync = 8;      // vector plane: every resync-th meeting sends one absolute word
  int hold_depth = 0;  // refined hold: a held flow may enter a VOMQ of 1 to hold_depth cells
  bool depth_fill = true;  // refined hold only where the port would otherwise go without a grant
  bool follow = false;     // a flow granted in flight may follow into a VOMQ as deep or deeper
  int follow_max = MAX_DEPTH_STEP;  // deepest VOMQ a follow may enter
  bool follow_fill = false;         // follow only where the port would go without a grant
  bool follow_one_om = false;       // follow only at a port whose reported cells are all for one OM
  int lone_q = 0;          // a lone released flow may enter a VOMQ of up to this many cells
  bool lone_first = false; // rank pairs without a second released flow ahead of the others
  bool wait_tie = false;   // break occupancy ties by the VOMQ wait, shortest first
  bool cells_rank = false; // rank pairs by reported cells, most first, ahead of occupancy
  Sched sched = Sched::FRAME;
  Rank rank = Rank::SHORTEST;
  int warmup = 5000;
  int measure = 20000;
  uint32_t seed = 1;
};

struct Cell {
  int64_t arrival;
  int src;
  int dst;
  int cls;
  uint32_t seq;
  bool background;
};

struct Entry {
  bool is_void;
  int om;
  Cell cell;
  int64_t departure;
};

struct Voq {
  std::deque<Cell> cells;
  int credited = 0;
  int64_t release = INT64_MIN;
  int64_t last_dep = INT64_MIN / 2;
  int64_t last_key = INT64_MIN / 2;  // T + k q of the last cell
  int reserved = 0;
  uint32_t next_seq = 0;
};

struct Grant {
  bool vld = false;
  int flow = -1;
  int om = 0;
  int cls = 0;
  int q = 0;
  int64_t t = 0;
};

struct Count {
  int cells = 0;
  int flows = 0;
  int step[MAX_DEPTH_STEP + 1] = {0, 0, 0, 0, 0};  // flows launchable into a VOMQ of s cells
  int step_cells = 0;                              // their credited cells
};

struct Message {
  int64_t arrive;
  int port;
  int out;
  int cls;
  int kind;  // 0 request or grant, 1 idle used or parked
  int value;
};

// Traffic generator per pattern
struct Traffic {
  std::string name;
  double load = 0.98;
  int classes = 1;
  std::mt19937_64 rng;
  std::uniform_real_distribution<double> uni{0.0, 1.0};
  // ON-OFF state
  int burst_mean = 0;
  std::vector<int> burst_dst;
  std::vector<int> burst_cls;
  std::vector<bool> on;
  // isolation
  bool hot = false;

  explicit Traffic(const std::string& pattern, uint32_t seed, bool hot_spot, int num_classes)
      : name(pattern),
        classes(num_classes),
        rng(seed),
        burst_dst(N, 0),
        burst_cls(N, 1),
        on(N, false),
        hot(hot_spot) {
    if (name == "onoff10" || name == "burst10") burst_mean = 10;
    if (name == "onoff30" || name == "burst30") burst_mean = 30;
  }

  int pick(int n) { return static_cast<int>(rng() % static_cast<uint64_t>(n)); }

  // Class 1 alone, or all four classes at random
  int pick_cls() { return classes == 1 ? 1 : pick(NUM_CLS); }

  // Return the destination of the cell arriving at port u, or -1
  int arrival(int u, bool* background, int* cls) {
    *background = true;
    *cls = 1;
    double x = uni(rng);
    if (burst_mean > 0) {
      double p_end_on = 1.0 / burst_mean;
      double mean_off = burst_mean * (1.0 - load) / load;
      double p_end_off = 1.0 / (mean_off + 1.0);
      if (!on[u]) {
        if (x < p_end_off) {
          on[u] = true;
          burst_dst[u] = pick(N);
          burst_cls[u] = pick_cls();
        } else {
          return -1;
        }
      }
      int dst = burst_dst[u];
      *cls = burst_cls[u];
      if (uni(rng) < p_end_on) on[u] = false;
      return dst;
    }
    if (name == "starve") {
      // A lone flow of port 0 at half rate into output k, every other port
      // at full load into three outputs of OM 1, all in class 0
      *cls = 0;
      if (u == 0) return x < 0.5 ? K : -1;
      return x < load ? K + (u + pick(3)) % K : -1;
    }
    if (name == "classpair") {
      // Output 9 offered full load in class 1 by port 3 alone and full load
      // in class 2 spread over the 40 ports from 16 on
      if (u == 3) {
        *cls = 1;
        return x < load ? 9 : -1;
      }
      if (u >= 16 && u < 56) {
        *cls = 2;
        return x < load / 40 ? 9 : -1;
      }
      return -1;
    }
    if (name == "isolation") {
      // Inputs 0 to 15 at full rate into output 0, the rest 0.6 uniform elsewhere
      if (u < 16) {
        if (!hot) return -1;
        *background = false;
        return 0;
      }
      if (x >= 0.6) return -1;
      return 1 + pick(N - 1);
    }
    if (x >= load) return -1;
    *cls = pick_cls();
    int i = u / K;
    int s = u % K;
    if (name == "uniform") return pick(N);
    if (name == "diagonal") return uni(rng) < 0.6 ? u : (u + 1) % N;
    if (name == "hotspot") return uni(rng) < 0.5 ? u : pick(N);
    if (name == "one_om") return i * K + pick(K);
    if (name == "perm" || name == "permutation") return mod(i - s, K) * K + s;
    if (name == "transpose") return s * K + i;
    // Patterns as the Verilator harness draws them
    if (name == "unbalanced") return uni(rng) < 0.6 ? u : pick(N);
    if (name == "hotspot_far") return uni(rng) < 0.5 ? (u + N / 2) % N : pick(N);
    if (name == "om_flows") return mod(i + 3, K) * K + pick(K);
    // Probe: to OP(j, s) in proportion to k + 1 - w(i, j), heaviest where
    // the IM reaches the VOMQ last before its service
    if (name == "wskew_rev") {
      int total = K * (K + 1) / 2;
      int draw = pick(total);
      for (int j = 0; j < K; j++) {
        draw -= K + 1 - vomq_wait(i, j);
        if (draw < 0) return j * K + s;
      }
    }
    return -1;
  }
};

// Decisions for the pair of a port's heavy flow while that flow holds a
// credited cell
enum HeavyCode {
  HEAVY_GRANTED,
  HEAVY_OTHER,
  HEAVY_OVERRIDE,
  HEAVY_RULE,
  HEAVY_HELD,
  HEAVY_INFLIGHT,
  HEAVY_FULL,
  HEAVY_CODES
};

// Why a port went without a grant, counted over port-slots
struct Diag {
  int64_t port_slots = 0;
  int64_t granted = 0;
  int64_t granted_q = 0;
  int64_t q_sum = 0;
  int64_t idle_empty = 0;
  int64_t idle_uncredited = 0;
  int64_t idle_held = 0;
  int64_t idle_inflight = 0;
  int64_t idle_rule = 0;
  int64_t idle_full = 0;
  int64_t fallback = 0;
  int64_t depth_fill = 0;
  int64_t heavy[HEAVY_CODES] = {};
  double rotation_bound = -1.0;
  double backlog_sum = 0;
  double credited_sum = 0;
  double outstanding_sum = 0;
  int64_t samples = 0;
};

// Output-slots without a departure while cells for the output wait, by the
// first reason that holds, and port-slots with a credited cell and no launch
enum OutReason { OUT_CAP, OUT_HELD, OUT_UNGRANTED, OUT_CENTRAL, OUT_LOOP, OUT_REASONS };
enum PairCode {
  PAIR_GRANTED,
  PAIR_RANKING,
  PAIR_CLASS,
  PAIR_RULE,
  PAIR_FULL,
  PAIR_INFLIGHT,
  PAIR_UNREPORTED,
  PAIR_CODES
};
enum PortReason { PORT_HELD, PORT_UNREPORTED, PORT_INFLIGHT, PORT_RULE, PORT_FULL, PORT_VOID, PORT_REASONS };
enum CreditPlace { AT_IDLE, AT_PLANE, AT_HELD, AT_RELEASED, AT_CENTRAL, CREDIT_PLACES };

struct Attribution {
  int64_t out_slots = 0;
  int64_t out_waiting = 0;
  int64_t out_reason[OUT_REASONS] = {};
  int64_t out_present[OUT_REASONS] = {};
  int64_t ungranted[PAIR_CODES] = {};
  int64_t cap_credits[CREDIT_PLACES] = {};
  int64_t cap_holders = 0;
  int64_t wait_holders = 0;
  int64_t share_slots = 0;
  int64_t share_cap_slots = 0;
  int64_t share_holders_all = 0;
  int64_t share_max_all = 0;
  int64_t share_holders_cap = 0;
  int64_t share_counted_cap = 0;
  int64_t share_max_cap = 0;
  int64_t share_over_cap = 0;
  int64_t share_grants = 0;
  int64_t issue_slots = 0;
  int64_t issue_candidate = 0;
  int64_t issue_cap = 0;
  int64_t outstanding_sum = 0;
  int64_t share_grants_over = 0;
  int64_t share_grants_fair = 0;
  int64_t share_grants_debt = 0;
  int64_t port_flows = 0;
  int64_t port_slots = 0;
  int64_t port_credited = 0;
  int64_t port_reason[PORT_REASONS] = {};
  int64_t ref_delivered = 0;
  int64_t ref_drops = 0;
};

struct Result {
  std::string name;
  Diag diag;
  Attribution attr;
  double ratio = 0;
  int64_t drops = 0;
  int64_t offered = 0;
  int64_t delivered = 0;
  double mean_delay = 0;
  int64_t max_delay = 0;
  double oq_mean_delay = 0;
  double mean_vomq = 0;
  double void_rate = 0;
  double bg_mean_delay = 0;
  int64_t req_lag_max = 0;
  int64_t crd_lag_max = 0;
  double req_lag_mean = 0;
  double crd_lag_mean = 0;
  int64_t delivered_cls[NUM_CLS] = {0, 0, 0, 0};
};

class Fabric {
 public:
  Fabric(const Options& opt, const std::string& pattern, bool hot_spot)
      : opt_(opt), traffic_(pattern, opt.seed, hot_spot, opt.classes), ref_(N) {
    voq_.assign(N, std::vector<Voq>(N * NUM_CLS));
    used_.assign(N, 0);
    idle_held_.assign(N, std::vector<int>(N, 0));
    req_delta_.assign(N, std::vector<int>(N * NUM_CLS, 0));
    iuse_delta_.assign(N, std::vector<int>(N, 0));
    req_msg_ptr_.assign(N, std::vector<int>(K, 0));
    pick_ptr_.assign(N, std::vector<int>(K * NUM_CLS, 0));
    report_.assign(N, std::vector<Count>(K * NUM_CLS));
    report_reg_ = report_;
    grant_bus_.assign(N, Grant());
    inflight_.assign(N, std::vector<Grant>(2));
    tie_ptr_.assign(N, std::vector<int>(NUM_CLS, 0));
    wrr_ptr_.assign(N, 1);
    occ_.assign(K * K * K, 0);
    vomq_.assign(K * K * K, std::deque<Entry>());
    launch_.assign(N, std::deque<std::pair<int64_t, Entry>>());
    req_known_.assign(N, std::vector<int>(N * NUM_CLS, 0));
    granted_.assign(N, std::vector<int>(N * NUM_CLS, 0));
    parked_.assign(N, std::vector<int>(N, 0));
    iuse_known_.assign(N, std::vector<int>(N, 0));
    outstanding_.assign(N, 0);
    pending_.assign(N, 0);
    idle_out_.assign(N, 0);
    credit_ptr_.assign(N, 0);
    crd_wrr_.assign(N, 1);
    park_ptr_.assign(N, 0);
    grant_delta_.assign(N, std::vector<int>(N * NUM_CLS, 0));
    park_delta_.assign(N, std::vector<int>(N, 0));
    crd_msg_ptr_.assign(N, std::vector<int>(K, 0));
    req_group_ptr_.assign(N, std::vector<int>(K, 0));
    crd_group_ptr_.assign(N, std::vector<int>(K, 0));
    req_meeting_.assign(N, std::vector<int64_t>(K, 0));
    crd_meeting_.assign(N, std::vector<int64_t>(K, 0));
    req_stamp_.assign(N, std::vector<std::deque<int64_t>>(N * NUM_CLS));
    grant_stamp_.assign(N, std::vector<std::deque<int64_t>>(N * NUM_CLS));
    om_queue_.assign(N, std::deque<Cell>());
    om_used_.assign(K, 0);
    oq_queue_.assign(N, std::deque<int64_t>());
    expect_seq_.assign(N, std::vector<uint32_t>(N * NUM_CLS, 0));
    fabric_cells_.assign(N, 0);
    central_cells_.assign(N, 0);
    crd_transit_.assign(N, 0);
    park_transit_.assign(N, 0);
    port_credited_.assign(N, 0);
    port_asked_.assign(N, 0);
    src_up_.assign(N, std::vector<int>(N, 0));
    src_seen_.assign(N, std::vector<int>(N, 0));
    src_prev_.assign(N, std::vector<int>(N, 0));
    cls_ptr_.assign(N, std::vector<int>(NUM_CLS, 0));
    owed_.assign(N, std::vector<int>(NUM_CLS, 0));
    fair_cnt_.assign(N, std::vector<int>(NUM_CLS, 0));
    fair_ptr_.assign(N, std::vector<int>(NUM_CLS, 0));
    unasked_.assign(N, std::deque<int>());
    pair_code_.assign(N, std::vector<int>(K * NUM_CLS, PAIR_UNREPORTED));
  }

  Result run() {
    int64_t total = opt_.warmup + opt_.measure;
    for (int64_t y = 0; y < total; y++) step(y);
    Result res;
    res.name = traffic_.name;
    res.offered = offered_;
    res.delivered = delivered_;
    res.ratio = offered_ ? static_cast<double>(delivered_) / offered_ : 0;
    res.drops = drops_;
    res.mean_delay = delay_count_ ? static_cast<double>(delay_sum_) / delay_count_ : 0;
    res.max_delay = delay_max_;
    res.oq_mean_delay = oq_count_ ? static_cast<double>(oq_sum_) / oq_count_ : 0;
    res.mean_vomq = vomq_samples_ ? vomq_sum_ / vomq_samples_ : 0;
    res.void_rate = grants_ ? static_cast<double>(voids_) / grants_ : 0;
    res.bg_mean_delay = bg_count_ ? static_cast<double>(bg_sum_) / bg_count_ : 0;
    res.diag = diag_;
    res.diag.rotation_bound = opt_.classes == 1 ? rotation_bound() : -1.0;
    res.attr = attr_;
    res.req_lag_max = req_lag_max_;
    res.crd_lag_max = crd_lag_max_;
    res.req_lag_mean = req_lag_count_ ? static_cast<double>(req_lag_sum_) / req_lag_count_ : 0;
    res.crd_lag_mean = crd_lag_count_ ? static_cast<double>(crd_lag_sum_) / crd_lag_count_ : 0;
    for (int c = 0; c < NUM_CLS; c++) res.delivered_cls[c] = delivered_cls_[c];
    return res;
  }

 private:
  const Options& opt_;
  Traffic traffic_;
  int64_t now_ = 0;

  // Ingress
  std::vector<std::vector<Voq>> voq_;
  std::vector<int> used_;
  std::vector<std::vector<int>> idle_held_;
  std::vector<std::vector<int>> req_delta_;
  std::vector<std::vector<int>> iuse_delta_;
  std::vector<std::vector<int>> req_msg_ptr_;
  std::vector<std::vector<int>> pick_ptr_;
  std::vector<std::vector<Count>> report_;
  std::vector<std::vector<Count>> report_reg_;

  // Allocator
  std::vector<Grant> grant_bus_;
  std::vector<std::vector<Grant>> inflight_;
  std::vector<std::vector<int>> tie_ptr_;
  std::vector<int> wrr_ptr_;
  std::vector<int> occ_;

  // Central stage
  std::vector<std::deque<Entry>> vomq_;
  std::vector<std::deque<std::pair<int64_t, Entry>>> launch_;

  // Credit schedulers, indexed [output][source ...]
  std::vector<std::vector<int>> req_known_;
  std::vector<std::vector<int>> granted_;
  std::vector<std::vector<int>> parked_;
  std::vector<std::vector<int>> iuse_known_;
  std::vector<int> outstanding_;
  std::vector<int> pending_;
  std::vector<int> idle_out_;
  std::vector<int> credit_ptr_;
  std::vector<int> crd_wrr_;
  std::vector<int> park_ptr_;
  std::vector<std::vector<int>> grant_delta_;  // [source][output * class]
  std::vector<std::vector<int>> park_delta_;   // [source][output]
  std::vector<std::vector<int>> crd_msg_ptr_;
  std::deque<Message> req_lane_;
  std::deque<Message> crd_lane_;

  // Vector plane: group pointers and meeting counts per (port, OM)
  std::vector<std::vector<int>> req_group_ptr_;
  std::vector<std::vector<int>> crd_group_ptr_;
  std::vector<std::vector<int64_t>> req_meeting_;
  std::vector<std::vector<int64_t>> crd_meeting_;

  // Plane lag: slot of each request and grant not yet at the far end
  std::vector<std::vector<std::deque<int64_t>>> req_stamp_;
  std::vector<std::vector<std::deque<int64_t>>> grant_stamp_;

  // Output modules
  std::vector<std::deque<Cell>> om_queue_;
  std::vector<int> om_used_;
  std::vector<std::deque<int64_t>> oq_queue_;
  std::vector<std::vector<uint32_t>> expect_seq_;

  // Statistics
  int64_t offered_ = 0;
  int64_t delivered_ = 0;
  int64_t delivered_cls_[NUM_CLS] = {0, 0, 0, 0};
  int64_t drops_ = 0;
  int64_t delay_sum_ = 0;
  int64_t delay_count_ = 0;
  int64_t delay_max_ = 0;
  int64_t oq_sum_ = 0;
  int64_t oq_count_ = 0;
  int64_t bg_sum_ = 0;
  int64_t bg_count_ = 0;
  double vomq_sum_ = 0;
  int64_t vomq_samples_ = 0;
  int64_t grants_ = 0;

  int64_t voids_ = 0;
  int64_t req_lag_max_ = 0;
  int64_t crd_lag_max_ = 0;
  int64_t req_lag_sum_ = 0;
  int64_t req_lag_count_ = 0;
  int64_t crd_lag_sum_ = 0;
  int64_t crd_lag_count_ = 0;
  Diag diag_;

  // Attribution: cells per output accepted and not yet sent, and launched
  // and not yet at the OM, credits on the plane, credited cells per port and
  // the last decision per pair
  Attribution attr_;
  msf::RefModel ref_;
  std::vector<msf::Delivery> ref_out_;
  uint64_t ref_id_ = 0;
  std::vector<int> fabric_cells_;
  std::vector<int> central_cells_;
  std::vector<int> crd_transit_;
  std::vector<int> park_transit_;
  std::vector<int> port_credited_;

  // Request window: requests not yet answered per port, and the VOQs of the
  // cells not yet requested in arrival order
  std::vector<int> port_asked_;

  // Source share: credits per [output][source] whose cell has not reached
  // the OM, or with share_output has not left the output
  std::vector<std::vector<int>> src_up_;
  // Counts as the under flags see them, one slot old with share_stale, the
  // per-class pointers of share_class_ptr and the count ends still to come
  // with share_lag
  std::vector<std::vector<int>> src_seen_;
  std::vector<std::vector<int>> src_prev_;
  std::vector<std::vector<int>> cls_ptr_;
  std::deque<std::tuple<int64_t, int, int>> share_ends_;
  bool last_fair_ = false;
  bool last_debt_ = false;
  // With share_strict0: grants each weighted class is owed against the
  // turn, and the grant count and pointer of the picks that ignore the share
  std::vector<std::vector<int>> owed_;
  std::vector<std::vector<int>> fair_cnt_;
  std::vector<std::vector<int>> fair_ptr_;
  std::vector<std::deque<int>> unasked_;
  std::vector<std::vector<int>> pair_code_;

  bool measuring() const { return now_ >= opt_.warmup; }
  static int vidx(int dst, int cls) { return dst * NUM_CLS + cls; }
  static int oidx(int r, int p, int j) { return (r * K + p) * K + j; }

  [[noreturn]] void fail(const char* what) {
    std::fprintf(stderr, "perf: FAIL %s at slot %lld (%s)\n", what, static_cast<long long>(now_),
                 traffic_.name.c_str());
    std::exit(1);
  }

  void step(int64_t y) {
    now_ = y;
    make_report(y + RPT_AHEAD);
    take_grants(y + GRANT_LEAD);
    allocate(y + ALLOC_AHEAD);
    central(y);
    output_stage(y);
    credit_sched(y);
    lanes(y);
    arrivals(y);
    report_reg_ = report_;
    if (measuring()) {
      double sum = 0;
      for (int x : occ_) sum += x;
      vomq_sum_ += sum / occ_.size();
      vomq_samples_++;
      for (int u = 0; u < N; u++) {
        diag_.backlog_sum += used_[u];
        for (const Voq& q : voq_[u]) diag_.credited_sum += q.credited;
        diag_.outstanding_sum += outstanding_[u];
      }
      diag_.samples += N;
    }
  }

  // Cell arrivals, admission and credit use
  void arrivals(int64_t y) {
    for (int u = 0; u < N; u++) {
      bool background = true;
      int cls = 1;
      int dst = traffic_.arrival(u, &background, &cls);
      if (dst < 0) continue;
      if (measuring()) offered_++;
      oq_arrival(dst, y);
      if (opt_.attribute) {
        unsigned tuser = static_cast<unsigned>(dst) | (static_cast<unsigned>(cls) << 8);
        msf::Verdict verdict = ref_.offer(ref_id_++, u, tuser, static_cast<uint64_t>(y));
        if (measuring() && verdict != msf::Verdict::Accepted) attr_.ref_drops++;
      }
      Voq& q = voq_[u][vidx(dst, cls)];
      int free_cells = IBUF_CELLS - used_[u];
      if (used_[u] >= IBUF_CELLS || static_cast<int>(q.cells.size()) >= free_cells) {
        if (measuring()) {
          drops_++;
          if (background && traffic_.name == "isolation") bg_drops_++;
        }
        continue;
      }
      used_[u]++;
      fabric_cells_[dst]++;
      bool all_credited = static_cast<int>(q.cells.size()) == q.credited;
      q.cells.push_back(Cell{y, u, dst, cls, q.next_seq++, background});
      if (all_credited && idle_held_[u][dst] > 0) {
        idle_held_[u][dst]--;
        q.credited++;
        port_credited_[u]++;
        iuse_delta_[u][dst]++;
      } else if (opt_.request_window > 0) {
        unasked_[u].push_back(vidx(dst, cls));
      } else {
        req_delta_[u][vidx(dst, cls)]++;
        req_stamp_[u][vidx(dst, cls)].push_back(y);
      }
    }

    // Request the oldest cells not yet requested while the window has room,
    // two a slot at most
    for (int u = 0; u < N && opt_.request_window > 0; u++) {
      for (int n = 0; n < 2 && !unasked_[u].empty(); n++) {
        if (port_credited_[u] + port_asked_[u] >= opt_.request_window) break;
        int x = unasked_[u].front();
        unasked_[u].pop_front();
        req_delta_[u][x]++;
        req_stamp_[u][x].push_back(y);
        port_asked_[u]++;
      }
    }

    // Step the reference model on the same arrivals
    if (!opt_.attribute) return;
    ref_out_.clear();
    ref_.step(static_cast<uint64_t>(y), ~0ULL, ref_out_);
    if (measuring()) attr_.ref_delivered += static_cast<int64_t>(ref_out_.size());
  }

  void oq_arrival(int dst, int64_t y) { oq_queue_[dst].push_back(y); }

 public:
  int64_t bg_drops_ = 0;

 private:
  // Refined hold: use the depth steps only for a port-slot that would go without a grant
  void fill_from_depth(const std::vector<std::vector<bool>>& deep,
                       std::vector<std::vector<bool>>& feasible, bool* any) {
    if (any[0] || any[1] || any[2] || any[3]) return;
    for (int c = 0; c < NUM_CLS; c++) {
      for (int j = 0; j < K; j++) {
        feasible[c][j] = deep[c][j];
        any[c] = any[c] || deep[c][j];
      }
    }
    if (measuring() && (any[0] || any[1] || any[2] || any[3])) diag_.depth_fill++;
  }

  // Refined hold: a pair is feasible at depth o when a flow may enter it there
  bool depth_feasible(int o, int step_flows, int step_cells) const {
    return opt_.hold_depth > 0 && o >= 1 && o <= opt_.hold_depth && o < VOMQ_DEPTH &&
           step_flows > 0 && step_cells > 0;
  }

  // In-flight follow: the flow of the pair's latest grant in flight, held
  // at that grant's key, may enter a VOMQ of o cells in slot t
  bool follow_feasible(int u, int64_t t, int j, int c, int o, int reported) const {
    int cells = reported;
    const Grant* last = nullptr;
    for (const Grant& g : inflight_[u]) {
      if (!g.vld || g.om != j || g.cls != c) continue;
      cells--;
      if (!last) last = &g;
    }
    if (!last || last->q < 1 || cells <= 0) return false;
    if (o < 1 || o > opt_.hold_depth || o > opt_.follow_max) return false;
    return t + static_cast<int64_t>(K) * o > last->t + static_cast<int64_t>(K) * last->q;
  }

  // Refined hold: least VOMQ occupancy the flow may enter in slot t, 0 when released
  int depth_step(const Voq& q, int64_t t) const {
    if (q.release <= t) return 0;
    if (opt_.hold_depth == 0) return MAX_DEPTH_STEP + 1;
    int64_t ahead = q.last_key - t;
    return static_cast<int>(ahead / K) + 1;
  }

  // Refined hold: the flow may enter a VOMQ of occupancy o in slot t
  bool depth_ok(const Voq& q, int64_t t, int o) const {
    if (q.release <= t) return true;
    return o >= 1 && o <= opt_.hold_depth && t + static_cast<int64_t>(K) * o > q.last_key;
  }

  // Launchable counts per (OM, class) for logical slot t
  void make_report(int64_t t) {
    for (int u = 0; u < N; u++) {
      for (auto& c : report_[u]) c = Count();
      for (int v = 0; v < N; v++) {
        for (int c = 0; c < NUM_CLS; c++) {
          const Voq& q = voq_[u][vidx(v, c)];
          if (q.credited == 0) continue;
          Count& cnt = report_[u][(v / K) * NUM_CLS + c];
          int first = depth_step(q, t);
          bool stepped = first >= 1 && first <= opt_.hold_depth;
          for (int d = first; stepped && d <= opt_.hold_depth; d++) {
            cnt.step[d] = std::min(CNT_SAT, cnt.step[d] + 1);
          }
          if (stepped) cnt.step_cells = std::min(CNT_SAT, cnt.step_cells + q.credited);
          if (q.release > t) continue;
          cnt.cells = std::min(CNT_SAT, cnt.cells + q.credited);
          cnt.flows = std::min(CNT_SAT, cnt.flows + 1);
        }
      }
    }
  }

  // Allocator decision for logical slot t
  void allocate(int64_t t) {
    for (int r = 0; r < K; r++) {
      for (int p = 0; p < K; p++) {
        int j = com_to_om(p, t);
        int& o = occ_[oidx(r, p, j)];
        if (o > 0) o--;
      }
    }
    for (int u = 0; u < N; u++) {
      int i = u / K;
      int s = u % K;
      int r = im_to_cim(opt_.sched, i, s, t);
      int p = cim_to_out(i, t);
      std::vector<std::vector<bool>> feasible(NUM_CLS, std::vector<bool>(K, false));
      std::vector<std::vector<bool>> loose(NUM_CLS, std::vector<bool>(K, false));
      std::vector<std::vector<bool>> deep(NUM_CLS, std::vector<bool>(K, false));
      bool any[NUM_CLS] = {false, false, false, false};
      std::vector<std::vector<bool>> ready(NUM_CLS, std::vector<bool>(K, false));
      std::vector<std::vector<bool>> lone(NUM_CLS, std::vector<bool>(K, false));
      std::vector<std::vector<bool>> trail(NUM_CLS, std::vector<bool>(K, false));
      bool seen_reported = false;
      bool seen_ready = false;
      bool seen_rule = false;
      int oms_reported = 0;
      for (int j = 0; j < K; j++) {
        bool has = false;
        for (int c = 0; c < NUM_CLS; c++) {
          const Count& rep = report_reg_[u][j * NUM_CLS + c];
          has = has || rep.cells > 0 || rep.step_cells > 0;
        }
        oms_reported += has;
      }
      bool one_om = oms_reported == 1;
      for (int c = 0; c < NUM_CLS; c++) {
        for (int j = 0; j < K; j++) {
          const Count& rep = report_reg_[u][j * NUM_CLS + c];
          int cells = rep.cells;
          int flows = rep.flows;
          int o = occ_[oidx(r, p, j)];
          int step_flows = o >= 1 && o <= opt_.hold_depth ? rep.step[o] : 0;
          int step_cells = rep.step_cells;
          for (const Grant& g : inflight_[u]) {
            if (g.vld && g.om == j && g.cls == c) {
              cells--;
              step_cells--;
              if (g.q > 0) flows--;
              if (g.q > 0) step_flows--;
            }
          }
          ready[c][j] = cells > 0 && flows > 0;
          lone[c][j] = flows < 2;
          bool ok = cells > 0 && flows > 0 && o < VOMQ_DEPTH;
          if (opt_.rank == Rank::DEPARTURE) {
            ok = o < VOMQ_DEPTH && departure_flow(u, j, c, t + vomq_wait(i, j) + K * o) >= 0;
          }
          seen_reported = seen_reported || report_reg_[u][j * NUM_CLS + c].cells > 0;
          seen_ready = seen_ready || (cells > 0 && flows > 0);
          loose[c][j] = ok && o <= opt_.fallback_q && (!opt_.fallback_single || cells == 1);
          bool second_flow = opt_.rank == Rank::SECOND_FLOW || opt_.rank == Rank::FALLBACK;
          if (second_flow && o > opt_.lone_q && flows < 2) {
            seen_rule = seen_rule || ok;
            ok = false;
          }
          deep[c][j] = depth_feasible(o, step_flows, step_cells);
          bool follows = opt_.follow && (!opt_.follow_one_om || one_om) &&
                         follow_feasible(u, t, j, c, o, rep.cells + rep.step_cells);
          if (follows && !opt_.follow_fill) deep[c][j] = true;
          trail[c][j] = follows;
          if (!opt_.depth_fill && deep[c][j]) ok = true;
          feasible[c][j] = ok;
          any[c] = any[c] || ok;
        }
      }
      // Fall back to a lone flow in a non-empty VOMQ rather than leave the slot unused
      int port_flows = 0;
      for (const Count& cnt : report_reg_[u]) port_flows += cnt.flows;
      if (opt_.rank == Rank::FALLBACK && !(any[0] || any[1] || any[2] || any[3]) &&
          port_flows >= opt_.fallback_flows) {
        for (int c = 0; c < NUM_CLS; c++) {
          for (int j = 0; j < K; j++) {
            feasible[c][j] = loose[c][j];
            any[c] = any[c] || loose[c][j];
          }
        }
        if (measuring() && (any[0] || any[1] || any[2] || any[3])) diag_.fallback++;
      }
      bool overridden = false;
      if (opt_.age_tick > 0) overridden = age_override(u, r, p, ready, &feasible, any);
      if (opt_.depth_fill) fill_from_depth(deep, feasible, any);
      if (opt_.follow_fill) fill_from_depth(trail, feasible, any);
      Grant g;
      // Class 0 strict, then classes 1 to 3 round-robin at equal weights
      int cls = -1;
      if (any[0]) {
        cls = 0;
      } else {
        for (int n = 0; n < NUM_CLS - 1 && cls < 0; n++) {
          int c = 1 + (wrr_ptr_[u] - 1 + n) % (NUM_CLS - 1);
          if (any[c]) cls = c;
        }
      }
      if (cls > 0) wrr_ptr_[u] = 1 + cls % (NUM_CLS - 1);
      if (cls >= 0) {
        int best = -1;
        int best_key = 0;
        for (int n = 0; n < K; n++) {
          int j = (tie_ptr_[u][cls] + n) % K;
          if (!feasible[cls][j]) continue;
          int key = opt_.rank == Rank::FIRST_FIT ? 0 : occ_[oidx(r, p, j)];
          if (opt_.wait_tie) key = key * (K + 1) + vomq_wait(i, j);
          if (opt_.cells_rank) key += (CNT_SAT - std::min(CNT_SAT, report_reg_[u][j * NUM_CLS + cls].cells)) * 4096;
          if (opt_.lone_first && !lone[cls][j]) key += 1 << 16;
          if (best < 0 || key < best_key) {
            best = j;
            best_key = key;
          }
        }
        g.vld = true;
        g.om = best;
        g.cls = cls;
        g.q = occ_[oidx(r, p, best)];
        g.t = t;
        if (opt_.rank == Rank::DEPARTURE) {
          int64_t dep = t + vomq_wait(i, best) + K * g.q;
          g.flow = departure_flow(u, best, cls, dep);
          Voq& q = voq_[u][vidx(best * K + g.flow, cls)];
          q.reserved++;
          q.last_dep = dep;
          pick_ptr_[u][best * NUM_CLS + cls] = (g.flow + 1) % K;
        }
        occ_[oidx(r, p, best)]++;
        tie_ptr_[u][cls] = (best + 1) % K;
      }
      if (measuring()) {
        Diag& d = diag_;
        d.port_slots++;
        if (g.vld) {
          d.granted++;
          if (g.q > 0) d.granted_q++;
          d.q_sum += g.q;
        } else if (used_[u] == 0) {
          d.idle_empty++;
        } else if (!seen_reported) {
          int credited = 0;
          for (const Voq& q : voq_[u]) credited += q.credited;
          if (credited == 0) {
            d.idle_uncredited++;
          } else {
            d.idle_held++;
          }
        } else if (!seen_ready) {
          d.idle_inflight++;
        } else if (seen_rule) {
          d.idle_rule++;
        } else {
          d.idle_full++;
        }
      }
      if (measuring()) diag_heavy(u, t, r, p, g, feasible, overridden);
      if (opt_.attribute) attribute_port(u, t, r, p, g, ready, feasible, seen_reported, seen_ready, seen_rule);
      if (opt_.age_tick > 0 || opt_.waits) age_update(u, t, r, p, ready, g);
      inflight_[u][1] = inflight_[u][0];
      inflight_[u][0] = g;
      grant_bus_[u] = g;
    }
  }

  // Heavy flow of port u: the hot output, the diagonal or the permutation
  // destination, in class 1 alone, or -1 for a pattern without one
  int heavy_dst(int u) const {
    if (opt_.classes != 1) return -1;
    const std::string& name = traffic_.name;
    int i = u / K;
    int s = u % K;
    if (name == "hotspot" || name == "diagonal" || name == "unbalanced") return u;
    if (name == "hotspot_far") return (u + N / 2) % N;
    if (name == "perm" || name == "permutation") return mod(i - s, K) * K + s;
    if (name == "transpose") return s * K + i;
    return -1;
  }

  // Share of the port-slots of a permutation whose cell could leave its VOMQ
  // in a service slot that no other port's visit of the same VOMQ reaches,
  // when every cell enters an empty VOMQ. A lone flow per port can launch in
  // no more of its slots without entering VOMQs that hold cells.
  double rotation_bound() const {
    const std::string& name = traffic_.name;
    if (name != "perm" && name != "permutation" && name != "transpose") return -1.0;
    std::vector<std::tuple<int, int, int, int64_t>> reached;
    int64_t visits = 0;
    for (int64_t t = 0; t < 64 * static_cast<int64_t>(K) * K; t++) {
      for (int u = 0; u < N; u++) {
        int i = u / K;
        int j = heavy_dst(u) / K;
        reached.push_back({im_to_cim(opt_.sched, i, u % K, t), cim_to_out(i, t), j, t + vomq_wait(i, j)});
        visits++;
      }
    }
    std::sort(reached.begin(), reached.end());
    int64_t distinct = std::unique(reached.begin(), reached.end()) - reached.begin();
    return static_cast<double>(distinct) / visits;
  }

  // Count the decision for the pair of the port's heavy flow by the first
  // reason that holds
  void diag_heavy(int u, int64_t t, int r, int p, const Grant& g,
                  const std::vector<std::vector<bool>>& feasible, bool overridden) {
    int v = heavy_dst(u);
    if (v < 0) return;
    const Voq& q = voq_[u][vidx(v, 1)];
    if (q.credited == 0) return;
    int j = v / K;
    int o = occ_[oidx(r, p, j)] - (g.vld && g.om == j ? 1 : 0);
    int code;
    if (g.vld && g.om == j && g.cls == 1) {
      code = HEAVY_GRANTED;
    } else if (overridden) {
      code = HEAVY_OVERRIDE;
    } else if (feasible[1][j]) {
      code = HEAVY_OTHER;
    } else if (o >= VOMQ_DEPTH) {
      code = HEAVY_FULL;
    } else if (q.release <= t ? o > 0 : !depth_ok(q, t, o)) {
      code = q.release <= t ? HEAVY_RULE : HEAVY_HELD;
    } else {
      code = HEAVY_INFLIGHT;
    }
    diag_.heavy[code]++;
  }

  // Keep the decision of every pair of the port, and count a port-slot with
  // a credited cell and no grant by the first reason that holds
  void attribute_port(int u, int64_t t, int r, int p, const Grant& g,
                      const std::vector<std::vector<bool>>& ready,
                      const std::vector<std::vector<bool>>& feasible, bool seen_reported,
                      bool seen_ready, bool seen_rule) {
    for (int c = 0; c < NUM_CLS; c++) {
      for (int j = 0; j < K; j++) {
        const Count& rep = report_reg_[u][j * NUM_CLS + c];
        int code;
        if (g.vld && g.om == j && g.cls == c) {
          code = PAIR_GRANTED;
        } else if (feasible[c][j]) {
          code = g.cls == c ? PAIR_RANKING : PAIR_CLASS;
        } else if (rep.cells == 0 || rep.flows == 0) {
          code = PAIR_UNREPORTED;
        } else if (!ready[c][j]) {
          code = PAIR_INFLIGHT;
        } else if (occ_[oidx(r, p, j)] >= VOMQ_DEPTH) {
          code = PAIR_FULL;
        } else {
          code = PAIR_RULE;
        }
        pair_code_[u][j * NUM_CLS + c] = code;
      }
    }
    if (!measuring()) return;
    attr_.port_slots++;
    if (port_credited_[u] == 0) return;
    attr_.port_credited++;
    for (const Voq& q : voq_[u]) attr_.port_flows += q.credited > 0;
    if (g.vld) return;
    bool released = false;
    for (const Voq& q : voq_[u]) released = released || (q.credited > 0 && q.release <= t);
    if (!released) {
      attr_.port_reason[PORT_HELD]++;
    } else if (!seen_reported) {
      attr_.port_reason[PORT_UNREPORTED]++;
    } else if (!seen_ready) {
      attr_.port_reason[PORT_INFLIGHT]++;
    } else if (seen_rule) {
      attr_.port_reason[PORT_RULE]++;
    } else {
      attr_.port_reason[PORT_FULL]++;
    }
  }

  // Count an idle output-slot with cells waiting for the output by the first
  // reason that holds, and every reason that holds
  void attribute_output(int v, int64_t y) {
    int64_t t = y + ALLOC_AHEAD;
    int uncredited = 0;
    int held = 0;
    int released = 0;
    int idle = park_transit_[v];
    int best = PAIR_CODES;
    int om = v / K;
    int holders = 0;
    for (int u = 0; u < N; u++) {
      idle += idle_held_[u][v];
      bool holds = false;
      for (int c = 0; c < NUM_CLS; c++) {
        const Voq& q = voq_[u][vidx(v, c)];
        uncredited += static_cast<int>(q.cells.size()) - q.credited;
        if (q.credited == 0) continue;
        holds = true;
        if (q.release > t) {
          held += q.credited;
        } else {
          released += q.credited;
          best = std::min(best, pair_code_[u][om * NUM_CLS + c]);
        }
      }
      if (holds) holders++;
    }
    bool cap = outstanding_[v] >= CREDIT_CAP;
    bool present[OUT_REASONS];
    present[OUT_CAP] = cap && uncredited > 0;
    present[OUT_HELD] = held > 0;
    present[OUT_UNGRANTED] = released > 0;
    present[OUT_CENTRAL] = central_cells_[v] > 0;
    present[OUT_LOOP] = !cap && uncredited > 0;
    int first = -1;
    for (int x = 0; x < OUT_REASONS; x++) {
      if (!present[x]) continue;
      attr_.out_present[x]++;
      if (first < 0) first = x;
    }
    if (first < 0) fail("idle output with no reason");
    attr_.out_waiting++;
    attr_.out_reason[first]++;
    if (first == OUT_UNGRANTED) attr_.ungranted[best]++;

    // Check where the output's credits are
    int placed = idle + crd_transit_[v] + held + released + central_cells_[v];
    if (placed != outstanding_[v]) fail("credit accounting");
    attr_.wait_holders += holders;
    if (first != OUT_CAP) return;
    attr_.cap_credits[AT_IDLE] += idle;
    attr_.cap_credits[AT_PLANE] += crd_transit_[v];
    attr_.cap_credits[AT_HELD] += held;
    attr_.cap_credits[AT_RELEASED] += released;
    attr_.cap_credits[AT_CENTRAL] += central_cells_[v];
    attr_.cap_holders += holders;
  }

  // Count the sources holding credits of output v and their share counts,
  // and those with SHARE_MARK or more, the share as built, with or without
  // the share
  void sample_share(int v) {
    int holders = 0;
    int counted = 0;
    int most = 0;
    int over = 0;
    for (int x = 0; x < N; x++) {
      int n = src_up_[v][x];
      if (n > 0) holders++;
      counted += n;
      most = std::max(most, n);
      if (n >= SHARE_MARK) over++;
    }
    attr_.share_slots++;
    attr_.share_holders_all += holders;
    attr_.share_max_all += most;
    if (outstanding_[v] < CREDIT_CAP) return;
    attr_.share_cap_slots++;
    attr_.share_holders_cap += holders;
    attr_.share_counted_cap += counted;
    attr_.share_max_cap += most;
    attr_.share_over_cap += over;
  }

  // Ideal exact-departure rule: a flow may launch when its cell leaves after its predecessor
  int departure_flow(int u, int j, int c, int64_t dep) {
    for (int n = 0; n < K; n++) {
      int d = (pick_ptr_[u][j * NUM_CLS + c] + n) % K;
      const Voq& q = voq_[u][vidx(j * K + d, c)];
      if (q.credited - q.reserved > 0 && q.last_dep < dep) return d;
    }
    return -1;
  }

  // Age override. A pair that stays ready without a grant ages at every
  // decision of a slot that is a multiple of age_tick and is aged after
  // three ticks. One aged class-0 pair and one aged weighted pair per port are
  // designated round-robin, and a designated pair whose VOMQ has room takes
  // the grant. A designated weighted pair still yields to class 0.
  struct AgeState {
    std::vector<int> age;
    std::vector<int> wait;
    int strict = -1;
    int weighted = -1;
    int strict_ptr = 0;
    int weighted_ptr = 0;
  };
  static constexpr int AGE_MAX = 3;
  std::vector<AgeState> age_;

  bool age_override(int u, int r, int p, const std::vector<std::vector<bool>>& ready,
                    std::vector<std::vector<bool>>* feasible, bool* any) {
    AgeState& a = age_state(u);
    int pick = -1;
    if (a.strict >= 0 && ready[0][a.strict] && occ_[oidx(r, p, a.strict)] < VOMQ_DEPTH) {
      pick = a.strict;
    } else if (!any[0] && a.weighted >= 0) {
      int c = 1 + a.weighted / K;
      int j = a.weighted % K;
      if (ready[c][j] && occ_[oidx(r, p, j)] < VOMQ_DEPTH) pick = c * K + j;
    }
    if (pick < 0) return false;
    for (int c = 0; c < NUM_CLS; c++) {
      any[c] = c == pick / K;
      for (int j = 0; j < K; j++) (*feasible)[c][j] = c * K + j == pick;
    }
    if (measuring()) age_grants_++;
    return true;
  }

  void age_update(int u, int64_t t, int r, int p, const std::vector<std::vector<bool>>& ready,
                  const Grant& g) {
    AgeState& a = age_state(u);
    bool tick = opt_.age_tick > 0 && t % opt_.age_tick == 0;
    bool strict_stuck = a.strict >= 0 && ready[0][a.strict] &&
                        occ_[oidx(r, p, a.strict)] >= VOMQ_DEPTH;
    bool weighted_stuck = false;
    if (a.weighted >= 0) {
      int j = a.weighted % K;
      weighted_stuck = ready[1 + a.weighted / K][j] && occ_[oidx(r, p, j)] >= VOMQ_DEPTH;
    }
    for (int c = 0; c < NUM_CLS; c++) {
      for (int j = 0; j < K; j++) {
        int x = c * K + j;
        bool granted = g.vld && g.om == j && g.cls == c;
        if (!ready[c][j] || granted) {
          a.age[x] = 0;
          a.wait[x] = 0;
          continue;
        }
        if (tick && a.age[x] < AGE_MAX) a.age[x]++;
        bool excluded = c == 0 ? strict_stuck : (weighted_stuck || (g.vld && g.cls == 0));
        if (!excluded) a.wait[x]++;
        if (measuring()) max_wait_[c == 0 ? 0 : 1] = std::max(max_wait_[c == 0 ? 0 : 1], a.wait[x]);
      }
    }
    age_designate(a.age, 0, K, &a.strict, &a.strict_ptr);
    age_designate(a.age, K, NUM_CLS * K, &a.weighted, &a.weighted_ptr);
  }

  // Keep the designated pair while it is aged, else take the next aged pair
  static void age_designate(const std::vector<int>& age, int first, int last, int* pick, int* ptr) {
    if (*pick >= 0 && age[first + *pick] == AGE_MAX) return;
    *pick = -1;
    int size = last - first;
    for (int n = 0; n < size && *pick < 0; n++) {
      int x = (*ptr + n) % size;
      if (age[first + x] == AGE_MAX) *pick = x;
    }
    if (*pick >= 0) *ptr = (*pick + 1) % size;
  }

  AgeState& age_state(int u) {
    if (age_.empty()) {
      age_.assign(N, AgeState());
      for (AgeState& a : age_) {
        a.age.assign(NUM_CLS * K, 0);
        a.wait.assign(NUM_CLS * K, 0);
      }
    }
    return age_[u];
  }

 public:
  int64_t age_grants_ = 0;
  int max_wait_[2] = {0, 0};

 private:
  // Grants reach the ports, which pick a VOQ and set its hold
  void take_grants(int64_t t) {
    for (int u = 0; u < N; u++) {
      const Grant& g = grant_bus_[u];
      if (!g.vld) continue;
      grants_++;
      int i = u / K;
      Entry e;
      e.om = g.om;
      e.departure = t + vomq_wait(i, g.om) + static_cast<int64_t>(K) * g.q;
      int slot = g.om * NUM_CLS + g.cls;
      int chosen = -1;
      if (g.flow >= 0) {
        chosen = g.flow;
        voq_[u][vidx(g.om * K + chosen, g.cls)].reserved--;
      }
      for (int n = 0; n < K && g.flow < 0; n++) {
        int d = (pick_ptr_[u][slot] + n) % K;
        Voq& q = voq_[u][vidx(g.om * K + d, g.cls)];
        if (q.credited > 0 && depth_ok(q, t, g.q)) {
          chosen = d;
          break;
        }
      }
      if (chosen < 0) {
        voids_++;
        e.is_void = true;
        if (opt_.attribute && measuring() && port_credited_[u] > 0) attr_.port_reason[PORT_VOID]++;
      } else {
        if (g.flow < 0) pick_ptr_[u][slot] = (chosen + 1) % K;
        Voq& q = voq_[u][vidx(g.om * K + chosen, g.cls)];
        e.is_void = false;
        e.cell = q.cells.front();
        q.cells.pop_front();
        q.credited--;
        port_credited_[u]--;
        central_cells_[e.cell.dst]++;
        if (t + static_cast<int64_t>(K) * g.q <= q.last_key) fail("departure before predecessor");
        q.release = t + 1 + static_cast<int64_t>(K) * g.q;
        q.last_key = t + static_cast<int64_t>(K) * g.q;
        if (g.flow >= 0) q.release = INT64_MIN;
        used_[u]--;
      }
      launch_[u].push_back({t, e});
    }
  }

  // VOMQ service then arrivals of logical slot t
  void central(int64_t t) {
    for (int r = 0; r < K; r++) {
      for (int p = 0; p < K; p++) {
        int j = com_to_om(p, t);
        auto& q = vomq_[oidx(r, p, j)];
        if (q.empty()) continue;
        Entry e = q.front();
        q.pop_front();
        if (e.departure != t) fail("departure slot");
        if (e.is_void) continue;
        om_queue_[e.cell.dst].push_back(e.cell);
        central_cells_[e.cell.dst]--;
        if (!opt_.share_output) src_up_[e.cell.dst][e.cell.src]--;
        if (++om_used_[j] > K * CREDIT_CAP) fail("OM buffer overflow");
      }
    }
    for (int u = 0; u < N; u++) {
      if (launch_[u].empty() || launch_[u].front().first != t) continue;
      Entry e = launch_[u].front().second;
      launch_[u].pop_front();
      int i = u / K;
      int s = u % K;
      int r = im_to_cim(opt_.sched, i, s, t);
      int p = cim_to_out(i, t);
      int jj = e.om;
      if (!e.is_void && e.cell.dst / K != jj) fail("OM of launch");
      auto& q = vomq_[oidx(r, p, jj)];
      int expect_q = static_cast<int>((e.departure - t - vomq_wait(i, jj)) / K);
      if (static_cast<int>(q.size()) != expect_q) fail("allocator occupancy");
      q.push_back(e);
      if (q.size() > static_cast<size_t>(VOMQ_DEPTH)) fail("VOMQ overflow");
    }
  }

  // One departure per output per slot
  void output_stage(int64_t y) {
    for (int v = 0; v < N; v++) {
      if (opt_.attribute && measuring()) {
        attr_.out_slots++;
        sample_share(v);
        if (om_queue_[v].empty() && fabric_cells_[v] > 0) attribute_output(v, y);
      }
      if (!om_queue_[v].empty()) {
        Cell c = om_queue_[v].front();
        om_queue_[v].pop_front();
        om_used_[v / K]--;
        outstanding_[v]--;
        fabric_cells_[v]--;
        if (opt_.share_output && opt_.share_lag > 0) share_ends_.push_back({y + opt_.share_lag, v, c.src});
        else if (opt_.share_output) src_up_[v][c.src]--;
        uint32_t& exp = expect_seq_[c.src][vidx(c.dst, c.cls)];
        if (c.seq != exp) fail("cell order");
        exp++;
        if (measuring() && c.arrival >= opt_.warmup) {
          int64_t d = y - c.arrival;
          delay_sum_ += d;
          delay_count_++;
          delay_max_ = std::max(delay_max_, d);
          if (c.background) {
            bg_sum_ += d;
            bg_count_++;
          }
        }
        if (measuring()) {
          delivered_++;
          delivered_cls_[c.cls]++;
        }
      }
      if (!oq_queue_[v].empty()) {
        int64_t a = oq_queue_[v].front();
        oq_queue_[v].pop_front();
        if (measuring() && a >= opt_.warmup) {
          oq_sum_ += y - a;
          oq_count_++;
        }
      }
    }
  }

  // Order of (pass, class offset) in which an output looks for a candidate
  std::vector<std::pair<int, int>> share_order() const {
    std::vector<std::pair<int, int>> order;
    int passes = opt_.share_soft ? 2 : 1;
    if (opt_.share_strict0) {
      for (int pass = 0; pass < passes; pass++) order.push_back({pass, 0});
      for (int pass = 0; pass < passes; pass++)
        for (int o = 1; o < NUM_CLS; o++) order.push_back({pass, o});
    } else if (opt_.share_class) {
      for (int o = 0; o < NUM_CLS; o++)
        for (int pass = 0; pass < passes; pass++) order.push_back({pass, o});
    } else {
      for (int pass = 0; pass < passes; pass++)
        for (int o = 0; o < NUM_CLS; o++) order.push_back({pass, o});
    }
    return order;
  }

  // Class 0 strict, then the weighted classes with those whose candidate is
  // under the share first. A class passed over by the share is owed a grant
  // and is granted in its turn once it is owed share_owed, and every
  // share_fair-th grant of a class takes a source round-robin from a pointer
  // of its own, whatever its count. The turn follows the class that the
  // policy without the share would grant.
  bool strict0_pick(int v, int* src_out, int* cls_out) {
    bool pend[NUM_CLS][N];
    int cand[NUM_CLS];
    bool any[NUM_CLS];
    bool under[NUM_CLS];
    bool fair[NUM_CLS];
    for (int c = 0; c < NUM_CLS; c++) {
      any[c] = under[c] = false;
      cand[c] = -1;
      fair[c] = opt_.share_fair > 0 && fair_cnt_[v][c] == opt_.share_fair - 1;
      for (int x = 0; x < N; x++) {
        pend[c][x] = req_known_[v][x * NUM_CLS + c] - granted_[v][x * NUM_CLS + c] > 0;
        any[c] = any[c] || pend[c][x];
        under[c] = under[c] || (pend[c][x] && src_seen_[v][x] < opt_.source_share);
      }
      if (!any[c]) continue;
      int from = fair[c] ? fair_ptr_[v][c] : opt_.share_class_ptr ? cls_ptr_[v][c] : credit_ptr_[v];
      for (int n = 0; n < N && cand[c] < 0; n++) {
        int x = (from + n) % N;
        if (pend[c][x] && (fair[c] || !under[c] || src_seen_[v][x] < opt_.source_share)) cand[c] = x;
      }
    }
    int cls = -1;
    int plain = -1;
    last_debt_ = false;
    if (any[0]) {
      cls = 0;
    } else {
      int share = -1;
      for (int o = 1; o < NUM_CLS; o++) {
        int c = 1 + (crd_wrr_[v] - 1 + o - 1) % (NUM_CLS - 1);
        if (plain < 0 && any[c]) plain = c;
        if (share < 0 && under[c]) share = c;
      }
      if (plain < 0) return false;
      if (share < 0) share = plain;
      cls = share;
      if (share != plain && opt_.share_owed > 0) {
        if (owed_[v][plain] < opt_.share_owed) {
          owed_[v][plain]++;
          owed_[v][share]--;
        } else {
          cls = plain;
          last_debt_ = true;
        }
      }
    }
    *src_out = cand[cls];
    *cls_out = cls;
    last_fair_ = fair[cls];
    if (fair[cls]) fair_ptr_[v][cls] = (cand[cls] + 1) % N;
    else if (opt_.share_class_ptr) cls_ptr_[v][cls] = (cand[cls] + 1) % N;
    else credit_ptr_[v] = (cand[cls] + 1) % N;
    if (opt_.share_fair > 0) fair_cnt_[v][cls] = (fair_cnt_[v][cls] + 1) % opt_.share_fair;
    if (cls > 0) {
      int turn = opt_.share_owed > 0 ? plain : cls;
      crd_wrr_[v] = 1 + turn % (NUM_CLS - 1);
    }
    return true;
  }

  // One credit or idle credit per output per slot
  void credit_sched(int64_t y) {
    while (!share_ends_.empty() && std::get<0>(share_ends_.front()) <= y) {
      src_up_[std::get<1>(share_ends_.front())][std::get<2>(share_ends_.front())]--;
      share_ends_.pop_front();
    }
    // Let the under flags see the counts before the previous slot's grant
    for (int v = 0; v < N; v++) {
      src_seen_[v] = opt_.share_stale ? src_prev_[v] : src_up_[v];
      src_prev_[v] = src_up_[v];
    }
    for (int v = 0; v < N; v++) {
      if (opt_.attribute && measuring()) {
        attr_.issue_slots++;
        attr_.outstanding_sum += outstanding_[v];
        if (pending_[v] > 0) {
          attr_.issue_candidate++;
          if (outstanding_[v] >= CREDIT_CAP) attr_.issue_cap++;
        }
      }
      if (outstanding_[v] >= CREDIT_CAP) continue;
      int src = -1;
      int cls = -1;
      bool picked = false;
      if (opt_.share_strict0 && opt_.share_soft && pending_[v] > 0) {
        picked = strict0_pick(v, &src, &cls);
        if (!picked) src = -1;
      }
      // Take class 0 first, then classes 1 to 3 from the output's class
      // pointer. With a soft share, a second pass takes the sources over
      // the share, so a source under it goes first whatever its class,
      // or only within its class with share_class. With share_strict0,
      // class 0 goes first with both passes, then the weighted classes
      // with the sources under the share ahead of those over it.
      for (const auto& [pass, o] : share_order()) {
        if (picked || src >= 0 || pending_[v] == 0) break;
        int c = o == 0 ? 0 : 1 + (crd_wrr_[v] - 1 + o - 1) % (NUM_CLS - 1);
        for (int n = 0; n < N; n++) {
          int x = (credit_ptr_[v] + n) % N;
          bool share_full = pass == 0 && opt_.source_share > 0 && src_seen_[v][x] >= opt_.source_share;
          if (!share_full && req_known_[v][x * NUM_CLS + c] - granted_[v][x * NUM_CLS + c] > 0) {
            src = x;
            cls = c;
            break;
          }
        }
      }
      if (src >= 0) {
        if (opt_.attribute && measuring()) {
          attr_.share_grants++;
          if (opt_.source_share > 0 && src_seen_[v][src] >= opt_.source_share) {
            attr_.share_grants_over++;
            if (picked && last_fair_) attr_.share_grants_fair++;
            else if (picked && last_debt_) attr_.share_grants_debt++;
          }
        }
        granted_[v][src * NUM_CLS + cls]++;
        pending_[v]--;
        grant_delta_[src][vidx(v, cls)]++;
        grant_stamp_[src][vidx(v, cls)].push_back(now_);
        outstanding_[v]++;
        crd_transit_[v]++;
        src_up_[v][src]++;
        if (!picked) {
          credit_ptr_[v] = (src + 1) % N;
          if (cls > 0) crd_wrr_[v] = 1 + cls % (NUM_CLS - 1);
        }
        continue;
      }
      if (idle_out_[v] >= std::min(opt_.idle_limit, CREDIT_CAP / 2)) continue;
      for (int n = 0; n < N; n++) {
        int x = (park_ptr_[v] + n) % N;
        if (parked_[v][x] - iuse_known_[v][x] == 0) {
          parked_[v][x]++;
          idle_out_[v]++;
          park_delta_[x][v]++;
          outstanding_[v]++;
          park_transit_[v]++;
          src_up_[v][x]++;
          park_ptr_[v] = (x + 1) % N;
          break;
        }
      }
    }
  }

  // Request and credit messages, one counter each
  void lanes(int64_t x) {
    while (!req_lane_.empty() && req_lane_.front().arrive <= x) {
      const Message& m = req_lane_.front();
      if (m.kind == 0) {
        req_known_[m.out][m.port * NUM_CLS + m.cls] += m.value;
        pending_[m.out] += m.value;
      } else {
        iuse_known_[m.out][m.port] += m.value;
        idle_out_[m.out] -= m.value;
      }
      req_lane_.pop_front();
    }
    while (!crd_lane_.empty() && crd_lane_.front().arrive <= x) {
      const Message& m = crd_lane_.front();
      if (m.kind == 0) {
        Voq& q = voq_[m.port][vidx(m.out, m.cls)];
        q.credited += m.value;
        port_credited_[m.port] += m.value;
        if (opt_.request_window > 0) port_asked_[m.port] -= m.value;
        crd_transit_[m.out] -= m.value;
        if (q.credited > static_cast<int>(q.cells.size())) fail("credit beyond cells");
      } else {
        idle_held_[m.port][m.out] += m.value;
        park_transit_[m.out] -= m.value;
        if (idle_held_[m.port][m.out] > 1) fail("second idle credit");
      }
      crd_lane_.pop_front();
    }
    for (int u = 0; u < N; u++) {
      int i = u / K;
      int j = mod(i + x, K);
      if (opt_.plane == 1) {
        send_request_words(u, j, x);
      } else {
        send_counter(req_delta_[u], iuse_delta_[u], req_msg_ptr_[u][j], j, u, x, &req_lane_);
      }
    }
    for (int j = 0; j < K; j++) {
      int i = mod(j - x, K);
      for (int s = 0; s < K; s++) {
        int u = i * K + s;
        if (opt_.plane == 1) {
          send_credit_words(u, j, x);
        } else {
          send_counter(grant_delta_[u], park_delta_[u], crd_msg_ptr_[u][j], j, u, x, &crd_lane_);
        }
      }
    }
  }

  // Record the plane lag of the cells a message carries
  void stamp_lag(const std::deque<Message>* lane, const Message& m) {
    if (m.kind != 0) return;
    bool request = lane == &req_lane_;
    auto& stamps = request ? req_stamp_[m.port][vidx(m.out, m.cls)]
                           : grant_stamp_[m.port][vidx(m.out, m.cls)];
    for (int n = 0; n < m.value && !stamps.empty(); n++) {
      int64_t lag = m.arrive - stamps.front();
      stamps.pop_front();
      if (!measuring()) continue;
      if (request) {
        req_lag_max_ = std::max(req_lag_max_, lag);
        req_lag_sum_ += lag;
        req_lag_count_++;
      } else {
        crd_lag_max_ = std::max(crd_lag_max_, lag);
        crd_lag_sum_ += lag;
        crd_lag_count_++;
      }
    }
  }

  // Vector plane: send one group of OM j, up to PLANE_DELTA_MAX per counter
  bool send_group(std::vector<int>& deltas, int first_index, int stride, int kind, int cls, int u,
                  int j, int64_t x, std::deque<Message>* lane) {
    bool any = false;
    for (int d = 0; d < K; d++) {
      int& delta = deltas[first_index + d * stride];
      if (delta == 0) continue;
      int v = std::min(delta, PLANE_DELTA_MAX);
      delta -= v;
      Message m{x + LANE_LAT, u, j * K + d, cls, kind, v};
      lane->push_back(m);
      stamp_lag(lane, m);
      any = true;
    }
    return any;
  }

  static bool group_pending(const std::vector<int>& deltas, int first_index, int stride) {
    for (int d = 0; d < K; d++) {
      if (deltas[first_index + d * stride] != 0) return true;
    }
    return false;
  }

  // Fields of one meeting: two words of two fields, one word less in a resync meeting
  int meeting_fields(std::vector<std::vector<int64_t>>& meeting, int u, int j) {
    int64_t n = meeting[u][j]++;
    bool resync = opt_.resync > 0 && n % opt_.resync == opt_.resync - 1;
    return PLANE_FIELDS * (resync ? 1 : 2);
  }

  // Vector plane, port to OM: idle used first, then requested classes round-robin
  void send_request_words(int u, int j, int64_t x) {
    int fields = meeting_fields(req_meeting_, u, j);
    for (int f = 0; f < fields; f++) {
      if (group_pending(iuse_delta_[u], j * K, 1)) {
        send_group(iuse_delta_[u], j * K, 1, 1, 0, u, j, x, &req_lane_);
        continue;
      }
      int& ptr = req_group_ptr_[u][j];
      bool sent = false;
      for (int n = 0; n < NUM_CLS && !sent; n++) {
        int c = (ptr + n) % NUM_CLS;
        if (!group_pending(req_delta_[u], vidx(j * K, c), NUM_CLS)) continue;
        send_group(req_delta_[u], vidx(j * K, c), NUM_CLS, 0, c, u, j, x, &req_lane_);
        ptr = (c + 1) % NUM_CLS;
        sent = true;
      }
      if (!sent) return;
    }
  }

  // Vector plane, OM to port: granted classes and parked round-robin
  void send_credit_words(int u, int j, int64_t x) {
    int fields = meeting_fields(crd_meeting_, u, j);
    const int groups = NUM_CLS + 1;
    for (int f = 0; f < fields; f++) {
      int& ptr = crd_group_ptr_[u][j];
      bool sent = false;
      for (int n = 0; n < groups && !sent; n++) {
        int g = (ptr + n) % groups;
        if (g < NUM_CLS) {
          if (!group_pending(grant_delta_[u], vidx(j * K, g), NUM_CLS)) continue;
          send_group(grant_delta_[u], vidx(j * K, g), NUM_CLS, 0, g, u, j, x, &crd_lane_);
        } else {
          if (!group_pending(park_delta_[u], j * K, 1)) continue;
          send_group(park_delta_[u], j * K, 1, 1, 0, u, j, x, &crd_lane_);
        }
        ptr = (g + 1) % groups;
        sent = true;
      }
      if (!sent) return;
    }
  }

  // Pick one pending counter of OM j round-robin and send its change
  void send_counter(std::vector<int>& per_cls, std::vector<int>& per_out, int& ptr, int j, int u,
                    int64_t x, std::deque<Message>* lane) {
    const int slots = K * NUM_CLS + K;
    for (int n = 0; n < slots; n++) {
      int idx = (ptr + n) % slots;
      int* delta;
      Message m{x + LANE_LAT, u, 0, 0, 0, 0};
      if (idx < K * NUM_CLS) {
        m.out = j * K + idx / NUM_CLS;
        m.cls = idx % NUM_CLS;
        delta = &per_cls[vidx(m.out, m.cls)];
      } else {
        m.out = j * K + (idx - K * NUM_CLS);
        m.kind = 1;
        delta = &per_out[m.out];
      }
      if (*delta == 0) continue;
      m.value = *delta;
      *delta = 0;
      lane->push_back(m);
      stamp_lag(lane, m);
      ptr = (idx + 1) % slots;
      return;
    }
  }
};

const char* sched_name(Sched s) {
  switch (s) {
    case Sched::FRAME: return "(s+t+f)";
    case Sched::FRAME_IM: return "(s+t+f+i)";
    case Sched::FRAME_XOR: return "(s+t+(f^i))";
    default: return "(s+t)";
  }
}

const char* rank_name(Rank r) {
  switch (r) {
    case Rank::SHORTEST: return "shortest";
    case Rank::FIRST_FIT: return "first-fit";
    case Rank::DEPARTURE: return "departure";
    case Rank::FALLBACK: return "fallback";
    default: return "2nd-flow";
  }
}

void print_header() {
  std::printf("%-10s %-11s %-13s %8s %7s %8s %7s %8s %8s %7s %13s %13s\n", "pattern", "IM sched",
              "ranking", "deliv/off", "drops", "meandly", "maxdly", "OQ dly", "VOMQ", "voids",
              "req lag", "crd lag");
}

void print_row(const Result& r, const Options& o) {
  std::printf("%-10s %-11s %-13s %8.4f %7lld %8.1f %7lld %8.1f %8.3f %7.4f %7.1f/%-5lld %7.1f/%-5lld\n",
              r.name.c_str(), sched_name(o.sched), rank_name(o.rank), r.ratio,
              static_cast<long long>(r.drops), r.mean_delay, static_cast<long long>(r.max_delay),
              r.oq_mean_delay, r.mean_vomq, r.void_rate, r.req_lag_mean,
              static_cast<long long>(r.req_lag_max), r.crd_lag_mean,
              static_cast<long long>(r.crd_lag_max));
  if (r.name == "classpair") {
    int64_t weighted = r.delivered_cls[1] + r.delivered_cls[2] + r.delivered_cls[3];
    std::printf("%-10s cells per class delivered 0 / 1 / 2 / 3: %lld / %lld / %lld / %lld, class 1 share of weighted %.4f\n",
                "", static_cast<long long>(r.delivered_cls[0]), static_cast<long long>(r.delivered_cls[1]),
                static_cast<long long>(r.delivered_cls[2]), static_cast<long long>(r.delivered_cls[3]),
                weighted ? static_cast<double>(r.delivered_cls[1]) / weighted : 0.0);
  }
  std::fflush(stdout);
}


struct Job {
  Options opt;
  std::string pattern;
  bool hot;
  Result res;
  int64_t bg_drops = 0;
  int64_t age_grants = 0;
  int max_wait[2] = {0, 0};
};

bool parse_rank(const char* name, Rank* rank) {
  for (Rank r : {Rank::SHORTEST, Rank::FIRST_FIT, Rank::SECOND_FLOW, Rank::DEPARTURE, Rank::FALLBACK}) {
    if (!std::strcmp(name, rank_name(r))) {
      *rank = r;
      return true;
    }
  }
  return false;
}

bool parse_sched(const char* name, Sched* sched) {
  for (Sched sc : {Sched::FRAME, Sched::FRAME_IM, Sched::FRAME_XOR, Sched::PLAIN}) {
    if (!std::strcmp(name, sched_name(sc))) {
      *sched = sc;
      return true;
    }
  }
  return false;
}

void print_diag(const Result& r) {
  const Diag& d = r.diag;
  double ps = d.port_slots ? static_cast<double>(d.port_slots) : 1.0;
  double ss = d.samples ? static_cast<double>(d.samples) : 1.0;
  std::printf(
      "  %-10s grant %.4f (q>0 %.4f, mean q %.2f) | no grant: empty %.4f, no credit %.4f, held "
      "%.4f, in flight %.4f, 2nd-flow rule %.4f, VOMQ full %.4f | fallback %.4f, depth %.4f | per "
      "port: backlog %.1f, credited %.1f | per output: outstanding %.1f\n",
      r.name.c_str(), d.granted / ps, d.granted_q / ps,
      d.granted ? static_cast<double>(d.q_sum) / d.granted : 0.0, d.idle_empty / ps,
      d.idle_uncredited / ps, d.idle_held / ps, d.idle_inflight / ps, d.idle_rule / ps,
      d.idle_full / ps, d.fallback / ps, d.depth_fill / ps, d.backlog_sum / ss, d.credited_sum / ss, d.outstanding_sum / ss);
  int64_t heavy = 0;
  for (int64_t x : d.heavy) heavy += x;
  if (heavy == 0) return;
  std::printf(
      "  %-10s heavy flow credited in %.4f of port-slots: granted %.4f, pair lost to another pair %.4f, "
      "age override %.4f, lone-flow rule %.4f, held %.4f, in flight or not reported %.4f, VOMQ full %.4f\n",
      r.name.c_str(), heavy / ps, d.heavy[HEAVY_GRANTED] / ps, d.heavy[HEAVY_OTHER] / ps,
      d.heavy[HEAVY_OVERRIDE] / ps, d.heavy[HEAVY_RULE] / ps, d.heavy[HEAVY_HELD] / ps,
      d.heavy[HEAVY_INFLIGHT] / ps, d.heavy[HEAVY_FULL] / ps);
  if (d.rotation_bound >= 0) {
    std::printf("  %-10s lone flows into empty VOMQs: at most %.4f of port-slots by the IM rotation\n",
                r.name.c_str(), d.rotation_bound);
  }
}

// Print the attribution of every run as one table, a column per pattern
void print_attribution(const std::vector<Job>& jobs) {
  std::vector<const Job*> runs;
  for (const Job& jb : jobs) {
    if (jb.pattern != "isolation") runs.push_back(&jb);
  }
  auto row = [&runs](const char* label, auto value) {
    std::printf("  %-52s", label);
    for (const Job* jb : runs) std::printf(" %12s", value(jb->res).c_str());
    std::printf("\n");
  };
  auto fixed = [](double x, int digits) {
    char text[32];
    std::snprintf(text, sizeof text, "%.*f", digits, x);
    return std::string(text);
  };
  auto share = [&fixed](int64_t part, int64_t whole) {
    return fixed(whole ? static_cast<double>(part) / whole : 0.0, 4);
  };
  static const char* const out_names[OUT_REASONS] = {
      "1 no credit free under the cap", "2 credited cells held down at their ports",
      "3 credited cells released, not granted", "4 cells in VOMQs or launch, not yet due",
      "5 uncredited cells, cap free (plane and loop)"};
  static const char* const pair_names[PAIR_CODES] = {
      "3a pair granted in this decision", "3b lost to another pair of its class (ranking)",
      "3c lost to a pair of another class (class policy)", "3d lone flow kept out, VOMQ not empty",
      "3e VOMQ at its limit", "3f reported cells taken by grants in flight",
      "3g not yet in the port's report"};
  static const char* const place_names[CREDIT_PLACES] = {
      "idle credits parked or on their way", "credits on the plane to the port",
      "credited cells of held flows", "credited cells of released flows",
      "cells in VOMQs or launch"};
  static const char* const port_names[PORT_REASONS] = {
      "every credited flow held down", "released cells not yet in the report",
      "reported cells taken by grants in flight", "lone flow kept out, VOMQ not empty",
      "VOMQ at its limit", "granted, void at the pick"};

  std::printf("\nattribution: output-slots and port-slots of the measured window\n");
  std::printf("  %-52s", "pattern");
  for (const Job* jb : runs) std::printf(" %12s", jb->pattern.c_str());
  std::printf("\n");
  row("delivered over offered", [&](const Result& r) { return fixed(r.ratio, 4); });
  row("drops", [&](const Result& r) { return std::to_string(r.drops); });
  row("reference model, delivered over offered", [&](const Result& r) {
    return fixed(r.offered ? static_cast<double>(r.attr.ref_delivered) / r.offered : 0.0, 4);
  });
  row("reference model, drops", [&](const Result& r) { return std::to_string(r.attr.ref_drops); });
  std::printf("  share of output-slots, idle while cells for the output wait, by first reason\n");
  row("all reasons", [&](const Result& r) { return share(r.attr.out_waiting, r.attr.out_slots); });
  for (int x = 0; x < OUT_REASONS; x++) {
    row(out_names[x], [&](const Result& r) { return share(r.attr.out_reason[x], r.attr.out_slots); });
    if (x != OUT_UNGRANTED) continue;
    for (int c = 0; c < PAIR_CODES; c++) {
      row(pair_names[c], [&](const Result& r) { return share(r.attr.ungranted[c], r.attr.out_slots); });
    }
  }
  row("6 egress (not modelled)", [&](const Result&) { return std::string("-"); });
  std::printf("  share of output-slots, idle while cells wait, with each reason present\n");
  for (int x = 0; x < OUT_REASONS; x++) {
    row(out_names[x], [&](const Result& r) { return share(r.attr.out_present[x], r.attr.out_slots); });
  }
  std::printf("  credits of an output counted under reason 1, mean per output-slot\n");
  for (int x = 0; x < CREDIT_PLACES; x++) {
    row(place_names[x], [&](const Result& r) {
      int64_t slots = r.attr.out_reason[OUT_CAP];
      return fixed(slots ? static_cast<double>(r.attr.cap_credits[x]) / slots : 0.0, 1);
    });
  }
  row("ports holding credited cells of the output", [&](const Result& r) {
    int64_t slots = r.attr.out_reason[OUT_CAP];
    return fixed(slots ? static_cast<double>(r.attr.cap_holders) / slots : 0.0, 1);
  });
  row("ports holding credited cells, idle with cells waiting", [&](const Result& r) {
    int64_t slots = r.attr.out_waiting;
    return fixed(slots ? static_cast<double>(r.attr.wait_holders) / slots : 0.0, 1);
  });
  row("sources with a share count, mean per output-slot", [&](const Result& r) {
    int64_t slots = r.attr.share_slots;
    return fixed(slots ? static_cast<double>(r.attr.share_holders_all) / slots : 0.0, 2);
  });
  row("largest share count, mean per output-slot", [&](const Result& r) {
    int64_t slots = r.attr.share_slots;
    return fixed(slots ? static_cast<double>(r.attr.share_max_all) / slots : 0.0, 2);
  });
  row("output-slots at the cap before the departure", [&](const Result& r) { return share(r.attr.share_cap_slots, r.attr.share_slots); });
  row("there, sources with a share count", [&](const Result& r) {
    int64_t slots = r.attr.share_cap_slots;
    return fixed(slots ? static_cast<double>(r.attr.share_holders_cap) / slots : 0.0, 2);
  });
  row("there, sum of the share counts", [&](const Result& r) {
    int64_t slots = r.attr.share_cap_slots;
    return fixed(slots ? static_cast<double>(r.attr.share_counted_cap) / slots : 0.0, 1);
  });
  row("there, largest share count", [&](const Result& r) {
    int64_t slots = r.attr.share_cap_slots;
    return fixed(slots ? static_cast<double>(r.attr.share_max_cap) / slots : 0.0, 2);
  });
  row("there, sources with 8 or more counted", [&](const Result& r) {
    int64_t slots = r.attr.share_cap_slots;
    return fixed(slots ? static_cast<double>(r.attr.share_over_cap) / slots : 0.0, 2);
  });
  row("outstanding credits, mean per output-slot", [&](const Result& r) {
    int64_t slots = r.attr.issue_slots;
    return fixed(slots ? static_cast<double>(r.attr.outstanding_sum) / slots : 0.0, 1);
  });
  row("output-slots with a request to credit", [&](const Result& r) { return share(r.attr.issue_candidate, r.attr.issue_slots); });
  row("of those, none issued at the cap", [&](const Result& r) { return share(r.attr.issue_cap, r.attr.issue_candidate); });
  row("grants to a source at or over the share", [&](const Result& r) { return share(r.attr.share_grants_over, r.attr.share_grants); });
  row("of all grants, past the share by the source bound", [&](const Result& r) { return share(r.attr.share_grants_fair, r.attr.share_grants); });
  row("of all grants, past the share by the class bound", [&](const Result& r) { return share(r.attr.share_grants_debt, r.attr.share_grants); });
  std::printf("  share of port-slots, credited cell and no launch, by first reason\n");
  row("port-slots with a credited cell", [&](const Result& r) {
    return share(r.attr.port_credited, r.attr.port_slots);
  });
  row("flows with a credited cell, mean per such port-slot", [&](const Result& r) {
    return fixed(r.attr.port_credited ? static_cast<double>(r.attr.port_flows) / r.attr.port_credited : 0.0, 1);
  });
  row("all reasons", [&](const Result& r) {
    int64_t sum = 0;
    for (int64_t n : r.attr.port_reason) sum += n;
    return share(sum, r.attr.port_slots);
  });
  for (int x = 0; x < PORT_REASONS; x++) {
    row(port_names[x], [&](const Result& r) { return share(r.attr.port_reason[x], r.attr.port_slots); });
  }
  std::fflush(stdout);
}

const char* kUsage =
    "usage: perf_model [--all] [--ports=16|64] [--classes=1|4] [--harness] [--sched=NAME]\n"
    "                  [--rank=NAME] [--pattern=NAME,...] [--no-isolation] [--diag]\n"
    "                  [--fallback-q=N] [--fallback-flows=N] [--fallback-single]\n"
    "                  [--age-override=TICK] [--waits] [--seed=N]\n"
    "                  [--plane=counter|vector] [--resync=N] [--hold-depth=N] [--depth-rank]\n"
    "                  [--attribute] [--idle-limit=N] [--request-window=N] [--source-share=N]\n"
    "                  [--share-soft] [--share-output] [--share-class] [--share-strict0]\n"
    "                  [--share-owed=N] [--share-fair=N] [--share-stale] [--share-class-ptr]\n"
    "                  [--share-lag=N] [--wait-tie] [--lone-first] [--cells-rank] [--follow]\n"
    "                  [--follow-max=N] [--follow-fill] [--follow-one-om] [--lone-q=N]\n";

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::pair<Sched, Rank>> configs = {{Sched::FRAME, Rank::FALLBACK},
                                                 {Sched::FRAME, Rank::SECOND_FLOW},
                                                 {Sched::FRAME, Rank::SHORTEST}};
  std::vector<std::string> patterns = {"uniform", "onoff10", "onoff30", "diagonal", "hotspot",
                                       "one_om",  "perm",    "transpose"};
  int classes = 1;
  int fallback_q = 1;
  bool fallback_single = false;
  int fallback_flows = 3;
  int age_tick = 0;
  bool waits = false;
  bool attribute = false;
  int idle_limit = IDLE_LIMIT;
  int request_window = 0;
  int source_share = 0;
  bool share_soft = false;
  bool share_output = false;
  bool share_class = false;
  bool share_strict0 = false;
  int share_owed = 0;
  int share_fair = 0;
  bool share_stale = false;
  bool share_class_ptr = false;
  int share_lag = 0;
  uint32_t seed = 1;
  int plane = 0;
  int resync = 8;
  int hold_depth = 0;
  bool depth_fill = true;
  bool follow = false;
  int follow_max = MAX_DEPTH_STEP;
  bool follow_fill = false;
  bool follow_one_om = false;
  int lone_q = 0;
  bool lone_first = false;
  bool wait_tie = false;
  bool cells_rank = false;
  bool diag = false;
  bool isolation = true;
  Sched only_sched = Sched::FRAME;
  Rank only_rank = Rank::SECOND_FLOW;
  bool pick_sched = false;
  bool pick_rank = false;
  for (int a = 1; a < argc; a++) {
    if (!std::strcmp(argv[a], "--all")) {
      configs.clear();
      for (Sched sc : {Sched::FRAME, Sched::FRAME_IM}) {
        for (Rank rk : {Rank::SHORTEST, Rank::SECOND_FLOW, Rank::FIRST_FIT, Rank::DEPARTURE,
                        Rank::FALLBACK}) {
          configs.push_back({sc, rk});
        }
      }
    } else if (!std::strcmp(argv[a], "--ports=16")) {
      K = 4;
      N = 16;
    } else if (!std::strcmp(argv[a], "--ports=64")) {
      K = 8;
      N = 64;
    } else if (!std::strcmp(argv[a], "--classes=1")) {
      classes = 1;
    } else if (!std::strcmp(argv[a], "--classes=4")) {
      classes = 4;
    } else if (!std::strcmp(argv[a], "--harness")) {
      // Patterns and classes as the Verilator harness draws them
      patterns = {"uniform",     "burst10",  "burst30",     "unbalanced",
                  "hotspot_far", "om_flows", "permutation", "transpose"};
      classes = 4;
    } else if (!std::strncmp(argv[a], "--fallback-q=", 13)) {
      fallback_q = std::atoi(argv[a] + 13);
    } else if (!std::strncmp(argv[a], "--fallback-flows=", 17)) {
      fallback_flows = std::atoi(argv[a] + 17);
    } else if (!std::strncmp(argv[a], "--age-override=", 15)) {
      age_tick = std::atoi(argv[a] + 15);
    } else if (!std::strcmp(argv[a], "--waits")) {
      waits = true;
    } else if (!std::strcmp(argv[a], "--attribute")) {
      attribute = true;
    } else if (!std::strncmp(argv[a], "--idle-limit=", 13)) {
      idle_limit = std::atoi(argv[a] + 13);
    } else if (!std::strncmp(argv[a], "--request-window=", 17)) {
      request_window = std::atoi(argv[a] + 17);
    } else if (!std::strncmp(argv[a], "--source-share=", 15)) {
      source_share = std::atoi(argv[a] + 15);
    } else if (!std::strcmp(argv[a], "--share-soft")) {
      share_soft = true;
    } else if (!std::strcmp(argv[a], "--share-output")) {
      share_output = true;
    } else if (!std::strcmp(argv[a], "--share-class")) {
      share_class = true;
    } else if (!std::strcmp(argv[a], "--share-strict0")) {
      share_strict0 = true;
    } else if (!std::strncmp(argv[a], "--share-owed=", 13)) {
      share_owed = std::atoi(argv[a] + 13);
    } else if (!std::strncmp(argv[a], "--share-fair=", 13)) {
      share_fair = std::atoi(argv[a] + 13);
    } else if (!std::strcmp(argv[a], "--share-stale")) {
      share_stale = true;
    } else if (!std::strcmp(argv[a], "--share-class-ptr")) {
      share_class_ptr = true;
    } else if (!std::strncmp(argv[a], "--share-lag=", 12)) {
      share_lag = std::atoi(argv[a] + 12);
    } else if (!std::strncmp(argv[a], "--seed=", 7)) {
      seed = static_cast<uint32_t>(std::strtoul(argv[a] + 7, nullptr, 10));
    } else if (!std::strcmp(argv[a], "--plane=counter")) {
      plane = 0;
    } else if (!std::strcmp(argv[a], "--plane=vector")) {
      plane = 1;
    } else if (!std::strncmp(argv[a], "--resync=", 9)) {
      resync = std::atoi(argv[a] + 9);
    } else if (!std::strncmp(argv[a], "--hold-depth=", 13)) {
      hold_depth = std::atoi(argv[a] + 13);
      if (hold_depth < 0 || hold_depth > MAX_DEPTH_STEP) {
        std::fprintf(stderr, "%s", kUsage);
        return 2;
      }
    } else if (!std::strcmp(argv[a], "--depth-rank")) {
      depth_fill = false;
    } else if (!std::strcmp(argv[a], "--follow")) {
      follow = true;
    } else if (!std::strcmp(argv[a], "--follow-one-om")) {
      follow = true;
      follow_one_om = true;
    } else if (!std::strcmp(argv[a], "--follow-fill")) {
      follow = true;
      follow_fill = true;
    } else if (!std::strncmp(argv[a], "--follow-max=", 13)) {
      follow = true;
      follow_max = std::atoi(argv[a] + 13);
    } else if (!std::strcmp(argv[a], "--lone-first")) {
      lone_first = true;
    } else if (!std::strcmp(argv[a], "--wait-tie")) {
      wait_tie = true;
    } else if (!std::strcmp(argv[a], "--cells-rank")) {
      cells_rank = true;
    } else if (!std::strncmp(argv[a], "--lone-q=", 9)) {
      lone_q = std::atoi(argv[a] + 9);
    } else if (!std::strcmp(argv[a], "--fallback-single")) {
      fallback_single = true;
    } else if (!std::strcmp(argv[a], "--no-isolation")) {
      isolation = false;
    } else if (!std::strcmp(argv[a], "--diag")) {
      diag = true;
    } else if (!std::strncmp(argv[a], "--sched=", 8)) {
      if (!parse_sched(argv[a] + 8, &only_sched)) {
        std::fprintf(stderr, "%s", kUsage);
        return 2;
      }
      pick_sched = true;
    } else if (!std::strncmp(argv[a], "--rank=", 7)) {
      if (!parse_rank(argv[a] + 7, &only_rank)) {
        std::fprintf(stderr, "%s", kUsage);
        return 2;
      }
      pick_rank = true;
    } else if (!std::strncmp(argv[a], "--pattern=", 10)) {
      // Take a comma-separated list of patterns
      patterns.clear();
      std::string list = argv[a] + 10;
      for (size_t first = 0; first <= list.size();) {
        size_t comma = list.find(',', first);
        if (comma == std::string::npos) comma = list.size();
        patterns.push_back(list.substr(first, comma - first));
        first = comma + 1;
      }
      isolation = false;
    } else {
      std::fprintf(stderr, "%s", kUsage);
      return 2;
    }
  }
  if (pick_sched || pick_rank) configs = {{only_sched, only_rank}};

  // Run a listed isolation pattern as its pair
  auto named = std::find(patterns.begin(), patterns.end(), "isolation");
  if (named != patterns.end()) {
    patterns.erase(named);
    isolation = true;
  }
  if (N != 64) isolation = false;

  std::vector<Job> jobs;
  for (const auto& cf : configs) {
    Options o;
    o.sched = cf.first;
    o.rank = cf.second;
    o.classes = classes;
    o.fallback_q = fallback_q;
    o.fallback_single = fallback_single;
    o.fallback_flows = fallback_flows;
    o.age_tick = age_tick;
    o.waits = waits;
    o.attribute = attribute;
    o.idle_limit = idle_limit;
    o.request_window = request_window;
    o.source_share = source_share;
    o.share_soft = share_soft;
    o.share_output = share_output;
    o.share_class = share_class;
    o.share_strict0 = share_strict0;
    o.share_owed = share_owed;
    o.share_fair = share_fair;
    o.share_stale = share_stale;
    o.share_class_ptr = share_class_ptr;
    o.share_lag = share_lag;
    o.seed = seed;
    o.plane = plane;
    o.resync = resync;
    o.hold_depth = hold_depth;
    o.depth_fill = depth_fill;
    o.follow = follow;
    o.follow_max = follow_max;
    o.follow_fill = follow_fill;
    o.follow_one_om = follow_one_om;
    o.lone_q = lone_q;
    o.lone_first = lone_first;
    o.wait_tie = wait_tie;
    o.cells_rank = cells_rank;
    for (const std::string& p : patterns) jobs.push_back({o, p, true, Result(), 0});
    if (!isolation) continue;
    jobs.push_back({o, "isolation", true, Result(), 0});
    jobs.push_back({o, "isolation", false, Result(), 0});
  }

  std::printf("perf: slot-level model, n = k = m = %d, %d class%s, load 0.98, %d slots after %d warm-up\n", K,
              classes, classes == 1 ? "" : "es", Options().measure, Options().warmup);
  std::printf("perf: %s plane, hold depth %d\n", plane == 1 ? "vector" : "one-counter", hold_depth);
  std::printf("perf: %zu runs on two threads\n", jobs.size());
  std::fflush(stdout);

  // Run the jobs on two threads
  std::vector<std::thread> workers;
  for (int w = 0; w < 2; w++) {
    workers.emplace_back([&jobs, w]() {
      for (size_t n = w; n < jobs.size(); n += 2) {
        Fabric f(jobs[n].opt, jobs[n].pattern, jobs[n].hot);
        jobs[n].res = f.run();
        jobs[n].bg_drops = f.bg_drops_;
        jobs[n].age_grants = f.age_grants_;
        jobs[n].max_wait[0] = f.max_wait_[0];
        jobs[n].max_wait[1] = f.max_wait_[1];
      }
    });
  }
  for (auto& w : workers) w.join();

  print_header();
  for (size_t n = 0; n < jobs.size(); n++) {
    const Job& jb = jobs[n];
    if (jb.pattern != "isolation") {
      print_row(jb.res, jb.opt);
      if (diag) print_diag(jb.res);
      if (jb.opt.age_tick > 0 || jb.opt.waits) {
        std::printf("  %-10s age tick %d: override grants %lld, longest wait class 0 %d, classes 1 to 3 %d\n",
                    jb.pattern.c_str(), jb.opt.age_tick, static_cast<long long>(jb.age_grants),
                    jb.max_wait[0], jb.max_wait[1]);
      }
      continue;
    }
    if (!jb.hot) continue;
    const Result& a = jb.res;
    const Result& b = jobs[n + 1].res;
    std::printf(
        "%-10s %-11s %-13s background mean delay %.2f with hot spot, %.2f without (%+.1f%%), "
        "background drops %lld\n",
        "isolation", sched_name(jb.opt.sched), rank_name(jb.opt.rank), a.bg_mean_delay,
        b.bg_mean_delay, b.bg_mean_delay > 0 ? 100.0 * (a.bg_mean_delay / b.bg_mean_delay - 1.0) : 0.0,
        static_cast<long long>(jb.bg_drops));
  }
  if (attribute) print_attribution(jobs);
  std::printf("perf: done\n");
  return 0;
}
