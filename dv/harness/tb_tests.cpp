// Top-level tests

#include "tb_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

#include "msf_backlog.h"
#include "tb_traffic.h"

namespace tb {

namespace {

using msf::Verdict;

unsigned tuser_of(int dst, int cls) { return (dst & 0xFF) | ((cls & 0x7) << 8); }

void start(Env& env) {
  env.note("reset");
  env.power_on();
  env.enable();
  env.note("fabric enabled");
}

void finish(Env& env, bool drops_allowed, int64_t quiet = 4000) {
  env.note("draining");
  env.drain(quiet);
  env.note("reading statistics");
  env.reconcile(drops_allowed);
}

void expect_reg(Env& env, uint16_t addr, uint32_t expected, const char* name) {
  const uint32_t value = env.apb_read(addr);
  if (value != expected) {
    char text[160];
    std::snprintf(text, sizeof text, "%s reads 0x%08x, expected 0x%08x", name, value, expected);
    env.error(text);
  }
}

// Feed the pattern into every input in the mask
void drive_pattern(Env& env, TrafficGen& gen, uint64_t sources, uint8_t tag = 0) {
  env.set_generator([&env, &gen, sources, tag](int64_t) {
    for (int src = 0; src < kPorts; ++src) {
      Arrival arrival;
      if (((sources >> src) & 1) && gen.next(src, arrival)) env.send(src, tuser_of(arrival.dst, arrival.cls), Kind::Good, tag);
    }
  });
}

void wait_delivered(Env& env, uint32_t id, int64_t limit) {
  const int64_t start = env.cycle();
  while (env.cells[id].state != State::Delivered) {
    if (env.cycle() - start > limit) {
      env.error("cell " + std::to_string(id) + " not delivered within " + std::to_string(limit) + " cycles");
      return;
    }
    env.tick();
  }
}

struct Window {
  int64_t first_cycle;
  int64_t end_cycle;
  bool holds(int64_t cycle) const { return cycle >= first_cycle && cycle < end_cycle; }
};

struct Rate {
  int64_t offered = 0;
  int64_t delivered = 0;
  int64_t lost = 0;
  int64_t model_delivered = 0;
  int64_t model_lost = 0;
  double ratio() const { return offered ? static_cast<double>(delivered) / offered : 0.0; }
  double model_ratio() const { return offered ? static_cast<double>(model_delivered) / offered : 0.0; }
};

// Count offered and delivered cells of the selected ones in a window
template <typename Select>
Rate measure(const Env& env, Window window, Select select) {
  Rate rate;
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || !select(cell)) continue;
    const bool good = cell.state == State::InFabric || cell.state == State::Delivered;
    if (good && window.holds(cell.in_cycle)) {
      rate.offered++;
      if (cell.state != State::Delivered) rate.lost++;
      if (cell.verdict != Verdict::Accepted) rate.model_lost++;
    }
    if (cell.state == State::Delivered && window.holds(cell.out_cycle)) rate.delivered++;
    if (cell.model_slot >= 0 && window.holds(2 * cell.model_slot)) rate.model_delivered++;
  }
  return rate;
}


// Select the ports of one module
uint64_t module_ports(int module) { return ((1ULL << kModule) - 1) << (module * kModule); }

// Find the cycle in which the slot counter returns to slot 0. The counter shows slot 0, phase 0,
// in the first cycle out of reset, which is the cycle that power_on ends on.
constexpr int kSlotCount = 1024;
int64_t wrap_cycle(int64_t reset_end, int wraps) { return reset_end + int64_t{2} * kSlotCount * wraps; }

// Check that every tagged cell was delivered
bool check_tagged(Env& env, uint8_t tag, const char* what) {
  int64_t sent = 0;
  int64_t delivered = 0;
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || cell.tag != tag) continue;
    sent++;
    if (cell.state == State::Delivered) delivered++;
  }
  env.note("%s: %lld sent, %lld delivered", what, static_cast<long long>(sent), static_cast<long long>(delivered));
  if (sent == 0) env.error(std::string(what) + ": no cells were sent");
  if (delivered != sent) env.error(std::string(what) + ": not every cell was delivered exactly once");
  return delivered == sent;
}

// Probe every output's outstanding credits at cap 1, using tags first and first + 1
void probe_credits(Env& env, const Args& args, uint8_t first) {
  // Spend the parked idle credits at cap 1, where no new ones are parked
  env.note("CREDIT_CAP 1: one cell from every input to every output uses the parked idle credits");
  env.write_reg(reg::CREDIT_CAP, 1);
  env.model.set_credit_cap(1);
  env.run_slots(200);
  for (int dst = 0; dst < kPorts; ++dst)
    for (int src = 0; src < kPorts; ++src) env.send(src, tuser_of(dst, (src + dst) % kClasses), Kind::Good, first);
  env.drain(6000);
  check_tagged(env, first, "idle credit use");

  // Probe every output with one credit. A credit lost before leaves the output at its cap and
  // the cells stay queued, and a credit created before lets two cells share one loop.
  const int per_output = static_cast<int>(args.num("probe", 12));
  env.note("probing every output with %d cells from four inputs at cap 1", per_output);
  for (int n = 0; n < per_output; ++n)
    for (int dst = 0; dst < kPorts; ++dst) env.send((dst + 1 + 3 * (n % 4)) % kPorts, tuser_of(dst, n % kClasses), Kind::Good, static_cast<uint8_t>(first + 1));
  const int64_t probe_begin = env.cycle();
  env.drain(6000, 200000);
  check_tagged(env, first + 1, "cap-1 probe");

  // Check every delivery gap against the shortest credit loop of the pipeline offsets
  // (LANE_LAT, RPT_AHEAD, VOMQ_IN_OFS, OM_IN_OFS), about 14 slots, with margin.
  const int64_t min_gap = 2 * 12;
  std::vector<std::vector<int64_t>> times(kPorts);
  for (const auto& cell : env.cells)
    if (cell.epoch == env.epoch && cell.tag == first + 1 && cell.state == State::Delivered) times[cell.dst()].push_back(cell.out_cycle);
  int64_t shortest = INT64_MAX;
  for (int dst = 0; dst < kPorts; ++dst) {
    auto& list = times[dst];
    std::sort(list.begin(), list.end());
    for (size_t n = 1; n < list.size(); ++n) {
      const int64_t gap = list[n] - list[n - 1];
      shortest = std::min(shortest, gap);
      if (gap < min_gap)
        env.error("output " + std::to_string(dst) + " delivered two cells " + std::to_string(gap) +
                  " cycles apart at cap 1, closer than one credit loop of " + std::to_string(min_gap));
    }
  }
  env.note("cap-1 probe: shortest gap between deliveries at one output %lld cycles (bound %lld), %lld cycles in all",
           static_cast<long long>(shortest), static_cast<long long>(min_gap),
           static_cast<long long>(env.cycle() - probe_begin));
}

// Time lone cells to every output on the idle credits parked after a quiet period
void check_lone_cells(Env& env, uint8_t tag, const char* after) {
  env.note("quiet for 400 slots, then one lone cell to every output");
  env.run_slots(400);
  int64_t slowest = 0;
  for (int dst = 0; dst < kPorts; ++dst) {
    const uint32_t id = env.send((dst + 5) % kPorts, tuser_of(dst, dst % kClasses), Kind::Good, tag);
    wait_delivered(env, id, 4000);
    const CellRec& cell = env.cells[id];
    if (cell.state != State::Delivered) continue;
    const int64_t delay = cell.out_cycle - cell.in_cycle;
    slowest = std::max(slowest, delay);
    if (delay > 80)
      env.error("lone cell to output " + std::to_string(dst) + " took " + std::to_string(delay) +
                " cycles, so its port held no idle credit " + after);
    env.run_slots(20);
  }
  env.note("lone cells %s: slowest %lld cycles (limit 80)", after, static_cast<long long>(slowest));
}

bool test_vomq_race(Env& env, const Args& args) {
  const int64_t rounds = args.num("rounds", 24);
  const int64_t on_slots = args.num("on", 60);
  const int64_t off_slots = args.num("off", 40);
  start(env);

  // Aim every input at the outputs of one OM. The checked flows start in the IM of the same
  // index, whose cells reach VOMQ(r,p,J) in its own service slot, and each goes to its own
  // output so that the load stays admissible between bursts.
  constexpr int kOm = 1 % kModule;
  const double checked_load = args.real("checked", 0.4);
  const double load = args.real("load", 0.2);
  bool loaded = false;
  env.set_generator([&env, &loaded, checked_load, load](int64_t) {
    for (int src = 0; src < kPorts; ++src) {
      const bool checked = ((module_ports(kOm) >> src) & 1) != 0;
      if (checked && env.rng.chance(checked_load)) {
        env.send(src, tuser_of(kOm * kModule + src % kModule, 1), Kind::Good, 1);
        continue;
      }
      if (loaded && env.rng.chance(load))
        env.send(src, tuser_of(kOm * kModule + env.rng.below(kModule), env.rng.below(kClasses)), Kind::Good, 2);
    }
  });
  env.note("input s of IM %d sends class 1 at %.2f to output s of OM %d; every input adds %.2f to OM %d in bursts "
           "of %lld slots with %lld-slot gaps, %lld rounds", kOm, checked_load, kOm, load, kOm,
           static_cast<long long>(on_slots), static_cast<long long>(off_slots), static_cast<long long>(rounds));
  for (int64_t round = 0; round < rounds; ++round) {
    loaded = true;
    env.run_slots(on_slots);
    loaded = false;
    env.run_slots(off_slots);
    if ((round + 1) % 4 == 0)
      env.note("  round %lld, %lld delivered, %zu queued at the testbench", static_cast<long long>(round + 1),
               static_cast<long long>(env.delivered_total), env.queued_total());
  }
  finish(env, false, 6000);
  check_tagged(env, 1, "checked flows");
  check_tagged(env, 2, "load on the OM");
  return true;
}

bool test_slot_wrap(Env& env, const Args& args) {
  const int steps = static_cast<int>(args.num("steps", 6));
  const int64_t burst = args.num("burst", 400);
  const int64_t first_lead = args.num("first_lead", 100);
  const int64_t last_lead = args.num("last_lead", 1300);
  env.power_on();
  const int64_t reset_end = env.cycle();
  env.enable();

  // Load one OM from every input so that its VOMQs run deep, and check every flow's order
  constexpr int kOm = 2 % kModule;
  const double load = args.real("load", 0.5);
  bool loaded = false;
  env.set_generator([&env, &loaded, load](int64_t) {
    if (!loaded) return;
    for (int src = 0; src < kPorts; ++src)
      if (env.rng.chance(load))
        env.send(src, tuser_of(kOm * kModule + env.rng.below(kModule), env.rng.below(kClasses)), Kind::Good, 1);
  });

  // Sweep the wrap over the burst and the backlog behind it, one step every second wrap
  bool reached = true;
  for (int step = 0; step < steps; ++step) {
    const int64_t wrap = wrap_cycle(reset_end, 2 + 2 * step);
    const int64_t lead = steps > 1 ? first_lead + (last_lead - first_lead) * step / (steps - 1) : first_lead;
    const int64_t begin = wrap - lead;
    if (env.cycle() > begin) throw Fatal("slot wrap sweep fell behind the slot counter");
    env.run_cycles(begin - env.cycle());
    env.note("step %d: burst of %lld slots at %.2f to OM %d starts %lld cycles before the wrap at cycle %lld", step,
             static_cast<long long>(burst), load, kOm, static_cast<long long>(lead), static_cast<long long>(wrap));
    loaded = true;
    env.run_slots(burst);
    loaded = false;

    // Check that cells were queued in the fabric across the wrap
    const int64_t settle = std::max<int64_t>(wrap + 2000, env.cycle()) - env.cycle();
    env.run_cycles(settle);
    int64_t across = 0;
    int64_t longest = 0;
    for (const auto& cell : env.cells) {
      if (cell.epoch != env.epoch || cell.state != State::Delivered) continue;
      if (cell.in_cycle >= wrap || cell.out_cycle < wrap) continue;
      across++;
      longest = std::max(longest, cell.out_cycle - cell.in_cycle);
    }
    env.note("  %lld cells in the fabric across the wrap, longest %lld cycles", static_cast<long long>(across),
             static_cast<long long>(longest));
    if (across == 0 || longest < 200) reached = false;
  }
  finish(env, false, 6000);
  check_tagged(env, 1, "cells to the loaded OM");
  if (!reached) env.error("a sweep step had no cell queued in the fabric across the slot counter wrap");
  return true;
}

bool test_resync_race(Env& env, const Args& args) {
  const int64_t slots = args.num("slots", 1500);
  const double extra = args.real("extra", 0.05);
  env.options.egress_ready = args.real("ready", 1.0);
  start(env);

  // Run uniform traffic with flows into one OM on top, at short resync intervals
  TrafficGen gen(Pattern::Uniform, args.real("load", 0.75), kPorts, kModule, env.rng);
  constexpr int kOm = 3 % kModule;
  env.set_generator([&env, &gen, extra](int64_t) {
    for (int src = 0; src < kPorts; ++src) {
      Arrival arrival;
      if (gen.next(src, arrival)) env.send(src, tuser_of(arrival.dst, arrival.cls), Kind::Good, 1);
      if (env.rng.chance(extra))
        env.send(src, tuser_of(kOm * kModule + env.rng.below(kModule), env.rng.below(kClasses)), Kind::Good, 1);
    }
  });
  for (uint32_t interval : {1u, 2u, 3u, 0u}) {
    env.write_reg(reg::RESYNC_INTERVAL, interval);
    env.note("RESYNC_INTERVAL %u: uniform %.2f plus %.4f per input to OM %d for %lld slots", interval, gen.load(),
             extra, kOm, static_cast<long long>(slots));
    env.run_slots(slots);
  }
  env.note("draining");
  env.drain(6000);
  env.write_reg(reg::RESYNC_INTERVAL, 8);
  env.options.egress_ready = 1.0;
  check_tagged(env, 1, "race traffic");

  // Time lone cells on the idle credits parked again after the race
  check_lone_cells(env, 4, "after the race");

  probe_credits(env, args, 5);
  env.note("reading statistics");
  env.reconcile(false);
  return true;
}

bool test_return_wrap(Env& env, const Args& args) {
  env.power_on();
  env.write_reg(reg::CREDIT_HOLD_TIME, 512);
  env.enable();

  // Bring four (source, output, class 3) flows to just below 4,096 credited cells, each at its
  // own distance from the wrap of the 12-bit plane counters
  constexpr int kFlows = 4;
  int sources[kFlows];
  int outputs[kFlows];
  for (int n = 0; n < kFlows; ++n) {
    sources[n] = kModule + n;
    outputs[n] = (kPorts / 2 + 2 * n) % kPorts;
  }
  const int64_t counts[kFlows] = {args.num("count0", 4095), args.num("count1", 4070), args.num("count2", 4040),
                                  args.num("count3", 4010)};
  env.note("sending %lld, %lld, %lld and %lld class-3 cells from inputs %d to %d to outputs %d, %d, %d and %d",
           static_cast<long long>(counts[0]), static_cast<long long>(counts[1]), static_cast<long long>(counts[2]),
           static_cast<long long>(counts[3]), sources[0], sources[kFlows - 1], outputs[0], outputs[1], outputs[2],
           outputs[3]);
  uint32_t last[kFlows] = {};
  for (int n = 0; n < kFlows; ++n)
    for (int64_t count = 0; count < counts[n]; ++count) last[n] = env.send(sources[n], tuser_of(outputs[n], 3), Kind::Good, 1);
  for (int n = 0; n < kFlows; ++n) wait_delivered(env, last[n], 200000);
  env.note("first phase delivered at cycle %lld", static_cast<long long>(env.cycle()));

  // Starve the class-3 credits as in the starvation test, so that they are hold-returned
  // after the counters have wrapped
  int64_t slot_count = 0;
  const double other_load = args.real("other", 0.03);
  env.set_generator([&env, &sources, &outputs, &slot_count, other_load](int64_t) {
    for (int src = 0; src < kPorts; ++src) {
      bool starved = false;
      for (int n = 0; n < kFlows; ++n) starved |= src == sources[n];
      if (starved) continue;
      for (int n = 0; n < kFlows; ++n)
        if (env.rng.chance(other_load)) env.send(src, tuser_of(outputs[n], 1), Kind::Good, 2);
    }
    for (int n = 0; n < kFlows; ++n) {
      if (slot_count < 100) env.send(sources[n], tuser_of(outputs[n], 3), Kind::Good, 3);
      else if (env.rng.chance(0.98)) env.send(sources[n], tuser_of(outputs[n] + 1, 0), Kind::Good, 4);
    }
    slot_count++;
  });
  const int64_t slots = args.num("slots", 3000);
  env.note("four inputs: 100 class-3 cells, then class 0 at 0.98 to the next output for %lld slots; the others "
           "offer %.4f of class 1 to each of the four outputs", static_cast<long long>(slots), other_load);
  env.run_slots(slots);
  env.note("draining");
  env.drain(12000);
  check_tagged(env, 3, "class-3 cells after the wrap");
  check_tagged(env, 2, "other inputs' cells");
  probe_credits(env, args, 5);
  env.note("reading statistics");
  env.reconcile(false);
  return true;
}

