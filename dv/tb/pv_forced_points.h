#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>

#include "pv_tb_util.h"

namespace pv {

// TAGGED FENCE AT A CHOSEN INSTRUCTION
// Each accept of the instruction at pc gets one fence that names it, and the
// kth accept uses the gap first_gap + k * gap_step, with k taken modulo
// gap_span when that is set. A gap of zero or more raises the fence that many
// cycles after the cycle that commits the instruction. A negative gap raises
// the fence in the cycle after the accept and holds the commit back until
// -gap cycles after the fence.
//
// With from_accept the gap counts from the accept instead, and a gap of zero
// raises the request in the cycle in which the issue handshake completes. The
// commit is then held to the cycle after the accept plus a delay that steps
// from 0 to commit_span - 1, once every gap_span accepts. A response hold
// keeps rsp_ready_i low for that many cycles from the fence request, and
// hold_before keeps it low from the cycle after the accept until the request,
// so that younger instructions can trap before the fence rises while the
// named response is still owed.
//
// With kill the core also kills, in the accept cycle, the named instruction
// or the older one at kill_pc, whose commit is held from its own accept.
// Older instructions still uncommitted then commit no earlier than
// kill_commit_hold cycles after the kill. The killed instructions come again
// on the right path, and their second accepts get no fence.
class FencePoint {
 public:
  // Cycles that the instruction at kill_pc stays uncommitted while it waits for the named one
  static constexpr uint64_t KILL_WAIT = 2000;

  uint64_t pc = 0;
  int64_t first_gap = 0;
  int64_t gap_step = 0;
  uint64_t gap_span = 0;
  bool from_accept = false;
  uint64_t commit_span = 1;
  uint64_t response_hold = 0;
  bool hold_before = false;
  bool kill = false;
  uint64_t kill_pc = 0;
  uint64_t kill_commit_hold = 0;
  std::function<bool(unsigned tag)> raise;
  std::function<bool(unsigned tag)> live;
  std::function<void(unsigned tag, uint64_t until)> hold_commit;
  std::function<void(uint64_t until)> hold_responses;
  std::function<bool(unsigned tag)> can_kill;
  std::function<void(unsigned tag, uint64_t hold_older_until)> kill_now;

  uint64_t accepts = 0, raised = 0, kills = 0;

  bool chosen() const { return pc != 0; }

  // Called with the instruction on offer, before the handshake of the cycle
  void on_offer(uint64_t cycle, unsigned tag, uint64_t offered_pc, bool ready) {
    if (!from_accept || waiting_ || offer_raised_ || offered_pc != pc || !ready || gap_of(accepts) != 0) return;
    if (killed_) return;
    const unsigned victim = kill_pc ? older_tag_ : tag;
    if (kill && ((kill_pc && !older_held_) || !can_kill(victim))) return;
    if (!raise(tag)) return;
    if (kill) {
      kill_now(victim, kill_commit_hold ? cycle + kill_commit_hold : 0);
      killed_ = true;
      older_held_ = false;
      ++kills;
      std::printf("INFO cycle %llu: kill of tag %u in the accept cycle of tag %u\n", (unsigned long long)cycle,
                  victim, tag);
    }
    offer_raised_ = true;
    offer_tag_ = tag;
    offer_cycle_ = cycle;
  }

  void on_accept(unsigned tag, uint64_t accepted_pc, bool program, uint64_t cycle) {
    if (!program) return;
    if (kill && kill_pc && accepted_pc == kill_pc && !killed_) {
      older_tag_ = tag;
      older_held_ = true;
      hold_commit(tag, cycle + KILL_WAIT);
    }
    if (accepted_pc != pc) return;
    if (killed_ && !offer_raised_) {
      killed_ = false;
      return;
    }
    if (waiting_) missed("the next accept came first");
    tag_ = tag;
    gap_ = gap_of(accepts);
    const uint64_t commit_delay = (gap_span ? accepts / gap_span : accepts) % std::max<uint64_t>(commit_span, 1);
    ++accepts;
    if (from_accept) {
      hold_commit(tag, cycle + 1 + commit_delay);
      if (offer_raised_) {
        offer_raised_ = false;
        if (tag != offer_tag_ || cycle != offer_cycle_) missed("not accepted in the cycle of the request");
        else raised_now(cycle, commit_delay);
        return;
      }
      if (gap_ == 0) {
        missed("the request could not rise in the accept cycle");
        return;
      }
      waiting_ = true;
      committed_ = true;
      raise_at_ = cycle + uint64_t(gap_);
      commit_delay_ = commit_delay;
      held_before_ = hold_before;
      return;
    }
    waiting_ = true;
    committed_ = gap_ < 0;
    if (gap_ < 0) {
      raise_at_ = cycle + 1;
      hold_commit(tag, raise_at_ + uint64_t(-gap_));
    }
  }

