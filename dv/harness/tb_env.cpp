// Fabric testbench environment

#include "tb_env.h"

#include <algorithm>
#include <climits>
#include <cstdarg>
#include <cstdio>

#include "Vfabric.h"
#include "verilated.h"

namespace tb {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%04x", value);
  return text;
}

constexpr uint64_t kMagic = 0x4D53;
constexpr int kMaxLogged = 40;

int beats_of(Kind kind) {
  switch (kind) {
    case Kind::MalShort: return 1;
    case Kind::MalLong: return 3;
    default: return 2;
  }
}

}  // namespace

void make_payload(uint32_t id, const CellRec& cell, uint64_t words[8]) {
  words[0] = (kMagic << 48) | (uint64_t{cell.src} << 40) | (uint64_t(cell.tuser & 0xFF) << 32) | id;
  words[1] = (uint64_t{cell.flow_seq} << 32) | cell.tuser;
  words[2] = mix64(id ^ 0x5A5A5A5A5A5A5A5AULL);
  for (int n = 4; n < 8; ++n) words[n] = mix64((uint64_t{id} << 3) + n);
  words[3] = mix64(words[0] ^ words[1] ^ words[2] ^ words[4] ^ words[7]);
}

Env::Env(VerilatedContext* context, const Options& opts)
    : model(kPorts), rng(opts.seed), options(opts), top_(new Vfabric(context, "top")),
      context_(context) {
  delivered_to.assign(kPorts, 0);
  delivered_from.assign(kPorts, 0);
  ingress_.resize(kPorts);
  egress_.resize(kPorts);
  flow_last_.assign(kPorts * kPorts * kClasses, -1);
  flow_next_.assign(kPorts * kPorts * kClasses, 0);
  ready_cycles_.assign(kPorts, 0);
  slot_ready_.assign(kPorts, 0);
  model_tokens_.assign(kPorts, 0);
  waiting_for_.assign(kPorts, 0);
  in_fabric_from_.assign(kPorts, 0);

  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->s_axis_tvalid_i = 0;
  top_->m_axis_tready_i = 0;
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->pwrite_i = 0;
  top_->paddr_i = 0;
  top_->pwdata_i = 0;
  top_->pstrb_i = 0;
  top_->pprot_i = 0;
  top_->eval();

  // Open the cell dump
  if (!options.dump.empty()) {
    dump_ = std::fopen(options.dump.c_str(), "w");
    if (!dump_) throw Fatal("cannot write the cell dump " + options.dump);
    std::printf("dumping egress cells to %s\n", options.dump.c_str());
  }
}

Env::~Env() {
  top_->final();
  if (dump_) std::fclose(dump_);
}

void Env::note(const char* format, ...) const {
  std::printf("[%8lld] ", static_cast<long long>(cycle_));
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
  std::fflush(stdout);
}

void Env::error(const std::string& message) {
  errors_++;
  if (errors_ <= kMaxLogged) {
    error_log_.push_back(message);
    std::printf("[%8lld] ERROR %s\n", static_cast<long long>(cycle_), message.c_str());
    std::fflush(stdout);
  }
}

uint32_t Env::send(int src, unsigned tuser, Kind kind, uint8_t tag) {
  const uint32_t id = static_cast<uint32_t>(cells.size());
  CellRec cell;
  cell.src = static_cast<uint8_t>(src);
  cell.tuser = static_cast<uint16_t>(tuser);
  cell.kind = kind;
  cell.tag = tag;
  cell.epoch = epoch;
  const int dst = tuser & 0xFF;
  const int cls = (tuser >> 8) & 0x7;
  if (kind == Kind::Good && dst < kPorts && cls < kClasses)
    cell.flow_seq = flow_next_[(src * kPorts + dst) * kClasses + cls]++;
  cells.push_back(cell);
  ingress_[src].queue.push_back(id);
  return id;
}

size_t Env::queued_total() const {
  size_t total = 0;
  for (int p = 0; p < kPorts; ++p) total += queued(p);
  return total;
}