bool test_output_disable(Env& env, const Args& args) {
  const int64_t slots = args.num("slots", 800);
  const double extra = args.real("extra", 0.05);
  start(env);
  constexpr int kOut = 9 % kPorts;
  const uint64_t all = kPorts == 64 ? ~0ULL : (1ULL << kPorts) - 1;
  TrafficGen gen(Pattern::Uniform, 0.6, kPorts, kModule, env.rng);
  bool paused = false;
  uint8_t tag = 1;
  env.set_generator([&env, &gen, &paused, &tag, extra](int64_t) {
    if (paused) return;
    for (int src = 0; src < kPorts; ++src) {
      Arrival arrival;
      if (gen.next(src, arrival)) env.send(src, tuser_of(arrival.dst, arrival.cls), Kind::Good, tag);
      if (env.rng.chance(extra)) env.send(src, tuser_of(kOut, env.rng.below(kClasses)), Kind::Good, tag);
    }
  });

  // Write the output enable between two cells of every port, so that every cell meets one value
  auto set_output = [&](bool enabled) {
    paused = true;
    while (env.queued_total() > 0) env.tick();
    env.run_cycles(8);
    const uint64_t mask = enabled ? all : all & ~(1ULL << kOut);
    env.write_reg(reg::PORT_EN_OUT_LO, static_cast<uint32_t>(mask));
    env.write_reg(reg::PORT_EN_OUT_HI, static_cast<uint32_t>(mask >> 32));
    env.model.set_port_en_out(mask);
    env.run_cycles(8);
    paused = false;
  };

  env.note("uniform 0.6 plus %.4f per input to output %d, which is offered %.2f, for %lld slots", extra, kOut,
           0.6 + kPorts * extra, static_cast<long long>(slots));
  env.run_slots(slots);
  int64_t waiting = 0;
  for (const auto& cell : env.cells)
    if (cell.epoch == env.epoch && cell.dst() == kOut && cell.state == State::InFabric) waiting++;
  env.note("disabling output %d with %lld of its cells accepted and not yet delivered", kOut,
           static_cast<long long>(waiting));
  if (waiting == 0) env.error("no cell for the output was in the fabric when it was disabled");
  set_output(false);
  tag = 2;
  env.run_slots(slots);
  env.note("enabling output %d again", kOut);
  set_output(true);
  tag = 3;
  env.run_slots(slots);
  finish(env, false, 6000);

  // Check the cells of the output in each phase
  int64_t counts[4][2] = {};
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || cell.dst() != kOut || cell.tag < 1 || cell.tag > 3) continue;
    counts[cell.tag][0]++;
    if (cell.state == State::Delivered) counts[cell.tag][1]++;
  }
  env.note("output %d cells sent / delivered: before %lld / %lld, disabled %lld / %lld, after %lld / %lld", kOut,
           static_cast<long long>(counts[1][0]), static_cast<long long>(counts[1][1]),
           static_cast<long long>(counts[2][0]), static_cast<long long>(counts[2][1]),
           static_cast<long long>(counts[3][0]), static_cast<long long>(counts[3][1]));
  if (counts[1][1] != counts[1][0]) env.error("cells accepted before the output was disabled were not all delivered");
  if (counts[2][1] != 0) env.error("cells sent to the disabled output were delivered");
  if (counts[3][1] != counts[3][0]) env.error("cells sent after the output was enabled again were not all delivered");
  if (counts[2][0] == 0 || counts[3][0] == 0) env.error("a phase sent no cell to the output");
  return true;
}

bool test_all_pairs(Env& env, const Args& args) {
  const int rounds = static_cast<int>(args.num("rounds", 2));
  start(env);
  env.note("queueing %d cells per flow from every input to every output in every class", rounds);
  for (int round = 0; round < rounds; ++round)
    for (int n = 0; n < kPorts; ++n)
      for (int cls = 0; cls < kClasses; ++cls)
        for (int src = 0; src < kPorts; ++src) env.send(src, tuser_of((src + n) % kPorts, (cls + n) % kClasses));
  finish(env, false);

  // Count deliveries per flow
  std::vector<int> flows(kPorts * kPorts * kClasses, 0);
  for (const auto& cell : env.cells)
    if (cell.state == State::Delivered) flows[(cell.src * kPorts + cell.dst()) * kClasses + cell.cls()]++;
  const int covered = static_cast<int>(std::count(flows.begin(), flows.end(), rounds));
  env.note("flows with all %d cells delivered exactly once: %d of %d", rounds, covered, kPorts * kPorts * kClasses);
  if (covered != kPorts * kPorts * kClasses) env.error("not every (source, output, class) delivered its cells exactly once");
  return true;
}

bool test_enable_after_reset(Env& env, const Args&) {
  env.options.enable_delay = 0;
  start(env);
  TrafficGen gen(Pattern::Uniform, 0.5, kPorts, kModule, env.rng);
  drive_pattern(env, gen, ~0ULL);
  env.note("uniform 0.5 from the first cycle after CTRL.ENABLE");
  env.run_slots(300);
  finish(env, false);
  return true;
}

bool test_rx_errors(Env& env, const Args&) {
  start(env);

  // Disable the last two outputs
  const uint64_t out_mask = ~(3ULL << (kPorts - 2));
  env.write_reg(reg::PORT_EN_OUT_LO, static_cast<uint32_t>(out_mask));
  env.write_reg(reg::PORT_EN_OUT_HI, static_cast<uint32_t>(out_mask >> 32));
  env.model.set_port_en_out(out_mask);
  env.run_cycles(8);

  env.note("queueing good, bad-destination, bad-class and malformed cells");
  std::map<std::string, int> made;
  for (int src = 0; src < kPorts; ++src) {
    for (int n = 0; n < 48; ++n) {
      const int kind = env.rng.below(12);
      const int cls = env.rng.below(kClasses);
      const int dst = env.rng.below(kPorts - 2);
      if (kind < 6) {
        env.send(src, tuser_of(dst, cls) | (env.rng.below(32) << 11));
        made["good"]++;
      } else if (kind == 6) {
        env.send(src, tuser_of(kPorts + env.rng.below(256 - kPorts), cls));
        made["bad destination"]++;
      } else if (kind == 7) {
        env.send(src, tuser_of(kPorts - 2 + env.rng.below(2), cls));
        made["disabled destination"]++;
      } else if (kind == 8) {
        env.send(src, tuser_of(dst, 4 + env.rng.below(4)));
        made["bad class"]++;
      } else if (kind == 9) {
        env.send(src, tuser_of(dst, cls), Kind::MalShort);
        made["one-beat"]++;
      } else if (kind == 10) {
        env.send(src, tuser_of(dst, cls), Kind::MalLong);
        made["three-beat"]++;
      } else {
        env.send(src, tuser_of(dst, cls) | 0xF800);
        made["reserved bits set"]++;
      }
    }
  }
  for (const auto& entry : made) env.note("  %-22s %d", entry.first.c_str(), entry.second);
  finish(env, false);

  // Check the receive-drop interrupt
  env.note("checking interrupt status and error log");
  const uint32_t status = env.apb_read(reg::INT_STATUS);
  if (status != reg::INT_RX_DROP) env.error("INT_STATUS is " + std::to_string(status) + ", expected only RX_DROP");
  if (env.irq()) env.error("irq_o high with INT_ENABLE clear");
  env.write_reg(reg::INT_ENABLE, reg::INT_RX_DROP);
  env.run_cycles(4);
  if (!env.irq()) env.error("irq_o low with RX_DROP set and enabled");
  env.write_reg(reg::INT_STATUS, reg::INT_RX_DROP);
  env.run_cycles(4);
  expect_reg(env, reg::INT_STATUS, 0, "INT_STATUS after clear");
  if (env.irq()) env.error("irq_o high after RX_DROP was cleared");
  expect_reg(env, reg::ERR_FIRST, 0, "ERR_FIRST");
  expect_reg(env, reg::ERR_COUNT, 0, "ERR_COUNT");
  return true;
}

bool test_backpressure(Env& env, const Args& args) {
  env.options.egress_ready = args.real("ready", 0.6);
  env.options.ingress_gap = args.real("gap", 0.1);
  const int64_t slots = args.num("slots", 3000);
  start(env);
  TrafficGen gen(Pattern::Uniform, args.real("load", 0.3), kPorts, kModule, env.rng);
  drive_pattern(env, gen, ~0ULL);
  env.note("uniform load %.2f, egress ready %.2f, ingress gaps %.2f, %lld slots", gen.load(),
           env.options.egress_ready, env.options.ingress_gap, static_cast<long long>(slots));
  env.run_slots(slots);
  finish(env, false);
  return true;
}

bool test_random(Env& env, const Args& args) {
  env.options.egress_ready = args.real("ready", 0.9);
  env.options.ingress_gap = args.real("gap", 0.02);
  const int64_t slots = args.num("slots", 2000);
  const double load = args.real("load", 0.7);
  start(env);
  env.set_generator([&env, load](int64_t) {
    for (int src = 0; src < kPorts; ++src) {
      if (!env.rng.chance(load)) continue;
      const int pick = env.rng.below(100);
      const int dst = env.rng.below(kPorts);
      const int cls = env.rng.below(kClasses);
      if (pick == 0) env.send(src, tuser_of(kPorts + env.rng.below(256 - kPorts), cls));
      else if (pick == 1) env.send(src, tuser_of(dst, 4 + env.rng.below(4)));
      else if (pick == 2) env.send(src, tuser_of(dst, cls), env.rng.chance(0.5) ? Kind::MalShort : Kind::MalLong);
      else env.send(src, tuser_of(dst, cls));
    }
  });
  env.note("random cells at load %.2f with 3%% receiver errors, egress ready %.2f, %lld slots", load,
           env.options.egress_ready, static_cast<long long>(slots));
  env.run_slots(slots);
  finish(env, false);
  return true;
}

bool test_reset(Env& env, const Args& args) {
  start(env);
  env.write_reg(reg::CREDIT_CAP, 64);
  TrafficGen gen(Pattern::Uniform, 0.5, kPorts, kModule, env.rng);
  drive_pattern(env, gen, ~0ULL);
  env.run_slots(300);

  // Reset in mid-traffic, in the middle of a cell
  env.run_cycles(1 + env.rng.below(2));
  env.set_generator(nullptr);
  const int64_t lost_delivered = env.delivered_total;
  env.note("asserting rst_ni in mid-traffic after %lld deliveries", static_cast<long long>(lost_delivered));
  env.assert_reset();
  env.run_cycles(5);
  env.release_reset();

  // Start an APB read and offer a cell in the first cycle after rst_ni rises
  env.note("rst_ni released; APB read and ingress cell in the first cycle");
  const uint32_t first = env.send(5, tuser_of(17 % kPorts, 2));
  bool slverr = false;
  int waits = 0;
  const uint32_t id = env.apb_read(reg::ID, &slverr, &waits);
  if (id != reg::ID_VALUE || slverr)
    env.error("APB read of ID started in the first cycle after reset returned " + std::to_string(id) +
              (slverr ? " with pslverr" : ""));
  if (waits < 2) env.error("APB read started in reset completed after only " + std::to_string(waits) + " wait states");
  env.note("first APB read completed after %d wait states", waits);

  env.run_cycles(40);
  if (env.cells[first].in_cycle >= 0) env.error("cell offered after reset was accepted with CTRL.ENABLE clear");
  expect_reg(env, reg::CTRL, 0, "CTRL after reset");
  expect_reg(env, reg::CREDIT_CAP, 128, "CREDIT_CAP after reset");
  for (int p = 0; p < kPorts; ++p) {
    if (env.read_stat(p, msf::EV_RX_CELL) || env.read_stat(p, msf::EV_TX_CELL))
      env.error("statistics of port " + std::to_string(p) + " not zero after reset");
  }

  env.enable();
  env.run_cycles(8);
  if (env.cells[first].in_cycle < 0) env.error("cell held over reset was not accepted after enable");
  drive_pattern(env, gen, ~0ULL);
  env.run_slots(300);
  finish(env, false);
  return true;
}

bool test_credit_cap32(Env& env, const Args&) {
  env.power_on();
  env.write_reg(reg::CREDIT_CAP, 32);
  env.model.set_credit_cap(32);
  env.enable();
  env.note("cap 32, waiting for idle credits to be parked");
  env.run_slots(400);

  constexpr int kOut = 7;
  env.note("eight class-1 cells from every input to output %d", kOut);
  for (int n = 0; n < 8; ++n)
    for (int src = 0; src < kPorts; ++src) env.send(src, tuser_of(kOut, 1));
  env.drain();

  // Run a long flow from an input that spent its idle credit
  env.note("300-cell flow from input %d to output %d", kPorts - 1, kOut);
  const int64_t begin = env.cycle();
  uint32_t last = 0;
  for (int n = 0; n < 300; ++n) last = env.send(kPorts - 1, tuser_of(kOut, 2));
  wait_delivered(env, last, 40000);
  env.note("flow done in %lld cycles", static_cast<long long>(env.cycle() - begin));
  finish(env, false);
  return true;
}

bool test_cap_change(Env& env, const Args&) {
  start(env);
  TrafficGen gen(Pattern::Uniform, 0.3, kPorts, kModule, env.rng);
  drive_pattern(env, gen, ~0ULL);
  struct Step {
    int64_t slots;
    uint16_t addr;
    uint32_t value;
  };
  const Step steps[] = {{300, reg::CREDIT_CAP, 8},    {300, reg::IDLE_LIMIT, 2},  {300, reg::CREDIT_CAP, 128},
                        {300, reg::IDLE_LIMIT, 64},   {300, reg::CREDIT_CAP, 32}, {300, reg::CREDIT_CAP, 1},
                        {300, reg::CREDIT_CAP, 128}};
  for (const auto& step : steps) {
    env.run_slots(step.slots);
    env.note("writing 0x%04x = %u under traffic", step.addr, step.value);
    env.write_reg(step.addr, step.value);
    if (step.addr == reg::CREDIT_CAP) env.model.set_credit_cap(static_cast<int>(step.value));
  }
  env.run_slots(300);
  finish(env, false);
  return true;
}

bool test_idle_class(Env& env, const Args& args) {
  start(env);
  env.run_slots(200);
  constexpr int kOut = 20 % kPorts;
  env.note("one cell per input and class to output %d", kOut);
  for (int cls = 0; cls < kClasses; ++cls)
    for (int src = 0; src < kPorts; ++src) env.send(src, tuser_of(kOut, cls));
  env.drain();

  // Stream class 0 from one input at 0.98
  const int64_t slots = args.num("slots", 3000);
  env.note("class-0 stream at 0.98 from input 3 to output %d for %lld slots", kOut, static_cast<long long>(slots));
  env.set_generator([&env](int64_t) {
    if (env.rng.chance(0.98)) env.send(3, tuser_of(kOut, 0), Kind::Good, 1);
  });
  const int64_t begin = env.cycle();
  env.run_slots(slots);
  const Window window{begin + slots * 2 / 3, env.cycle()};
  finish(env, false);

  const Rate rate = measure(env, window, [](const CellRec& cell) { return cell.tag == 1; });
  env.note("stream delivered / offered over the last third: %.4f (%lld / %lld)", rate.ratio(),
           static_cast<long long>(rate.delivered), static_cast<long long>(rate.offered));
  if (rate.ratio() < 0.99) env.error("class-0 stream after idle-credit use runs below 99% of offered");
  return true;
}

bool test_egress_stall(Env& env, const Args& args) {
  start(env);
  TrafficGen gen(Pattern::Uniform, 0.98, kPorts, kModule, env.rng);
  drive_pattern(env, gen, ~0ULL);
  env.run_slots(1500);

  constexpr int kPort = 10;
  env.note("stalling egress %d for 20 slots", kPort);
  env.stall_egress(kPort, true);
  env.run_slots(20);
  env.stall_egress(kPort, false);
  env.run_slots(1000);
  const int64_t begin = env.cycle();
  env.run_slots(args.num("slots", 3000));
  const Window window{begin, env.cycle()};
  finish(env, false);

  const Rate rate = measure(env, window, [](const CellRec& cell) { return cell.dst() == kPort; });
  env.note("output %d delivered / offered after the stall: %.4f (%lld / %lld)", kPort, rate.ratio(),
           static_cast<long long>(rate.delivered), static_cast<long long>(rate.offered));
  if (rate.ratio() < 0.99) env.error("stalled output did not return to its offered rate");
  return true;
}

bool test_starvation(Env& env, const Args& args) {
  env.power_on();
  env.write_reg(reg::CREDIT_HOLD_TIME, 512);
  env.enable();

  constexpr int kStarved = kModule;
  constexpr int kOut = kPorts * 5 / 8;
  constexpr int kOther = kOut + 1;
  int others[7];
  for (int n = 0; n < 7; ++n) others[n] = (kStarved + 1 + 2 * n) % kPorts;
  int64_t slot_count = 0;
  env.set_generator([&env, &others, &slot_count](int64_t) {
    for (int src : others)
      if (env.rng.chance(0.12)) env.send(src, tuser_of(kOut, 1), Kind::Good, 1);
    if (slot_count < 100) env.send(kStarved, tuser_of(kOut, 3), Kind::Good, 2);
    else if (env.rng.chance(0.98)) env.send(kStarved, tuser_of(kOther, 0), Kind::Good, 3);
    slot_count++;
  });
  env.note("input %d: 100 class-3 cells to output %d, then class 0 at 0.98 to output %d", kStarved, kOut, kOther);
  env.run_slots(600);
  const int64_t begin = env.cycle();
  env.run_slots(args.num("slots", 3000));
  const Window window{begin, env.cycle()};
  finish(env, false, 12000);

  const Rate rate = measure(env, window, [](const CellRec& cell) { return cell.tag == 1; });
  env.note("other inputs to output %d, delivered / offered: %.4f (%lld / %lld)", kOut, rate.ratio(),
           static_cast<long long>(rate.delivered), static_cast<long long>(rate.offered));
  if (rate.ratio() < 0.99) env.error("output starved while one input holds class-3 credits");
  return true;
}

