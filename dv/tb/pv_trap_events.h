#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <string>

#include "pv_refmodel.h"
#include "pv_tb_util.h"

namespace pv {

// Where a forced interrupt request is raised, relative to one chosen
// instruction: after a number of register writes to its destination group,
// of MMU requests or responses, or of AW handshakes since the unit accepted
// it.
struct IrqPoint {
  uint64_t insn_number = 0;  // nth program vector instruction accepted, from 1
  uint64_t insn_pc = 0;      // or the first accept at this address
  uint64_t groups = 0;
  uint64_t mmu_requests = 0;
  uint64_t mmu_responses = 0;
  uint64_t write_addresses = 0;
  bool chosen() const { return insn_number || insn_pc; }
};

// Checks of the commit point that need several ports at once: the end event
// of a trapped or interrupted access, the forced interrupt at a chosen point
// of one instruction with its response time and vstart, and the lead of each
// AW over its first W beat.
template <class Top>
class TrapEvents {
 public:
  TrapEvents(Top &top, Report &report, const uint64_t &cycle, unsigned groups_per_reg)
      : top_(top), report_(report), cycle_(cycle), groups_per_reg_(groups_per_reg) {}

  // Set by the testbench
  IrqPoint irq_point;
  uint64_t irq_latency_limit = 0;
  uint64_t irq_vstart_min = 0;
  uint64_t irq_vstart_max = ~0ull;
  bool irq_vstart_checked = false;
  uint64_t aw_lead_limit = 0;
  bool end_events_observed = false;  // the top has trim_end_valid
  bool trace = false;                // print every record and event
  std::function<void()> raise_irq;
  // Whether a register or memory value retired by the owner is still unwritten
  std::function<std::string(uint64_t owner)> registers_owed;
  std::function<std::string(uint64_t owner)> memory_owed;

  // Figures
  uint64_t irq_latency = 0;
  uint64_t aw_lead_max = 0;
  uint64_t end_events = 0;

  void reset() {
    open_.clear();
    arrived_.clear();
    accepted_ = 0;
    chosen_tag_ = -1;
    irq_raised_ = false;
    irq_answered_ = false;
    aw_bursts_.clear();
  }

  // ACCEPT AND RETIREMENT
  void on_accept(unsigned tag, uint32_t insn, uint64_t pc, bool program, uint64_t mmu_sent, uint64_t mmu_answered,
                 uint64_t aw_handshakes) {
    if (!program) return;
    ++accepted_;
    if (chosen_tag_ >= 0 || irq_raised_ || !irq_point.chosen()) return;
    if (irq_point.insn_number ? accepted_ != irq_point.insn_number : pc != irq_point.insn_pc) return;
    chosen_tag_ = int(tag);
    chosen_insn_ = insn;
    chosen_dest_ = (insn >> 7) & 31;
    chosen_writes_ = 0;
    chosen_sent_base_ = mmu_sent;
    chosen_mmu_base_ = mmu_answered;
    chosen_aw_base_ = aw_handshakes;
    std::printf("INFO cycle %llu: instruction %08x at %s accepted with tag %u, interrupt point chosen\n",
                (unsigned long long)cycle_, insn, hex(pc).c_str(), tag);
    if (!irq_point.groups && !irq_point.mmu_requests && !irq_point.mmu_responses && !irq_point.write_addresses)
      raise("at its accept");
  }

