#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>

#include "pv_hart.h"
#include "pv_tb_util.h"

namespace pv {

// Host MMU port: walks the program's Sv39 tables in the reference memory and
// answers in request order after a random latency.
template <class Top>
class MmuModel {
 public:
  MmuModel(Top &top, Memory &memory, Knobs &knobs, Random &random, Report &report, const uint64_t &cycle)
      : top_(top), memory_(memory), knobs_(knobs), random_(random), report_(report), cycle_(cycle) {}

  uint64_t requests = 0;
  uint64_t answered = 0;
  uint64_t faults = 0;
  uint64_t slow_vpn = ~0ull;  // every request for this page is answered after slow_latency
  unsigned slow_latency = 0;

  void reset() {
    pending_.clear();
    answered = requests;
  }
  bool idle() const { return pending_.empty(); }

  void drive() {
    top_.mmu_req_ready_i = random_.chance(knobs_.mmu_ready);
    top_.mmu_rsp_valid_i = 0;
    top_.mmu_rsp_ppn_i = 0;
    top_.mmu_rsp_size_i = 0;
    top_.mmu_rsp_fault_i = 0;
    if (!pending_.empty() && pending_.front().ready_cycle <= cycle_) {
      const Pending &head = pending_.front();
      top_.mmu_rsp_valid_i = 1;
      top_.mmu_rsp_ppn_i = head.ppn;
      top_.mmu_rsp_size_i = head.size;
      top_.mmu_rsp_fault_i = head.fault;
      responding_ = true;
    } else {
      responding_ = false;
    }
  }

  void sample() {
    if (responding_) {
      pending_.pop_front();
      ++answered;
    }
    if (top_.mmu_req_valid_o && top_.mmu_req_ready_i) {
      ++requests;
      const uint64_t va = uint64_t(top_.mmu_req_vpn_o) << 12;
      const bool store = top_.mmu_req_store_o;
      Pending entry;
      uint64_t pa = va;
      unsigned level = 0;
      uint64_t cause = CAUSE_NONE;
      if (memory_.translating) cause = memory_.walk(va, store, pa, level);
      if (cause == CAUSE_LD_PAGE || cause == CAUSE_ST_PAGE) {
        entry.fault = 1;
      } else if (cause != CAUSE_NONE) {
        entry.fault = 2;
      } else if (!memory_.contains(pa & ~0xfffull)) {
        // Physical memory attributes: nothing outside RAM is vector-accessible.
        entry.fault = 2;
      } else {
        entry.ppn = pa >> 12;
        entry.size = level;
      }
      if (entry.fault) ++faults;
      const uint64_t ready =
          cycle_ + 1 +
          (top_.mmu_req_vpn_o == slow_vpn
               ? slow_latency
               : random_.range(knobs_.mmu_latency_min, std::max(knobs_.mmu_latency_min, knobs_.mmu_latency_max)));
      entry.ready_cycle = last_ready_ = std::max(ready, last_ready_ + 1);
      pending_.push_back(entry);
      if (pending_.size() > 4) report_.error(cycle_, "more than four MMU requests outstanding");
    }
  }

 private:
  struct Pending {
    uint64_t ppn = 0;
    unsigned size = 0;
    unsigned fault = 0;
    uint64_t ready_cycle = 0;
  };

  Top &top_;
  Memory &memory_;
  Knobs &knobs_;
  Random &random_;
  Report &report_;
  const uint64_t &cycle_;
  std::deque<Pending> pending_;
  uint64_t last_ready_ = 0;
  bool responding_ = false;
};

}  // namespace pv