bool test_regs(Env& env, const Args&) {
  env.power_on();
  env.note("reset values");
  struct Reset {
    uint16_t addr;
    uint32_t value;
    const char* name;
  };
  const uint64_t ports = kPorts == 64 ? ~0ULL : (1ULL << kPorts) - 1;
  const uint32_t ports_lo = static_cast<uint32_t>(ports);
  const uint32_t ports_hi = static_cast<uint32_t>(ports >> 32);
  const Reset resets[] = {
      {reg::ID, reg::ID_VALUE, "ID"},           {reg::VERSION, reg::VERSION_VALUE, "VERSION"},
      {reg::BUILD, kModule * 0x00010101u, "BUILD"},         {reg::CTRL, 0, "CTRL"},
      {reg::CREDIT_CAP, 128, "CREDIT_CAP"},      {reg::IDLE_LIMIT, 64, "IDLE_LIMIT"},
      {reg::IDLE_RET_TIME, 1024, "IDLE_RET_TIME"}, {reg::CREDIT_HOLD_TIME, 4096, "CREDIT_HOLD_TIME"},
      {reg::THRESH_SHIFT, 0, "THRESH_SHIFT"},    {reg::RESYNC_INTERVAL, 8, "RESYNC_INTERVAL"},
      {reg::ALLOC_WEIGHT, 0x00010101, "ALLOC_WEIGHT"}, {reg::CREDIT_WEIGHT, 0x00010101, "CREDIT_WEIGHT"},
      {reg::PORT_EN_IN_LO, ports_lo, "PORT_EN_IN_LO"}, {reg::PORT_EN_IN_HI, ports_hi, "PORT_EN_IN_HI"},
      {reg::PORT_EN_OUT_LO, ports_lo, "PORT_EN_OUT_LO"}, {reg::PORT_EN_OUT_HI, ports_hi, "PORT_EN_OUT_HI"},
      {reg::INT_STATUS, 0, "INT_STATUS"},        {reg::INT_ENABLE, 0, "INT_ENABLE"},
      {reg::ERR_FIRST, 0, "ERR_FIRST"},          {reg::ERR_COUNT, 0, "ERR_COUNT"},
  };
  for (const auto& entry : resets) {
    int waits = 0;
    bool slverr = false;
    const uint32_t value = env.apb_read(entry.addr, &slverr, &waits);
    char text[160];
    if (value != entry.value || slverr) {
      std::snprintf(text, sizeof text, "%s reads 0x%08x (pslverr %d), expected 0x%08x", entry.name, value, slverr,
                    entry.value);
      env.error(text);
    }
    if (waits != 1) {
      std::snprintf(text, sizeof text, "%s read took %d wait states, expected one", entry.name, waits);
      env.error(text);
    }
  }

  env.note("table clear after reset");
  if (env.apb_read(reg::STATUS) != 0) env.error("STATUS.INIT_DONE set before the table clear can have ended");
  env.run_cycles(reg::INIT_CYCLES + 16);
  if (env.apb_read(reg::STATUS) != 1) env.error("STATUS.INIT_DONE clear after the table clear");

  env.note("refused accesses");
  bool slverr = false;
  for (uint16_t addr : {uint16_t{0x0034}, uint16_t{0x0100}, uint16_t{0x3000}, uint16_t{0x8000}}) {
    env.apb_read(addr, &slverr);
    if (!slverr) env.error("read of unmapped address " + std::to_string(addr) + " (decimal) completed without pslverr");
  }
  if (env.apb_write(0x0100, 1)) env.error("write to unmapped address 0x100 completed without pslverr");
  if (env.apb_write(reg::ID, 0)) env.error("write to ID completed without pslverr");
  if (env.apb_write(reg::stat(3, 0), 5)) env.error("write to a statistics counter completed without pslverr");
  expect_reg(env, reg::ID, reg::ID_VALUE, "ID after a write");
  for (uint32_t cap : {0u, 129u, 255u}) {
    if (env.apb_write(reg::CREDIT_CAP, cap)) env.error("CREDIT_CAP " + std::to_string(cap) + " accepted");
  }
  expect_reg(env, reg::CREDIT_CAP, 128, "CREDIT_CAP after refused writes");

  env.note("writable fields, reserved bits and byte strobes");
  env.write_reg(reg::CREDIT_CAP, 1);
  expect_reg(env, reg::CREDIT_CAP, 1, "CREDIT_CAP");
  env.write_reg(reg::CREDIT_CAP, 128);
  env.write_reg(reg::THRESH_SHIFT, 0xFFFFFFFF);
  expect_reg(env, reg::THRESH_SHIFT, 0xF, "THRESH_SHIFT");
  env.write_reg(reg::IDLE_RET_TIME, 0xFFFF1234);
  expect_reg(env, reg::IDLE_RET_TIME, 0x1234, "IDLE_RET_TIME");
  env.write_reg(reg::IDLE_LIMIT, 0xFFFFFFFF);
  expect_reg(env, reg::IDLE_LIMIT, 0x7F, "IDLE_LIMIT");
  env.write_reg(reg::CTRL, 0xFFFFFFFE);
  expect_reg(env, reg::CTRL, 0, "CTRL");
  if (!env.apb_write(reg::ALLOC_WEIGHT, 0x05060708, 0x2)) env.error("ALLOC_WEIGHT write refused");
  expect_reg(env, reg::ALLOC_WEIGHT, 0x00010701, "ALLOC_WEIGHT after a byte-1 write");
  if (!env.apb_write(reg::CREDIT_WEIGHT, 0x05060708, 0xC)) env.error("CREDIT_WEIGHT write refused");
  expect_reg(env, reg::CREDIT_WEIGHT, 0x00060101, "CREDIT_WEIGHT after a byte-2/3 write");
  env.write_reg(reg::PORT_EN_IN_LO, 0x12345678);
  expect_reg(env, reg::PORT_EN_IN_LO, 0x12345678 & ports_lo, "PORT_EN_IN_LO");
  env.write_reg(reg::PORT_EN_IN_HI, 0x12345678);
  expect_reg(env, reg::PORT_EN_IN_HI, 0x12345678 & ports_hi, "PORT_EN_IN_HI");
  env.write_reg(reg::PORT_EN_IN_LO, 0xFFFFFFFF);
  env.write_reg(reg::PORT_EN_IN_HI, 0xFFFFFFFF);

  env.note("interrupts");
  env.write_reg(reg::INT_ENABLE, 0xFFFFFFFF);
  expect_reg(env, reg::INT_ENABLE, 0x1FF, "INT_ENABLE");
  env.run_cycles(4);
  if (env.irq()) env.error("irq_o high with no status bit set");
  env.write_reg(reg::INT_TEST, reg::INT_SEQ_GAP);
  env.run_cycles(4);
  expect_reg(env, reg::INT_STATUS, reg::INT_SEQ_GAP, "INT_STATUS after INT_TEST");
  if (!env.irq()) env.error("irq_o low with an enabled status bit set");
  env.write_reg(reg::INT_ENABLE, 0);
  env.run_cycles(4);
  if (env.irq()) env.error("irq_o high with the status bit disabled");
  env.write_reg(reg::INT_STATUS, reg::INT_SEQ_GAP);
  expect_reg(env, reg::INT_STATUS, 0, "INT_STATUS after write-1-to-clear");
  env.write_reg(reg::ERR_CLEAR, 1);

  env.note("statistics read timing");
  int worst = 0;
  for (int ev : {0, 16, 31}) {
    for (int index : {0, kPorts / 2 + 5, kPorts - 1}) {
      int waits = 0;
      const uint32_t value = env.apb_read(reg::stat(index, ev), nullptr, &waits);
      worst = std::max(worst, waits);
      if (value) env.error("statistics counter not zero after reset");
    }
  }
  env.note("worst statistics read: %d wait states", worst);
  if (worst > 8) env.error("statistics read took more than eight wait states");
  return true;
}


bool run_throughput(Env& env, const Args& args, const char* default_pattern, int default_classes) {
  Pattern pattern = Pattern::Uniform;
  const std::string name = args.str("pattern", default_pattern);
  if (!parse_pattern(name, pattern)) throw Fatal("unknown pattern " + name);
  const double load = args.real("load", 0.98);
  const int64_t warm = args.num("warm", 2000);
  const int64_t slots = args.num("slots", 20000);
  const int64_t every = std::max<int64_t>(1, args.num("every", 2000));
  const int classes = static_cast<int>(args.num("classes", default_classes));
  if (classes < 1 || classes > kClasses) throw Fatal("+classes must be 1 to " + std::to_string(kClasses));

  // Name a run with fewer classes after its class count, as its make target does
  const std::string label = classes == kClasses ? name : name + "_" + std::to_string(classes) + "class";

  start(env);
  TrafficGen gen(pattern, load, kPorts, kModule, env.rng);
  gen.set_classes(classes);
  drive_pattern(env, gen, ~0ULL);
  env.note("pattern %s at load %.2f, classes 0 to %d: %lld warm-up slots, %lld measured", name.c_str(), load,
           classes - 1, static_cast<long long>(warm), static_cast<long long>(slots));

  // Report the backlog of the fabric and of the model, in all and at the fullest port
  auto note_backlog = [&](const char* when, int64_t done) {
    int64_t fabric_port = 0;
    int model_port = 0;
    for (int src = 0; src < kPorts; ++src) {
      fabric_port = std::max(fabric_port, env.in_fabric_from(src));
      model_port = std::max(model_port, env.model.buffered(src));
    }
    env.note("  %s %lld slots, %lld delivered, backlog fabric %lld (port %lld) model %llu (port %d)", when,
             static_cast<long long>(done), static_cast<long long>(env.delivered_total),
             static_cast<long long>(env.in_fabric()), static_cast<long long>(fabric_port),
             static_cast<unsigned long long>(env.model.cells_in_model()), model_port);
  };
  for (int64_t done = 0; done < warm;) {
    const int64_t step = std::min(every, warm - done);
    env.run_slots(step);
    done += step;
    note_backlog("warm-up", done);
  }

  // Sample both backlogs at the end of every measured slot
  const int64_t begin = env.cycle();
  msf::BacklogTrend model_trend(slots);
  msf::BacklogTrend fabric_trend(slots);
  for (int64_t done = 0; done < slots;) {
    env.run_slots(1);
    model_trend.add(env.model.cells_in_model());
    fabric_trend.add(static_cast<uint64_t>(env.in_fabric()));
    if (++done % every == 0 || done == slots) note_backlog("measured", done);
  }
  const Window window{begin, env.cycle()};
  finish(env, true, 6000);

  // The two permutations are not figures of the requirements and are held to the same bound only
  // for comparison
  const Rate rate = measure(env, window, [](const CellRec&) { return true; });
  const bool met = rate.lost == 0 && rate.ratio() >= 0.99;
  const bool requirement = pattern != Pattern::Permutation && pattern != Pattern::Transpose;
  const bool stationary = model_trend.stationary(rate.offered);
  env.note("warm-up criterion: model backlog %.1f in the first half of the window, %.1f in the second, change %+.5f of "
           "the %lld offered cells against at most %.4f: %s",
           model_trend.mean(0), model_trend.mean(1), model_trend.relative_change(rate.offered),
           static_cast<long long>(rate.offered), msf::kBacklogTolerance, stationary ? "met" : "NOT MET");
  env.note("fabric backlog %.1f in the first half of the window, %.1f in the second, change %+.5f of offered",
           fabric_trend.mean(0), fabric_trend.mean(1), fabric_trend.relative_change(rate.offered));
  std::printf("RESULT throughput %-12s offered %8lld delivered/offered %.4f drops %6lld voids %6lld | model %.4f drops %6lld | target >= 0.99, no drops: %s%s | warm-up %lld: %s (model backlog %.0f, %.0f, change %+.5f)\n",
              label.c_str(), static_cast<long long>(rate.offered), rate.ratio(), static_cast<long long>(rate.lost),
              static_cast<long long>(env.last_voids), rate.model_ratio(), static_cast<long long>(rate.model_lost),
              met ? "met" : "MISS", requirement ? "" : " (not a requirement figure)", static_cast<long long>(warm),
              stationary ? "stationary" : "NOT STATIONARY", model_trend.mean(0), model_trend.mean(1),
              model_trend.relative_change(rate.offered));
  if (!met) env.error("throughput target missed on pattern " + label);
  if (!stationary)
    env.error("warm-up criterion not met on pattern " + label + ": the model backlog is not stationary over the window");
  return true;
}

bool test_throughput(Env& env, const Args& args) { return run_throughput(env, args, "uniform", kClasses); }

// The hot spot with every cell in class 0, at the measurement's load, warm-up and window
bool test_hotspot_1class(Env& env, const Args& args) { return run_throughput(env, args, "hotspot", 1); }

// Bounds on the other inputs' cells at a starved output
constexpr double kTotalBound = 0.99;
constexpr double kWindowBound = 0.95;

// A cell of the other inputs to the starved output and the slot it was offered in
struct Offer {
  uint32_t id;
  int64_t slot;
};

struct Served {
  int64_t offered = 0;
  int64_t fabric = 0;
  int64_t model = 0;
  double ratio() const { return offered ? static_cast<double>(fabric) / offered : 0.0; }
  double model_ratio() const { return offered ? static_cast<double>(model) / offered : 0.0; }
};

// Whole span, worst window and backlog of the other inputs' cells at the starved output
struct ServedFigures {
  Served total;
  double worst = 1e9;
  double model_worst = 1e9;
  double worst_rate = 1e9;
  int worst_window = -1;
  int64_t worst_first = -1;
  Served worst_part;
  int64_t largest_backlog = 0;
  bool met() const { return total.ratio() >= kTotalBound && worst >= kWindowBound; }
};

// Clear CREDIT_SHARE and read it back
void clear_credit_share(Env& env) {
  env.write_reg(reg::CREDIT_SHARE, 0);
  expect_reg(env, reg::CREDIT_SHARE, 0, "CREDIT_SHARE");
  env.note("CREDIT_SHARE 0");
}

// Read STATUS until the units have cleared their tables
void wait_init_done(Env& env) {
  const int64_t init_start = env.cycle();
  while ((env.apb_read(reg::STATUS) & 1) == 0)
    if (env.cycle() - init_start > 4 * reg::INIT_CYCLES) throw Fatal("STATUS.INIT_DONE never set");
}

// Wait for the table clear, then enable with output d held not ready
void enable_with_output_held(Env& env, int d) {
  wait_init_done(env);
  env.stall_egress(d, true);
  env.write_reg(reg::CTRL, 1);
  env.note("STATUS.INIT_DONE read, fabric enabled, output %d not ready", d);
}

// Run the span after the release of d in windows and return its last slot
int64_t run_release_span(Env& env, const std::vector<Offer>& offers, int d, int64_t after, int64_t window) {
  for (int64_t done = 0; done < after; done += window) {
    env.run_slots(std::min(window, after - done));
    env.note("  %lld slots after the release, %zu cells of the other inputs offered to output %d",
             static_cast<long long>(done + std::min(window, after - done)), offers.size(), d);
  }
  return env.slot();
}

// Measure the other inputs' cells at d over the span from span_start slots after the release to
// after slots after it, and over every window after the skipped slots
ServedFigures served_figures(Env& env, const std::vector<Offer>& offers, int d, int64_t release, int64_t end,
                             int64_t after, int64_t skip, int64_t window, int64_t allowance,
                             int64_t span_start = 0) {
  // Count a cell offered in [first, last) as served when it leaves d before slot last + allowance.
  // The rate beside it counts the cells that leave in the same span shifted by the allowance.
  auto served = [&env, &offers, allowance](int64_t first, int64_t last) {
    Served result;
    for (const auto& offer : offers) {
      if (offer.slot < first || offer.slot >= last) continue;
      const CellRec& cell = env.cells[offer.id];
      result.offered++;
      if (cell.state == State::Delivered && cell.out_cycle / 2 < last + allowance) result.fabric++;
      if (cell.model_slot >= 0 && cell.model_slot < last + allowance) result.model++;
    }
    return result;
  };
  auto shifted_rate = [&env, &offers, allowance](int64_t first, int64_t last) {
    Served result;
    for (const auto& offer : offers) {
      const CellRec& cell = env.cells[offer.id];
      if (offer.slot >= first && offer.slot < last) result.offered++;
      const int64_t out_slot = cell.state == State::Delivered ? cell.out_cycle / 2 : -1;
      if (out_slot >= first + allowance && out_slot < last + allowance) result.fabric++;
      if (cell.model_slot >= first + allowance && cell.model_slot < last + allowance) result.model++;
    }
    return result;
  };

  // Check the whole span and every window after the skipped slots
  ServedFigures figures;
  figures.total = served(release + span_start, release + after);
  const Served& total = figures.total;
  env.note("output %d, cells of the other inputs offered in slots %lld to %lld and delivered by %lld slots after "
           "the span: %lld of %lld (%.4f), model %.4f",
           d, static_cast<long long>(release + span_start), static_cast<long long>(release + after - 1),
           static_cast<long long>(allowance), static_cast<long long>(total.fabric),
           static_cast<long long>(total.offered), total.ratio(), total.model_ratio());
  int windows = 0;
  for (int64_t first = release + skip; first + window <= release + after; first += window, ++windows) {
    const Served part = served(first, first + window);
    const Served rate = shifted_rate(first, first + window);
    env.note("  window %d, slots %lld to %lld after the release: %lld of %lld served (%.4f), model %.4f; rate %.4f, "
             "model %.4f",
             windows, static_cast<long long>(first - release), static_cast<long long>(first - release + window - 1),
             static_cast<long long>(part.fabric), static_cast<long long>(part.offered), part.ratio(),
             part.model_ratio(), rate.ratio(), rate.model_ratio());
    figures.worst_rate = std::min(figures.worst_rate, rate.ratio());
    if (part.offered == 0) env.error("no cells of the other inputs offered in window " + std::to_string(windows));
    if (part.ratio() < figures.worst) {
      figures.worst = part.ratio();
      figures.worst_window = windows;
      figures.worst_first = first;
      figures.worst_part = part;
    }
    figures.model_worst = std::min(figures.model_worst, part.model_ratio());
  }

  // Follow the backlog of the other inputs' cells at d through the span
  std::vector<int64_t> change(end - release + 2, 0);
  for (const auto& offer : offers) {
    const CellRec& cell = env.cells[offer.id];
    change[offer.slot - release]++;
    if (cell.state == State::Delivered && cell.out_cycle / 2 < end) change[cell.out_cycle / 2 - release + 1]--;
  }
  int64_t backlog = 0;
  for (int64_t step : change) figures.largest_backlog = std::max(figures.largest_backlog, backlog += step);
  return figures;
}

// Output d and the chosen inputs of one case, all distinct ports
struct CasePorts {
  int d = 0;
  std::vector<int> inputs;
  std::vector<bool> chosen;
  std::string names;
};

// Draw d and the inputs from the case seed
CasePorts draw_case_ports(uint64_t case_seed, int count) {
  Rng draw(mix64(case_seed ^ 0x5354415256454453ULL));
  std::vector<int> order(kPorts);
  for (int p = 0; p < kPorts; ++p) order[p] = p;
  for (int k = 0; k <= count; ++k) std::swap(order[k], order[k + draw.below(kPorts - k)]);

  CasePorts ports;
  ports.d = order[0];
  ports.inputs.assign(order.begin() + 1, order.begin() + 1 + count);
  std::sort(ports.inputs.begin(), ports.inputs.end());
  ports.chosen.assign(kPorts, false);
  for (int x : ports.inputs) {
    ports.chosen[x] = true;
    ports.names += (ports.names.empty() ? "" : ",") + std::to_string(x);
  }
  return ports;
}

