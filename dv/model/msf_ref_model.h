// Ideal output-queued reference model

#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <vector>

namespace msf {

// Statistics event numbers of the register map
enum StatEvent : int {
  EV_RX_CELL = 0,
  EV_BAD_DST = 1,
  EV_BAD_CLS = 2,
  EV_MALFORMED = 3,
  EV_THR_DROP = 4,
  EV_FULL_DROP = 5,
  EV_HDR_DROP = 6,
  EV_Q_MISMATCH = 7,
  EV_ECC_CORR = 8,
  EV_ECC_UNCORR = 9,
  EV_VOID_SENT = 10,
  EV_PLANE_ERR = 11,
  EV_FATAL = 12,
  EV_TX_CELL = 16,
  EV_SEQ_GAP = 17,
  EV_SEQ_REPEAT = 18,
  EV_ERR_MARKED = 19,
  EV_EG_HDR_DROP = 20,
  EV_OM_PLANE_ERR = 21,
  EV_OM_FATAL = 22,
  EV_CP_ECC_CORR = 24,
  EV_CP_ECC_UNCORR = 25,
  EV_CP_HDR_DROP = 26,
  EV_OM_ECC_CORR = 27,
  EV_OM_ECC_UNCORR = 28,
  EV_OM_HDR_DROP = 29,
  EV_OM_VOID = 30,
  EV_OM_Q_MISMATCH = 31,
  NUM_EVENTS = 32
};

enum class Verdict { Accepted, BadDst, BadCls, Malformed, ThrDrop, FullDrop };

const char* verdict_name(Verdict v);

struct Delivery {
  uint64_t id;
  int src;
  int dst;
  int cls;
  uint64_t arrive_slot;
  uint64_t depart_slot;
};

// The ideal switch holds a cell in its ingress VOQ until the output's
// credit scheduler grants it one of the cap's credits, then moves it to the
// output queue at once. Each output grants at most one credit and sends at
// most one cell per slot, in grant order.
class RefModel {
 public:
  static constexpr int kClasses = 4;

  explicit RefModel(int ports, int ibuf_cells = 1024, int cap_max = 128);

  void reset();

  // Register settings
  bool set_credit_cap(int cap);
  void set_thresh_shift(int shift) { thresh_shift_ = shift & 0xF; }
  void set_credit_weights(int w1, int w2, int w3);
  void set_port_en_out(uint64_t mask) { port_en_out_ = mask; }

  // Offer a two-beat cell with its ingress tuser
  Verdict offer(uint64_t id, int src, unsigned tuser, uint64_t slot);

  // Offer a cell with tlast misplaced
  void offer_malformed(int src);

  // Advance one slot; bit d of out_ready lets output d send
  void step(uint64_t slot, uint64_t out_ready, std::vector<Delivery>& delivered);

  uint64_t count(int index, int event) const { return stats_[index][event]; }
  int ports() const { return ports_; }
  int buffered(int src) const { return ibuf_used_[src]; }
  int outstanding(int out) const { return static_cast<int>(out_queue_[out].size()); }
  int voq_length(int src, int dst, int cls) const;
  uint64_t cells_in_model() const;

 private:
  struct Cell {
    uint64_t id;
    uint64_t arrive_slot;
    uint16_t src;
    uint8_t cls;
  };

  int voq_index(int src, int dst, int cls) const { return (src * ports_ + dst) * kClasses + cls; }
  int pick_class(int out);
  int pick_source(int out, int cls);
  void grant_one(int out);

  int ports_;
  int ibuf_cells_;
  int cap_max_;
  int credit_cap_;
  int thresh_shift_;
  std::array<int, kClasses> weight_;
  uint64_t port_en_out_;

  std::vector<std::deque<Cell>> voq_;
  std::vector<int> ibuf_used_;
  std::vector<std::array<uint64_t, kClasses>> waiting_src_;  // per output, bit per source
  std::vector<std::array<int, kClasses>> src_ptr_;
  std::vector<int> wrr_class_;
  std::vector<int> wrr_left_;
  std::vector<std::deque<Cell>> out_queue_;
  std::vector<std::array<uint64_t, NUM_EVENTS>> stats_;
};

}  // namespace msf