void Env::stall_egress(int port, bool stalled) { egress_[port].stalled = stalled; }

void Env::set_ready_fractions(const std::vector<double>& fractions, uint64_t seed) {
  ready_fraction_ = fractions;
  ready_rng_.seed(seed);
}

bool Env::irq() const { return top_->irq_o; }

void Env::drive() {
  valid_mask_ = 0;
  uint64_t last_mask = 0;
  auto& tdata = top_->s_axis_tdata_i;
  auto& tuser = top_->s_axis_tuser_i;
  for (int w = 0; w < kPorts / 2; ++w) tuser[w] = 0;

  for (int p = 0; p < kPorts; ++p) {
    IngressPort& in = ingress_[p];

    // Present the next beat unless a gap is drawn
    if (!in.valid && !in.queue.empty() && !rng.chance(options.ingress_gap)) in.valid = true;
    if (!in.valid) continue;

    const uint32_t id = in.queue.front();
    const CellRec& cell = cells[id];
    uint64_t words[8];
    make_payload(id, cell, words);
    const int half = in.beat == 1 ? 4 : 0;
    for (int n = 0; n < 8; ++n) {
      const uint64_t word = in.beat == 2 ? ~words[n / 2] : words[half + n / 2];
      tdata[p * 8 + n] = static_cast<uint32_t>(word >> (32 * (n % 2)));
    }
    tuser[p / 2] |= uint32_t{cell.tuser} << (16 * (p % 2));
    valid_mask_ |= 1ULL << p;
    if (in.beat == beats_of(cell.kind) - 1) last_mask |= 1ULL << p;
  }
  top_->s_axis_tvalid_i = valid_mask_;
  top_->s_axis_tlast_i = last_mask;

  // Draw egress backpressure
  ready_mask_ = 0;
  for (int p = 0; p < kPorts; ++p) {
    bool ready = false;
    if (ready_fraction_.empty()) ready = !egress_[p].stalled && rng.chance(options.egress_ready);
    else ready = !egress_[p].stalled && ready_rng_.chance(ready_fraction_[p]);
    if (!ready) continue;
    ready_mask_ |= 1ULL << p;
    ready_cycles_[p]++;
    slot_ready_[p]++;
  }
  top_->m_axis_tready_i = ready_mask_;
}

void Env::check_reset_outputs() {
  if (top_->s_axis_tready_o) error("s_axis_tready_o high in reset");
  if (top_->m_axis_tvalid_o) error("m_axis_tvalid_o high in reset");
  if (top_->pready_o) error("pready_o high in reset");
}