// Send a class-0 cell from src to an output drawn uniformly from those other than d
void send_class0_elsewhere(Env& env, int src, int d) {
  int out = env.rng.below(kPorts - 1);
  if (out >= d) out++;
  env.send(src, tuser_of(out, 0), Kind::Good, 2);
}

// Stream class 0 from the chosen inputs to the outputs other than d, and let every other input
// offer a cell to d with the given chance per slot, in a class drawn uniformly
void drive_starved_load(Env& env, std::vector<Offer>& offers, const std::vector<bool>& chosen, int d,
                        double other_load) {
  env.set_generator([&env, &offers, &chosen, d, other_load](int64_t slot) {
    for (int src = 0; src < kPorts; ++src) {
      if (chosen[src]) {
        send_class0_elsewhere(env, src, d);
      } else if (env.rng.chance(other_load)) {
        offers.push_back({env.send(src, tuser_of(d, env.rng.below(kClasses)), Kind::Good, 3), slot});
      }
    }
  });
}

// Describe the worst window of case n for its error
std::string window_miss_text(int n, int d, const ServedFigures& figures, int64_t release, int64_t window,
                             int64_t allowance) {
  const int64_t worst_first = figures.worst_first;
  char text[320];
  std::snprintf(text, sizeof text,
                "case %d: output %d served %lld of %lld cells offered %lld to %lld slots after the release "
                "(slots %lld to %lld of the run), expected at least 0.95 by slot %lld, observed %.4f",
                n, d, static_cast<long long>(figures.worst_part.fabric),
                static_cast<long long>(figures.worst_part.offered), static_cast<long long>(worst_first - release),
                static_cast<long long>(worst_first - release + window - 1), static_cast<long long>(worst_first),
                static_cast<long long>(worst_first + window - 1),
                static_cast<long long>(worst_first + window + allowance), figures.worst);
  return text;
}

// Fail case n on a missed span or window bound, and on a reference model that misses them too.
// The window message comes from the test.
void check_served(Env& env, int n, int d, const ServedFigures& figures, int64_t allowance,
                  const std::string& window_miss, bool check_model = true) {
  if (figures.total.ratio() < kTotalBound)
    env.error("case " + std::to_string(n) + ": output " + std::to_string(d) +
              " delivered less than 0.99 of the other inputs' offer over the span");
  if (figures.worst < kWindowBound) env.error(window_miss);

  // A model below the bounds means the allowance is too short for the traffic
  if (!check_model) return;
  if (figures.total.model_ratio() < kTotalBound || figures.model_worst < kWindowBound)
    env.error("case " + std::to_string(n) + ": the reference model misses the bounds, so the allowance of " +
              std::to_string(allowance) + " slots is too short");
}

// One input holds class-3 credits of output d that it cannot use beside its own class-0 stream,
// while the other inputs offer light traffic to d. Each case draws its ports from its own seed.
bool run_starved_port(Env& env, const Args& args, bool share_off) {
  const char* test = share_off ? "starved-port-share0" : "starved-port";
  const int cases = static_cast<int>(args.num("cases", 4));
  const int held_cells = static_cast<int>(args.num("cells", 200));
  const int64_t hold = args.num("hold", 500);
  const int64_t after = args.num("after", 8000);
  const int64_t skip = args.num("skip", 500);
  const int64_t window = args.num("window", 1000);
  const int64_t allowance = args.num("allowance", 200);
  const double other_load = args.real("load", 0.06);
  if (after < skip + window) throw Fatal("+after must cover the skipped slots and one window");

  for (int n = 0; n < cases; ++n) {
    const uint64_t case_seed = env.options.seed + n;
    env.rng.seed(case_seed);
    Rng draw(mix64(case_seed ^ 0x5354415256454400ULL));
    const int x = draw.below(kPorts);
    const int d = draw.below(kPorts);
    int e = draw.below(kPorts - 1);
    if (e >= d) e++;
    env.note("case %d, seed %llu: input %d holds %d class-3 cells for output %d, then streams class 0 to output %d",
             n, static_cast<unsigned long long>(case_seed), x, held_cells, d, e);

    // Reset, wait for the table clear, then enable with d held not ready
    env.note("reset");
    env.power_on();
    if (share_off) clear_credit_share(env);
    else expect_reg(env, reg::CREDIT_SHARE, 8, "CREDIT_SHARE at reset");
    enable_with_output_held(env, d);

    // Queue the class-3 cells of x back to back
    for (int k = 0; k < held_cells; ++k) env.send(x, tuser_of(d, 3), Kind::Good, 1);
    env.run_slots(hold);

    // Release d, start the stream of x and the light load of the others
    env.stall_egress(d, false);
    const int64_t release = env.slot();
    env.note("output %d ready again at slot %lld", d, static_cast<long long>(release));
    std::vector<Offer> offers;
    env.set_generator([&env, &offers, x, d, e, other_load](int64_t slot) {
      env.send(x, tuser_of(e, 0), Kind::Good, 2);
      for (int src = 0; src < kPorts; ++src) {
        if (src == x || !env.rng.chance(other_load)) continue;
        offers.push_back({env.send(src, tuser_of(d, env.rng.below(kClasses)), Kind::Good, 3), slot});
      }
    });
    const int64_t end = run_release_span(env, offers, d, after, window);
    int64_t held_delivered = 0;
    for (const auto& cell : env.cells)
      if (cell.epoch == env.epoch && cell.tag == 1 && cell.state == State::Delivered) held_delivered++;
    finish(env, true, 12000);

    const ServedFigures figures = served_figures(env, offers, d, release, end, after, skip, window, allowance);
    const Served& total = figures.total;
    std::printf("RESULT %s case %d seed %llu x %d d %d e %d: span %.4f worst window %.4f (window %d) | model %.4f "
                "worst %.4f | target span >= %.2f, every window >= %.2f: %s | worst window rate %.4f, class-3 cells "
                "of x delivered in %lld slots: %lld of %d, largest backlog of the others at d %lld\n",
                test, n, static_cast<unsigned long long>(case_seed), x, d, e, total.ratio(), figures.worst,
                figures.worst_window, total.model_ratio(), figures.model_worst, kTotalBound, kWindowBound,
                figures.met() ? "met" : "MISS", figures.worst_rate, static_cast<long long>(end - release),
                static_cast<long long>(held_delivered), held_cells, static_cast<long long>(figures.largest_backlog));
    std::fflush(stdout);
    check_served(env, n, d, figures, allowance,
                 "case " + std::to_string(n) + ": output " + std::to_string(d) + " delivered " +
                     std::to_string(figures.worst) + " of the other inputs' offer in window " +
                     std::to_string(figures.worst_window) + ", below 0.95");
  }
  return true;
}

bool test_starved_port(Env& env, const Args& args) { return run_starved_port(env, args, false); }
bool test_starved_port_share0(Env& env, const Args& args) { return run_starved_port(env, args, true); }

// Several inputs hold class-3 credits of output d that their own class-0 streams keep them from
// using, while the other inputs offer 0.9 cells per slot to d between them. Each case draws d and
// the starved inputs from its own seed.
bool run_starved_ports(Env& env, const Args& args, int starved, bool share_off) {
  const std::string test = "starved-ports" + std::to_string(starved) + (share_off ? "-share0" : "");
  const int cases = static_cast<int>(args.num("cases", 3));
  const int held_cells = static_cast<int>(args.num("cells", 200));
  const int64_t hold = args.num("hold", 500);
  const int64_t after = args.num("after", 8000);
  const int64_t skip = args.num("skip", 500);
  const int64_t window = args.num("window", 1000);
  const int64_t allowance = args.num("allowance", 200);
  const double total_load = args.real("load", 0.9);
  if (starved < 1 || starved > kPorts - 2) throw Fatal("the starved inputs must leave two ports");
  if (after < skip + window) throw Fatal("+after must cover the skipped slots and one window");
  const double other_load = total_load / (kPorts - starved);

  for (int n = 0; n < cases; ++n) {
    const uint64_t case_seed = env.options.seed + n;
    env.rng.seed(case_seed);

    // Draw d and the starved inputs as distinct ports
    const CasePorts ports = draw_case_ports(case_seed, starved);
    const int d = ports.d;
    const std::vector<int>& inputs = ports.inputs;
    const std::vector<bool>& is_starved = ports.chosen;
    const std::string& names = ports.names;
    env.note("case %d, seed %llu: inputs %s hold %d class-3 cells each for output %d, then stream class 0 to the "
             "other outputs; the other %d inputs offer %.4f each to output %d",
             n, static_cast<unsigned long long>(case_seed), names.c_str(), held_cells, d, kPorts - starved,
             other_load, d);

    // Reset and check the credit registers
    env.note("reset");
    env.power_on();
    expect_reg(env, reg::CREDIT_CAP, 128, "CREDIT_CAP at reset");
    expect_reg(env, reg::CREDIT_HOLD_TIME, 4096, "CREDIT_HOLD_TIME at reset");
    expect_reg(env, reg::CREDIT_SHARE, 8, "CREDIT_SHARE at reset");
    if (share_off) clear_credit_share(env);

    // Wait for the table clear, then enable with d held not ready
    enable_with_output_held(env, d);

    // Queue the class-3 cells of every starved input back to back
    std::vector<uint32_t> held;
    for (int x : inputs)
      for (int k = 0; k < held_cells; ++k) held.push_back(env.send(x, tuser_of(d, 3), Kind::Good, 1));
    const int64_t queue_start = env.slot();
    auto still_queued = [&env, &held] {
      return std::any_of(held.begin(), held.end(),
                         [&env](uint32_t id) { return env.cells[id].state == State::Queued; });
    };
    while (still_queued()) {
      if (env.slot() - queue_start > 4 * held_cells) throw Fatal("the class-3 cells were not accepted in time");
      env.run_slots(1);
    }
    env.note("last class-3 cell accepted by slot %lld", static_cast<long long>(env.slot()));
    env.run_slots(hold);

    // Release d, start the streams of the starved inputs and the load of the others
    env.stall_egress(d, false);
    const int64_t release = env.slot();
    env.note("output %d ready again at slot %lld", d, static_cast<long long>(release));
    std::vector<Offer> offers;
    drive_starved_load(env, offers, is_starved, d, other_load);
    const int64_t end = run_release_span(env, offers, d, after, window);
    int64_t held_delivered = 0;
    for (uint32_t id : held)
      if (env.cells[id].state == State::Delivered) held_delivered++;
    finish(env, true, 12000);

    const ServedFigures figures = served_figures(env, offers, d, release, end, after, skip, window, allowance);
    const Served& total = figures.total;
    std::printf("RESULT %s case %d seed %llu x %s d %d: span %.4f worst window %.4f (window %d) | model %.4f "
                "worst %.4f | target span >= %.2f, every window >= %.2f: %s | worst window rate %.4f, class-3 cells "
                "of the starved inputs delivered in %lld slots: %lld of %zu, largest backlog of the others at d "
                "%lld, congestion drops %lld\n",
                test.c_str(), n, static_cast<unsigned long long>(case_seed), names.c_str(), d, total.ratio(),
                figures.worst, figures.worst_window, total.model_ratio(), figures.model_worst, kTotalBound,
                kWindowBound, figures.met() ? "met" : "MISS", figures.worst_rate,
                static_cast<long long>(end - release), static_cast<long long>(held_delivered), held.size(),
                static_cast<long long>(figures.largest_backlog), static_cast<long long>(env.last_drops));
    std::fflush(stdout);
    // The ideal model sends every held class-3 cell to d after the release, which more than
    // four starved inputs' cells keep busy beyond the skipped slots, so its figures only inform
    check_served(env, n, d, figures, allowance, window_miss_text(n, d, figures, release, window, allowance),
                 starved <= 4);
  }
  return true;
}

bool test_starved_ports4(Env& env, const Args& args) { return run_starved_ports(env, args, 4, false); }
bool test_starved_ports4_share0(Env& env, const Args& args) { return run_starved_ports(env, args, 4, true); }
bool test_starved_ports3(Env& env, const Args& args) { return run_starved_ports(env, args, 3, false); }
bool test_starved_ports3_share0(Env& env, const Args& args) { return run_starved_ports(env, args, 3, true); }
bool test_starved_ports8(Env& env, const Args& args) { return run_starved_ports(env, args, 8, false); }
bool test_starved_ports8_share0(Env& env, const Args& args) { return run_starved_ports(env, args, 8, true); }
bool test_starved_ports14(Env& env, const Args& args) { return run_starved_ports(env, args, 14, false); }
bool test_starved_ports14_share0(Env& env, const Args& args) { return run_starved_ports(env, args, 14, true); }

// A short overload of output d by several inputs leaves their class-3 cells queued behind their
// own class-0 streams, and the other inputs then offer 0.9 cells per slot to d. Each case draws d
// and the overloaded inputs from its own seed.
bool run_starved_overload(Env& env, const Args& args, int default_count, bool share_off) {
  const int count = static_cast<int>(args.num("starved", default_count));
  const std::string test = "starved-overload" + std::to_string(count) + (share_off ? "-share0" : "");
  const int cases = static_cast<int>(args.num("cases", 3));
  const int64_t overload = args.num("overload", 2000);
  const int64_t start_delay = args.num("start", 400);
  const int64_t allowance = args.num("allowance", 200);
  constexpr int64_t kSkip = 500;
  constexpr int64_t kWindow = 1000;
  constexpr int64_t kWindows = 8;
  constexpr int64_t kAfter = kSkip + kWindows * kWindow;
  constexpr double kOverloadRate = 1.2;
  constexpr double kOtherRate = 0.9;
  if (count < 2 || count > 8) throw Fatal("+starved must be 2 to 8");
  if (overload < 1 || start_delay < 0) throw Fatal("+overload must be positive and +start not negative");
  const double overload_load = kOverloadRate / count;
  const double other_load = kOtherRate / (kPorts - count);

  for (int n = 0; n < cases; ++n) {
    const uint64_t case_seed = env.options.seed + n;
    env.rng.seed(case_seed);

    // Draw d and the overloaded inputs as distinct ports
    const CasePorts ports = draw_case_ports(case_seed, count);
    const int d = ports.d;
    env.note("case %d, seed %llu: inputs %s offer %.4f class-3 cells each per slot to output %d for %lld slots, "
             "then stream class 0 to the other outputs; %lld slots later the other %d inputs offer %.4f each to "
             "output %d",
             n, static_cast<unsigned long long>(case_seed), ports.names.c_str(), overload_load, d,
             static_cast<long long>(overload), static_cast<long long>(start_delay), kPorts - count, other_load, d);

    // Reset and check the credit registers
    env.note("reset");
    env.power_on();
    expect_reg(env, reg::CREDIT_CAP, 128, "CREDIT_CAP at reset");
    expect_reg(env, reg::CREDIT_HOLD_TIME, 4096, "CREDIT_HOLD_TIME at reset");
    expect_reg(env, reg::CREDIT_SHARE, 8, "CREDIT_SHARE at reset");
    if (share_off) clear_credit_share(env);

    // Wait for the table clear, then enable with every output ready
    wait_init_done(env);
    env.write_reg(reg::CTRL, 1);
    env.note("STATUS.INIT_DONE read, fabric enabled");

    // Overload d with the class-3 cells of the chosen inputs
    std::vector<uint32_t> held;
    auto held_delivered = [&env, &held] {
      return std::count_if(held.begin(), held.end(),
                           [&env](uint32_t id) { return env.cells[id].state == State::Delivered; });
    };
    env.set_generator([&env, &held, &ports, d, overload_load](int64_t) {
      for (int x : ports.inputs)
        if (env.rng.chance(overload_load)) held.push_back(env.send(x, tuser_of(d, 3), Kind::Good, 1));
    });
    const int64_t overload_start = env.slot();
    for (int64_t done = 0; done < overload;) {
      const int64_t step = std::min(kWindow, overload - done);
      env.run_slots(step);
      done += step;
      env.note("  %lld slots of overload, %zu class-3 cells offered to output %d, %lld delivered",
               static_cast<long long>(done), held.size(), d, static_cast<long long>(held_delivered()));
    }
    std::string waiting;
    for (int x : ports.inputs)
      waiting += (waiting.empty() ? "" : ", ") + std::to_string(x) + ": " + std::to_string(env.in_fabric_from(x));
    env.note("overload from slot %lld to %lld, cells accepted and not yet delivered per input (%s)",
             static_cast<long long>(overload_start), static_cast<long long>(env.slot() - 1), waiting.c_str());

    // Turn the chosen inputs to class-0 streams elsewhere
    std::vector<Offer> offers;
    drive_starved_load(env, offers, ports.chosen, d, 0.0);
    env.note("class-0 streams of inputs %s start at slot %lld", ports.names.c_str(),
             static_cast<long long>(env.slot()));
    env.run_slots(start_delay);
    const int64_t delivered_before = held_delivered();

    // Start the load of the other inputs on d
    drive_starved_load(env, offers, ports.chosen, d, other_load);
    const int64_t release = env.slot();
    env.note("the other inputs start at slot %lld, %lld of the %zu class-3 cells delivered so far",
             static_cast<long long>(release), static_cast<long long>(delivered_before), held.size());
    const int64_t end = run_release_span(env, offers, d, kAfter, kWindow);
    const int64_t delivered_in_span = held_delivered() - delivered_before;
    finish(env, true, 12000);

    // Judge the eight windows from kSkip slots after the start, and the span they make up
    const ServedFigures figures =
        served_figures(env, offers, d, release, end, kAfter, kSkip, kWindow, allowance, kSkip);
    const Served& total = figures.total;
    std::printf("RESULT %s case %d seed %llu x %s d %d: span %.4f worst window %.4f (window %d) | model %.4f "
                "worst %.4f | target span >= %.2f, every window >= %.2f: %s | worst window rate %.4f, class-3 cells "
                "of the overloaded inputs: %zu offered, %lld delivered before the others start, %lld in the %lld "
                "slots after, largest backlog of the others at d %lld, congestion drops %lld\n",
                test.c_str(), n, static_cast<unsigned long long>(case_seed), ports.names.c_str(), d, total.ratio(),
                figures.worst, figures.worst_window, total.model_ratio(), figures.model_worst, kTotalBound,
                kWindowBound, figures.met() ? "met" : "MISS", figures.worst_rate, held.size(),
                static_cast<long long>(delivered_before), static_cast<long long>(delivered_in_span),
                static_cast<long long>(end - release), static_cast<long long>(figures.largest_backlog),
                static_cast<long long>(env.last_drops));
    std::fflush(stdout);
    check_served(env, n, d, figures, allowance, window_miss_text(n, d, figures, release, kWindow, allowance));
  }
  return true;
}

