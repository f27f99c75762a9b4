#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "pv_tb_util.h"

namespace pv {

// OUTPUTS LOW IN RESET
// Every valid, ready, ack and request output of the build, the error
// interrupt request included, with the ready input that can hold a valid
// output high.
struct QuietPort {
  const char *name;
  const uint8_t *output;
  uint8_t *ready;  // null for outputs that no input holds
};

template <class Top>
std::vector<QuietPort> quiet_ports(Top &top) {
  return {
      {"issue_ready_o", &top.issue_ready_o, nullptr},
      {"rsp_valid_o", &top.rsp_valid_o, nullptr},
      {"fence_ack_o", &top.fence_ack_o, nullptr},
      {"err_irq_o", &top.err_irq_o, nullptr},
#ifdef PV_BUILD_E
      {"tcm_req_valid_o", &top.tcm_req_valid_o, &top.tcm_req_ready_i},
#else
      {"mmu_req_valid_o", &top.mmu_req_valid_o, &top.mmu_req_ready_i},
      {"sfence_ack_o", &top.sfence_ack_o, nullptr},
      {"m_axi_arvalid_o", &top.m_axi_arvalid_o, &top.m_axi_arready_i},
      {"m_axi_awvalid_o", &top.m_axi_awvalid_o, &top.m_axi_awready_i},
      {"m_axi_wvalid_o", &top.m_axi_wvalid_o, &top.m_axi_wready_i},
      {"m_axi_rready_o", &top.m_axi_rready_o, nullptr},
      {"m_axi_bready_o", &top.m_axi_bready_o, nullptr},
#endif
  };
}

// QUIET OUTPUTS IN RESET
// Called in every cycle in which rst_i is high, after the inputs of that
// cycle are applied and before its rising edge. This includes the first cycle
// of the reset at start-up, in which every register still holds its random
// initial value.
template <class Top>
void check_reset_outputs(Top &top, Report &report, uint64_t cycle, uint64_t reset_cycle, uint64_t reset_cycles) {
  for (const QuietPort &port : quiet_ports(top))
    if (*port.output)
      report.error(cycle, std::string(port.name) + " is high in cycle " + std::to_string(reset_cycle) + " of " +
                              std::to_string(reset_cycles) + " with rst_i high");
}

// RESET AT A CHOSEN OUTPUT
// The reset rises in the first cycle from `after` on in which the chosen
// output is high. An output with a ready input first has that ready held low
// for `hold` cycles in a row in which it is high, and the reset rises in the
// next cycle if the output is still high.
template <class Top>
class ResetTrigger {
 public:
  explicit ResetTrigger(Top &top) : top_(top) {}

  uint64_t after = 0;
  unsigned hold = 3;

  // False when the build has no such output
  bool choose(const std::string &name) {
    for (const QuietPort &candidate : quiet_ports(top_))
      if (name == candidate.name) {
        port_ = candidate;
        chosen_ = true;
        return true;
      }
    return false;
  }

  bool chosen() const { return chosen_; }
  bool missed() const { return chosen_ && !fired_; }
  void close() { closed_ = true; }
  const char *name() const { return chosen_ ? port_.name : ""; }

  // Called once the inputs of the cycle are driven and evaluated. True when
  // the reset rises in this cycle, before the models sample the ports.
  bool due(uint64_t cycle) {
    if (!chosen_ || fired_ || closed_ || cycle < after) return false;
    if (!*port_.output) {
      held_ = 0;
      return false;
    }
    if (port_.ready && held_ < hold) {
      *port_.ready = 0;
      top_.eval();
      ++held_;
      return false;
    }
    fired_ = true;
    if (port_.ready)
      std::printf("INFO cycle %llu: reset while %s is high, its ready held low for the %u cycles before\n",
                  (unsigned long long)cycle, port_.name, hold);
    else
      std::printf("INFO cycle %llu: reset while %s is high\n", (unsigned long long)cycle, port_.name);
    return true;
  }

 private:
  Top &top_;
  QuietPort port_{};
  bool chosen_ = false;
  bool fired_ = false;
  bool closed_ = false;
  unsigned held_ = 0;
};

}  // namespace pv
