// Reference model self-test

#include <cstdio>
#include <string>
#include <vector>

#include "msf_backlog.h"
#include "msf_ref_model.h"

using msf::RefModel;
using msf::Verdict;

static int failures = 0;

static void expect(bool ok, const std::string& what) {
  std::printf("%s  %s\n", ok ? "ok  " : "FAIL", what.c_str());
  if (!ok) failures++;
}

static unsigned tuser(int dst, int cls) { return (dst & 0xFF) | ((cls & 7) << 8); }

static void check_receiver() {
  RefModel model(64);
  expect(model.offer(1, 0, tuser(64, 0), 0) == Verdict::BadDst, "destination 64 is bad");
  expect(model.offer(2, 0, tuser(200, 1), 0) == Verdict::BadDst, "destination 200 is bad");
  expect(model.offer(3, 0, tuser(5, 4), 0) == Verdict::BadCls, "class 4 is bad");
  expect(model.offer(4, 0, tuser(5, 7) | 0xF800, 0) == Verdict::BadCls, "class 7 is bad, reserved bits ignored");
  model.set_port_en_out(~(1ULL << 9));
  expect(model.offer(5, 0, tuser(9, 0), 0) == Verdict::BadDst, "disabled destination is bad");
  expect(model.offer(6, 0, tuser(10, 3), 0) == Verdict::Accepted, "good cell accepted");
  model.offer_malformed(0);
  expect(model.count(0, msf::EV_BAD_DST) == 3, "three bad destinations counted");
  expect(model.count(0, msf::EV_BAD_CLS) == 2, "two bad classes counted");
  expect(model.count(0, msf::EV_MALFORMED) == 1, "one malformed counted");
  expect(model.count(0, msf::EV_RX_CELL) == 1, "one cell received");
}

static void check_threshold() {
  // Fill one VOQ with no grants taken out
  RefModel model(64);
  int admitted = 0;
  for (int n = 0; n < 1000; ++n) admitted += model.offer(n, 3, tuser(7, 1), 0) == Verdict::Accepted;
  expect(admitted == 512, "one VOQ takes half the buffer at shift 0 (" + std::to_string(admitted) + ")");
  expect(model.count(3, msf::EV_THR_DROP) == 488, "488 threshold drops");

  RefModel shifted(64);
  shifted.set_thresh_shift(2);
  admitted = 0;
  for (int n = 0; n < 400; ++n) admitted += shifted.offer(n, 3, tuser(7, 1), 0) == Verdict::Accepted;
  expect(admitted == 205, "one VOQ takes 205 cells at shift 2 (" + std::to_string(admitted) + ")");

  // Fill VOQs one after another until the buffer is full
  RefModel full(64);
  std::vector<int> per_voq;
  uint64_t id = 0;
  for (int dst = 0; dst < 12; ++dst) {
    int count = 0;
    while (full.offer(id++, 0, tuser(dst, 0), 0) == Verdict::Accepted) count++;
    per_voq.push_back(count);
  }
  bool halves = true;
  for (int n = 0; n < 10; ++n) halves &= per_voq[n] == (512 >> n);
  expect(halves, "successive VOQs take 512, 256, ... 1 cells");
  expect(per_voq[10] == 1 && per_voq[11] == 0, "the last free cell goes to an empty VOQ");
  expect(full.count(0, msf::EV_FULL_DROP) == 2, "buffer-full drops once no cell is free");
  expect(full.buffered(0) == 1024, "buffer holds 1,024 cells");
}

static void check_credit_cap() {
  RefModel model(64);
  expect(model.set_credit_cap(4), "cap 4 accepted");
  expect(!model.set_credit_cap(0) && !model.set_credit_cap(129), "caps 0 and 129 refused");
  for (int n = 0; n < 10; ++n) model.offer(n, 0, tuser(2, 1), 0);
  std::vector<msf::Delivery> out;
  for (uint64_t slot = 0; slot < 10; ++slot) model.step(slot, 0, out);
  expect(out.empty() && model.outstanding(2) == 4 && model.buffered(0) == 6,
         "a stalled output holds exactly the cap");
  for (uint64_t slot = 10; slot < 30; ++slot) model.step(slot, ~0ULL, out);
  bool in_order = out.size() == 10;
  for (size_t n = 0; in_order && n < out.size(); ++n) in_order = out[n].id == n && out[n].depart_slot == 10 + n;
  expect(in_order, "the output then sends one cell per slot in order");
}