bool test_starved_overload2(Env& env, const Args& args) { return run_starved_overload(env, args, 2, false); }
bool test_starved_overload2_share0(Env& env, const Args& args) { return run_starved_overload(env, args, 2, true); }
bool test_starved_overload4(Env& env, const Args& args) { return run_starved_overload(env, args, 4, false); }
bool test_starved_overload4_share0(Env& env, const Args& args) { return run_starved_overload(env, args, 4, true); }

bool test_latency(Env& env, const Args& args) {
  const int count = static_cast<int>(args.num("cells", 64));
  start(env);
  env.run_slots(300);

  auto run_phase = [&](const char* phase) {
    std::vector<int64_t> fabric;
    std::vector<int64_t> model;
    for (int n = 0; n < count; ++n) {
      const int src = env.rng.below(kPorts);
      const int dst = env.rng.below(kPorts);
      const uint32_t id = env.send(src, tuser_of(dst, env.rng.below(kClasses)));
      wait_delivered(env, id, 4000);
      const CellRec& cell = env.cells[id];
      if (cell.state == State::Delivered) {
        fabric.push_back(cell.out_cycle - cell.in_cycle);
        model.push_back(2 * (cell.model_slot - cell.arrive_slot) + 2);
      }
      env.run_slots(100);
    }
    if (fabric.empty()) return;
    double mean = 0;
    for (int64_t value : fabric) mean += value;
    mean /= fabric.size();
    const int64_t worst = *std::max_element(fabric.begin(), fabric.end());
    const int64_t best = *std::min_element(fabric.begin(), fabric.end());
    const int64_t model_worst = *std::max_element(model.begin(), model.end());
    const bool met = worst <= 80;
    std::printf("RESULT latency %-18s cells %3zu min %3lld mean %6.1f max %3lld cycles | model %lld | target <= 80: %s\n",
                phase, fabric.size(), static_cast<long long>(best), mean, static_cast<long long>(worst),
                static_cast<long long>(model_worst), met ? "met" : "MISS");
    if (!met) env.error(std::string("zero-load latency target missed, ") + phase);
  };

  env.note("zero-load cells with idle credits in place");
  run_phase("idle-credits");
  env.note("quiet for 1,200 slots, longer than IDLE_RET_TIME");
  env.run_slots(1200);
  run_phase("after-quiet");
  finish(env, false);
  return true;
}

bool test_isolation(Env& env, const Args& args) {
  const int64_t warm = args.num("warm", 1000);
  const int64_t slots = args.num("slots", 8000);
  static constexpr int kHotOut = kPorts - 1;
  uint64_t hot = 0;
  for (int module = 0; module < kModule; ++module) hot |= 3ULL << (module * kModule);
  const uint64_t background = ~hot & (kPorts == 64 ? ~0ULL : (1ULL << kPorts) - 1);

  auto run_phase = [&](bool with_hot, double& mean, double& model_mean) {
    start(env);
    Rng background_rng(env.options.seed * 7 + 1);
    TrafficGen gen(Pattern::Uniform, 0.6, kPorts, kModule, background_rng);
    gen.exclude_output(kHotOut);
    env.set_generator([&env, &gen, background, hot, with_hot](int64_t) {
      for (int src = 0; src < kPorts; ++src) {
        Arrival arrival;
        if (((background >> src) & 1) && gen.next(src, arrival)) env.send(src, tuser_of(arrival.dst, arrival.cls), Kind::Good, 1);
        if (with_hot && ((hot >> src) & 1)) env.send(src, tuser_of(kHotOut, env.rng.below(kClasses)), Kind::Good, 2);
      }
    });
    env.note("background 0.6 on %d inputs%s", kPorts - 2 * kModule, with_hot ? ", two inputs per IM at full rate to the last output" : "");
    env.run_slots(warm);
    const int64_t begin = env.cycle();
    env.run_slots(slots);
    const Window window{begin, env.cycle()};
    finish(env, with_hot, 6000);

    int64_t count = 0;
    int64_t lost = 0;
    double sum = 0;
    double model_sum = 0;
    for (const auto& cell : env.cells) {
      if (cell.epoch != env.epoch || cell.tag != 1 || !window.holds(cell.in_cycle)) continue;
      if (cell.state != State::Delivered) {
        lost++;
        continue;
      }
      count++;
      sum += cell.out_cycle - cell.in_cycle;
      model_sum += 2 * (cell.model_slot - cell.arrive_slot) + 2;
    }
    mean = count ? sum / count : 0;
    model_mean = count ? model_sum / count : 0;
    env.note("background cells %lld, lost %lld, mean delay %.2f cycles (model %.2f)", static_cast<long long>(count),
             static_cast<long long>(lost), mean, model_mean);
    if (lost) env.error("background flows lost cells");
  };

  double base = 0;
  double base_model = 0;
  double loaded = 0;
  double loaded_model = 0;
  run_phase(false, base, base_model);
  run_phase(true, loaded, loaded_model);
  const double ratio = base > 0 ? loaded / base : 0;
  const bool met = base > 0 && ratio <= 1.10;
  std::printf("RESULT isolation mean background delay %.2f -> %.2f cycles, ratio %.3f | model %.2f -> %.2f | target <= 1.10: %s\n",
              base, loaded, ratio, base_model, loaded_model, met ? "met" : "MISS");
  if (!met) env.error("isolation target missed");
  return true;
}

// Lone flow against a loaded OM (age override of the slot allocator)
bool test_lone_flow(Env& env, const Args& args) {
  const int64_t warm = args.num("warm", 2000);
  const int64_t slots = args.num("slots", 8000);
  const double load = args.real("load", 0.5);
  const int outstanding = static_cast<int>(args.num("outstanding", 6));
  const std::string background_classes = args.str("background_classes", "13");
  constexpr int kLone = 0;
  constexpr int kOm = 1;
  constexpr int kOut = kOm * kModule;

  // Wait bound of the slot allocator in decisions, converted to cycles. A
  // grant in logical slot T with occupancy q releases the flow at T + 1 + k q.
  // The pair is then ready within ALLOC_INFLIGHT decisions and granted after
  // at most the bound's counted decisions. The next cell leaves the COM k q'
  // slots after its grant (q' at most depth - 1), and waits behind at most
  // cap - 1 cells of its output at the OM, so the gap grows by both terms.
  constexpr int kDepth = 32;
  constexpr int kCap = 128;
  constexpr int kInflight = 2;
  constexpr int kEgressSlack = 4;
  auto bound_cycles = [](int cls) {
    const int decisions = cls == 0 ? 48 + kModule - 1 : 48 + 3 * kModule - 1;
    return 2 * (1 + kInflight + decisions + kModule * (kDepth - 1) + (kCap - 1)) + kEgressSlack;
  };

  start(env);

  // Load every output of OM kOm from every other port in classes 1 and 3
  Rng background_rng(env.options.seed * 13 + 5);
  int lone_class = 0;
  bool lone_on = false;
  std::vector<uint32_t> lone_ids;
  auto lone_waiting = [&env, &lone_ids]() {
    int waiting = 0;
    for (auto id = lone_ids.rbegin(); id != lone_ids.rend(); ++id) {
      if (env.cells[*id].state == State::Delivered) break;
      waiting++;
    }
    return waiting;
  };
  env.set_generator([&](int64_t) {
    for (int src = 0; src < kPorts; ++src) {
      if (src == kLone || !background_rng.chance(load)) continue;
      const int cls = background_classes == "13" ? (background_rng.chance(0.5) ? 1 : 3)
                      : background_classes[background_rng.below(static_cast<int>(background_classes.size()))] - '0';
      env.send(src, tuser_of(kOut + background_rng.below(kModule), cls), Kind::Good, 1);
    }
    if (lone_on && lone_waiting() < outstanding)
      lone_ids.push_back(env.send(kLone, tuser_of(kOut, lone_class), Kind::Good, 2));
  });
  for (char digit : background_classes)
    if (digit < '1' || digit > '3') throw Fatal("background classes must be digits 1 to 3");
  env.note("background: every port but %d at %.2f to outputs %d to %d, classes %s", kLone, load, kOut,
           kOut + kModule - 1, background_classes.c_str());
  env.run_slots(warm);

  // Run the lone flow in class 0, then in weighted class 2
  bool passed = true;
  for (int cls : {0, 2}) {
    lone_class = cls;
    lone_ids.clear();
    lone_on = true;
    const int64_t bound = bound_cycles(cls);
    env.note("lone flow %d -> %d class %d, %d cells kept waiting, gap bound %lld cycles", kLone, kOut, cls,
             outstanding, static_cast<long long>(bound));
    env.run_slots(warm / 4);
    const int64_t begin = env.cycle();
    for (int64_t done = 0; done < slots; done += 2000) {
      env.run_slots(std::min<int64_t>(2000, slots - done));
      env.note("  %lld slots", static_cast<long long>(done + std::min<int64_t>(2000, slots - done)));
    }
    const Window window{begin, env.cycle()};

    // Collect the lone deliveries of the window
    std::vector<int64_t> outs;
    for (uint32_t id : lone_ids) {
      const CellRec& cell = env.cells[id];
      if (cell.state == State::Delivered && window.holds(cell.out_cycle)) outs.push_back(cell.out_cycle);
    }
    std::sort(outs.begin(), outs.end());
    int64_t worst = 0;
    int64_t least = INT64_MAX;
    int64_t previous = window.first_cycle;
    for (int64_t out : outs) {
      worst = std::max(worst, out - previous);
      if (previous != window.first_cycle) least = std::min(least, out - previous);
      previous = out;
    }
    worst = std::max(worst, window.end_cycle - previous);
    const double mean = outs.size() > 1 ? static_cast<double>(outs.back() - outs.front()) / (outs.size() - 1) : 0.0;

    // Measure how busy OM kOm was
    int64_t om_cells = 0;
    for (const auto& cell : env.cells)
      if (cell.state == State::Delivered && cell.dst() / kModule == kOm && window.holds(cell.out_cycle)) om_cells++;
    const double window_slots = static_cast<double>(window.end_cycle - window.first_cycle) / 2;
    const double om_rate = om_cells / window_slots;
    const double served = (om_cells - kModule * kCap) / (kModule * window_slots);

    env.note("class %d: %zu lone cells delivered, gap min %lld mean %.1f max %lld cycles (bound %lld)", cls,
             outs.size(), static_cast<long long>(outs.size() > 1 ? least : 0), mean, static_cast<long long>(worst),
             static_cast<long long>(bound));

    // Count gaps long enough for an override grant, which needs 33 or more
    // waiting decisions; shorter gaps point to grants from an empty VOMQ
    const int64_t aged_cycles = 2 * 33;
    int64_t long_gaps = 0;
    for (size_t n = 1; n < outs.size(); ++n)
      if (outs[n] - outs[n - 1] >= aged_cycles) long_gaps++;
    env.note("class %d: %lld of %zu gaps at %lld cycles or more", cls, static_cast<long long>(long_gaps),
             outs.size() > 1 ? outs.size() - 1 : 0, static_cast<long long>(aged_cycles));
    env.note("class %d: OM %d delivered %.3f cells per slot of %d; VOMQ services with a cell at least %.3f", cls, kOm,
             om_rate, kModule, served);
    std::printf("RESULT lone-flow class %d cells %zu gap max %lld cycles bound %lld | OM %d rate %.3f of %d | %s\n", cls,
                outs.size(), static_cast<long long>(worst), static_cast<long long>(bound), kOm, om_rate, kModule,
                worst <= bound && om_rate >= 0.95 * kModule ? "met" : "MISS");
    if (worst > bound) {
      env.error("lone flow class " + std::to_string(cls) + " went " + std::to_string(worst) +
                " cycles without a delivery, bound " + std::to_string(bound));
      passed = false;
    }
    if (om_rate < 0.95 * kModule) {
      env.error("background kept OM " + std::to_string(kOm) + " below 0.95 of its rate, so the scenario is not hostile");
      passed = false;
    }

    // Let the lone flow empty before its class changes
    lone_on = false;
    const int64_t stop = env.cycle();
    while (lone_waiting() > 0) {
      if (env.cycle() - stop > 4 * bound) {
        env.error("lone flow class " + std::to_string(cls) + " did not empty after its stimulus stopped");
        return false;
      }
      env.tick();
    }
  }

  finish(env, true, 6000);

  // Check every lone cell: delivered once, in flow order
  for (int cls : {0, 2}) {
    int64_t count = 0;
    int64_t delivered = 0;
    int64_t last_out = -1;
    uint32_t expect = 0;
    for (const auto& cell : env.cells) {
      if (cell.tag != 2 || cell.cls() != cls) continue;
      count++;
      if (cell.state != State::Delivered) {
        env.error("lone cell of class " + std::to_string(cls) + " not delivered");
        continue;
      }
      delivered++;
      if (cell.flow_seq != expect || cell.out_cycle <= last_out)
        env.error("lone cell of class " + std::to_string(cls) + " delivered out of flow order");
      last_out = cell.out_cycle;
      expect = cell.flow_seq + 1;
    }
    env.note("class %d: %lld lone cells sent, %lld delivered", cls, static_cast<long long>(count),
             static_cast<long long>(delivered));
    if (count == 0) env.error("no lone cell of class " + std::to_string(cls) + " was sent");
  }
  return passed;
}

// Credit-hold return. One input holds class-3 credits for an output while a saturated class-0
// stream takes every one of its launch slots, so by the class rules the credits stay unused
// past CREDIT_HOLD_TIME and must go back to the output.
bool run_hold_return(Env& env, const Args& args, bool wrap) {
  const int cap = static_cast<int>(args.num("cap", wrap ? 128 : 32));
  const int hold = static_cast<int>(args.num("hold", wrap ? 1 : 512));
  const int held_cells = static_cast<int>(args.num("held", cap + (wrap ? 32 : 16)));
  const int64_t stall = args.num("stall", 400);
  const int64_t settle = args.num("settle", 400);
  const int64_t slots = args.num("slots", wrap ? (kPorts == 16 ? 16000 : 24000) : 6000);
  const double probe_load = args.real("probe_load", 0.01);

  constexpr int kStarved = kModule;
  constexpr int kStreamOm = 0;
  constexpr int kOut = kPorts * 5 / 8;
  constexpr int kProbe = kPorts - 1;
  static_assert(kOut / kModule != kStreamOm, "the held output must lie outside the stream's OM");

  // Bound the wait of a probe cell by two return periods of the sweep. The sweep visits each of
  // the NV VOQs of a port once per NV slots and returns credits less than CREDIT_HOLD_TIME + 2 NV
  // slots (+ NV on a multiple of NV) after the VOQ's first credit. Each period adds a plane loop
  // of at most 64 slots, and the probe cell's own path adds 200 slots.
  constexpr int kVoqs = kPorts * kClasses;
  const int64_t period = hold + 2 * kVoqs + (hold % kVoqs == 0 ? kVoqs : 0) + 64;
  const int64_t bound = 2 * (2 * period + 200);

  env.power_on();
  env.write_reg(reg::CREDIT_CAP, static_cast<uint32_t>(cap));
  env.model.set_credit_cap(cap);
  env.write_reg(reg::CREDIT_HOLD_TIME, static_cast<uint32_t>(hold));
  env.enable();
  env.note("CREDIT_CAP %d, CREDIT_HOLD_TIME %d; waiting for idle credits to be parked", cap, hold);
  env.run_slots(400);

  // Saturate the input with class 0 spread over the outputs of one OM that nothing else uses
  bool stream_on = true;
  bool probe_on = false;
  int64_t stream_count = 0;
  env.set_generator([&](int64_t) {
    if (stream_on && env.queued(kStarved) < 2)
      env.send(kStarved, tuser_of(kStreamOm * kModule + stream_count++ % kModule, 0), Kind::Good, 1);
    if (probe_on && env.rng.chance(probe_load)) env.send(kProbe, tuser_of(kOut, 1), Kind::Good, 3);
  });

  // Stall the stream's outputs first, so that a backlog of class-0 cells builds at the input
  env.note("input %d: class 0 at full rate to the outputs of OM %d, stalled for %lld slots", kStarved, kStreamOm,
           static_cast<long long>(stall));
  for (int d = 0; d < kModule; ++d) env.stall_egress(kStreamOm * kModule + d, true);
  env.run_slots(stall);
  for (int d = 0; d < kModule; ++d) env.stall_egress(kStreamOm * kModule + d, false);
  env.run_slots(settle);

  // Queue the class-3 cells behind the stream and start the probe flow to the same output
  env.note("input %d: %d class-3 cells to output %d inside the stream; input %d adds class 1 at %.3f to it",
           kStarved, held_cells, kOut, kProbe, probe_load);
  const int64_t held_begin = env.cycle();
  for (int n = 0; n < held_cells; ++n) env.send(kStarved, tuser_of(kOut, 3), Kind::Good, 2);
  probe_on = true;
  for (int64_t done = 0; done < slots; done += 2000) {
    env.run_slots(std::min<int64_t>(2000, slots - done));
    env.note("  %lld slots, %lld delivered", static_cast<long long>(done + std::min<int64_t>(2000, slots - done)),
             static_cast<long long>(env.delivered_total));
  }
  stream_on = false;
  probe_on = false;
  const int64_t stream_end = env.cycle();
  env.note("stream stopped");
  env.drain(6000);
  env.write_reg(reg::CREDIT_HOLD_TIME, 4096);
  env.write_reg(reg::CREDIT_CAP, 128);
  env.model.set_credit_cap(128);

  // Check that the class-3 cells were held for the whole stream, so that the scenario was reached
  int64_t early = 0;
  int64_t first_out = INT64_MAX;
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || cell.tag != 2 || cell.state != State::Delivered) continue;
    first_out = std::min(first_out, cell.out_cycle);
    if (cell.out_cycle < stream_end) early++;
  }
  env.note("class-3 cells: first delivered %lld cycles after the stream stopped, %lld during it",
           static_cast<long long>(first_out == INT64_MAX ? -1 : first_out - stream_end), static_cast<long long>(early));
  if (early) env.error("class-3 cells launched while class 0 took the input's launch slots, so no credit was held");
  check_tagged(env, 2, "class-3 cells");

  // Check the probe flow's delays against the return period
  int64_t worst = 0;
  int64_t count = 0;
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || cell.tag != 3 || cell.state != State::Delivered) continue;
    if (cell.in_cycle < held_begin) continue;
    count++;
    worst = std::max(worst, cell.out_cycle - cell.in_cycle);
  }
  env.note("probe flow %d -> %d: %lld cells, longest delay %lld cycles (bound %lld)", kProbe, kOut,
           static_cast<long long>(count), static_cast<long long>(worst), static_cast<long long>(bound));
  check_tagged(env, 3, "probe cells");

  // A probe cell that meets the output at its cap waits for the next return, which comes at least
  // CREDIT_HOLD_TIME slots after the held VOQ's first credit. If no probe cell waited half of that,
  // the input never held the output's cap and the return was not exercised. The wrap run returns
  // too early for the cap to fill, so it skips this check.
  const int64_t least = 2 * (hold / 2);
  if (!wrap && worst < least)
    env.error("no probe cell waited " + std::to_string(least) + " cycles, so output " + std::to_string(kOut) +
              " was never held at its cap by the class-3 credits");
  if (worst > bound)
    env.error("probe cell waited " + std::to_string(worst) + " cycles for output " + std::to_string(kOut) +
              ", so the held credits were not returned within " + std::to_string(bound));
  check_tagged(env, 1, "class-0 stream");

  // Check that every output's outstanding credits are back at the idle level
  check_lone_cells(env, 4, "after the hold returns");
  probe_credits(env, args, 5);
  env.note("reading statistics");
  env.reconcile(false);
  return true;
}

