// Reference model backlog on the harness traffic

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <sstream>
#include <string>
#include <vector>

#include "msf_backlog.h"
#include "msf_ref_model.h"
#include "tb_traffic.h"

namespace {

struct Options {
  int ports = 16;
  uint64_t seed = 1;
  double load = 0.98;
  int64_t window = 20000;
  int64_t length = 0;
  int64_t trace = 0;
  std::vector<int64_t> warms = {2000, 5000, 10000, 20000, 40000, 60000, 80000};
  std::vector<std::string> patterns;
};

struct Series {
  std::vector<int64_t> offered;
  std::vector<int64_t> lost;
  std::vector<int64_t> delivered;
  std::vector<uint64_t> backlog;
};

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> items;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) items.push_back(item);
  return items;
}

// Run the harness traffic through the reference model slot by slot. Arrivals
// of a slot are offered before the slot's step, as in the harness.
Series run(const Options& options, tb::Pattern pattern, int64_t slots) {
  const int module = options.ports == 64 ? 8 : options.ports == 16 ? 4 : 2;
  tb::Rng rng(options.seed);
  tb::TrafficGen gen(pattern, options.load, options.ports, module, rng);
  msf::RefModel model(options.ports);
  Series series;
  series.offered.assign(slots, 0);
  series.lost.assign(slots, 0);
  series.delivered.assign(slots, 0);
  series.backlog.assign(slots, 0);
  std::vector<msf::Delivery> out;
  uint64_t id = 0;

  for (int64_t slot = 0; slot < slots; ++slot) {
    for (int src = 0; src < options.ports; ++src) {
      tb::Arrival arrival;
      if (!gen.next(src, arrival)) continue;
      const unsigned tuser = (arrival.dst & 0xFF) | ((arrival.cls & 0x7) << 8);
      series.offered[slot]++;
      if (model.offer(id++, src, tuser, slot) != msf::Verdict::Accepted) series.lost[slot]++;
    }
    out.clear();
    model.step(slot, ~0ULL, out);
    series.delivered[slot] = static_cast<int64_t>(out.size());
    series.backlog[slot] = model.cells_in_model();
  }
  return series;
}

int64_t sum(const std::vector<int64_t>& values, int64_t first, int64_t end) {
  int64_t total = 0;
  for (int64_t slot = first; slot < end; ++slot) total += values[slot];
  return total;
}

// Print the window figures and the criterion for every warm-up
void report_warmups(const Options& options, const std::string& name, const Series& series) {
  for (int64_t warm : options.warms) {
    const int64_t end = warm + options.window;
    if (end > static_cast<int64_t>(series.offered.size())) continue;
    msf::BacklogTrend trend(options.window);
    for (int64_t slot = warm; slot < end; ++slot) trend.add(series.backlog[slot]);
    const int64_t offered = sum(series.offered, warm, end);
    const int64_t delivered = sum(series.delivered, warm, end);
    const int64_t lost = sum(series.lost, warm, end);
    std::printf("WARMUP %-12s ports %2d seed %llu warm %6lld | model %.4f drops %6lld | backlog %9.1f %9.1f change %+.5f of offered | %s\n",
                name.c_str(), options.ports, static_cast<unsigned long long>(options.seed), static_cast<long long>(warm),
                offered ? static_cast<double>(delivered) / offered : 0.0, static_cast<long long>(lost), trend.mean(0),
                trend.mean(1), trend.relative_change(offered), trend.stationary(offered) ? "stationary" : "NOT STATIONARY");
  }
}

// Print the backlog and delivered / offered of every trace interval
void report_trace(const Options& options, const std::string& name, const Series& series) {
  const int64_t slots = static_cast<int64_t>(series.offered.size());
  for (int64_t first = 0; first + options.trace <= slots; first += options.trace) {
    const int64_t end = first + options.trace;
    uint64_t peak = 0;
    double mean = 0.0;
    for (int64_t slot = first; slot < end; ++slot) {
      peak = std::max(peak, series.backlog[slot]);
      mean += series.backlog[slot];
    }
    const int64_t offered = sum(series.offered, first, end);
    std::printf("TRACE %-12s ports %2d slots %7lld to %7lld | model backlog mean %8.1f peak %6llu end %6llu | model %.4f drops %lld\n",
                name.c_str(), options.ports, static_cast<long long>(first), static_cast<long long>(end),
                mean / options.trace, static_cast<unsigned long long>(peak),
                static_cast<unsigned long long>(series.backlog[end - 1]),
                offered ? static_cast<double>(sum(series.delivered, first, end)) / offered : 0.0,
                static_cast<long long>(sum(series.lost, first, end)));
  }
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    const auto value = [&](const char* key) { return arg.substr(std::strlen(key)); };
    if (arg.rfind("--ports=", 0) == 0) options.ports = std::atoi(value("--ports=").c_str());
    else if (arg.rfind("--seed=", 0) == 0) options.seed = std::strtoull(value("--seed=").c_str(), nullptr, 10);
    else if (arg.rfind("--load=", 0) == 0) options.load = std::atof(value("--load=").c_str());
    else if (arg.rfind("--window=", 0) == 0) options.window = std::atoll(value("--window=").c_str());
    else if (arg.rfind("--length=", 0) == 0) options.length = std::atoll(value("--length=").c_str());
    else if (arg.rfind("--trace=", 0) == 0) options.trace = std::atoll(value("--trace=").c_str());
    else if (arg.rfind("--pattern=", 0) == 0) options.patterns = split(value("--pattern="));
    else if (arg.rfind("--warm=", 0) == 0) {
      options.warms.clear();
      for (const auto& item : split(value("--warm="))) options.warms.push_back(std::atoll(item.c_str()));
    } else {
      std::fprintf(stderr, "usage: ref_backlog [--ports=16|64] [--seed=N] [--load=X] [--pattern=A,B] [--warm=N,...] "
                           "[--window=N] [--length=N] [--trace=N]\n");
      return 2;
    }
  }
  if (options.ports != 4 && options.ports != 16 && options.ports != 64) {
    std::fprintf(stderr, "ref_backlog: ports must be 4, 16 or 64\n");
    return 2;
  }
  if (options.patterns.empty())
    for (auto pattern : tb::all_patterns()) options.patterns.push_back(tb::pattern_name(pattern));

  // Run every pattern as long as its longest window or trace needs
  int64_t slots = options.length;
  for (int64_t warm : options.warms) slots = std::max(slots, warm + options.window);
  for (const auto& name : options.patterns) {
    tb::Pattern pattern;
    if (!tb::parse_pattern(name, pattern)) {
      std::fprintf(stderr, "ref_backlog: unknown pattern %s\n", name.c_str());
      return 2;
    }
    std::printf("ref_backlog: %s at %d ports, load %.2f, seed %llu, %lld slots\n", name.c_str(), options.ports,
                options.load, static_cast<unsigned long long>(options.seed), static_cast<long long>(slots));
    std::fflush(stdout);
    const Series series = run(options, pattern, slots);
    report_warmups(options, name, series);
    if (options.trace > 0) report_trace(options, name, series);
    std::fflush(stdout);
  }
  return 0;
}