static void check_classes() {
  RefModel model(64);
  model.set_credit_cap(1);
  for (int n = 0; n < 5; ++n) model.offer(100 + n, 1, tuser(0, 1), 0);
  for (int n = 0; n < 5; ++n) model.offer(200 + n, 2, tuser(0, 0), 0);
  std::vector<msf::Delivery> out;
  for (uint64_t slot = 0; slot < 12; ++slot) model.step(slot, ~0ULL, out);
  bool strict = out.size() == 10;
  for (size_t n = 0; strict && n < out.size(); ++n) strict = out[n].cls == (n < 5 ? 0 : 1);
  expect(strict, "class 0 goes first");

  RefModel weighted(64);
  weighted.set_credit_cap(1);
  weighted.set_credit_weights(2, 1, 1);
  for (int cls = 1; cls <= 3; ++cls)
    for (int n = 0; n < 8; ++n) weighted.offer(cls * 100 + n, cls, tuser(4, cls), 0);
  out.clear();
  for (uint64_t slot = 0; slot < 8; ++slot) weighted.step(slot, ~0ULL, out);
  const int pattern[8] = {1, 1, 2, 3, 1, 1, 2, 3};
  bool wrr = out.size() == 8;
  for (size_t n = 0; wrr && n < out.size(); ++n) wrr = out[n].cls == pattern[n];
  expect(wrr, "weights 2, 1, 1 give classes 1, 1, 2, 3");

  RefModel sources(64);
  for (int src = 5; src < 8; ++src)
    for (int n = 0; n < 3; ++n) sources.offer(src * 10 + n, src, tuser(9, 2), 0);
  out.clear();
  for (uint64_t slot = 0; slot < 9; ++slot) sources.step(slot, ~0ULL, out);
  bool rr = out.size() == 9;
  for (size_t n = 0; rr && n < out.size(); ++n) rr = out[n].src == 5 + static_cast<int>(n % 3);
  expect(rr, "sources of one class take turns");
}

static void check_zero_load() {
  RefModel model(64);
  std::vector<msf::Delivery> out;
  for (uint64_t slot = 0; slot < 10; ++slot) model.step(slot, ~0ULL, out);
  model.offer(7, 12, tuser(40, 2), 10);
  model.step(10, ~0ULL, out);
  expect(out.size() == 1 && out[0].depart_slot == 10 && out[0].dst == 40, "an idle output sends a new cell in its arrival slot");
  expect(model.cells_in_model() == 0, "nothing left in the model");
}

static void check_backlog_trend() {
  // Hold one backlog flat and let another rise by 10 cells a slot
  msf::BacklogTrend flat(100);
  msf::BacklogTrend rising(100);
  msf::BacklogTrend short_window(100);
  for (int slot = 0; slot < 100; ++slot) {
    flat.add(500);
    rising.add(500 + 10 * slot);
    if (slot < 60) short_window.add(500);
  }
  expect(flat.stationary(20000), "a flat backlog meets the warm-up criterion");
  expect(rising.change() == 500.0, "half means of a linear rise differ by half the rise");
  expect(!rising.stationary(20000), "a backlog rising by 5% of offered fails the criterion");
  expect(rising.stationary(600000), "the same rise meets the criterion against 600,000 cells offered");
  expect(!short_window.stationary(20000), "a window not yet complete fails the criterion");
  expect(!flat.stationary(0), "a window with nothing offered fails the criterion");
}

int main() {
  std::printf("model_test: running\n");
  check_receiver();
  check_threshold();
  check_credit_cap();
  check_classes();
  check_zero_load();
  check_backlog_trend();
  if (failures) {
    std::printf("FAIL model_test: %d checks failed\n", failures);
    return 1;
  }
  std::printf("PASS model_test\n");
  return 0;
}
