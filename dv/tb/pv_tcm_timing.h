#pragma once

#include <cstdint>
#include <deque>

namespace pv {

// Read responses of the PV-E TCM port as the unit sees them, for the forced
// interrupt. Responses come in request order, so a queue of request kinds
// tells reads from writes.
template <class Top>
class TcmTiming {
 public:
  TcmTiming(Top &top, const uint64_t &cycle) : top_(top), cycle_(cycle) {}

  uint64_t read_responses = 0;
  uint64_t last_read_cycle = 0;

  void reset() { writes_.clear(); }

  // Called after eval with inputs applied, before the rising edge.
  void sample() {
    if (top_.tcm_rsp_valid_i && !writes_.empty()) {
      const bool write = writes_.front();
      writes_.pop_front();
      if (!write) {
        ++read_responses;
        last_read_cycle = cycle_;
      }
    }
    if (top_.tcm_req_valid_o && top_.tcm_req_ready_i) writes_.push_back(top_.tcm_req_we_o);
  }

 private:
  Top &top_;
  const uint64_t &cycle_;
  std::deque<bool> writes_;
};

}  // namespace pv
