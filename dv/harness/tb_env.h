// Fabric testbench environment

#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "msf_ref_model.h"
#include "tb_regs.h"
#include "tb_rng.h"

#ifndef TB_PORTS
#define TB_PORTS 64
#endif

class Vfabric;
class VerilatedContext;

namespace tb {

// Ports and module size of the build under test (n = k = m)
constexpr int kPorts = TB_PORTS;
constexpr int kModule = kPorts == 64 ? 8 : kPorts == 16 ? 4 : 2;
constexpr int kClasses = 4;
static_assert(kModule * kModule == kPorts, "the harness supports n = k = m builds of 4, 16 or 64 ports");

enum class Kind : uint8_t { Good, MalShort, MalLong };
enum class State : uint8_t { Queued, InFabric, Delivered, RxDropped, Lost };

// Stops the test at once
struct Fatal : std::runtime_error {
  explicit Fatal(const std::string& what) : std::runtime_error(what) {}
};

struct CellRec {
  int64_t in_cycle = -1;
  int64_t out_cycle = -1;
  int64_t arrive_slot = -1;
  int64_t model_slot = -1;
  uint32_t flow_seq = 0;
  uint16_t tuser = 0;
  uint8_t src = 0;
  Kind kind = Kind::Good;
  State state = State::Queued;
  msf::Verdict verdict = msf::Verdict::Accepted;
  uint8_t tag = 0;
  uint8_t epoch = 0;

  int dst() const { return tuser & 0xFF; }
  int cls() const { return (tuser >> 8) & 0x7; }
};

struct Options {
  uint64_t seed = 1;
  double ingress_gap = 0.0;    // chance of an idle cycle before a beat
  double egress_ready = 1.0;   // chance of tready per cycle
  int64_t watchdog = 20000;    // cycles without a delivery while cells wait
  int64_t enable_delay = 0;    // cycles from reset to CTRL.ENABLE
  std::string dump;            // file that lists every egress cell with its cycle
  int verbose = 0;
};

class Env {
 public:
  Env(VerilatedContext* context, const Options& options);
  ~Env();

  // Clock and reset
  void tick();
  void run_cycles(int64_t cycles);
  void run_slots(int64_t slots) { run_cycles(2 * slots); }
  void assert_reset();
  void release_reset();
  void power_on(int low_cycles = 8);
  int64_t cycle() const { return cycle_; }
  int64_t slot() const { return cycle_ / 2; }
  bool in_reset() const { return reset_left_ > 0; }

  // Stimulus
  uint32_t send(int src, unsigned tuser, Kind kind = Kind::Good, uint8_t tag = 0);
  void set_generator(std::function<void(int64_t slot)> generator) { generator_ = std::move(generator); }
  size_t queued(int src) const { return ingress_[src].queue.size() + (ingress_[src].beat > 0); }
  size_t queued_total() const;
  void stall_egress(int port, bool stalled);

  // Cells accepted by the fabric and not yet delivered, in all and per source
  int64_t in_fabric() const { return in_fabric_; }
  int64_t in_fabric_from(int src) const { return in_fabric_from_[src]; }

  // Egress readiness per port, drawn from a generator of its own
  void set_ready_fractions(const std::vector<double>& fractions, uint64_t seed);
  int64_t ready_cycles(int port) const { return ready_cycles_[port]; }
  int64_t waiting_for(int port) const { return waiting_for_[port]; }

  // Registers
  uint32_t apb_read(uint16_t addr, bool* slverr = nullptr, int* waits = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF, int* waits = nullptr);
  void write_reg(uint16_t addr, uint32_t data);
  uint32_t read_stat(int index, int event) { return apb_read(reg::stat(index, event)); }
  void enable();
  bool irq() const;

  // Completion and checks
  void drain(int64_t quiet_cycles = 4000, int64_t limit_cycles = 400000);
  bool reconcile(bool drops_allowed);
  void error(const std::string& message);
  int errors() const { return errors_; }
  const std::vector<std::string>& error_log() const { return error_log_; }
  void note(const char* format, ...) const;

  std::vector<CellRec> cells;
  msf::RefModel model;
  Rng rng;
  Options options;
  int64_t delivered_total = 0;
  std::vector<int64_t> delivered_to;
  std::vector<int64_t> delivered_from;
  uint8_t epoch = 0;
  int64_t last_voids = 0;
  int64_t last_drops = 0;

 private:
  struct IngressPort {
    std::deque<uint32_t> queue;
    int beat = 0;
    bool valid = false;
  };
  struct EgressPort {
    int beat = 0;
    uint64_t words[8] = {};
    uint16_t tuser = 0;
    int64_t first_cycle = 0;
    bool stalled = false;
  };

  void drive();
  void sample();
  void check_reset_outputs();
  void egress_cell(int port, const EgressPort& egress);
  void end_slot();
  void lose_all();
  void list_undelivered(int src) const;

  std::unique_ptr<Vfabric> top_;
  VerilatedContext* context_;
  std::FILE* dump_ = nullptr;
  int64_t cycle_ = 0;
  int reset_left_ = 0;
  int reset_cycles_ = 0;
  bool reset_low_ = false;
  int64_t last_delivery_ = 0;
  int64_t in_fabric_ = 0;
  std::vector<int64_t> in_fabric_from_;
  std::function<void(int64_t)> generator_;
  std::vector<IngressPort> ingress_;
  std::vector<EgressPort> egress_;
  std::vector<int64_t> flow_last_;
  std::vector<uint32_t> flow_next_;
  uint64_t ready_mask_ = 0;
  std::vector<double> ready_fraction_;
  Rng ready_rng_;
  std::vector<int64_t> ready_cycles_;
  std::vector<int> slot_ready_;
  std::vector<int> model_tokens_;
  std::vector<int64_t> waiting_for_;
  uint64_t valid_mask_ = 0;
  int errors_ = 0;
  std::vector<std::string> error_log_;
  std::vector<msf::Delivery> model_out_;

  // APB sample of the current cycle
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_err_ = false;
};

// Cell payload derived from its id and record
void make_payload(uint32_t id, const CellRec& cell, uint64_t words[8]);

}  // namespace tb