  // Called with the response on the port, before the model runs it, so that
  // first_element is still the vstart the instruction started from.
  void on_retirement(uint32_t insn, uint64_t owner, const std::string &where, uint64_t first_element) {
    const unsigned status = top_.rsp_status_o;
    const unsigned tag = top_.rsp_tag_o;
    if (status == 2 && irq_raised_ && !irq_answered_) {
      irq_answered_ = true;
      irq_latency = cycle_ - irq_cycle_;
      std::printf("INFO cycle %llu: interrupted response %llu cycles after the forced request, vstart %llu at %s\n",
                  (unsigned long long)cycle_, (unsigned long long)irq_latency,
                  (unsigned long long)top_.rsp_vstart_o, where.c_str());
      if (irq_vstart_checked) {
        const uint64_t vstart = top_.rsp_vstart_o;
        if (chosen_tag_ >= 0 && int(tag) != chosen_tag_)
          report_.error(cycle_, "forced interrupt taken at " + where + ", not at the chosen instruction");
        if (vstart < irq_vstart_min || vstart > irq_vstart_max)
          report_.error(cycle_, "interrupted response with vstart " + std::to_string(vstart) + " outside " +
                                    std::to_string(irq_vstart_min) + " to " + std::to_string(irq_vstart_max) +
                                    " at " + where);
      }
    }
    // An illegal encoding, or an access stopped before its first element,
    // writes nothing, and the unit may send no event for it.
    if (!RefModel::is_memory(insn) || status == 0) return;
    const bool optional = (status == 1 && top_.rsp_cause_o == CAUSE_ILLEGAL) ||
                          (status == 2 && top_.rsp_vstart_o == first_element);
    open_.push_back({tag, owner, where, optional});
    if (trace)
      std::printf("INFO cycle %llu: end event owed for %s, status %u cause %u vstart %llu\n",
                  (unsigned long long)cycle_, where.c_str(), status, unsigned(top_.rsp_cause_o),
                  (unsigned long long)top_.rsp_vstart_o);
  }

  // END EVENTS
  // The monitor reports events at the clock edge, and they are checked after
  // the edge so that the register writes of the same edge are in.
  void on_end_event(unsigned tag) { arrived_.push_back(tag); }

  void check_end_events() {
    for (const unsigned tag : arrived_) {
      ++end_events;
      if (trace) std::printf("INFO cycle %llu: end event for tag %u\n", (unsigned long long)cycle_, tag);
      // Events come in program order, so every older open access has missed
      // its own. An access that may go without an event takes one only when
      // no other open access has that tag.
      auto found = std::find_if(open_.begin(), open_.end(),
                                [&](const Open &access) { return access.tag == tag && !access.optional; });
      if (found == open_.end())
        found = std::find_if(open_.begin(), open_.end(), [&](const Open &access) { return access.tag == tag; });
      if (found == open_.end()) {
        report_.error(cycle_, "end event for tag " + std::to_string(tag) + " with no trapped access of that tag open");
        continue;
      }
      for (auto skipped = open_.begin(); skipped != found; ++skipped)
        if (!skipped->optional)
          report_.error(cycle_, "end event for tag " + std::to_string(tag) + " before the event of the older " +
                                    skipped->where);
      const Open access = *found;
      open_.erase(open_.begin(), found + 1);
      const std::string registers = registers_owed ? registers_owed(access.owner) : "";
      const std::string memory = memory_owed ? memory_owed(access.owner) : "";
      if (!registers.empty())
        report_.error(cycle_, "end event of " + access.where + " before its register write: " + registers);
      if (!memory.empty()) report_.error(cycle_, "end event of " + access.where + " before its store: " + memory);
    }
    arrived_.clear();
  }

  // PER-CYCLE PORT CHECKS
  // Called after the port models sampled the cycle.
  void sample(uint64_t mmu_sent, uint64_t mmu_answered, uint64_t aw_handshakes) {
    if (chosen_tag_ >= 0 && !irq_raised_) {
      if (irq_point.mmu_requests && mmu_sent - chosen_sent_base_ >= irq_point.mmu_requests)
        raise("after " + std::to_string(irq_point.mmu_requests) + " MMU requests");
      else if (irq_point.mmu_responses && mmu_answered - chosen_mmu_base_ >= irq_point.mmu_responses)
        raise("after " + std::to_string(irq_point.mmu_responses) + " MMU responses");
      else if (irq_point.write_addresses && aw_handshakes - chosen_aw_base_ >= irq_point.write_addresses)
        raise("after " + std::to_string(irq_point.write_addresses) + " AW handshakes");
    }
  }