void Env::sample() {
  // Ignore the ports until the first reset
  if (epoch == 0) return;

  // Skip the first power-on reset cycle because random initial state can hold
  // the internal reset low already, and Verilator then applies it only at the
  // first clock edge
  if (in_reset()) {
    if (epoch > 1 || reset_cycles_ > 0) check_reset_outputs();
    reset_cycles_++;
    apb_done_ = false;
    return;
  }

  // Take accepted ingress beats
  const uint64_t accepted = valid_mask_ & top_->s_axis_tready_o;
  for (int p = 0; accepted && p < kPorts; ++p) {
    if (!((accepted >> p) & 1)) continue;
    IngressPort& in = ingress_[p];
    const uint32_t id = in.queue.front();
    CellRec& cell = cells[id];
    if (in.beat == 0) cell.in_cycle = cycle_;
    in.valid = false;
    if (++in.beat < beats_of(cell.kind)) continue;

    // Hand the whole cell to the model
    in.beat = 0;
    in.queue.pop_front();
    cell.arrive_slot = slot();
    if (cell.kind == Kind::Good) {
      cell.verdict = model.offer(id, p, cell.tuser, slot());
    } else {
      model.offer_malformed(p);
      cell.verdict = msf::Verdict::Malformed;
    }
    const bool stored = cell.verdict == msf::Verdict::Accepted || cell.verdict == msf::Verdict::ThrDrop ||
                        cell.verdict == msf::Verdict::FullDrop;
    cell.state = stored ? State::InFabric : State::RxDropped;
    if (stored) {
      if (in_fabric_ == 0) last_delivery_ = cycle_;
      in_fabric_++;
      in_fabric_from_[p]++;
      waiting_for_[cell.dst()]++;
    }
  }

  // Collect egress beats
  const uint64_t beats = top_->m_axis_tvalid_o & ready_mask_;
  for (int p = 0; beats && p < kPorts; ++p) {
    if (!((beats >> p) & 1)) continue;
    EgressPort& eg = egress_[p];
    const bool last = (top_->m_axis_tlast_o >> p) & 1;
    const uint16_t tuser = static_cast<uint16_t>(top_->m_axis_tuser_o[p / 2] >> (16 * (p % 2)));
    uint64_t words[4];
    for (int n = 0; n < 4; ++n)
      words[n] = uint64_t{top_->m_axis_tdata_o[p * 8 + 2 * n]} |
                 (uint64_t{top_->m_axis_tdata_o[p * 8 + 2 * n + 1]} << 32);
    if (eg.beat == 0) {
      eg.first_cycle = cycle_;
      eg.tuser = tuser;
      for (int n = 0; n < 4; ++n) eg.words[n] = words[n];
      if (last) {
        error("egress " + std::to_string(p) + ": tlast on the first beat");
        continue;
      }
      eg.beat = 1;
    } else {
      for (int n = 0; n < 4; ++n) eg.words[4 + n] = words[n];
      if (!last) error("egress " + std::to_string(p) + ": second beat without tlast");
      if (tuser != eg.tuser) error("egress " + std::to_string(p) + ": tuser differs between beats");
      eg.beat = 0;
      if (dump_) {
        std::fprintf(dump_, "%lld %d %04x", static_cast<long long>(eg.first_cycle), p, eg.tuser);
        for (int n = 0; n < 8; ++n) std::fprintf(dump_, " %016llx", static_cast<unsigned long long>(eg.words[n]));
        std::fprintf(dump_, "\n");
      }
      egress_cell(p, eg);
    }
  }

  // Capture the APB response
  apb_done_ = top_->psel_i && top_->penable_i && top_->pready_o;
  apb_rdata_ = top_->prdata_o;
  apb_err_ = top_->pslverr_o;
}

void Env::egress_cell(int port, const EgressPort& eg) {
  const std::string where = "egress " + std::to_string(port) + ": ";
  if ((eg.words[0] >> 48) != kMagic) {
    error(where + "cell with an unknown payload");
    return;
  }
  const uint32_t id = static_cast<uint32_t>(eg.words[0]);
  if (id >= cells.size()) {
    error(where + "cell id " + std::to_string(id) + " was never sent");
    return;
  }
  CellRec& cell = cells[id];
  uint64_t expected[8];
  make_payload(id, cell, expected);
  for (int n = 0; n < 8; ++n) {
    if (expected[n] != eg.words[n]) {
      error(where + "payload of cell " + std::to_string(id) + " differs in word " + std::to_string(n));
      return;
    }
  }

  const std::string name = "cell " + std::to_string(id) + " (src " + std::to_string(cell.src) + " dst " +
                           std::to_string(cell.dst()) + " cls " + std::to_string(cell.cls()) + ")";
  switch (cell.state) {
    case State::InFabric: break;
    case State::Delivered: error(where + name + " delivered twice"); return;
    case State::Lost: error(where + name + " delivered after a reset"); return;
    case State::RxDropped:
      error(where + name + " delivered although its receiver check fails (" + msf::verdict_name(cell.verdict) + ")");
      return;
    case State::Queued: error(where + name + " delivered before it was sent"); return;
  }
  if (cell.dst() != port) error(where + name + " delivered to the wrong port");

  // Check egress tuser
  const int src = eg.tuser & 0x3F;
  const int cls = (eg.tuser >> 6) & 0x3;
  if (src != cell.src || cls != cell.cls())
    error(where + name + " has tuser source " + std::to_string(src) + " class " + std::to_string(cls));
  if (eg.tuser & 0x100) error(where + name + " carries the error mark");
  if (eg.tuser & 0x200) error(where + name + " carries the gap mark");
  if (eg.tuser & 0xFC00) error(where + name + " has reserved tuser bits set");

  // Check order within the flow
  int64_t& last = flow_last_[(cell.src * kPorts + cell.dst()) * kClasses + cell.cls()];
  if (static_cast<int64_t>(cell.flow_seq) <= last)
    error(where + name + " out of order: flow index " + std::to_string(cell.flow_seq) + " after " +
          std::to_string(last));
  last = cell.flow_seq;

  cell.state = State::Delivered;
  cell.out_cycle = eg.first_cycle;
  in_fabric_--;
  in_fabric_from_[cell.src]--;
  waiting_for_[cell.dst()]--;
  delivered_total++;
  delivered_to[port]++;
  delivered_from[cell.src]++;
  last_delivery_ = cycle_;
}