bool test_hold_return(Env& env, const Args& args) { return run_hold_return(env, args, false); }

// Return more than 4,096 credits of one (source, output, class 3) through the hold sweep, so that
// the plane counters of the return wrap
bool test_hold_return_wrap(Env& env, const Args& args) { return run_hold_return(env, args, true); }

// Credit-hold return with the held-back sources in place. Four inputs each hold class-3 credits
// of one output behind their own class-0 streams. A source is never held back at a quarter of the
// cap or less, so four of them fill the cap between them, and only a return can serve the probe.
bool test_hold_return_held(Env& env, const Args& args) {
  const int cap = static_cast<int>(args.num("cap", 128));
  const int hold = static_cast<int>(args.num("hold", 1024));
  const int starved = static_cast<int>(args.num("starved", 4));
  const int held_cells = static_cast<int>(args.num("held", cap / 4 + 16));
  const int64_t stall = args.num("stall", 400);
  const int64_t settle = args.num("settle", 400);
  const int64_t slots = args.num("slots", 4000);
  const int64_t first_probe = args.num("first_probe", 300);
  const int64_t probe_gap = args.num("probe_gap", 100);

  // Place the starved inputs in IM 1, two per stream OM, and the held output beyond those OMs.
  // Two ports of one IM never meet the same VOMQ within k slots, so the streams find empty
  // VOMQs and every decision of a starved input can grant class 0.
  constexpr int kOut = kPorts * 5 / 8;
  constexpr int kProbe = kPorts - 1;
  auto starved_input = [](int s) { return kModule + s; };
  auto stream_om = [](int s) { return s / 2; };
  if (starved < 1 || starved > std::min(4, kModule) || stream_om(starved - 1) >= kOut / kModule)
    throw Fatal("+starved must be 1 to 4 and leave the held output's OM free of streams");

  // Bound the probe wait by one return period. A starved VOQ holding credits when a probe cell
  // arrives had its first credit before, and the sweep returns them less than CREDIT_HOLD_TIME
  // + 2 NV slots (+ NV on a multiple of NV) after that. 64 slots cover the plane loop of the
  // return and the new credit, and 200 slots the probe cell's own path.
  constexpr int kVoqs = kPorts * kClasses;
  const int64_t period = hold + 2 * kVoqs + (hold % kVoqs == 0 ? kVoqs : 0) + 64;
  const int64_t bound = 2 * (period + 200);

  env.power_on();
  env.write_reg(reg::CREDIT_CAP, static_cast<uint32_t>(cap));
  env.model.set_credit_cap(cap);
  env.write_reg(reg::CREDIT_HOLD_TIME, static_cast<uint32_t>(hold));
  env.write_reg(reg::IDLE_LIMIT, 0);
  env.enable();
  env.note("CREDIT_CAP %d, CREDIT_HOLD_TIME %d, IDLE_LIMIT 0", cap, hold);
  env.note("%d starved inputs can take up to %d x %d = %d credits of output %d against its cap of %d", starved,
           starved, cap / 4 + 1, starved * (cap / 4 + 1), kOut, cap);

  // Saturate every starved input with class 0 spread over the outputs of its stream OM
  bool stream_on = true;
  std::vector<int64_t> stream_count(starved, 0);
  env.set_generator([&](int64_t) {
    if (!stream_on) return;
    for (int s = 0; s < starved; ++s) {
      const int input = starved_input(s);
      if (env.queued(input) < 2)
        env.send(input, tuser_of(stream_om(s) * kModule + stream_count[s]++ % kModule, 0), Kind::Good, 1);
    }
  });

  // Stall the stream outputs first, so that a backlog of class-0 cells builds at every input
  const int stream_outputs = (stream_om(starved - 1) + 1) * kModule;
  env.note("inputs %d to %d: class 0 at full rate to outputs 0 to %d, stalled for %lld slots", starved_input(0),
           starved_input(starved - 1), stream_outputs - 1, static_cast<long long>(stall));
  for (int d = 0; d < stream_outputs; ++d) env.stall_egress(d, true);
  env.run_slots(stall);
  for (int d = 0; d < stream_outputs; ++d) env.stall_egress(d, false);
  env.run_slots(settle);

  // Queue the class-3 cells behind the streams
  env.note("inputs %d to %d: %d class-3 cells each to output %d inside the streams", starved_input(0),
           starved_input(starved - 1), held_cells, kOut);
  const int64_t held_begin = env.cycle();
  for (int s = 0; s < starved; ++s)
    for (int n = 0; n < held_cells; ++n) env.send(starved_input(s), tuser_of(kOut, 3), Kind::Good, 2);

  // Send one probe cell every probe_gap slots from first_probe on, once the cap is full
  env.note("input %d: one class-1 cell to output %d every %lld slots from slot %lld", kProbe, kOut,
           static_cast<long long>(probe_gap), static_cast<long long>(first_probe));
  env.run_slots(first_probe);
  uint32_t first_id = 0;
  for (int64_t done = first_probe; done < slots; done += probe_gap) {
    const uint32_t id = env.send(kProbe, tuser_of(kOut, 1), Kind::Good, 3);
    if (done == first_probe) first_id = id;
    env.run_slots(std::min(probe_gap, slots - done));
    if ((done + probe_gap) / 1000 != done / 1000)
      env.note("  %lld slots, %lld delivered", static_cast<long long>(done + probe_gap),
               static_cast<long long>(env.delivered_total));
  }
  stream_on = false;
  const int64_t stream_end = env.cycle();
  env.note("streams stopped");
  env.drain(6000);
  env.write_reg(reg::CREDIT_HOLD_TIME, 4096);
  env.write_reg(reg::IDLE_LIMIT, 64);
  env.write_reg(reg::CREDIT_CAP, 128);
  env.model.set_credit_cap(128);

  // Check that the class-3 cells stayed at their inputs for the whole stream
  int64_t early = 0;
  for (const auto& cell : env.cells)
    if (cell.epoch == env.epoch && cell.tag == 2 && cell.state == State::Delivered && cell.out_cycle < stream_end) early++;
  env.note("class-3 cells delivered while the streams ran: %lld", static_cast<long long>(early));
  if (early) env.error("class-3 cells launched while class 0 took their inputs' launch slots, so no credit was held");
  check_tagged(env, 2, "class-3 cells");

  // No return can come before CREDIT_HOLD_TIME slots after the class-3 cells were queued, so the
  // first probe cell must not leave before then. If it does, the cap was never full. If it leaves
  // only after the streams stop, the class-3 cells freed its credit and no return did.
  const CellRec& first = env.cells[first_id];
  if (first.state == State::Delivered) {
    const int64_t after_held = first.out_cycle - held_begin;
    env.note("first probe cell: delay %lld cycles, delivered %lld cycles after the class-3 cells were queued (least %lld)",
             static_cast<long long>(first.out_cycle - first.in_cycle), static_cast<long long>(after_held),
             static_cast<long long>(2 * int64_t{hold}));
    if (first.out_cycle >= stream_end)
      env.error("first probe cell not delivered until the streams stopped, so no return freed output " +
                std::to_string(kOut) + " from its cap during the run");
    else if (after_held < 2 * int64_t{hold})
      env.error("first probe cell delivered " + std::to_string(after_held) +
                " cycles after the class-3 cells were queued, before any hold return, so output " +
                std::to_string(kOut) + " was not held at its cap");
  }

  // Check every probe cell against one return period
  int64_t worst = 0;
  int64_t waited = 0;
  int64_t count = 0;
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || cell.tag != 3 || cell.state != State::Delivered) continue;
    const int64_t delay = cell.out_cycle - cell.in_cycle;
    count++;
    worst = std::max(worst, delay);
    if (delay >= hold) waited++;
  }
  env.note("probe flow %d -> %d: %lld cells, %lld waited half of CREDIT_HOLD_TIME or more, longest delay %lld cycles (bound %lld)",
           kProbe, kOut, static_cast<long long>(count), static_cast<long long>(waited), static_cast<long long>(worst),
           static_cast<long long>(bound));
  if (worst > bound)
    env.error("probe cell waited " + std::to_string(worst) + " cycles for output " + std::to_string(kOut) +
              ", so the held credits were not returned within " + std::to_string(bound));
  check_tagged(env, 3, "probe cells");
  check_tagged(env, 1, "class-0 streams");

  // Check that every output's outstanding credits are back at the idle level
  check_lone_cells(env, 4, "after the hold returns");
  probe_credits(env, args, 5);
  env.note("reading statistics");
  env.reconcile(false);
  return true;
}

// A flow quiet for a while and then resumed must not be held on the key of its last cell
bool test_quiet_resume(Env& env, const Args& args) {
  const int64_t load_slots = args.num("slots", 1500);
  const double load = args.real("load", 0.9);
  const int64_t pauses[] = {args.num("pause", 600), args.num("second", 900)};
  const int64_t spacing = args.num("spacing", 40);
  start(env);

  // Run every flow under load first, so that the probed flows have held keys behind them
  TrafficGen gen(Pattern::Uniform, load, kPorts, kModule, env.rng);
  drive_pattern(env, gen, ~0ULL, 1);
  env.note("uniform %.2f for %lld slots", load, static_cast<long long>(load_slots));
  env.run_slots(load_slots);
  env.drain();
  env.note("quiet for 400 slots so that idle credits are parked again");
  env.run_slots(400);

  // One flow per input sends one cell and then pauses twice. The flows are spaced apart so that
  // every resumed cell crosses an otherwise idle fabric.
  struct Flow {
    int src;
    int dst;
    int cls;
    int stage = 0;
    uint32_t id = 0;
    int64_t next_cycle = 0;
  };
  std::vector<Flow> flows;
  const int64_t begin = env.cycle();
  for (int f = 0; f < kPorts; ++f) {
    Flow flow;
    flow.src = f;
    flow.dst = (f * 5 + 3) % kPorts;
    flow.cls = f % kClasses;
    flow.next_cycle = begin + 2 * spacing * f;
    flows.push_back(flow);
  }
  env.note("%d flows: one cell each, then one cell %lld quiet slots after its delivery and again %lld after that",
           kPorts, static_cast<long long>(pauses[0]), static_cast<long long>(pauses[1]));

  // Step every flow through send, delivery and pause
  int64_t slowest = 0;
  int64_t model_slowest = 0;
  int resumed = 0;
  const int64_t limit = begin + 2 * (spacing * kPorts + pauses[0] + pauses[1] + 4000);
  for (;;) {
    bool done = true;
    for (auto& flow : flows) {
      if (flow.stage >= 6) continue;
      done = false;
      const bool sending = flow.stage % 2 == 0;
      if (sending && env.cycle() >= flow.next_cycle) {
        flow.id = env.send(flow.src, tuser_of(flow.dst, flow.cls), Kind::Good, flow.stage == 0 ? 2 : 3);
        flow.stage++;
      } else if (!sending && env.cells[flow.id].state == State::Delivered) {
        const CellRec& cell = env.cells[flow.id];
        if (flow.stage > 1) {
          const int64_t delay = cell.out_cycle - cell.in_cycle;
          const int64_t model_delay = 2 * (cell.model_slot - cell.arrive_slot) + 2;
          slowest = std::max(slowest, delay);
          model_slowest = std::max(model_slowest, model_delay);
          resumed++;
          if (delay > 80)
            env.error("flow " + std::to_string(flow.src) + " -> " + std::to_string(flow.dst) + " class " +
                      std::to_string(flow.cls) + " resumed after " + std::to_string(pauses[flow.stage / 2 - 1]) +
                      " quiet slots took " + std::to_string(delay) + " cycles, limit 80");
        }
        if (flow.stage < 5) flow.next_cycle = cell.out_cycle + 2 * pauses[flow.stage / 2];
        flow.stage++;
      }
    }
    if (done) break;
    if (env.cycle() > limit) {
      env.error("resumed cells not delivered within " + std::to_string(limit - begin) + " cycles");
      break;
    }
    env.tick();
  }
  std::printf("RESULT quiet-resume cells %d max %lld cycles | model %lld | target <= 80: %s\n", resumed,
              static_cast<long long>(slowest), static_cast<long long>(model_slowest),
              resumed == 2 * kPorts && slowest <= 80 ? "met" : "MISS");
  finish(env, false);
  check_tagged(env, 2, "last cells before the pause");
  check_tagged(env, 3, "resumed cells");
  return true;
}

bool test_vomq_full(Env& env, const Args& args) {
  const int per_input = static_cast<int>(args.num("cells", 200));
  const int64_t stall_slots = args.num("stall", 150);
  const int64_t lead_slots = args.num("lead", 20);
  constexpr int kOm = 1 % kModule;
  constexpr int kFirstOut = kOm * kModule;
  constexpr int kFlows = kModule * kClasses;
  start(env);

  // Run the backlog once freely and once with the OM's egress stalled
  for (int round = 0; round < 2; ++round) {
    const uint8_t tag = static_cast<uint8_t>(1 + round);
    const bool stalled = round == 1 && stall_slots > 0;
    const int64_t delivered_before = env.delivered_total;
    const int64_t begin = env.slot();
    env.note("round %d: every input queues %d cells over its %d flows to outputs %d to %d, classes 0 to %d", round + 1,
             per_input, kFlows, kFirstOut, kFirstOut + kModule - 1, kClasses - 1);
    for (int n = 0; n < per_input; ++n)
      for (int src = 0; src < kPorts; ++src) {
        const int flow = (n + src) % kFlows;
        env.send(src, tuser_of(kFirstOut + flow % kModule, flow / kModule), Kind::Good, tag);
      }
    if (stalled) {
      env.run_slots(lead_slots);
      env.note("round %d: stalling the egress of outputs %d to %d for %lld slots", round + 1, kFirstOut,
               kFirstOut + kModule - 1, static_cast<long long>(stall_slots));
      for (int out = kFirstOut; out < kFirstOut + kModule; ++out) env.stall_egress(out, true);
      env.run_slots(stall_slots);
      for (int out = kFirstOut; out < kFirstOut + kModule; ++out) env.stall_egress(out, false);
    }

    // Wait for the round's cells, leaving the end checks to the drain
    const int64_t expected = int64_t{per_input} * kPorts;
    while (env.delivered_total - delivered_before < expected && env.slot() - begin < 40 * per_input) env.run_slots(50);
    env.note("round %d: %lld of %lld cells delivered after %lld slots", round + 1,
             static_cast<long long>(env.delivered_total - delivered_before), static_cast<long long>(expected),
             static_cast<long long>(env.slot() - begin));
  }
  finish(env, false);
  check_tagged(env, 1, "free round");
  check_tagged(env, 2, "stalled round");
  return true;
}

