#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>

#include "pv_tb_util.h"

namespace pv {

// FENCE ACK DEADLINE
// A fence is settled once the instructions it waits for have left the
// window, the model's bytes of every store up to them have been written, and
// every read and write sent by then has been answered. Responses come in
// request order, so counts taken at that point tell when the last one is in.
// The ack must follow within limit cycles of the settle. The settle must
// come within four times that of the last retirement, so that a store that
// never writes is reported as the fence's miss rather than by the watchdog.
// The wider bound leaves room for a store whose data waits for a window of
// long FP instructions.
class FenceDeadline {
 public:
  struct Traffic {
    uint64_t reads_sent = 0, reads_in = 0;
    uint64_t writes_sent = 0, writes_answered = 0;
  };

  static constexpr uint64_t SETTLE_FACTOR = 4;

  uint64_t limit = 0;
  uint64_t settled = 0, acked = 0, misses = 0;
  uint64_t longest = 0;         // cycles from a settle to its ack
  uint64_t longest_settle = 0;  // cycles from the last waited retirement to the settle

  bool enabled() const { return limit != 0; }

  void reset() { phase_ = Phase::IDLE; }

  // Called once a cycle after the port models have sampled. Returns true in
  // the cycle in which a deadline is missed.
  template <class Wait>
  bool sample(uint64_t cycle, const Wait &wait, bool acked_now, const std::function<bool(uint64_t)> &written,
              const Traffic &traffic, Report &report) {
    if (acked_now && phase_ != Phase::IDLE) {
      if (phase_ == Phase::SETTLED || phase_ == Phase::MISSED) {
        ++acked;
        longest = std::max(longest, cycle - settled_at_);
        if (phase_ == Phase::MISSED)
          std::printf("INFO cycle %llu: late fence ack, %llu cycles after cycle %llu\n", (unsigned long long)cycle,
                      (unsigned long long)(cycle - settled_at_), (unsigned long long)settled_at_);
      }
      phase_ = Phase::IDLE;
    }
    if (!wait.up) return false;
    if (phase_ == Phase::IDLE || wait.raised != raised_) {
      phase_ = Phase::RETIRING;
      raised_ = wait.raised;
      retired_ = false;
    }
    if (phase_ == Phase::RETIRING && wait.retired && !retired_) {
      retired_ = true;
      retired_at_ = cycle;
    }

    if (phase_ == Phase::RETIRING && wait.retired && written(wait.retirement)) {
      snapshot_ = traffic;
      phase_ = Phase::ANSWERING;
    }
    if (phase_ == Phase::ANSWERING && traffic.reads_in >= snapshot_.reads_sent &&
        traffic.writes_answered >= snapshot_.writes_sent) {
      phase_ = Phase::SETTLED;
      settled_at_ = cycle;
      ++settled;
      longest_settle = std::max(longest_settle, cycle - retired_at_);
    }
    const bool unsettled = (phase_ == Phase::RETIRING || phase_ == Phase::ANSWERING) && retired_ &&
                           cycle >= retired_at_ + SETTLE_FACTOR * limit;
    if (!unsettled && (phase_ != Phase::SETTLED || cycle < settled_at_ + limit)) return false;

    const std::string name = wait.tagged ? "fence on tag " + std::to_string(wait.tag) : "fence without a tag";
    const std::string since = unsettled ? " and its stores not done within " + std::to_string(SETTLE_FACTOR * limit) +
                                              " cycles of its last waited retirement at cycle " +
                                              std::to_string(retired_at_)
                                        : " within " + std::to_string(limit) +
                                              " cycles of its last waited response at cycle " +
                                              std::to_string(settled_at_);
    phase_ = Phase::MISSED;
    settled_at_ = unsettled ? retired_at_ : settled_at_;
    ++misses;
    report.error(cycle, name + " not acknowledged" + since + " (raised at cycle " + std::to_string(wait.raised) + ", " +
                            std::to_string(wait.younger) +
                            (wait.younger == 1 ? " younger instruction owes its response)"
                                               : " younger instructions owe their responses)"));
    return true;
  }

 private:
  enum class Phase { IDLE, RETIRING, ANSWERING, SETTLED, MISSED };
  Phase phase_ = Phase::IDLE;
  uint64_t raised_ = 0;
  bool retired_ = false;
  uint64_t retired_at_ = 0;
  uint64_t settled_at_ = 0;
  Traffic snapshot_;
};

// YOUNGER INSTRUCTION AT A FENCE
// After each accept of the fenced instruction, the next accept of the
// instruction at pc stays uncommitted until commit_gap cycles after the
// fenced instruction retires. With irq the interrupt request rises at that
// retirement and stays up until an interrupted response, so the held
// instruction leaves the issue queue under the request and retires as
// interrupted before it starts.
class FenceYounger {
 public:
  static constexpr uint64_t NEVER = ~uint64_t(0);

  uint64_t pc = 0;
  uint64_t commit_gap = 2;
  bool irq = false;
  std::function<void(unsigned tag, uint64_t until)> hold_commit;
  std::function<void(unsigned tag, uint64_t at)> release_commit;
  std::function<void()> raise_irq;

  uint64_t holds = 0, irqs = 0;

  bool chosen() const { return pc != 0 || irq; }

  void on_fenced_accept() {
    armed_ = true;
    held_ = false;
    retired_ = false;
  }

  void on_accept(unsigned tag, uint64_t accepted_pc, bool program, uint64_t cycle) {
    if (!program || !pc || accepted_pc != pc || !armed_ || held_) return;
    held_ = true;
    tag_ = tag;
    ++holds;
    if (retired_) release_commit(tag, std::max(cycle + 1, retired_at_ + commit_gap));
    else hold_commit(tag, NEVER);
  }

  void on_fenced_retired(uint64_t cycle) {
    if (!armed_ || retired_) return;
    retired_ = true;
    retired_at_ = cycle;
    if (held_) release_commit(tag_, cycle + commit_gap);
    if (!irq) return;
    ++irqs;
    std::printf("INFO cycle %llu: interrupt request at the retirement of the fenced instruction\n",
                (unsigned long long)cycle);
    raise_irq();
  }

  void finish(Report &report, uint64_t cycle, uint64_t interrupts) {
    std::printf("INFO younger instructions held uncommitted at a fence: %llu, interrupt requests at its "
                "retirement: %llu\n",
                (unsigned long long)holds, (unsigned long long)irqs);
    if (pc && !holds) report.error(cycle, "the instruction chosen by +fence_young_at was never held uncommitted");
    if (irq && !irqs) report.error(cycle, "no interrupt request was raised at the retirement of a fenced instruction");
    if (irqs > interrupts)
      report.error(cycle, std::to_string(irqs) + " interrupt requests at fenced retirements, but only " +
                              std::to_string(interrupts) + " interrupted responses");
  }

 private:
  bool armed_ = false;
  bool held_ = false;
  bool retired_ = false;
  unsigned tag_ = 0;
  uint64_t retired_at_ = 0;
};

}  // namespace pv