void Env::end_slot() {
  uint64_t ready = 0;
  const bool paced = !ready_fraction_.empty();
  for (int p = 0; p < kPorts; ++p) {
    if (egress_[p].stalled) continue;

    // Let the model send a cell for every two tready cycles. One spare
    // cycle is kept, because the beats of a cell can straddle two slots.
    if (paced) {
      model_tokens_[p] = std::min(model_tokens_[p] + slot_ready_[p], 3);
      if (model_tokens_[p] < 2) continue;
    }
    ready |= 1ULL << p;
  }
  slot_ready_.assign(kPorts, 0);

  model_out_.clear();
  model.step(slot() - 1, ready, model_out_);
  for (const auto& d : model_out_) {
    cells[d.id].model_slot = static_cast<int64_t>(d.depart_slot);
    if (paced) model_tokens_[d.dst] -= 2;
  }
}

void Env::tick() {
  if ((cycle_ & 1) == 0 && generator_ && !in_reset()) generator_(slot());

  drive();
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
  sample();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);

  if (reset_left_ > 0 && !reset_low_) reset_left_--;
  cycle_++;
  if (context_->gotError()) throw Fatal("the simulation reported an error (an RTL assertion)");
  if ((cycle_ & 1) == 0) end_slot();

  // Stop a run that has stopped delivering
  if (generator_ && in_fabric_ > 0 && cycle_ - last_delivery_ > options.watchdog)
    throw Fatal("watchdog: no delivery for " + std::to_string(options.watchdog) + " cycles with " +
                std::to_string(in_fabric_) + " cells in the fabric");
}

void Env::run_cycles(int64_t cycles) {
  for (int64_t n = 0; n < cycles; ++n) tick();
}

void Env::lose_all() {
  for (auto& cell : cells)
    if (cell.state == State::Queued || cell.state == State::InFabric) cell.state = State::Lost;
}

void Env::assert_reset() {
  top_->rst_ni = 0;
  reset_low_ = true;
  reset_cycles_ = 0;
  reset_left_ = INT_MAX;
  for (auto& in : ingress_) in = IngressPort();
  for (auto& eg : egress_) eg.beat = 0;
  lose_all();
  model.reset();
  epoch++;
  in_fabric_ = 0;
  in_fabric_from_.assign(kPorts, 0);
  waiting_for_.assign(kPorts, 0);
  model_tokens_.assign(kPorts, 0);
  delivered_total = 0;
  delivered_to.assign(kPorts, 0);
  delivered_from.assign(kPorts, 0);
  top_->psel_i = 0;
  top_->penable_i = 0;
}

void Env::release_reset() {
  top_->rst_ni = 1;
  reset_low_ = false;
  reset_left_ = 2;
}

void Env::power_on(int low_cycles) {
  assert_reset();
  run_cycles(low_cycles);
  release_reset();
  run_cycles(2);
}