// Fill one ingress buffer behind stalled outputs until cells are dropped as buffer-full
bool test_full_drop(Env& env, const Args& args) {
  static_assert(kPorts >= 16, "the test needs at least 16 ports");
  constexpr int kBufferCells = 1024;
  constexpr int kFill = 5;
  constexpr int kOutputs = 3;
  constexpr int kStalled[kOutputs] = {1, kPorts / 2 + 2, kPorts - 3};
  constexpr int kHelper[kOutputs] = {6, 7, 8};
  constexpr int kOpen = 4;
  constexpr int kBackground = kPorts - 1;
  constexpr int kFilledVoqs = 11;
  const int cap = static_cast<int>(args.num("cap", 128));
  const int margin = static_cast<int>(args.num("margin", 64));
  const int extra = static_cast<int>(args.num("extra", 4));
  const int64_t settle = args.num("settle", 300);

  // Park no idle credits, because the reference model has none
  env.power_on();
  env.write_reg(reg::IDLE_LIMIT, 0);
  env.write_reg(reg::CREDIT_CAP, static_cast<uint32_t>(cap));
  env.model.set_credit_cap(cap);
  env.enable();
  env.note("IDLE_LIMIT 0, CREDIT_CAP %d, fabric enabled", cap);
  env.run_slots(100);

  // Take every credit of the stalled outputs with cells from other inputs
  env.note("stalling outputs %d, %d and %d; inputs %d, %d and %d send %d class-0 cells to them", kStalled[0],
           kStalled[1], kStalled[2], kHelper[0], kHelper[1], kHelper[2], cap + margin);
  for (int out : kStalled) env.stall_egress(out, true);
  for (int k = 0; k < kOutputs; ++k)
    for (int n = 0; n < cap + margin; ++n) env.send(kHelper[k], tuser_of(kStalled[k], 0), Kind::Good, 1);
  while (env.queued(kHelper[0]) + env.queued(kHelper[1]) + env.queued(kHelper[2]) > 0) env.tick();
  env.run_slots(settle);

  // Keep a flow running through an open output from another input
  env.set_generator([&env](int64_t slot) {
    if (slot % 2 == 0) env.send(kBackground, tuser_of(kOpen, 1), Kind::Good, 3);
  });

  // Fill VOQs one after another, each up to its threshold and a few cells past it. With
  // THRESH_SHIFT 0 a VOQ is admitted below the free count, so the VOQs take 512, 256, ... 1 and
  // 1 cells, and the buffer is full after the eleventh.
  std::vector<uint32_t> fill;
  for (int voq = 0; voq < kFilledVoqs; ++voq) {
    const int admitted = (kBufferCells / 2) >> std::min(voq, 9);
    for (int n = 0; n < admitted + extra; ++n)
      fill.push_back(env.send(kFill, tuser_of(kStalled[voq % kOutputs], voq / kOutputs), Kind::Good, 2));
  }

  // Offer more cells to every VOQ of the stalled outputs, an empty one included, and to the open output
  for (int voq = 0; voq < kOutputs * kClasses; ++voq)
    for (int n = 0; n < 2; ++n)
      fill.push_back(env.send(kFill, tuser_of(kStalled[voq % kOutputs], voq / kOutputs), Kind::Good, 2));
  for (int n = 0; n < 4; ++n) fill.push_back(env.send(kFill, tuser_of(kOpen, 2), Kind::Good, 2));
  env.note("input %d: %zu cells to %d VOQs of the stalled outputs, then to output %d", kFill, fill.size(),
           kOutputs * kClasses, kOpen);
  while (env.queued(kFill) > 0) env.tick();
  env.run_slots(8);

  // Check that the model reached a full buffer, so the scenario holds
  const uint64_t model_rx = env.model.count(kFill, msf::EV_RX_CELL);
  const uint64_t model_thr = env.model.count(kFill, msf::EV_THR_DROP);
  const uint64_t model_full = env.model.count(kFill, msf::EV_FULL_DROP);
  env.note("model: %d cells buffered at input %d, %llu accepted, %llu threshold drops, %llu buffer-full drops",
           env.model.buffered(kFill), kFill, static_cast<unsigned long long>(model_rx),
           static_cast<unsigned long long>(model_thr), static_cast<unsigned long long>(model_full));
  if (env.model.buffered(kFill) != kBufferCells || model_full == 0)
    env.error("the reference model did not fill the buffer of input " + std::to_string(kFill));

  // Check that the ingress took one cell per slot throughout
  const int64_t span = env.cells[fill.back()].in_cycle - env.cells[fill.front()].in_cycle;
  if (span != 2 * static_cast<int64_t>(fill.size() - 1))
    env.error("input " + std::to_string(kFill) + " took " + std::to_string(span) + " cycles for " +
              std::to_string(fill.size()) + " cells, so tready fell for congestion");

  // Compare the drop counters with the model while the outputs are still stalled
  auto compare_counts = [&](const char* when) {
    const uint32_t rx = env.read_stat(kFill, msf::EV_RX_CELL);
    const uint32_t thr = env.read_stat(kFill, msf::EV_THR_DROP);
    const uint32_t full = env.read_stat(kFill, msf::EV_FULL_DROP);
    env.note("%s: RX_CELL %u, THR_DROP %u, FULL_DROP %u at input %d", when, rx, thr, full, kFill);
    if (rx != env.model.count(kFill, msf::EV_RX_CELL) || thr != env.model.count(kFill, msf::EV_THR_DROP) ||
        full != env.model.count(kFill, msf::EV_FULL_DROP))
      env.error(std::string(when) + ": input " + std::to_string(kFill) + " counts RX_CELL " + std::to_string(rx) +
                ", THR_DROP " + std::to_string(thr) + ", FULL_DROP " + std::to_string(full) + ", model " +
                std::to_string(env.model.count(kFill, msf::EV_RX_CELL)) + ", " +
                std::to_string(env.model.count(kFill, msf::EV_THR_DROP)) + ", " +
                std::to_string(env.model.count(kFill, msf::EV_FULL_DROP)));
  };
  compare_counts("buffer full");

  // Check the congestion interrupt and an empty error log
  expect_reg(env, reg::INT_STATUS, reg::INT_CONG_DROP, "INT_STATUS with the buffer full");
  expect_reg(env, reg::ERR_FIRST, 0, "ERR_FIRST");
  expect_reg(env, reg::ERR_COUNT, 0, "ERR_COUNT");

  // Release the outputs and wait for every accepted cell of the stalled round
  env.note("releasing the stalled outputs");
  for (int out : kStalled) env.stall_egress(out, false);
  env.set_generator(nullptr);
  auto waiting = [&env]() {
    int64_t count = 0;
    for (const auto& cell : env.cells)
      if (cell.epoch == env.epoch && cell.state == State::InFabric && cell.verdict == Verdict::Accepted) count++;
    return count;
  };
  const int64_t release = env.cycle();
  while (waiting() > 0 && env.cycle() - release < 40000) env.run_slots(50);
  env.note("stalled round delivered after %lld cycles, %lld accepted cells still waiting",
           static_cast<long long>(env.cycle() - release), static_cast<long long>(waiting()));

  // Send a second round through the same VOQs, which must all be admitted
  env.note("input %d: two cells to each VOQ again and four to output %d", kFill, kOpen);
  for (int voq = 0; voq < kOutputs * kClasses; ++voq)
    for (int n = 0; n < 2; ++n) env.send(kFill, tuser_of(kStalled[voq % kOutputs], voq / kOutputs), Kind::Good, 4);
  for (int n = 0; n < 4; ++n) env.send(kFill, tuser_of(kOpen, 2), Kind::Good, 4);
  finish(env, true);
  compare_counts("end");

  // Check every cell of the input against the model's verdict
  int64_t counts[2][3] = {};
  for (size_t id = 0; id < env.cells.size(); ++id) {
    const CellRec& cell = env.cells[id];
    if (cell.epoch != env.epoch || cell.src != kFill) continue;
    const int round = cell.tag == 4 ? 1 : 0;
    const bool accepted = cell.verdict == Verdict::Accepted;
    const bool delivered = cell.state == State::Delivered;
    counts[round][accepted ? 0 : cell.verdict == Verdict::ThrDrop ? 1 : 2]++;
    if (accepted != delivered)
      env.error("cell " + std::to_string(id) + " (dst " + std::to_string(cell.dst()) + " cls " +
                std::to_string(cell.cls()) + " flow index " + std::to_string(cell.flow_seq) + ") is " +
                msf::verdict_name(cell.verdict) + " by the model but " + (delivered ? "was" : "was not") +
                " delivered");
    if (round == 1 && !accepted) env.error("second-round cell " + std::to_string(id) + " refused by the model");
  }
  env.note("input %d, stalled round: %lld accepted, %lld threshold drops, %lld buffer-full drops; second round: "
           "%lld accepted", kFill, static_cast<long long>(counts[0][0]), static_cast<long long>(counts[0][1]),
           static_cast<long long>(counts[0][2]), static_cast<long long>(counts[1][0]));
  check_tagged(env, 1, "cells that took the stalled outputs' credits");
  check_tagged(env, 3, "flow through the open output");
  check_tagged(env, 4, "second round");
  return true;
}


// Egress backpressure -------------------------------------------------------

constexpr double kTolerance = 0.01;

bool within(double value, double target) { return target > 0 && value >= target * (1 - kTolerance) && value <= target * (1 + kTolerance); }

double ratio_of(int64_t value, double target) { return target > 0 ? value / target : 0.0; }

// Counts of one output over a measured window
struct OutputFigures {
  int64_t offered = 0;
  int64_t delivered = 0;
  int64_t model_delivered = 0;
  int64_t ready = 0;
  int64_t lost = 0;
  double egress_rate() const { return ready / 2.0; }
};

struct PhaseFigures {
  std::vector<OutputFigures> outputs;
  int64_t slots = 0;
  int64_t drops = 0;
  int64_t model_drops = 0;
};

// Offered cells count by first beat in, delivered ones by first beat out, and
// lost ones over the whole run
PhaseFigures output_figures(const Env& env, Window window, const std::vector<int64_t>& ready_begin,
                            const std::vector<int64_t>& ready_end) {
  PhaseFigures figures;
  figures.outputs.resize(kPorts);
  figures.slots = (window.end_cycle - window.first_cycle) / 2;
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch) continue;
    OutputFigures& out = figures.outputs[cell.dst() % kPorts];
    const bool good = cell.state == State::InFabric || cell.state == State::Delivered;
    if (good && window.holds(cell.in_cycle)) out.offered++;
    if (good && cell.state != State::Delivered) {
      out.lost++;
      figures.drops++;
    }
    if (good && cell.verdict != Verdict::Accepted) figures.model_drops++;
    if (cell.state == State::Delivered && window.holds(cell.out_cycle)) out.delivered++;
    if (cell.model_slot >= 0 && window.holds(2 * cell.model_slot)) out.model_delivered++;
  }
  for (int p = 0; p < kPorts; ++p) figures.outputs[p].ready = ready_end[p] - ready_begin[p];
  return figures;
}

std::vector<int64_t> ready_snapshot(const Env& env) {
  std::vector<int64_t> ready(kPorts);
  for (int p = 0; p < kPorts; ++p) ready[p] = env.ready_cycles(p);
  return ready;
}

// Run uniform traffic against the given egress readiness and return the
// figures of the measured window. Traffic depends on the seed alone, so two
// phases of one test offer the same cells.
PhaseFigures run_egress_phase(Env& env, const Args& args, const std::vector<double>& ready, double load,
                              bool drops_allowed) {
  const int64_t warm = args.num("warm", 2000);
  const int64_t slots = args.num("slots", 20000);
  env.set_ready_fractions(ready, env.options.seed * 977 + 3);
  start(env);
  Rng traffic(env.options.seed * 31 + 7);
  TrafficGen gen(Pattern::Uniform, load, kPorts, kModule, traffic);
  drive_pattern(env, gen, ~0ULL);
  env.note("uniform load %.2f: %lld warm-up slots, %lld measured", load, static_cast<long long>(warm),
           static_cast<long long>(slots));
  env.run_slots(warm);

  const int64_t begin = env.cycle();
  const std::vector<int64_t> ready_begin = ready_snapshot(env);
  for (int64_t done = 0; done < slots;) {
    const int64_t step = std::min<int64_t>(2000, slots - done);
    env.run_slots(step);
    done += step;
    env.note("  %lld slots, %lld delivered", static_cast<long long>(done), static_cast<long long>(env.delivered_total));
  }
  const Window window{begin, env.cycle()};
  const std::vector<int64_t> ready_end = ready_snapshot(env);
  finish(env, drops_allowed, 6000);
  return output_figures(env, window, ready_begin, ready_end);
}

// Check every output that offers no more than its egress takes less 0.02
// against its offered load, and every overloaded one against its egress
// rate. Outputs between the two have no figure and are only listed.
struct RateVerdict {
  int checked_offered = 0;
  int checked_egress = 0;
  double worst_offered = 1.0;
  double worst_egress = 1.0;
  bool met = true;
};

RateVerdict check_rates(Env& env, const PhaseFigures& figures, const std::vector<double>& ready, double load) {
  RateVerdict verdict;
  double worst_offered_gap = -1;
  double worst_egress_gap = -1;
  for (int p = 0; p < kPorts; ++p) {
    const OutputFigures& out = figures.outputs[p];
    const std::string name = "output " + std::to_string(p);
    if (load <= ready[p] - 0.02 + 1e-9) {
      verdict.checked_offered++;
      const double ratio = ratio_of(out.delivered, out.offered);
      if (std::abs(ratio - 1) > worst_offered_gap) {
        worst_offered_gap = std::abs(ratio - 1);
        verdict.worst_offered = ratio;
      }
      if (out.lost) {
        env.error(name + ": " + std::to_string(out.lost) + " of its cells dropped for congestion");
        verdict.met = false;
      }
      if (!within(out.delivered, out.offered)) {
        env.error(name + ": delivered " + std::to_string(out.delivered) + " of " + std::to_string(out.offered) +
                  " offered, outside 1%");
        verdict.met = false;
      }
    } else if (load > ready[p]) {
      verdict.checked_egress++;
      const double ratio = ratio_of(out.delivered, out.egress_rate());
      if (std::abs(ratio - 1) > worst_egress_gap) {
        worst_egress_gap = std::abs(ratio - 1);
        verdict.worst_egress = ratio;
      }
      if (!within(out.delivered, out.egress_rate())) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: delivered %lld against an egress rate of %.1f cells, outside 1%%",
                      name.c_str(), static_cast<long long>(out.delivered), out.egress_rate());
        env.error(text);
        verdict.met = false;
      }
    }
  }
  return verdict;
}

std::string figure_text(double value, bool checked) {
  if (!checked) return "not checked";
  char text[16];
  std::snprintf(text, sizeof text, "%.4f", value);
  return text;
}

void print_outputs(Env& env, const PhaseFigures& figures) {
  env.note("output  offered  delivered  deliv/offered  egress rate  deliv/egress  lost  model deliv");
  for (int p = 0; p < kPorts; ++p) {
    const OutputFigures& out = figures.outputs[p];
    env.note("%6d %8lld %10lld %14.4f %12.1f %13.4f %5lld %12lld", p, static_cast<long long>(out.offered),
             static_cast<long long>(out.delivered), ratio_of(out.delivered, out.offered), out.egress_rate(),
             ratio_of(out.delivered, out.egress_rate()), static_cast<long long>(out.lost),
             static_cast<long long>(out.model_delivered));
  }
}

int64_t total_of(const PhaseFigures& figures, int64_t OutputFigures::*field) {
  int64_t total = 0;
  for (const auto& out : figures.outputs) total += out.*field;
  return total;
}

bool test_egress_rate(Env& env, const Args& args) {
  const double ready = args.real("ready", 0.97);
  const double load = args.real("load", 0.9);
  const bool no_drop = load <= ready - 0.02 + 1e-9;
  const bool overload = load > ready;
  env.note("every egress port ready on %.2f of cycles, uniform load %.2f (%s)", ready, load,
           no_drop ? "no drop allowed" : overload ? "overloaded outputs" : "no figure at this load");
  const std::vector<double> fractions(kPorts, ready);
  const PhaseFigures figures = run_egress_phase(env, args, fractions, load, !no_drop);
  print_outputs(env, figures);
  const RateVerdict verdict = check_rates(env, figures, fractions, load);

  const int64_t offered = total_of(figures, &OutputFigures::offered);
  const int64_t delivered = total_of(figures, &OutputFigures::delivered);
  const int64_t model_delivered = total_of(figures, &OutputFigures::model_delivered);
  const int64_t ready_cycles = total_of(figures, &OutputFigures::ready);
  bool met = verdict.met;
  if (no_drop && !within(delivered, offered)) {
    env.error("all outputs: delivered " + std::to_string(delivered) + " of " + std::to_string(offered) + " offered, outside 1%");
    met = false;
  }
  if ((no_drop && verdict.checked_offered != kPorts) || (overload && verdict.checked_egress != kPorts)) {
    env.error("not every output was checked");
    met = false;
  }
  const char* target = no_drop ? "no drop, delivered within 1% of offered" : overload ? "within 1% of egress rate" : "none";
  std::printf("RESULT egress-rate ready %.2f load %.2f ports %d slots %lld | offered/slot %.4f delivered/offered %.4f worst output %s | "
              "egress rate/slot %.4f delivered/egress %.4f worst output %s | drops %lld | model delivered/offered %.4f drops %lld | target %s: %s\n",
              ready, load, kPorts, static_cast<long long>(figures.slots),
              static_cast<double>(offered) / figures.slots / kPorts, ratio_of(delivered, offered),
              figure_text(verdict.worst_offered, verdict.checked_offered > 0).c_str(), ready_cycles / 2.0 / figures.slots / kPorts,
              ratio_of(delivered, ready_cycles / 2.0), figure_text(verdict.worst_egress, verdict.checked_egress > 0).c_str(),
              static_cast<long long>(figures.drops),
              ratio_of(model_delivered, offered), static_cast<long long>(figures.model_drops), target,
              no_drop || overload ? (met ? "met" : "MISS") : "not judged");
  return true;
}

// Slow every stride-th output and compare the others with a run in which every
// port is always ready
bool test_egress_isolation(Env& env, const Args& args) {
  const double slow_ready = args.real("ready", 0.90);
  const double load = args.real("load", 0.95);
  const int stride = static_cast<int>(args.num("stride", 4));
  std::vector<double> fractions(kPorts, 1.0);
  for (int p = 0; p < kPorts; p += stride) fractions[p] = slow_ready;

  env.note("phase 1: every egress port always ready, uniform load %.2f", load);
  const PhaseFigures base = run_egress_phase(env, args, std::vector<double>(kPorts, 1.0), load, load > 0.98 + 1e-9);
  const RateVerdict base_verdict = check_rates(env, base, std::vector<double>(kPorts, 1.0), load);

  env.note("phase 2: every %d%s egress port ready on %.2f of cycles, the others always ready", stride,
           stride == 2 ? "nd" : stride == 3 ? "rd" : "th", slow_ready);
  const PhaseFigures slowed = run_egress_phase(env, args, fractions, load, true);
  print_outputs(env, slowed);
  const RateVerdict verdict = check_rates(env, slowed, fractions, load);

  // Compare the always-ready outputs with the first phase
  int64_t fast_base = 0;
  int64_t fast_slowed = 0;
  int64_t fast_offered = 0;
  int64_t fast_lost = 0;
  double worst = 1.0;
  bool met = verdict.met && base_verdict.met;
  for (int p = 0; p < kPorts; ++p) {
    if (fractions[p] < 1.0) continue;
    const OutputFigures& out = slowed.outputs[p];
    fast_base += base.outputs[p].delivered;
    fast_slowed += out.delivered;
    fast_offered += out.offered;
    fast_lost += out.lost;
    const double ratio = ratio_of(out.delivered, base.outputs[p].delivered);
    if (std::abs(ratio - 1) > std::abs(worst - 1)) worst = ratio;
    if (!within(out.delivered, base.outputs[p].delivered)) {
      env.error("output " + std::to_string(p) + ": delivered " + std::to_string(out.delivered) +
                " with slow ports against " + std::to_string(base.outputs[p].delivered) + " without, outside 1%");
      met = false;
    }
  }
  if (!within(fast_slowed, fast_base)) {
    env.error("always-ready outputs: delivered " + std::to_string(fast_slowed) + " with slow ports against " +
              std::to_string(fast_base) + " without, outside 1%");
    met = false;
  }
  if (!within(fast_slowed, fast_offered)) {
    env.error("always-ready outputs: delivered " + std::to_string(fast_slowed) + " of " + std::to_string(fast_offered) +
              " offered, outside 1%");
    met = false;
  }
  std::printf("RESULT egress-isolation slow ports every %d at ready %.2f load %.2f ports %d slots %lld | always-ready outputs "
              "delivered/offered %.4f lost %lld, against the all-ready run %.4f worst output %.4f | slow outputs delivered/egress "
              "worst %.4f | all-ready run delivered/offered %.4f drops %lld | target within 1%%, no drop of the always-ready "
              "outputs' cells: %s\n",
              stride, slow_ready, load, kPorts, static_cast<long long>(slowed.slots), ratio_of(fast_slowed, fast_offered),
              static_cast<long long>(fast_lost), ratio_of(fast_slowed, fast_base), worst, verdict.worst_egress,
              ratio_of(total_of(base, &OutputFigures::delivered), total_of(base, &OutputFigures::offered)),
              static_cast<long long>(base.drops), met ? "met" : "MISS");
  return true;
}