  void on_register_write(unsigned group) {
    if (chosen_tag_ < 0 || irq_raised_ || !irq_point.groups) return;
    const unsigned reg = group / groups_per_reg_;
    if (reg < chosen_dest_ || reg >= std::min(chosen_dest_ + 8, 32u)) return;
    if (++chosen_writes_ >= irq_point.groups)
      raise("after " + std::to_string(chosen_writes_) + " writes to its destination group");
  }

  // W beats follow their AW in order, so the bursts form one queue.
  void sample_write_channel(bool aw_handshake, bool w_valid, bool w_handshake, bool w_last) {
    if (aw_handshake) aw_bursts_.push_back({cycle_, false});
    if (w_valid && !aw_bursts_.empty() && !aw_bursts_.front().first_seen) {
      const uint64_t lead = cycle_ - aw_bursts_.front().aw_cycle;
      aw_bursts_.front().first_seen = true;
      aw_lead_max = std::max(aw_lead_max, lead);
      if (aw_lead_limit && lead > aw_lead_limit)
        report_.error(cycle_, "first W beat offered " + std::to_string(lead) + " cycles after its AW, over " +
                                  std::to_string(aw_lead_limit));
    }
    if (w_handshake && w_last && !aw_bursts_.empty()) aw_bursts_.pop_front();
  }

  // END OF RUN
  void finish() {
    if (irq_point.chosen() && !irq_raised_)
      report_.error(cycle_, "the chosen interrupt point was never reached");
    if (irq_latency_limit || irq_vstart_checked) {
      if (!irq_answered_)
        report_.error(cycle_, "no interrupted response to the forced request");
      else if (irq_latency_limit && irq_latency > irq_latency_limit)
        report_.error(cycle_, "interrupted response " + std::to_string(irq_latency) + " cycles after the request, over " +
                                  std::to_string(irq_latency_limit));
    }
    if (aw_lead_limit)
      std::printf("INFO longest lead of an AW over its first W beat %llu cycles\n", (unsigned long long)aw_lead_max);
    if (!end_events_observed) {
      if (!open_.empty())
        std::printf("INFO %zu end events of trapped accesses not checked: the top has no trim_end_valid\n",
                    open_.size());
      return;
    }
    std::printf("INFO %llu end events of trapped or interrupted accesses\n", (unsigned long long)end_events);
    for (const auto &access : open_)
      if (!access.optional) report_.error(cycle_, "no end event by the end of the run for " + access.where);
  }

 private:
  struct Open {
    unsigned tag;
    uint64_t owner;
    std::string where;
    bool optional;
  };
  struct WriteBurst {
    uint64_t aw_cycle;
    bool first_seen;
  };

  Top &top_;
  Report &report_;
  const uint64_t &cycle_;
  unsigned groups_per_reg_;
  std::deque<Open> open_;
  std::deque<unsigned> arrived_;
  std::deque<WriteBurst> aw_bursts_;
  uint64_t accepted_ = 0;
  int chosen_tag_ = -1;
  uint32_t chosen_insn_ = 0;
  unsigned chosen_dest_ = 0;
  uint64_t chosen_writes_ = 0;
  uint64_t chosen_sent_base_ = 0;
  uint64_t chosen_mmu_base_ = 0;
  uint64_t chosen_aw_base_ = 0;
  bool irq_raised_ = false;
  bool irq_answered_ = false;
  uint64_t irq_cycle_ = 0;

  void raise(const std::string &why) {
    irq_raised_ = true;
    irq_cycle_ = cycle_;
    std::printf("INFO cycle %llu: interrupt request forced %s (tag %d)\n", (unsigned long long)cycle_, why.c_str(),
                chosen_tag_);
    if (raise_irq) raise_irq();
  }
};

}  // namespace pv