uint32_t Env::apb_read(uint16_t addr, bool* slverr, int* waits) {
  top_->psel_i = 1;
  top_->penable_i = 0;
  top_->pwrite_i = 0;
  top_->paddr_i = addr;
  top_->pstrb_i = 0;
  tick();
  top_->penable_i = 1;
  int cycles = 0;
  do {
    tick();
    if (++cycles > 64) throw Fatal("APB read of " + hex(addr) + " got no pready in 64 cycles");
  } while (!apb_done_);
  top_->psel_i = 0;
  top_->penable_i = 0;
  if (slverr) *slverr = apb_err_;
  else if (apb_err_) error("APB read of " + hex(addr) + " ended with pslverr");
  if (waits) *waits = cycles - 1;
  return apb_rdata_;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strobe, int* waits) {
  top_->psel_i = 1;
  top_->penable_i = 0;
  top_->pwrite_i = 1;
  top_->paddr_i = addr;
  top_->pwdata_i = data;
  top_->pstrb_i = strobe;
  tick();
  top_->penable_i = 1;
  int cycles = 0;
  do {
    tick();
    if (++cycles > 64) throw Fatal("APB write of " + hex(addr) + " got no pready in 64 cycles");
  } while (!apb_done_);
  top_->psel_i = 0;
  top_->penable_i = 0;
  top_->pwrite_i = 0;
  if (waits) *waits = cycles - 1;
  return !apb_err_;
}

void Env::write_reg(uint16_t addr, uint32_t data) {
  if (!apb_write(addr, data)) error("APB write of " + hex(addr) + " ended with pslverr");
}

void Env::enable() {
  run_cycles(options.enable_delay);
  write_reg(reg::CTRL, 1);
  run_cycles(4);
}

void Env::drain(int64_t quiet_cycles, int64_t limit_cycles) {
  generator_ = nullptr;
  const int64_t start = cycle_;
  while (queued_total() > 0 || (in_fabric_ > 0 && cycle_ - last_delivery_ < quiet_cycles)) {
    if (cycle_ - start > limit_cycles) {
      error("drain: " + std::to_string(queued_total()) + " cells still queued at the ingress after " +
            std::to_string(limit_cycles) + " cycles");
      return;
    }
    tick();
  }
  note("drained: %lld delivered, %lld cells not delivered", static_cast<long long>(delivered_total),
       static_cast<long long>(in_fabric_));
}

void Env::list_undelivered(int src) const {
  int listed = 0;
  for (size_t id = 0; id < cells.size() && listed < 8; ++id) {
    const CellRec& cell = cells[id];
    if (cell.epoch != epoch || cell.src != src || cell.state != State::InFabric) continue;
    note("  not delivered: cell %zu dst %d cls %d flow index %u, first beat in at cycle %lld", id, cell.dst(),
         cell.cls(), cell.flow_seq, static_cast<long long>(cell.in_cycle));
    listed++;
  }
}