  // Called after the core model has driven the ports of the cycle
  void after_drive(uint64_t cycle, bool commit_valid, unsigned commit_tag) {
    if (offer_raised_ && cycle > offer_cycle_) {
      offer_raised_ = false;
      missed("not accepted in the cycle of the request");
    }
    if (held_before_) {
      held_before_ = false;
      hold_responses(raise_at_);
    }
    if (!waiting_) return;
    if (!committed_ && commit_valid && commit_tag == tag_) {
      committed_ = true;
      raise_at_ = cycle + uint64_t(gap_);
    }
    if (!committed_ || cycle < raise_at_) return;
    if (!live(tag_)) {
      missed("the instruction retired first");
      return;
    }
    if (!raise(tag_)) return;
    waiting_ = false;
    raised_now(cycle, commit_delay_);
  }

  void finish(Report &report, uint64_t cycle) {
    if (waiting_) missed("the run ended first");
    std::printf("INFO fences raised at the chosen instruction: %llu of %llu accepts, %llu with a kill\n",
                (unsigned long long)raised, (unsigned long long)accepts, (unsigned long long)kills);
    if (!accepts) report.error(cycle, "the instruction chosen for the fence was never accepted");
    if (!misses_.empty()) report.error(cycle, "no fence raised with gap " + misses_);
  }

 private:
  unsigned tag_ = 0;
  int64_t gap_ = 0;
  uint64_t raise_at_ = 0;
  uint64_t commit_delay_ = 0;
  bool waiting_ = false;
  bool committed_ = false;
  bool offer_raised_ = false;
  bool held_before_ = false;  // rsp_ready_i is to be held until the request
  bool killed_ = false;      // the next accepts of kill_pc and pc are the re-issue
  bool older_held_ = false;  // the instruction at kill_pc waits uncommitted
  unsigned older_tag_ = 0;
  unsigned offer_tag_ = 0;
  uint64_t offer_cycle_ = 0;
  std::string misses_;

  int64_t gap_of(uint64_t accept) const {
    return first_gap + int64_t(gap_span ? accept % gap_span : accept) * gap_step;
  }

  void raised_now(uint64_t cycle, uint64_t commit_delay) {
    ++raised;
    if (response_hold) hold_responses(cycle + response_hold);
    if (from_accept)
      std::printf("INFO cycle %llu: fence on tag %u raised %lld cycles after its accept, commit delay %llu\n",
                  (unsigned long long)cycle, tag_, (long long)gap_, (unsigned long long)commit_delay);
    else
      std::printf("INFO cycle %llu: fence on tag %u raised with gap %lld\n", (unsigned long long)cycle, tag_,
                  (long long)gap_);
  }

  void missed(const std::string &why) {
    waiting_ = false;
    if (misses_.empty()) misses_ = std::to_string(gap_) + " on tag " + std::to_string(tag_) + " (" + why + ")";
  }
};

// INTERRUPT SWEEP
// The kth accept of the instruction at pc raises the interrupt request
// first_delay + k * step cycles later, so that one program that repeats an
// access meets the request at every cycle of it.
class IrqSweep {
 public:
  uint64_t pc = 0;
  uint64_t first_delay = 0;
  uint64_t step = 1;
  std::function<void()> raise;

  uint64_t accepts = 0, raised = 0;

  bool chosen() const { return pc != 0; }

  void on_accept(uint64_t accepted_pc, bool program, uint64_t cycle) {
    if (!program || accepted_pc != pc) return;
    raise_at_ = cycle + first_delay + accepts * step;
    ++accepts;
    waiting_ = true;
  }

  void tick(uint64_t cycle) {
    if (!waiting_ || cycle < raise_at_) return;
    waiting_ = false;
    ++raised;
    std::printf("INFO cycle %llu: interrupt request of sweep step %llu\n", (unsigned long long)cycle,
                (unsigned long long)(accepts - 1));
    raise();
  }

  void finish(Report &report, uint64_t cycle) {
    std::printf("INFO sweep interrupts raised: %llu of %llu accepts\n", (unsigned long long)raised,
                (unsigned long long)accepts);
    if (!accepts) report.error(cycle, "the instruction chosen for the interrupt sweep was never accepted");
  }

 private:
  uint64_t raise_at_ = 0;
  bool waiting_ = false;
};

// TCM READY HOLD
// Each accept of the instruction at pc holds the TCM request ready low for
// the given number of cycles, so that the requests behind it queue up.
struct ReadyHold {
  uint64_t pc = 0;
  uint64_t cycles = 0;
  uint64_t until = 0;

  void on_accept(uint64_t accepted_pc, bool program, uint64_t cycle) {
    if (!program || !pc || accepted_pc != pc) return;
    until = cycle + 1 + cycles;
    std::printf("INFO cycle %llu: TCM ready held low for %llu cycles\n", (unsigned long long)cycle,
                (unsigned long long)cycles);
  }
  bool holding(uint64_t cycle) const { return cycle < until; }
};

}  // namespace pv