// Windows of one output below 99% of the egress rate, in the fabric, in the
// model on the same arrivals, and in the fabric alone
struct WindowProfile {
  int64_t windows = 0;
  int64_t low = 0;
  int64_t model_low = 0;
  int64_t fabric_only_low = 0;
  int64_t fewest = -1;
  int64_t model_fewest = -1;
  void add(int64_t cells, int64_t model_cells, double least) {
    const bool below = cells < least;
    const bool model_below = model_cells < least;
    windows++;
    low += below;
    model_low += model_below;
    fabric_only_low += below && !model_below;
    if (fewest < 0 || cells < fewest) fewest = cells;
    if (model_fewest < 0 || model_cells < model_fewest) model_fewest = model_cells;
  }
  double fraction(int64_t count) const { return windows ? static_cast<double>(count) / windows : 0.0; }
};

// Hold one egress port not ready under full load to its output, then release it
bool test_egress_hold(Env& env, const Args& args) {
  const int port = static_cast<int>(args.num("port", 5) % kPorts);
  const double hot_load = args.real("hot", 1.0);
  const double other_load = args.real("other", 0.9);
  const int64_t warm = args.num("warm", 2000);
  const int64_t hold = args.num("hold", 1000);
  const int64_t after = args.num("after", 3000);
  const int64_t window = args.num("window", 200);
  const int64_t settle = args.num("settle", 400);
  const int64_t other_window = args.num("other_window", 1000);
  const int64_t stalled = std::clamp<int64_t>(args.num("stall", hold), 0, hold);

  // Judge the bound only for an output offered its whole egress rate with a
  // backlog to clear. Otherwise its queue empties now and then even in the
  // model, and the cells on their way through the fabric still count as
  // waiting, so the windows are only reported.
  const bool judged = hot_load >= 1.0 && hold > 0;
  const double surge_load = args.real("surge", hot_load);

  // Spread the held output's load over every input
  const double to_port = hot_load / kPorts;
  const double to_others = other_load * (kPorts - 1) / kPorts;
  start(env);
  Rng traffic(env.options.seed * 31 + 11);
  bool sending = true;
  bool surging = false;
  int64_t base_slot = -1;
  std::vector<int64_t> ready_at;
  std::vector<int64_t> waiting_at;
  env.set_generator([&](int64_t slot) {
    if (base_slot < 0) base_slot = slot;
    if (slot - base_slot != static_cast<int64_t>(ready_at.size())) throw Fatal("hold test missed a slot sample");
    ready_at.push_back(env.ready_cycles(port));
    waiting_at.push_back(env.waiting_for(port));
    if (!sending) return;
    const double to_port_now = surging ? surge_load / kPorts : to_port;
    for (int src = 0; src < kPorts; ++src) {
      const double draw = traffic.uniform();
      const int cls = traffic.below(kClasses);
      if (draw < to_port_now) {
        env.send(src, tuser_of(port, cls), Kind::Good, 1);
      } else if (draw < to_port_now + to_others) {
        int dst = traffic.below(kPorts - 1);
        if (dst >= port) dst++;
        env.send(src, tuser_of(dst, cls), Kind::Good, 2);
      }
    }
  });
  env.note("output %d offered %.2f cells per slot (%.4f from each input), every other output %.2f, input load %.4f", port,
           hot_load, to_port, other_load, to_port + to_others);
  env.run_slots(warm);

  // The port is held for the last +stall slots of the hold (all of it
  // unless set), and +surge sets the load to it over the whole hold. A
  // surge with +stall=0 builds the backlog of a hold without a stall.
  const int64_t hold_slot = env.slot();
  env.note("egress %d: %lld slots at load %.2f, not ready in the last %lld of them", port, static_cast<long long>(hold),
           surge_load, static_cast<long long>(stalled));
  surging = true;
  env.run_slots(hold - stalled);
  env.stall_egress(port, true);
  env.run_slots(stalled);
  surging = false;
  env.stall_egress(port, false);
  const int64_t release = env.slot();
  const int64_t backlog = env.waiting_for(port);
  env.note("released egress %d with %lld of its cells waiting", port, static_cast<long long>(backlog));
  env.run_slots(after);
  const int64_t stop = env.slot();

  // Stop the traffic and sample until the held output has no cell left
  sending = false;
  env.note("traffic stopped, %lld cells for output %d wait", static_cast<long long>(env.waiting_for(port)), port);
  const int64_t limit = env.slot() + 40000;
  while (env.waiting_for(port) > 0 && env.slot() < limit) env.run_slots(1);
  env.run_slots(1);
  const int64_t end = env.slot();
  if (env.waiting_for(port) > 0) env.error("held output still has cells waiting 40,000 slots after the traffic stopped");
  finish(env, false);

  // Deliveries of the held output per slot
  const int64_t length = static_cast<int64_t>(ready_at.size());
  std::vector<int64_t> delivered_at(length + 1, 0);
  std::vector<int64_t> model_at(length + 1, 0);
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || cell.dst() != port) continue;
    const int64_t index = cell.out_cycle / 2 - base_slot;
    if (cell.state == State::Delivered && index >= 0 && index < length) delivered_at[index + 1]++;
    const int64_t model_index = cell.model_slot - base_slot;
    if (cell.model_slot >= 0 && model_index >= 0 && model_index < length) model_at[model_index + 1]++;
  }
  for (int64_t n = 1; n <= length; ++n) {
    delivered_at[n] += delivered_at[n - 1];
    model_at[n] += model_at[n - 1];
  }
  std::vector<int64_t> idle_at(length + 1, 0);
  for (int64_t n = 0; n < length; ++n) idle_at[n + 1] = idle_at[n] + (waiting_at[n] == 0);

  // Profile the windows that lie wholly between the settle slot and the end
  // of the traffic, those with cells waiting and all of them, so that a run
  // without the hold gives the same figures for the same span
  const int64_t span_first = release + settle - base_slot;
  const int64_t span_last = stop - base_slot;
  WindowProfile busy_windows;
  WindowProfile all_windows;
  for (int64_t first = span_first; first + window <= span_last; ++first) {
    const int64_t last = first + window;
    const int64_t cells = delivered_at[last] - delivered_at[first];
    const int64_t model_cells = model_at[last] - model_at[first];
    const double least = (ready_at[last] - ready_at[first]) / 2.0 * (1 - kTolerance);
    all_windows.add(cells, model_cells, least);
    if (idle_at[last] == idle_at[first]) busy_windows.add(cells, model_cells, least);
  }
  int64_t span_offered = 0;
  for (const auto& cell : env.cells) {
    if (cell.epoch != env.epoch || cell.dst() != port || cell.in_cycle < 0) continue;
    const bool good = cell.state == State::InFabric || cell.state == State::Delivered;
    const int64_t index = cell.in_cycle / 2 - base_slot;
    if (good && index >= span_first && index < span_last) span_offered++;
  }
  const double span_slots = static_cast<double>(std::max<int64_t>(span_last - span_first, 1));
  const double span_delivered = (delivered_at[span_last] - delivered_at[span_first]) / span_slots;

  // Count the slots without a delivery while cells wait, per block after the release
  std::string missed_text;
  int64_t missed_total = 0;
  for (int64_t block = release - base_slot; block < length; block += window) {
    int64_t missed = 0;
    for (int64_t n = block; n < std::min(block + window, length); ++n)
      missed += waiting_at[n] > 0 && delivered_at[n + 1] == delivered_at[n];
    missed_total += missed;
    missed_text += " " + std::to_string(missed);
  }
  env.note("held output, slots without a delivery while cells wait, per %lld slots from the release (%lld in all):%s",
           static_cast<long long>(window), static_cast<long long>(missed_total), missed_text.c_str());
  if (args.num("gaps", 0)) {
    for (int64_t n = release - base_slot; n < length; ++n)
      if (waiting_at[n] > 0 && delivered_at[n + 1] == delivered_at[n])
        env.note("  no delivery in slot %lld after the release, %lld cells waiting", static_cast<long long>(n + base_slot - release),
                 static_cast<long long>(waiting_at[n]));
  }

  const double span_model = (model_at[span_last] - model_at[span_first]) / span_slots;
  env.note("held output, slots %lld to %lld after the release: %.4f cells per slot delivered, %.4f offered, model %.4f",
           static_cast<long long>(settle), static_cast<long long>(stop - release), span_delivered,
           span_offered / span_slots, span_model);
  for (const auto& [name, profile] : {std::pair<const char*, const WindowProfile&>{"with cells waiting", busy_windows},
                                      std::pair<const char*, const WindowProfile&>{"in all", all_windows}}) {
    env.note("  windows %s: %lld, below 99%% %lld (model %lld, fabric alone %lld), fewest cells %lld (model %lld)", name,
             static_cast<long long>(profile.windows), static_cast<long long>(profile.low),
             static_cast<long long>(profile.model_low), static_cast<long long>(profile.fabric_only_low),
             static_cast<long long>(profile.fewest), static_cast<long long>(profile.model_fewest));
  }

  // Check every window of the held output from the release on while its cells wait
  int64_t checked = 0;
  int64_t failed = 0;
  int64_t last_failed = -1;
  double worst = 2.0;
  int64_t worst_start = -1;
  for (int64_t first = release - base_slot; first + window < length; ++first) {
    const int64_t last = first + window;
    if (idle_at[last] != idle_at[first]) continue;
    const int64_t cells = delivered_at[last] - delivered_at[first];
    const double rate = (ready_at[last] - ready_at[first]) / 2.0;
    const bool low = cells < rate * (1 - kTolerance);
    if (low) last_failed = first + base_slot;
    if (first + base_slot < release + settle) continue;
    checked++;
    const double ratio = ratio_of(cells, rate);
    if (ratio < worst) {
      worst = ratio;
      worst_start = first + base_slot;
    }
    if (low) {
      if (failed < 5 && judged)
        env.error("held output: " + std::to_string(cells) + " cells in the window of " + std::to_string(window) +
                  " slots from slot " + std::to_string(first + base_slot - release) + " after the release, egress rate " +
                  std::to_string(static_cast<int64_t>(rate)) + ", model " + std::to_string(model_at[last] - model_at[first]));
      failed++;
    }
  }
  const int64_t back = last_failed < 0 ? 0 : last_failed + 1 - release;
  if (checked == 0 && judged) env.error("held output: no window of " + std::to_string(window) + " slots with cells waiting to check");
  env.note("held output: %lld windows of %lld slots checked from slot %lld after the release, %lld below 99%%, worst %.4f "
           "at slot %lld after the release, back at its rate from slot %lld after the release",
           static_cast<long long>(checked), static_cast<long long>(window), static_cast<long long>(settle),
           static_cast<long long>(failed), worst, static_cast<long long>(worst_start - release), static_cast<long long>(back));

  // Check the other outputs together in every window and each over the whole span
  auto other = [port](const CellRec& cell) { return cell.dst() != port; };
  double other_worst = 1.0;
  int other_windows = 0;
  bool others_met = true;
  for (int64_t first = hold_slot - other_window; first + other_window <= stop; first += other_window) {
    const Rate rate = measure(env, Window{2 * first, 2 * (first + other_window)}, other);
    other_windows++;
    if (std::abs(rate.ratio() - 1) > std::abs(other_worst - 1)) other_worst = rate.ratio();
    env.note("other outputs, slots %lld to %lld after the hold began: %lld offered, %lld delivered, %.4f",
             static_cast<long long>(first - hold_slot), static_cast<long long>(first + other_window - hold_slot),
             static_cast<long long>(rate.offered), static_cast<long long>(rate.delivered), rate.ratio());
    if (!within(rate.delivered, rate.offered)) {
      env.error("other outputs delivered " + std::to_string(rate.delivered) + " of " + std::to_string(rate.offered) +
                " offered in the window from slot " + std::to_string(first - hold_slot) + " after the hold began");
      others_met = false;
    }
  }
  // Compare each other output with the model on the same arrivals, because
  // the queue of one output at load 0.9 moves by more than 1% of its cells
  // over a few thousand slots
  double each_worst = 1.0;
  for (int p = 0; p < kPorts; ++p) {
    if (p == port) continue;
    const Rate rate = measure(env, Window{2 * hold_slot, 2 * stop}, [p](const CellRec& cell) { return cell.dst() == p; });
    const double ratio = ratio_of(rate.delivered, rate.model_delivered);
    if (std::abs(ratio - 1) > std::abs(each_worst - 1)) each_worst = ratio;
    if (!within(rate.delivered, rate.model_delivered)) {
      env.error("output " + std::to_string(p) + " delivered " + std::to_string(rate.delivered) + " from the hold to the end of the traffic, the model " +
                std::to_string(rate.model_delivered) + " (" + std::to_string(rate.offered) + " offered)");
      others_met = false;
    }
  }

  const bool met = failed == 0 && checked > 0 && others_met && env.errors() == 0;
  const char* verdict = !judged ? "not judged" : met ? "met" : "MISS";
  std::printf("RESULT egress-hold port %d load %.2f, held %lld of %lld slots at load %.2f, ports %d | backlog at release %lld | back at rate from slot %lld after "
              "release, %lld windows of %lld slots checked from slot %lld, worst %.4f | slots %lld to %lld after release: "
              "delivered/slot %.4f offered/slot %.4f model/slot %.4f, windows with cells waiting %lld, below 99%% %.4f "
              "(model %.4f, fabric alone %.4f), fewest cells %lld (model %lld) | other outputs at %.2f: worst of %d "
              "windows of %lld slots %.4f, worst output against the model over %lld slots %.4f | drain ended %lld slots after the traffic "
              "stopped | target >= 0.99 from slot %lld, others within 1%%, no loss: %s\n",
              port, hot_load, static_cast<long long>(stalled), static_cast<long long>(hold), surge_load, kPorts, static_cast<long long>(backlog), static_cast<long long>(back),
              static_cast<long long>(checked), static_cast<long long>(window), static_cast<long long>(settle), worst,
              static_cast<long long>(settle), static_cast<long long>(stop - release), span_delivered, span_offered / span_slots,
              span_model, static_cast<long long>(busy_windows.windows), busy_windows.fraction(busy_windows.low),
              busy_windows.fraction(busy_windows.model_low), busy_windows.fraction(busy_windows.fabric_only_low),
              static_cast<long long>(busy_windows.fewest), static_cast<long long>(busy_windows.model_fewest),
              other_load, other_windows, static_cast<long long>(other_window), other_worst,
              static_cast<long long>(stop - hold_slot), each_worst, static_cast<long long>(end - stop),
              static_cast<long long>(settle), verdict);
  return true;
}

}  // namespace

const std::vector<TestEntry>& test_list() {
  static const std::vector<TestEntry> tests = {
      {"all_pairs", test_all_pairs},       {"enable_after_reset", test_enable_after_reset},       {"rx_errors", test_rx_errors},     {"backpressure", test_backpressure},
      {"random", test_random},             {"reset", test_reset},             {"credit_cap32", test_credit_cap32},
      {"cap_change", test_cap_change},     {"idle_class", test_idle_class},   {"egress_stall", test_egress_stall},
      {"starvation", test_starvation},     {"regs", test_regs},               {"throughput", test_throughput},
      {"latency", test_latency},           {"isolation", test_isolation},
      {"vomq_race", test_vomq_race},       {"slot_wrap", test_slot_wrap},     {"resync_race", test_resync_race},
      {"return_wrap", test_return_wrap},   {"output_disable", test_output_disable},
      {"lone_flow", test_lone_flow},       {"hold_return", test_hold_return}, {"hold_return_wrap", test_hold_return_wrap},
      {"hold_return_held", test_hold_return_held},
      {"quiet_resume", test_quiet_resume},     {"vomq_full", test_vomq_full},
      {"full_drop", test_full_drop},
      {"egress_rate", test_egress_rate},   {"egress_isolation", test_egress_isolation},
      {"egress_hold", test_egress_hold},
      {"hotspot_1class", test_hotspot_1class}, {"starved_port", test_starved_port},
      {"starved_port_share0", test_starved_port_share0},
      {"starved_ports4", test_starved_ports4}, {"starved_ports4_share0", test_starved_ports4_share0},
      {"starved_ports3", test_starved_ports3}, {"starved_ports3_share0", test_starved_ports3_share0},
      {"starved_ports8", test_starved_ports8}, {"starved_ports8_share0", test_starved_ports8_share0},
      {"starved_ports14", test_starved_ports14}, {"starved_ports14_share0", test_starved_ports14_share0},
      {"starved_overload2", test_starved_overload2}, {"starved_overload2_share0", test_starved_overload2_share0},
      {"starved_overload4", test_starved_overload4}, {"starved_overload4_share0", test_starved_overload4_share0},
  };
  return tests;
}

}  // namespace tb