bool Env::reconcile(bool drops_allowed) {
  const int errors_before = errors_;
  std::vector<int64_t> offered(kPorts, 0);
  std::vector<int64_t> undelivered(kPorts, 0);
  for (const auto& cell : cells) {
    if (cell.epoch != epoch) continue;
    if (cell.state == State::InFabric || cell.state == State::Delivered) offered[cell.src]++;
    if (cell.state == State::InFabric) undelivered[cell.src]++;
  }

  // Ingress counters per port
  const int ingress_errors[] = {msf::EV_HDR_DROP, msf::EV_Q_MISMATCH, msf::EV_ECC_CORR, msf::EV_ECC_UNCORR,
                                msf::EV_PLANE_ERR, msf::EV_FATAL};
  int64_t voids = 0;
  int64_t fabric_drops = 0;
  int64_t threshold_drops = 0;
  int64_t model_drops = 0;
  for (int p = 0; p < kPorts; ++p) {
    const std::string port = "port " + std::to_string(p) + ": ";
    uint32_t value[13];
    for (int ev = 0; ev <= msf::EV_FATAL; ++ev) value[ev] = read_stat(p, ev);
    for (int ev : {msf::EV_BAD_DST, msf::EV_BAD_CLS, msf::EV_MALFORMED})
      if (value[ev] != model.count(p, ev))
        error(port + "event " + std::to_string(ev) + " counts " + std::to_string(value[ev]) + ", expected " +
              std::to_string(model.count(p, ev)));
    const int64_t drops = int64_t{value[msf::EV_THR_DROP]} + value[msf::EV_FULL_DROP];
    if (value[msf::EV_RX_CELL] + drops != offered[p])
      error(port + "RX_CELL + THR_DROP + FULL_DROP = " + std::to_string(value[msf::EV_RX_CELL] + drops) +
            ", but " + std::to_string(offered[p]) + " well-formed cells were accepted");
    if (value[msf::EV_RX_CELL] != delivered_from[p])
      error(port + "RX_CELL is " + std::to_string(value[msf::EV_RX_CELL]) + ", but " +
            std::to_string(delivered_from[p]) + " of its cells were delivered");
    if (undelivered[p] != drops) {
      error(port + std::to_string(undelivered[p]) + " cells not delivered, " + std::to_string(drops) +
            " counted as threshold or buffer-full drops");
      list_undelivered(p);
    }
    if (!drops_allowed && drops)
      error(port + std::to_string(drops) + " congestion drops where none are allowed");
    for (int ev : ingress_errors)
      if (value[ev]) error(port + "error event " + std::to_string(ev) + " counts " + std::to_string(value[ev]));
    voids += value[msf::EV_VOID_SENT];
    fabric_drops += drops;
    threshold_drops += value[msf::EV_THR_DROP];
    model_drops += model.count(p, msf::EV_THR_DROP) + model.count(p, msf::EV_FULL_DROP);
  }

  // Egress counters per output
  for (int p = 0; p < kPorts; ++p) {
    const uint32_t tx = read_stat(p, msf::EV_TX_CELL);
    if (tx != delivered_to[p])
      error("output " + std::to_string(p) + ": TX_CELL is " + std::to_string(tx) + ", " +
            std::to_string(delivered_to[p]) + " cells seen");
    for (int ev = msf::EV_SEQ_GAP; ev <= msf::EV_EG_HDR_DROP; ++ev) {
      const uint32_t value = read_stat(p, ev);
      if (value) error("output " + std::to_string(p) + ": event " + std::to_string(ev) + " counts " + std::to_string(value));
    }
  }

  // Central point and OM counters
  for (int cp = 0; cp < kPorts; ++cp)
    for (int ev = msf::EV_CP_ECC_CORR; ev <= msf::EV_CP_HDR_DROP; ++ev) {
      const uint32_t value = read_stat(cp, ev);
      if (value) error("central point " + std::to_string(cp) + ": event " + std::to_string(ev) + " counts " + std::to_string(value));
    }
  int64_t om_voids = 0;
  for (int om = 0; om < kModule; ++om) {
    for (int ev : {msf::EV_OM_PLANE_ERR, msf::EV_OM_FATAL, msf::EV_OM_ECC_CORR, msf::EV_OM_ECC_UNCORR,
                   msf::EV_OM_HDR_DROP, msf::EV_OM_Q_MISMATCH}) {
      const uint32_t value = read_stat(om, ev);
      if (value) error("OM " + std::to_string(om) + ": event " + std::to_string(ev) + " counts " + std::to_string(value));
    }
    om_voids += read_stat(om, msf::EV_OM_VOID);
  }
  if (voids != om_voids)
    error("voids: " + std::to_string(voids) + " sent, " + std::to_string(om_voids) + " discarded at the OMs");

  note("reconcile: %lld delivered, %lld congestion drops (%lld threshold, %lld buffer full; model %lld), %lld voids",
       static_cast<long long>(delivered_total), static_cast<long long>(fabric_drops),
       static_cast<long long>(threshold_drops), static_cast<long long>(fabric_drops - threshold_drops),
       static_cast<long long>(model_drops), static_cast<long long>(voids));
  last_voids = voids;
  last_drops = fabric_drops;
  return errors_ == errors_before;
}

}  // namespace tb
