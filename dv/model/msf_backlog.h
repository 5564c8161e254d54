// Backlog trend over a measured window

#pragma once

#include <cstdint>
#include <cmath>

namespace msf {

// The warm-up of a throughput run has ended when the reference model's
// total backlog is stationary over the measured window. The window is split
// into two halves, and the mean backlog of the second half may differ from
// that of the first by at most kBacklogTolerance of the cells offered in the
// whole window. A backlog that grows linearly by d cells over the window
// moves the half means d / 2 apart and lowers delivered / offered by
// d / offered, so the rule bounds that bias at twice the tolerance.
constexpr double kBacklogTolerance = 0.001;

class BacklogTrend {
 public:
  explicit BacklogTrend(int64_t window_slots) : half_(window_slots / 2) {}

  // Add the backlog at the end of one slot of the window
  void add(uint64_t backlog) {
    if (slots_ < half_) sum_[0] += backlog;
    else if (slots_ < 2 * half_) sum_[1] += backlog;
    slots_++;
  }

  int64_t slots() const { return slots_; }
  bool complete() const { return half_ > 0 && slots_ >= 2 * half_; }
  double mean(int half) const { return half_ ? static_cast<double>(sum_[half]) / half_ : 0.0; }
  double change() const { return mean(1) - mean(0); }

  // Change between the half means as a fraction of the offered cells
  double relative_change(int64_t offered) const { return offered > 0 ? change() / offered : 0.0; }
  bool stationary(int64_t offered) const {
    return complete() && offered > 0 && std::abs(change()) <= kBacklogTolerance * offered;
  }

 private:
  int64_t half_;
  int64_t slots_ = 0;
  uint64_t sum_[2] = {0, 0};
};

}  // namespace msf
