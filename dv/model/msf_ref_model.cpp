// Ideal output-queued reference model

#include "msf_ref_model.h"

namespace msf {

const char* verdict_name(Verdict v) {
  switch (v) {
    case Verdict::Accepted: return "accepted";
    case Verdict::BadDst: return "bad destination";
    case Verdict::BadCls: return "bad class";
    case Verdict::Malformed: return "malformed";
    case Verdict::ThrDrop: return "threshold drop";
    case Verdict::FullDrop: return "buffer-full drop";
  }
  return "?";
}

RefModel::RefModel(int ports, int ibuf_cells, int cap_max)
    : ports_(ports), ibuf_cells_(ibuf_cells), cap_max_(cap_max) {
  reset();
}

void RefModel::reset() {
  credit_cap_ = cap_max_;
  thresh_shift_ = 0;
  weight_ = {1, 1, 1, 1};
  port_en_out_ = ports_ >= 64 ? ~0ULL : ((1ULL << ports_) - 1);

  voq_.assign(static_cast<size_t>(ports_) * ports_ * kClasses, {});
  ibuf_used_.assign(ports_, 0);
  waiting_src_.assign(ports_, {0, 0, 0, 0});
  src_ptr_.assign(ports_, {0, 0, 0, 0});
  wrr_class_.assign(ports_, 1);
  wrr_left_.assign(ports_, 1);
  out_queue_.assign(ports_, {});
  stats_.assign(ports_, {});
}

bool RefModel::set_credit_cap(int cap) {
  if (cap < 1 || cap > cap_max_) return false;
  credit_cap_ = cap;
  return true;
}

void RefModel::set_credit_weights(int w1, int w2, int w3) {
  // Weight 0 acts as 1
  weight_[1] = w1 ? w1 : 1;
  weight_[2] = w2 ? w2 : 1;
  weight_[3] = w3 ? w3 : 1;

  // Restart every output's turn with the new weight
  for (int out = 0; out < ports_; ++out) wrr_left_[out] = weight_[wrr_class_[out]];
}

int RefModel::voq_length(int src, int dst, int cls) const {
  return static_cast<int>(voq_[voq_index(src, dst, cls)].size());
}

uint64_t RefModel::cells_in_model() const {
  uint64_t total = 0;
  for (int p = 0; p < ports_; ++p) total += ibuf_used_[p] + out_queue_[p].size();
  return total;
}

Verdict RefModel::offer(uint64_t id, int src, unsigned tuser, uint64_t slot) {
  const int dst = tuser & 0xFF;
  const int cls = (tuser >> 8) & 0x7;

  // Check the receiver fields, destination first
  if (dst >= ports_ || !((port_en_out_ >> dst) & 1)) {
    stats_[src][EV_BAD_DST]++;
    return Verdict::BadDst;
  }
  if (cls >= kClasses) {
    stats_[src][EV_BAD_CLS]++;
    return Verdict::BadCls;
  }

  // Apply the buffer-full and dynamic threshold rules
  const int free_cells = ibuf_cells_ - ibuf_used_[src];
  auto& voq = voq_[voq_index(src, dst, cls)];
  if (free_cells == 0) {
    stats_[src][EV_FULL_DROP]++;
    return Verdict::FullDrop;
  }
  if (static_cast<int>(voq.size()) >= (free_cells >> thresh_shift_)) {
    stats_[src][EV_THR_DROP]++;
    return Verdict::ThrDrop;
  }

  // Enqueue and flag the source as waiting
  voq.push_back({id, slot, static_cast<uint16_t>(src), static_cast<uint8_t>(cls)});
  ibuf_used_[src]++;
  waiting_src_[dst][cls] |= 1ULL << src;
  stats_[src][EV_RX_CELL]++;
  return Verdict::Accepted;
}

void RefModel::offer_malformed(int src) { stats_[src][EV_MALFORMED]++; }

int RefModel::pick_class(int out) {
  const auto& waiting = waiting_src_[out];
  if (waiting[0]) return 0;

  // Weighted round-robin over classes 1 to 3
  for (int tries = 0; tries < 3; ++tries) {
    const int cls = wrr_class_[out];
    if (waiting[cls] && wrr_left_[out] > 0) {
      if (--wrr_left_[out] == 0) {
        wrr_class_[out] = cls % 3 + 1;
        wrr_left_[out] = weight_[wrr_class_[out]];
      }
      return cls;
    }
    wrr_class_[out] = cls % 3 + 1;
    wrr_left_[out] = weight_[wrr_class_[out]];
  }
  return -1;
}

int RefModel::pick_source(int out, int cls) {
  const uint64_t waiting = waiting_src_[out][cls];
  const int start = src_ptr_[out][cls];
  for (int n = 0; n < ports_; ++n) {
    const int src = (start + n) % ports_;
    if ((waiting >> src) & 1) {
      src_ptr_[out][cls] = (src + 1) % ports_;
      return src;
    }
  }
  return -1;
}

void RefModel::grant_one(int out) {
  if (static_cast<int>(out_queue_[out].size()) >= credit_cap_) return;
  const int cls = pick_class(out);
  if (cls < 0) return;
  const int src = pick_source(out, cls);

  // Move the oldest waiting cell of the VOQ to the output queue
  auto& voq = voq_[voq_index(src, out, cls)];
  out_queue_[out].push_back(voq.front());
  voq.pop_front();
  ibuf_used_[src]--;
  if (voq.empty()) waiting_src_[out][cls] &= ~(1ULL << src);
}

void RefModel::step(uint64_t slot, uint64_t out_ready, std::vector<Delivery>& delivered) {
  for (int out = 0; out < ports_; ++out) {
    grant_one(out);

    // Send the oldest credited cell
    auto& queue = out_queue_[out];
    if (queue.empty() || !((out_ready >> out) & 1)) continue;
    const Cell& cell = queue.front();
    delivered.push_back({cell.id, cell.src, out, cell.cls, cell.arrive_slot, slot});
    stats_[out][EV_TX_CELL]++;
    queue.pop_front();
  }
}

}  // namespace msf
