#pragma once

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "pv_hart.h"
#include "pv_refmodel.h"
#include "pv_soak.h"
#include "pv_tb_util.h"

namespace pv {

constexpr uint32_t PROBE_INSN = 0xC2002073;        // csrrs x0, vl, x0
constexpr uint32_t RESET_PROBE_INSN = 0xC21022F3;  // csrrs t0, vtype, x0
constexpr unsigned NUM_TAGS = 32;
constexpr unsigned RUN_AHEAD = 16;
// Cycles after its retirement in which a store may still read data that an
// older instruction writes
constexpr uint64_t LATE_WRITE_CYCLES = 2000;

// Where a stored byte comes from, in the bit-flip soak. may_drop marks a
// byte whose data or mask word may have been poisoned, which the unit drops.
// A byte from a data word that was clean up to the retirement of its store
// names that word, because a store can read its data after it retires and an
// older instruction can still write poison there. A byte from a data word
// that was poisoned at the retirement while an older instruction still owed
// it a value names that word and a watch on that value. The model memory
// takes a byte that the unit may drop only when its write reaches the bus.
struct ByteSource {
  bool may_drop = false;
  int word = -1;  // register-file word, 8 per 64 bytes of register
  uint64_t since = 0, until = 0;
  int rewrite = -1;  // watch on the older value owed to its data word
  bool on_bus = false;
  bool read_before = false;  // a younger load that reads it has retired
  bool ended = false;        // the end event of its trapped or interrupted store has come
  unsigned tag = 0;          // of its store, with the cycles of its accept and commit
  uint64_t accepted = 0, committed = 0;
};

// Byte-by-byte comparison of AXI write data with the stores of the model.
class WriteTracker {
 public:
  void expect(uint64_t pa, uint8_t value, Report &report, uint64_t cycle, ByteSource source = {}) {
    source.tag = tag;
    source.accepted = accepted;
    source.committed = committed;
    Track &track = bytes_[pa];
    track.expected.push_back(value);
    track.may_drop.push_back(source);
    track.owners.push_back(owner);
    match(pa, track, report, cycle);
  }
  void observe(uint64_t pa, uint8_t value, Report &report, uint64_t cycle) {
    Track &track = bytes_[pa];
    track.observed.push_back(value);
    track.observed_at.push_back(cycle);
    match(pa, track, report, cycle);
  }
  void finish(Report &report, uint64_t cycle) {
    unsigned shown = 0;
    for (const auto &suspect : suspects_) {
      if (excused_at(suspect.first)) {
        ++excused_bytes;
        continue;
      }
      if (shown++ < 4) report.error(cycle, suspect.second);
    }
    for (auto &entry : bytes_) {
      if (entry.second.expected.empty() && entry.second.observed.empty()) continue;
      if (entry.second.observed.empty() && take_spare(entry.first, entry.second, entry.second.expected.size())) {
        ++excused_bytes;
        if (entry.second.expected.empty()) continue;
      }
      const bool droppable = entry.second.observed.empty() &&
                             std::all_of(entry.second.may_drop.begin(), entry.second.may_drop.end(),
                                         [&](const ByteSource &source) { return may_be_dropped(source); });
      if (!entry.second.expected.empty() && !entry.second.observed.empty()) {
        if (shown++ < 4)
          report.error(cycle, "AXI write of byte " + hex(entry.first) + " carries " +
                                  hex(entry.second.observed.front()) + ", model stored " +
                                  hex(entry.second.expected.front()));
        continue;
      }
      if (tolerant && (droppable || excused_at(entry.first))) {
        ++excused_bytes;
        dropped_.insert(entry.first);
        continue;
      }
      if (shown++ < 4)
        report.error(cycle, "byte " + hex(entry.first) +
                                (entry.second.expected.empty() ? " written on AXI but never stored by the model"
                                                               : " stored by the model but never written on AXI"));
    }
    for (const auto &handover : handovers_) {
      if (drop_logged && drop_logged(handover.from_tag, handover.since)) continue;
      if (shown++ < 4)
        report.error(cycle, "AXI write of byte " + hex(handover.pa) + " (" + hex(handover.value) + ") at cycle " +
                                std::to_string(handover.cycle) + " was taken as the store of tag " +
                                std::to_string(handover.to_tag) + " in place of the older store of tag " +
                                std::to_string(handover.from_tag) + ", which logged no drop");
    }
  }
  void reset() {
    bytes_.clear();
    suspects_.clear();
    dropped_.clear();
    handovers_.clear();
  }

  // In the bit-flip soak a store byte whose data word may have been poisoned
  // when the store read it is held until the end. It is excused when it
  // never arrives, and its write may go to a younger store of the same value
  // when that store had committed and the older one logged a drop.
  bool tolerant = false;
  uint64_t excused_bytes = 0;
  // Whether a data word may have been poisoned between two cycles
  std::function<bool(unsigned word, uint64_t since, uint64_t until)> word_may_be_poisoned;
  // Cycle at which a watched older value was written, false while it is
  // owed or when it left the lane word poisoned
  std::function<bool(int watch, uint64_t &cycle)> rewritten_clean;
  // Whether the harness placed a double-bit flip in a data word after one
  // cycle and up to another
  std::function<bool(unsigned word, uint64_t after, uint64_t until)> word_flipped;
  // Whether a drop record of the tag was read, or a record lost, since a cycle
  std::function<bool(unsigned tag, uint64_t since)> drop_logged;

  bool excused_at(uint64_t pa) const { return dropped_.count(pa) != 0; }

  // Gives the model memory a byte held back until its write reached the bus
  std::function<void(uint64_t pa, uint8_t value)> on_bus_write;

  // A younger load has read these bytes from the model memory. A load is
  // read only after the write responses of older stores to its bytes, so a
  // held-back byte that reaches the bus after this is a younger store's.
  void on_model_read(const std::vector<uint64_t> &reads) {
    for (uint64_t pa : reads) {
      const auto found = bytes_.find(pa);
      if (found == bytes_.end()) continue;
      for (auto &source : found->second.may_drop)
        if (source.on_bus) source.read_before = true;
    }
  }

  // Retirement that the next expected bytes belong to, and the first byte of
  // one retirement still waiting for its write. A byte that the unit may
  // have dropped for poison is not owed at the end event of its store,
  // because a dropped element never leaves, and a write of it after that
  // event is a younger store's.
  uint64_t owner = 0;
  unsigned tag = 0;  // of that retirement, with its accept and commit cycles
  uint64_t accepted = 0, committed = 0;
  // Written bytes that no store of the model has claimed yet. They are
  // dropped once reported, so that the writes after them are still matched.
  std::string take_unexpected() {
    std::string first;
    size_t count = 0;
    for (auto &entry : bytes_) {
      if (entry.second.observed.empty()) continue;
      if (first.empty()) first = hex(entry.first) + " (" + hex(entry.second.observed.front()) + ")";
      count += entry.second.observed.size();
      entry.second.observed.clear();
      entry.second.observed_at.clear();
    }
    return first.empty() ? "" : std::to_string(count) + " bytes that the model has not stored, first " + first;
  }
  std::string owed_up_to(uint64_t retirement) const {
    for (const auto &entry : bytes_)
      for (size_t i = 0; i < entry.second.owners.size(); ++i)
        if (entry.second.owners[i] <= retirement)
          return "byte " + hex(entry.first) + " (" + hex(entry.second.expected[i]) + ") not yet written";
    return "";
  }
  std::string owed(uint64_t retirement) {
    std::string first;
    for (auto &entry : bytes_)
      for (size_t i = 0; i < entry.second.owners.size(); ++i) {
        if (entry.second.owners[i] != retirement) continue;
        if (tolerant && may_be_dropped(entry.second.may_drop[i]))
          entry.second.may_drop[i].ended = true;
        else if (first.empty())
          first = "byte " + hex(entry.first) + " (" + hex(entry.second.expected[i]) + ") not yet written";
      }
    return first;
  }

 private:
  struct Track {
    std::deque<uint8_t> expected;
    std::deque<ByteSource> may_drop;
    std::deque<uint64_t> owners;
    std::deque<uint8_t> observed;
    std::deque<uint64_t> observed_at;
    // The last write given to a store that may have dropped the byte. A later
    // store of the same value may own it instead.
    bool spare = false;
    uint8_t spare_value = 0;
    uint64_t spare_cycle = 0;
    ByteSource spare_source;
  };
  struct Handover {
    uint64_t pa, cycle;
    uint8_t value;
    unsigned from_tag, to_tag;
    uint64_t since;  // accept of the older store
  };

  // A word that an older value rewrites clean must be written from then on,
  // unless a new double-bit flip reaches it before the store reads it. The
  // store reads it within LATE_WRITE_CYCLES of its retirement or of the
  // rewrite, whichever is later.
  bool may_be_dropped(const ByteSource &source) const {
    if (source.may_drop) return true;
    if (source.word < 0) return false;
    if (source.rewrite >= 0) {
      uint64_t clean = 0;
      if (!rewritten_clean || !word_flipped) return false;
      if (!rewritten_clean(source.rewrite, clean)) return true;
      return word_flipped(unsigned(source.word), clean, std::max(source.until, clean + LATE_WRITE_CYCLES));
    }
    return word_may_be_poisoned && word_may_be_poisoned(unsigned(source.word), source.since, source.until);
  }
  // A later store that the model wrote to memory at once has the last word
  static bool last_direct(const Track &track) {
    return std::all_of(track.may_drop.begin() + 1, track.may_drop.end(),
                       [](const ByteSource &source) { return source.on_bus; });
  }

  std::map<uint64_t, Track> bytes_;
  std::vector<std::pair<uint64_t, std::string>> suspects_;
  std::set<uint64_t> dropped_;  // bytes excused as stores of possibly poisoned data
  std::vector<Handover> handovers_;

  // Gives the spare write to the first of the next count stores that expects
  // its value, when every store before that one may have dropped the byte
  // and the write came after that store's commit. The older store that had
  // the write then counts as having dropped it, which a drop record of its
  // tag must show by the end of the run.
  bool take_spare(uint64_t pa, Track &track, size_t count) {
    if (!track.spare || !may_be_dropped(track.spare_source)) return false;
    for (size_t i = 0; i < count; ++i) {
      if (track.expected[i] == track.spare_value && !may_be_dropped(track.may_drop[i])) {
        if (track.spare_cycle <= track.may_drop[i].committed) return false;
        handovers_.push_back({pa, track.spare_cycle, track.spare_value, track.spare_source.tag, track.may_drop[i].tag,
                              track.spare_source.accepted});
        track.expected.erase(track.expected.begin() + long(i));
        track.may_drop.erase(track.may_drop.begin() + long(i));
        track.owners.erase(track.owners.begin() + long(i));
        track.spare = false;
        return true;
      }
      if (!may_be_dropped(track.may_drop[i])) return false;
    }
    return false;
  }

  // A store of this byte that never reached AXI is skipped when the written
  // value matches a later store. It is excused at once when its source could
  // be poisoned, and otherwise held until the end as missing, unless the
  // spare write can be its own. A write of the oldest store's value goes to
  // a later store of that value when the oldest may have dropped the byte and
  // can no longer write it, after its end event or a younger load's read.
  bool skip_dropped(uint64_t pa, Track &track) {
    const ByteSource &oldest = track.may_drop.front();
    if (track.expected.front() == track.observed.front() &&
        !((oldest.ended || oldest.read_before) && may_be_dropped(oldest)))
      return false;
    for (size_t later = 1; later < track.expected.size(); ++later) {
      if (track.expected[later] != track.observed.front()) continue;
      for (size_t skipped = 0; skipped < later; ++skipped) {
        if (may_be_dropped(track.may_drop.front())) {
          ++excused_bytes;
          dropped_.insert(pa);
        } else if (take_spare(pa, track, 1)) {
          ++excused_bytes;
          dropped_.insert(pa);
          continue;
        } else {
          suspects_.push_back({pa, "store of byte " + hex(pa) + " (" + hex(track.expected.front()) +
                                       ") never written on AXI before a later one"});
        }
        track.expected.pop_front();
        track.may_drop.pop_front();
        track.owners.pop_front();
      }
      return true;
    }
    return false;
  }

  // A write of a younger store can leave on commit, before its retirement
  // gives the model's value. Behind a droppable byte it waits for that value.
  void match(uint64_t pa, Track &track, Report &report, uint64_t cycle) {
    while (!track.expected.empty() && !track.observed.empty()) {
      if (tolerant && skip_dropped(pa, track)) continue;
      const ByteSource &source = track.may_drop.front();
      if (tolerant && (source.may_drop || source.word >= 0) && track.expected.front() != track.observed.front()) break;
      if (track.expected.front() != track.observed.front())
        report.error(cycle, "AXI write of byte " + hex(pa) + " carries " + hex(track.observed.front()) +
                                ", model stored " + hex(track.expected.front()));
      else if (source.read_before)
        report.error(cycle, "AXI write of byte " + hex(pa) + " after a younger load that reads it retired");
      else if (source.ended)
        report.error(cycle, "AXI write of byte " + hex(pa) + " after the end event of its store");
      else if (source.on_bus && on_bus_write && last_direct(track))
        on_bus_write(pa, track.observed.front());
      track.spare = tolerant && (source.may_drop || source.word >= 0);
      track.spare_value = track.observed.front();
      track.spare_cycle = track.observed_at.front();
      track.spare_source = source;
      track.expected.pop_front();
      track.may_drop.pop_front();
      track.owners.pop_front();
      track.observed.pop_front();
      track.observed_at.pop_front();
    }
  }
};

// Core side of the issue, commit, kill, response, interrupt and fence ports.
// The hart runs ahead of the unit on the correct path. A vector instruction
// becomes an entry; the model executes it when its retirement arrives, and a
// trap or interrupt rolls the hart back to the entry's snapshot.
template <class Top>
class CoreModel {
 public:
  CoreModel(Top &top, Hart &hart, RefModel &model, Knobs &knobs, Random &random, Report &report,
            WriteTracker &writes, const uint64_t &cycle)
      : top_(top), hart_(hart), model_(model), knobs_(knobs), random_(random), report_(report),
        writes_(writes), cycle_(cycle) {
    hart_.vector = [this](uint32_t insn, const Operands &ops) { return on_vector(insn, ops); };
    hart_.scalar_access = [this](uint64_t pa, bool store) {
      const bool go = knobs_.fence_early ? fenced_access() : quiet(true);
      if (go && !store) check_fence_load(pa);
      return go;
    };
    hart_.system = [this](uint32_t insn) { return on_system(insn); };
    hart_.sfence = [this]() { return on_sfence(); };
    hart_.scalar_trap_ready = [this]() { return quiet(false); };
  }

  // Counters
  uint64_t poison_traps = 0;   // masked loads trapped on a poisoned v0 word
  uint64_t mask_drops = 0;     // poisoned v0 words whose store elements the model dropped
  uint64_t data_drops = 0;     // store bytes the model dropped for poisoned data
  uint64_t unsure_stores = 0;  // stores whose v0 poison changed while they ran
  uint64_t owed_words = 0;     // poisoned store data words that an older instruction still owed a value
  uint64_t flags_excused = 0;  // flags updates that differ after a possibly poisoned operand
  uint64_t retired = 0, traps = 0, interrupts = 0, kills = 0, wrong_path = 0, probes = 0, fences = 0,
           shootdowns = 0, early = 0, tagged_fences = 0, speculative_loads = 0, remote_shootdowns = 0,
           fence_loads = 0, named_holds = 0;
  uint64_t last_progress = 0;
  bool compare_pending = false;  // a probe retired: the register file is ready to compare
  bool trap_trace = false;       // print every trap response
  // Port events of this cycle, for checks against the memory models
  bool fence_acked_now = false;
  bool remote_requested_now = false;
  bool remote_acked_now = false;
  // Bit-flip soak: poison of every v0 word and of one data word from a cycle
  // up to now (Soak::WordState), and the double flips behind a v0 word that
  // a masked access met
  std::function<std::vector<unsigned>(uint64_t since)> v0_states;
  std::function<unsigned(unsigned reg, unsigned word, uint64_t since)> data_state;
  // Whether one of a set of registers may have held poison since a cycle
  std::function<bool(uint32_t regs, uint64_t since)> regs_may_be_poisoned;
  // Watch on the values that older retired instructions still owe a word, -1 when none is owed
  std::function<int(unsigned reg, unsigned word)> watch_rewrite;
  std::function<void(unsigned word, uint64_t since)> on_v0_read;
  // Whether the index group of an indexed load or store could have been poisoned since it was accepted
  std::function<bool(uint32_t insn, uint64_t since)> index_may_be_poisoned;
  // Whether the source of a scalar-returning instruction could have been poisoned since it was accepted
  std::function<bool(uint32_t insn, uint64_t since)> scalar_may_be_poisoned;
  // Called after the model executes a retired instruction, with the registers before it
  std::function<void(const std::vector<uint8_t> &before, const std::string &where)> on_executed;
  // CSRs of the unit that the reference model does not hold (the PV-E range
  // regions). owns_csr picks them and csr_access applies a retired access to
  // the harness copy and returns the old value.
  std::function<bool(unsigned csr)> owns_csr;
  std::function<uint64_t(uint32_t insn, uint64_t rs1_value)> csr_access;
  // Every accept, and every retirement response before the model runs it,
  // numbered in order, for the commit-point checks
  std::function<void(unsigned tag, uint32_t insn, uint64_t pc, bool program)> on_accept;
  std::function<void(uint32_t insn, uint64_t retirement, const std::string &where)> on_retirement;
  uint64_t retirements = 0;
  // The latest trap response, for timing it from its own faulting response
  struct TrapRecord {
    uint64_t cycle = 0;  // of the response
    uint32_t insn = 0;
    uint64_t accept_cycle = 0;
    std::vector<uint64_t> reads;  // physical bytes of the completed elements
  } last_trap;

  void reset() {
    window_.clear();
    responses_held_until_ = 0;
    fence_load_.armed = false;
    offering_ = false;
    kill_pending_ = false;
    wait_active_ = false;
    irq_ = false;
    irq_forced_ = false;
    fence_ = false;
    fence_done_ = false;
    fence_has_tag_ = false;
    fence_tag_ = 0;
    fence_holds_kill_ = false;
    fence_forced_ = false;
    fence_name_killed_ = false;
    named_held_ = false;
    forced_kill_ = false;
    reset_fence_wait();
    sfence_state_ = 0;
    remote_sfence_ = false;
    remote_seen_ = false;
    next_tag_ = 0;
    probe_after_reset_ = true;
    probe_wanted_ = false;
    flags_expected_.clear();
    accrued_ = 0;
    log_draining_ = false;
    last_progress = cycle_;
  }

  bool window_empty() const { return window_.empty(); }

  // Reads a byte of the memory behind the unit's ports
  std::function<bool(uint64_t pa, uint8_t &value)> bus_byte;

  // ERROR LOG
  // Records are read and popped through the CSRs, one sequence at a time.
  std::function<void(uint64_t info, uint64_t address)> on_log_record;
  uint64_t log_reads = 0;
  // The bit-flip soak is given every pverrovf value, read or returned by the
  // clear, and judges the losses itself. Elsewhere a lost record is an error.
  std::function<void(uint64_t value, bool clear)> on_log_overflow;

  bool log_draining() const { return log_draining_; }

  void drain_log() {
    if (log_draining_) return;
    log_draining_ = true;
    push_log({CSR_PVERRINF});
  }
  bool flags_outstanding() const { return !flags_expected_.empty(); }

  void describe() const {
    std::printf("INFO core window:%s\n", window_.empty() ? " empty" : "");
    for (const auto &entry : window_)
      std::printf("INFO   tag %2u pc %s insn %08x%s%s%s%s%s\n", entry.tag, hex(entry.pc).c_str(), entry.insn,
                  entry.accepted ? " accepted" : "", entry.commit_sent ? " committed" : "",
                  entry.wrong_path ? " wrong-path" : "", entry.zombie ? " zombie" : "", entry.probe ? " probe" : "");
    std::printf("INFO   offering %d kill %d (tag %u) irq %d fence %d (tag %d %u) shootdown %d remote %d\n", offering_,
                kill_pending_, kill_tag_, irq_, fence_, fence_has_tag_, fence_tag_, sfence_state_, remote_sfence_);
  }

  void request_probe() { probe_wanted_ = true; }

  // Raises the interrupt request and holds it until an interrupted response.
  void force_irq() {
    irq_ = true;
    irq_since_ = cycle_;
    irq_forced_ = true;
  }

  // FORCED FENCE
  // A tagged fence raised by the testbench on one accepted instruction, after
  // the core model has driven the ports of the cycle. Its ack must follow the
  // retirement of that instruction and every store byte that the model
  // expects from it and older stores. The ack does not stand for the hart's
  // own fence.
  bool force_fence(unsigned tag) {
    if (fence_) return false;
    Entry *named = live_entry(tag);
    if (!named && offering_ && window_[offer_index_].tag == tag && !window_[offer_index_].wrong_path &&
        !window_[offer_index_].zombie)
      named = &window_[offer_index_];
    if (!named) return false;
    name_for_fence(*named);
    begin_fence_wait(named);
    fence_ = true;
    fence_has_tag_ = true;
    fence_tag_ = tag;
    fence_forced_ = true;
    fence_name_killed_ = false;
    named_held_ = false;
    forced_retirement_ = 0;
    ++tagged_fences;
    top_.fence_req_i = 1;
    top_.fence_has_tag_i = 1;
    top_.fence_tag_i = tag;
    return true;
  }

  bool live(unsigned tag) { return live_entry(tag) != nullptr; }

  // The program instruction on offer in this cycle
  bool offered(unsigned &tag, uint64_t &pc) const {
    if (!offering_) return false;
    const Entry &entry = window_[offer_index_];
    if (entry.probe || entry.log_csr || entry.wrong_path || entry.zombie) return false;
    tag = entry.tag;
    pc = entry.pc;
    return true;
  }

  // Holds rsp_ready_i low up to the given cycle, from this cycle on
  void hold_responses(uint64_t until) {
    responses_held_until_ = std::max(responses_held_until_, until);
    top_.rsp_ready_i = 0;
  }

  void hold_commit(unsigned tag, uint64_t until) {
    if (Entry *entry = live_entry(tag))
      if (!entry->commit_sent) entry->commit_at = std::max(entry->commit_at, until);
  }

  // FORCED KILL
  // A kill of a program instruction that is held or being accepted, driven
  // after the core model has driven the ports of the cycle. It must not meet
  // another kill, nor a commit of the same or a younger instruction.
  bool can_kill(unsigned tag) {
    if (top_.kill_valid_i) return false;
    size_t index = window_.size();
    for (size_t i = 0; i < window_.size(); ++i) {
      const Entry &entry = window_[i];
      const bool offered = offering_ && i == offer_index_;
      if (entry.tag != tag || !(entry.accepted || offered)) continue;
      if (entry.probe || entry.log_csr || entry.wrong_path || entry.zombie || entry.commit_sent) return false;
      index = i;
    }
    if (index == window_.size()) return false;
    if (top_.commit_valid_i)
      for (size_t i = index; i < window_.size(); ++i)
        if (window_[i].tag == top_.commit_tag_i && window_[i].accepted) return false;
    return true;
  }

  // Survivors not yet committed commit no earlier than hold_until.
  void force_kill(unsigned tag, uint64_t hold_until) {
    top_.kill_valid_i = 1;
    top_.kill_tag_i = tag;
    forced_kill_ = true;
    kill_hold_until_ = hold_until;
  }

  // Holds rsp_ready_i low for the given cycles from the first cycle in which
  // the retirement response of the instruction named by the forced fence is
  // offered. Called after the ports of the cycle are driven and evaluated.
  void hold_named_response(uint64_t cycles) {
    if (!fence_ || !fence_forced_ || named_held_ || !top_.rsp_valid_o || top_.rsp_kind_o != 1 ||
        top_.rsp_tag_o != fence_tag_)
      return;
    const Entry *oldest = nullptr;
    for (const auto &entry : window_)
      if (entry.accepted) {
        oldest = &entry;
        break;
      }
    if (!oldest || !oldest->fence_named) return;
    named_held_ = true;
    ++named_holds;
    hold_responses(cycle_ + cycles);
    std::printf("INFO cycle %llu: retirement response of the named tag %u held for %llu cycles\n",
                (unsigned long long)cycle_, fence_tag_, (unsigned long long)cycles);
  }

  // FENCE HOLD
  // With hold_younger the core takes retirement responses during a fence
  // only up to the last one that the fence waits for, and then holds
  // rsp_ready_i low under every retirement response until the ack, while it
  // goes on issuing and committing. Early results and flags updates are still
  // taken. Every instruction accepted up to the named one is waited for, or
  // every accepted one when the fence has no tag.
  bool hold_younger = false;
  uint64_t younger_holds = 0;  // cycles in which a younger response was offered and held
  uint64_t held_fences = 0;    // fences that held a younger response back
  uint64_t trap_holds = 0;     // trap responses of waited instructions held
  std::function<void()> on_fenced_retired;  // the instruction named by a forced fence retired

  struct FenceWait {
    bool up = false;
    bool tagged = false;
    unsigned tag = 0;
    uint64_t raised = 0;      // first cycle of the request
    bool retired = false;     // no waited instruction is left in the window
    uint64_t retirement = 0;  // retirements up to the last waited one
    unsigned younger = 0;     // younger instructions that owe a retirement response
  };

  FenceWait fence_wait() const {
    FenceWait wait;
    wait.up = fence_;
    wait.tagged = fence_has_tag_;
    wait.tag = fence_tag_;
    wait.raised = fence_raised_at_;
    wait.retired = !waits_left();
    wait.retirement = fence_retirement_;
    for (const auto &entry : window_)
      if (entry.accepted && !entry.fence_waited && !entry.wrong_path && !entry.zombie) ++wait.younger;
    return wait;
  }

  // After a missed deadline the core takes responses again, so that the run
  // can go on.
  void release_fence_hold() { fence_hold_released_ = true; }

  // Called after the ports of the cycle are driven and evaluated
  void hold_younger_response() {
    fence_hold_now_ = hold_younger && fence_ && !fence_hold_released_ && top_.rsp_valid_o && top_.rsp_kind_o == 1 &&
                      !waits_left();
    if (fence_hold_now_) top_.rsp_ready_i = 0;
  }

  // Holds rsp_ready_i low for the given cycles from the first offer of a trap
  // response of an instruction that the fence waits for. Called after the
  // ports of the cycle are driven and evaluated.
  void hold_waited_trap(uint64_t cycles) {
    if (!fence_ || trap_held_ || !top_.rsp_valid_o || top_.rsp_kind_o != 1 || top_.rsp_status_o != 1) return;
    const Entry *oldest = nullptr;
    for (const auto &entry : window_)
      if (entry.accepted) {
        oldest = &entry;
        break;
      }
    if (!oldest || !oldest->fence_waited || oldest->tag != top_.rsp_tag_o) return;
    trap_held_ = true;
    ++trap_holds;
    hold_responses(cycle_ + cycles);
    std::printf("INFO cycle %llu: trap response of the waited tag %u held for %llu cycles\n",
                (unsigned long long)cycle_, oldest->tag, (unsigned long long)cycles);
  }

  // Sets the commit of an accepted instruction that is not yet committed
  void release_commit(unsigned tag, uint64_t at) {
    if (Entry *entry = live_entry(tag))
      if (!entry->commit_sent) entry->commit_at = at;
  }

  // Interrupted loads and stores other than whole-register ones must name an
  // element below vl, and an
  // interrupted store must have written nothing from its vstart on. Only for
  // programs in which no younger store writes before its retirement.
  bool irq_exact = false;

  // DRIVE
  void drive() {
    // Up to scalar_per_cycle instructions run each cycle, until the hart stalls.
    if (!hart_.exited) {
      for (unsigned i = 0; i < knobs_.scalar_per_cycle; ++i) {
        const Hart::Step step = hart_.step();
        if (step == Hart::Step::STALLED || step == Hart::Step::EXITED) break;
      }
    }
    // The first probe after reset is offered in the first cycle out of reset.
    offer_now_ = probe_after_reset_;
    if (probe_after_reset_ || (probe_wanted_ && window_.empty())) {
      push_probe(probe_after_reset_);
      probe_after_reset_ = false;
      probe_wanted_ = false;
    }

    drive_issue();
    drive_commit_kill();
    const bool ready = random_.chance(knobs_.rsp_ready);
    top_.rsp_ready_i = ready && cycle_ >= responses_held_until_;

    // Interrupt request
    if (!irq_ && knobs_.irq > 0 && random_.chance(knobs_.irq)) {
      irq_ = true;
      irq_since_ = cycle_;
    }
    if (irq_ && !irq_forced_ && cycle_ - irq_since_ > 400) irq_ = false;
    irq_forced_ = irq_forced_ && irq_;
    top_.irq_req_i = irq_;

    // Fence and shootdown
    top_.fence_req_i = fence_;
    top_.fence_has_tag_i = fence_ && fence_has_tag_;
    top_.fence_tag_i = fence_ && fence_has_tag_ ? fence_tag_ : 0;
#ifndef PV_BUILD_E
    if (sfence_state_ == 0 && !remote_sfence_ && knobs_.shootdown > 0 && random_.chance(knobs_.shootdown))
      raise_remote_shootdown();
    top_.sfence_req_i = sfence_state_ == 2 || remote_sfence_;
    top_.sfence_kind_i = remote_sfence_ ? sfence_kind_ : 0;
    top_.sfence_asid_i = remote_sfence_ ? sfence_asid_ : 0;
    top_.sfence_vpn_i = remote_sfence_ ? sfence_vpn_ : 0;
#endif
  }

  // SAMPLE
  void sample() {
    fence_acked_now = false;
    remote_acked_now = false;
    remote_requested_now = remote_sfence_ && !remote_seen_;
    remote_seen_ = remote_sfence_;
    if (offering_ && top_.issue_valid_i && top_.issue_ready_o) accept_issue();
    if (top_.commit_valid_i) on_commit_sent();
    if (top_.kill_valid_i) on_kill_sent();
    // A retirement response transferred in the ack cycle counts as before the ack.
    if (top_.rsp_valid_o && top_.rsp_ready_i) on_response();
    if (fence_ && top_.fence_ack_o) {
      if (fence_has_tag_) check_fence_retired();
      if (fence_forced_) {
        check_forced_fence();
        fence_has_tag_ = false;
      }
      fence_ = false;
      if (!fence_forced_) fence_done_ = true;
      fence_forced_ = false;
      fence_name_killed_ = false;
      fence_holds_kill_ = false;
      fence_acked_now = true;
      ++fences;
    } else if (top_.fence_ack_o) {
      report_.error(cycle_, "fence ack without a request");
    }
    sample_fence_wait();
#ifndef PV_BUILD_E
    if (remote_sfence_ && top_.sfence_ack_o) {
      remote_sfence_ = false;
      remote_seen_ = false;
      remote_acked_now = true;
      ++shootdowns;
    } else if (sfence_state_ == 2 && top_.sfence_ack_o) {
      sfence_state_ = 3;
      ++shootdowns;
    } else if (top_.sfence_ack_o) {
      report_.error(cycle_, "shootdown ack without a request");
    }
#endif
    if (!flags_expected_.empty() && !top_.flags_pending_o)
      report_.error(cycle_, "flags_pending_o low while tag " + std::to_string(flags_expected_.front().tag) +
                                " owes its flags update");
  }

 private:
  struct Entry {
    uint32_t insn = 0;
    Operands ops;
    unsigned tag = 0;
    uint64_t pc = 0;
    bool wrong_path = false;
    bool probe = false;
    bool zombie = false;  // younger than a trap, killed once accepted
    bool accepted = false;
    bool committed = false;
    bool commit_sent = false;
    uint64_t commit_at = 0;
    uint64_t commit_cycle = 0;
    bool early_seen = false;
    uint64_t early_vl = 0;
    bool fence_named = false;  // named by the fence that is up
    bool fence_waited = false;  // the fence that is up waits for its retirement
    uint64_t sequence = 0;     // program vector instructions issued up to this one
    bool waited = false;  // the hart waits for its scalar
    unsigned log_csr = 0;  // an error log access of the harness, not of the program
    uint64_t accept_cycle = 0;
    Hart::Snapshot snapshot;
  };

  Top &top_;
  Hart &hart_;
  RefModel &model_;
  Knobs &knobs_;
  Random &random_;
  Report &report_;
  WriteTracker &writes_;
  const uint64_t &cycle_;

  std::deque<Entry> window_;
  bool offering_ = false;
  size_t offer_index_ = 0;
  bool kill_pending_ = false;
  unsigned kill_tag_ = 0;
  uint64_t kill_at_ = 0;
  bool wait_active_ = false;
  bool wait_ready_ = false;
  unsigned wait_tag_ = 0;  // the instruction whose scalar result the program waits for
  uint64_t wait_value_ = 0;
  uint64_t wait_pc_ = 0;
  bool irq_ = false;
  bool irq_forced_ = false;
  uint64_t irq_since_ = 0;
  bool fence_ = false;
  bool fence_done_ = false;
  bool fence_has_tag_ = false;
  unsigned fence_tag_ = 0;
  bool fence_holds_kill_ = false;  // the speculative group behind the fence stays until the ack
  bool fence_forced_ = false;
  bool fence_name_killed_ = false;  // a forced kill took the named instruction
  uint64_t killed_named_pc_ = 0;
  bool named_held_ = false;  // the named response has been held once
  bool forced_kill_ = false;
  uint64_t kill_hold_until_ = 0;
  uint64_t forced_retirement_ = 0;  // retirement of the instruction that the forced fence names
  uint64_t fence_sequence_ = 0;     // sequence of the instruction that the fence names
  uint64_t issued_ = 0;             // program vector instructions issued
  uint64_t responses_held_until_ = 0;
  uint64_t fence_raised_at_ = 0;
  uint64_t fence_retirement_ = 0;     // retirements up to the last instruction the fence waits for
  bool fence_hold_released_ = false;  // the deadline passed, responses are taken again
  bool fence_held_ = false;           // this fence has held a younger response
  bool trap_held_ = false;            // this fence has held a waited trap response
  bool fence_hold_now_ = false;       // rsp_ready_i is held low for the fence in this cycle
  // A scalar load that a core could send at a fence ack, with the bytes it
  // would read from the memory behind the ports
  struct FenceLoad {
    bool armed = false;
    uint64_t pc = 0, pa = 0, cycle = 0;
    std::vector<uint8_t> bytes;
  } fence_load_;
  int sfence_state_ = 0;  // 0 idle, 1 fencing, 2 shootdown requested, 3 done
  bool remote_sfence_ = false;  // a shootdown not asked for by the program
  bool remote_seen_ = false;
  unsigned sfence_kind_ = 0;
  unsigned sfence_asid_ = 0;
  uint64_t sfence_vpn_ = 0;
  unsigned next_tag_ = 0;
  bool probe_after_reset_ = true;
  bool probe_wanted_ = false;
  bool offer_now_ = false;
  // Flags owed in program order. An FP instruction whose operands may have
  // been poisoned since its accept may raise any flags.
  struct FlagsOwed {
    unsigned tag;
    unsigned fflags;
    uint32_t sources;  // vector registers that its operands span
    uint64_t since;
  };
  std::deque<FlagsOwed> flags_expected_;
  unsigned accrued_ = 0;  // flags received since the hart last wrote fflags
  std::vector<uint32_t> recent_;
  bool log_draining_ = false;
  uint64_t log_info_ = 0;

  unsigned allocate_tag() {
    for (unsigned attempt = 0; attempt < NUM_TAGS; ++attempt) {
      const unsigned tag = (next_tag_ + attempt) % NUM_TAGS;
      // A killed name stays unused while its fence waits
      bool used = fence_ && fence_name_killed_ && tag == fence_tag_;
      for (const auto &entry : window_) used |= entry.tag == tag;
      if (!used) {
        next_tag_ = (tag + 1) % NUM_TAGS;
        return tag;
      }
    }
    return NUM_TAGS;
  }

  Entry *live_entry(unsigned tag) {
    for (auto &entry : window_)
      if (entry.tag == tag && entry.accepted && !entry.wrong_path && !entry.zombie) return &entry;
    return nullptr;
  }

  void name_for_fence(Entry &entry) {
    for (auto &other : window_) other.fence_named = false;
    entry.fence_named = true;
    fence_sequence_ = entry.sequence;
  }

  // FENCE WAITS
  // Marks the entries up to the named one, or every accepted entry when the
  // fence has no tag, as waited for by the fence that rises now.
  void begin_fence_wait(const Entry *named) {
    bool younger = false;
    for (size_t i = 0; i < window_.size(); ++i) {
      Entry &entry = window_[i];
      const bool offered = offering_ && i == offer_index_;
      entry.fence_waited =
          !younger && (entry.accepted || (offered && &entry == named)) && !entry.wrong_path && !entry.zombie;
      younger = younger || &entry == named;
    }
    fence_raised_at_ = cycle_;
    fence_retirement_ = retirements;
    fence_hold_released_ = false;
    fence_held_ = false;
    trap_held_ = false;
  }

  bool waits_left() const {
    return std::any_of(window_.begin(), window_.end(), [](const Entry &entry) { return entry.fence_waited; });
  }

  void sample_fence_wait() {
    if (fence_hold_now_ && top_.rsp_valid_o && !top_.rsp_ready_i) {
      ++younger_holds;
      if (!fence_held_) ++held_fences;
      fence_held_ = true;
    }
    if (fence_acked_now)
      for (auto &entry : window_) entry.fence_waited = false;
  }

  void reset_fence_wait() {
    for (auto &entry : window_) entry.fence_waited = false;
    fence_raised_at_ = cycle_;
    fence_retirement_ = retirements;
    fence_hold_released_ = false;
    fence_hold_now_ = false;
    fence_held_ = false;
    trap_held_ = false;
  }

  // FENCE ACK
  // The retirement responses of the named instruction and of every older one
  // must have been transferred, unless a trap has made the named one dead.
  void check_fence_retired() {
    size_t named = window_.size();
    for (size_t i = 0; i < window_.size(); ++i)
      if (window_[i].fence_named) named = i;
    if (named < window_.size()) window_[named].fence_named = false;
    if (fence_name_killed_) {
      check_killed_fence(named);
      return;
    }
    if (named < window_.size() && !window_[named].wrong_path && !window_[named].zombie) {
      const std::string name = "tag " + std::to_string(window_[named].tag) + " at " + hex(window_[named].pc);
      if (!window_[named].accepted) {
        report_.error(cycle_, "fence ack for " + name + ", which the unit has not accepted");
      } else {
        unsigned owed = 0;
        const Entry *oldest = nullptr;
        for (size_t i = 0; i <= named; ++i) {
          const Entry &entry = window_[i];
          if (!entry.accepted || entry.wrong_path || entry.zombie) continue;
          if (!oldest) oldest = &entry;
          ++owed;
        }
        const bool held =
            top_.rsp_valid_o && !top_.rsp_ready_i && top_.rsp_kind_o == 1 && top_.rsp_tag_o == oldest->tag;
        std::string what = owed == 1 ? "response of the named " + name + " was transferred"
                                     : "responses of " + std::to_string(owed) + " instructions up to the named " +
                                           name + " were transferred";
        if (held) what += ", the response of tag " + std::to_string(oldest->tag) + " is offered and held";
        report_.error(cycle_, "fence ack before the retirement " + what);
      }
    }
    take_fence_load();
  }

  // After a kill of the named instruction the ack must follow the retirement
  // of every instruction older than the kill, the youngest of which now
  // carries the mark.
  void check_killed_fence(size_t survivor) {
    const std::string name = "the killed tag " + std::to_string(fence_tag_);
    if (survivor < window_.size()) {
      const Entry &oldest = window_.front();
      std::string what = std::to_string(survivor + 1) + " older instruction" + (survivor ? "s" : "") +
                         ", the oldest tag " + std::to_string(oldest.tag) + " at " + hex(oldest.pc) + " (" +
                         hex(oldest.insn) + (oldest.commit_sent ? ", committed" : ", not committed") + ")";
      if (top_.rsp_valid_o && !top_.rsp_ready_i && top_.rsp_kind_o == 1 && top_.rsp_tag_o == oldest.tag)
        what += ", whose response is offered and held";
      report_.error(cycle_, "fence ack on " + name + " before the retirement of " + what);
    }
    take_killed_fence_load();
  }

  void check_forced_fence() {
    if (!forced_retirement_) return;
    const std::string owed = writes_.owed_up_to(forced_retirement_);
    if (!owed.empty())
      report_.error(cycle_, "fence ack before the stores up to tag " + std::to_string(fence_tag_) +
                                (fence_name_killed_ ? " (killed)" : "") + " were written: " + owed);
  }

  // LOAD BEHIND THE FENCE
  // When the hart waits at a scalar load and the fence names the youngest
  // vector instruction before it, a core may send the load at the ack. Its
  // bytes are read from the memory behind the ports at the ack and compared,
  // when the hart runs the load, with the model memory after every older store.
  void take_fence_load() {
    fence_load_.armed = false;
    if (!bus_byte || writes_.tolerant || issued_ != fence_sequence_ || !hart_.mem.contains(hart_.pc)) return;
    uint32_t insn = 0;
    std::memcpy(&insn, &hart_.mem.bytes[hart_.pc - RAM_BASE], 4);
    if ((insn & 0x7f) != 0x03) return;
    const unsigned size = 1u << ((insn >> 12) & 3);
    const uint64_t va = hart_.x[(insn >> 15) & 31] + uint64_t(int64_t(int32_t(insn) >> 20));
    uint64_t pa = 0;
    if (hart_.mem.translate(va, false, pa) != CAUSE_NONE) return;
    fence_load_.bytes.assign(size, 0);
    for (unsigned b = 0; b < size; ++b)
      if (!bus_byte(pa + b, fence_load_.bytes[b])) return;
    fence_load_.armed = true;
    fence_load_.pc = hart_.pc;
    fence_load_.pa = pa;
    fence_load_.cycle = cycle_;
  }

  // The load after a killed name is taken from the program, with the hart's
  // base register, which the program leaves unchanged from before the killed
  // instructions to the load.
  void take_killed_fence_load() {
    fence_load_.armed = false;
    const uint64_t pc = killed_named_pc_ + 4;
    if (!bus_byte || writes_.tolerant || !hart_.mem.contains(pc)) return;
    uint32_t insn = 0;
    std::memcpy(&insn, &hart_.mem.bytes[pc - RAM_BASE], 4);
    if ((insn & 0x7f) != 0x03) return;
    const unsigned size = 1u << ((insn >> 12) & 3);
    const uint64_t va = hart_.x[(insn >> 15) & 31] + uint64_t(int64_t(int32_t(insn) >> 20));
    uint64_t pa = 0;
    if (hart_.mem.translate(va, false, pa) != CAUSE_NONE) return;
    fence_load_.bytes.assign(size, 0);
    for (unsigned b = 0; b < size; ++b)
      if (!bus_byte(pa + b, fence_load_.bytes[b])) return;
    fence_load_.armed = true;
    fence_load_.pc = pc;
    fence_load_.pa = pa;
    fence_load_.cycle = cycle_;
  }

  void check_fence_load(uint64_t pa) {
    if (!fence_load_.armed || hart_.pc != fence_load_.pc) return;
    if (pa != fence_load_.pa) {
      fence_load_.armed = false;
      report_.error(cycle_, "scalar load at " + hex(fence_load_.pc) + " reads byte " + hex(pa) +
                                ", not the byte " + hex(fence_load_.pa) + " taken at the fence ack");
      return;
    }
    fence_load_.armed = false;
    ++fence_loads;
    for (unsigned b = 0; b < fence_load_.bytes.size(); ++b) {
      uint8_t expected = 0;
      if (!hart_.mem.read(pa + b, expected) || expected == fence_load_.bytes[b]) continue;
      report_.error(cycle_, "scalar load at " + hex(fence_load_.pc) + " sent at the fence ack of cycle " +
                                std::to_string(fence_load_.cycle) + " reads " + hex(fence_load_.bytes[b]) +
                                " from byte " + hex(pa + b) + ", the older stores leave " + hex(expected));
      return;
    }
  }

  // The hart touches memory or system state only with nothing in flight, and
  // after a fence once vector instructions have run.
  bool quiet(bool memory) {
    if (!window_.empty()) return false;
    if (!memory || fence_done_) return true;
    if (!fence_) begin_fence_wait(nullptr);
    fence_ = true;
    return false;
  }

  // A scalar access with vector instructions in flight fences on the youngest
  // of them, and may send a speculative load behind the fence that is killed
  // only after the ack, so a fence that waits for it hangs.
  bool fenced_access() {
    if (fence_) return false;
    size_t youngest = window_.size();
    for (size_t i = 0; i < window_.size(); ++i) {
      const Entry &entry = window_[i];
      if (entry.wrong_path || entry.zombie) continue;
      if (!fence_done_ && !entry.accepted) return false;
      youngest = i;
    }
    if (fence_done_) return youngest == window_.size();
    begin_fence_wait(youngest < window_.size() ? &window_[youngest] : nullptr);
    fence_ = true;
    fence_has_tag_ = youngest < window_.size();
    fence_tag_ = fence_has_tag_ ? window_[youngest].tag : 0;
    if (fence_has_tag_) {
      name_for_fence(window_[youngest]);
      ++tagged_fences;
    }
    if (fence_has_tag_ && !kill_pending_ && random_.chance(knobs_.fence_speculative)) add_speculative_load();
    return false;
  }

  void add_speculative_load() {
    uint32_t load = 0;
    for (auto insn = recent_.rbegin(); insn != recent_.rend() && !load; ++insn)
      if (RefModel::is_memory(*insn) && (*insn & 0x7f) == 0x07) load = *insn;
    if (!load) return;
    Entry entry;
    entry.wrong_path = true;
    entry.insn = load;
    entry.ops.rs1 = RAM_BASE + (random_.next() & 0xfffc0);
    entry.tag = allocate_tag();
    if (entry.tag == NUM_TAGS) return;
    window_.push_back(entry);
    fence_holds_kill_ = true;
    ++wrong_path;
    ++speculative_loads;
  }

  // A shootdown from elsewhere in the system, by page when a live store or
  // load has a page to name. The mapping does not change, so results must not.
  void raise_remote_shootdown() {
    const Entry *target = nullptr;
    for (const auto &entry : window_) {
      if (!entry.accepted || entry.wrong_path || entry.zombie || !RefModel::is_memory(entry.insn)) continue;
      if (!target || (entry.insn & 0x7f) == 0x27) target = &entry;
    }
    if (!target) return;
    remote_sfence_ = true;
    sfence_kind_ = random_.chance(0.6) ? 2 : random_.range(0, 1);
    sfence_asid_ = unsigned(random_.next() & 0xffff);
    sfence_vpn_ = target->ops.rs1 >> 12;
    ++remote_shootdowns;
  }

  // fflags and fcsr are touched only once every flags update has arrived.
  bool on_system(uint32_t insn) {
    const unsigned csr = insn >> 20;
    const unsigned f3 = (insn >> 12) & 7;
    if (f3 != 0 && f3 != 4 && owns_csr && owns_csr(csr)) return issue_unit_csr(insn);
    const bool fp_csr = f3 != 0 && (csr == 0x001 || csr == 0x003);
    if (fp_csr && (!flags_expected_.empty() || top_.flags_pending_o)) return false;
    if (!quiet(false)) return false;
    const bool writes = (f3 & 3) == 1 || ((insn >> 15) & 31) != 0;
    if (fp_csr && writes) accrued_ = 0;
    return true;
  }

  // The hart does not know these CSRs, so the access is sent to the unit as a
  // vector instruction and finished here. The hart is always told to stall,
  // and it moves past the instruction once the result is in.
  bool issue_unit_csr(uint32_t insn) {
    Operands ops;
    ops.rs1 = (insn >> 12) & 4 ? 0 : hart_.x[(insn >> 15) & 31];
    const VectorReply reply = on_vector(insn, ops);
    if (reply.stall) return false;
    const unsigned rd = (insn >> 7) & 31;
    if (reply.has_scalar && rd) hart_.x[rd] = reply.scalar;
    hart_.pc += 4;
    ++hart_.retired;
    return false;
  }

  void retire_unit_csr(Entry &entry) {
    const unsigned status = top_.rsp_status_o;
    const std::string where = hex(entry.pc) + " " + hex(entry.insn) + " tag " + std::to_string(entry.tag);
    if (status == 2) {
      ++interrupts;
      irq_ = false;
      check_csr_state(top_.rsp_vl_o, where);
      squash_after(entry);
      restore_hart(entry.snapshot);
      return;
    }
    if (status != 0) {
      report_.error(cycle_, "trap (cause " + std::to_string(top_.rsp_cause_o) + ") on " + where);
      squash_after(entry);
      restore_hart(entry.snapshot);
      hart_.take_trap(top_.rsp_cause_o, top_.rsp_tval_o);
      return;
    }
    const uint64_t old_value = csr_access(entry.insn, entry.ops.rs1);
    const uint64_t rsp_scalar = top_.rsp_scalar_o;
    if (((entry.insn >> 7) & 31) && rsp_scalar != old_value)
      report_.error(cycle_, "CSR read " + hex(rsp_scalar) + ", expected " + hex(old_value) + " at " + where);
    check_csr_state(top_.rsp_vl_o, where);
    if (entry.waited && wait_active_ && entry.tag == wait_tag_ && !wait_ready_) {
      wait_ready_ = true;
      wait_value_ = rsp_scalar;
    }
  }

  void restore_hart(const Hart::Snapshot &snapshot) {
    fence_load_.armed = false;
    fence_sequence_ = 0;
    hart_.restore(snapshot);
    hart_.fcsr |= accrued_;
  }

  // PV-E has no shootdown port, so sfence.vma only waits for the unit to go quiet.
  bool on_sfence() {
#ifdef PV_BUILD_E
    return quiet(true);
#else
    if (remote_sfence_ || !quiet(true)) return false;
    if (sfence_state_ == 3) {
      sfence_state_ = 0;
      return true;
    }
    sfence_state_ = 2;
    return false;
#endif
  }

  void push_probe(bool check_reset_state) {
    Entry entry;
    entry.insn = check_reset_state ? RESET_PROBE_INSN : PROBE_INSN;
    entry.probe = true;
    entry.tag = allocate_tag();
    if (entry.tag == NUM_TAGS) return;
    entry.snapshot = hart_.save();
    // The probe goes ahead of instructions the hart has not yet issued.
    size_t position = 0;
    while (position < window_.size() && window_[position].accepted) ++position;
    if (offering_ && offer_index_ >= position) position = offer_index_ + 1;
    window_.insert(window_.begin() + position, entry);
    ++probes;
  }

  static constexpr uint32_t LOG_WRITE = 0x1000;

  // Error log accesses go ahead of instructions the hart has not yet issued,
  // in the order given, and never inside a wrong-path group awaiting its
  // kill.
  void push_log(const std::vector<uint32_t> &csrs) {
    size_t position = 0;
    while (position < window_.size() &&
           (window_[position].accepted || window_[position].wrong_path || window_[position].zombie))
      ++position;
    if (offering_ && offer_index_ >= position) position = offer_index_ + 1;
    for (const uint32_t csr : csrs) {
      Entry entry;
      // csrrw x0 for a pop or a clear, csrrs x0 for a read
      const bool write = csr == CSR_PVERRPOP || (csr & LOG_WRITE);
      entry.insn = ((csr & 0xfff) << 20) | ((write ? 1u : 2u) << 12) | 0x73;
      entry.probe = true;
      entry.log_csr = csr & 0xfff;
      entry.tag = allocate_tag();
      if (entry.tag == NUM_TAGS) {
        log_draining_ = false;
        return;
      }
      entry.snapshot = hart_.save();
      window_.insert(window_.begin() + position++, entry);
    }
  }

  void retire_log(Entry &entry) {
    const unsigned status = top_.rsp_status_o;
    const std::string where = "error log access " + hex(entry.insn) + " tag " + std::to_string(entry.tag);
    if (status != 0) {
      if (status == 1) {
        report_.error(cycle_, "trap (cause " + std::to_string(top_.rsp_cause_o) + ") on " + where);
      } else {
        ++interrupts;
        irq_ = false;
      }
      squash_after(entry);
      return;
    }
    check_csr_state(top_.rsp_vl_o, where);
    const uint64_t value = top_.rsp_scalar_o;
    ++log_reads;
    if ((entry.insn >> 12 & 7) == 1) {
      if (entry.log_csr == CSR_PVERROVF && on_log_overflow) on_log_overflow(value, true);
      return;
    }
    switch (entry.log_csr) {
      case CSR_PVERRINF:
        log_info_ = value;
        if (value >> 63) push_log({CSR_PVERRADR, CSR_PVERRPOP, CSR_PVERRINF});
        else push_log({CSR_PVERROVF});
        break;
      case CSR_PVERRADR:
        if (on_log_record) on_log_record(log_info_, value);
        break;
      case CSR_PVERROVF:
        if (on_log_overflow) on_log_overflow(value, false);
        else if (value) report_.error(cycle_, std::to_string(value) + " error log records lost to a full log");
        if (value) push_log({CSR_PVERROVF | LOG_WRITE});
        log_draining_ = false;
        break;
      default:
        break;
    }
  }

  VectorReply on_vector(uint32_t insn, const Operands &ops) {
    VectorReply reply;
    if (wait_active_) {
      if (wait_pc_ != hart_.pc) report_.error(cycle_, "hart left a vector instruction awaiting its result");
      if (!wait_ready_) {
        reply.stall = true;
        return reply;
      }
      wait_active_ = false;
      reply.has_scalar = true;
      reply.scalar = wait_value_;
      return reply;
    }
    if (window_.size() >= RUN_AHEAD) {
      reply.stall = true;
      return reply;
    }
    Entry entry;
    entry.insn = insn;
    entry.ops = ops;
    entry.pc = hart_.pc;
    entry.tag = allocate_tag();
    if (entry.tag == NUM_TAGS) {
      reply.stall = true;
      return reply;
    }
    entry.snapshot = hart_.save();
    entry.sequence = ++issued_;
    fence_done_ = false;
    entry.waited = RefModel::writes_scalar(insn);
    window_.push_back(entry);
    recent_.push_back(insn);
    if (recent_.size() > 64) recent_.erase(recent_.begin());

    if (knobs_.wrong_path > 0 && random_.chance(knobs_.wrong_path)) add_wrong_path();

    if (entry.waited) {
      wait_active_ = true;
      wait_ready_ = false;
      wait_tag_ = entry.tag;
      wait_pc_ = hart_.pc;
      reply.stall = true;
    }
    return reply;
  }

  // Wrong-path instructions follow the current one and are killed before commit.
  void add_wrong_path() {
    const unsigned count = random_.range(1, 3);
    for (unsigned i = 0; i < count; ++i) {
      Entry entry;
      entry.wrong_path = true;
      entry.insn = recent_.empty() || random_.chance(0.3) ? uint32_t(0x57 | (random_.next() & ~0x7full))
                                                          : recent_[random_.range(0, unsigned(recent_.size() - 1))];
      entry.ops.rs1 = random_.next();
      entry.ops.rs2 = random_.next();
      entry.tag = allocate_tag();
      if (entry.tag == NUM_TAGS) return;
      window_.push_back(entry);
      ++wrong_path;
    }
  }

  void drive_issue() {
    if (!offering_) {
      // Next entry to offer, blocked behind wrong-path entries awaiting their kill.
      for (size_t i = 0; i < window_.size(); ++i) {
        const Entry &entry = window_[i];
        if (entry.accepted) continue;
        bool blocked = false;
        for (size_t j = 0; j < i; ++j) blocked |= window_[j].wrong_path || window_[j].zombie;
        if (blocked && !entry.wrong_path) break;
        if (offer_now_ || random_.chance(knobs_.issue_offer)) {
          offering_ = true;
          offer_index_ = i;
        }
        break;
      }
    }
    top_.issue_valid_i = offering_;
    if (offering_) {
      const Entry &entry = window_[offer_index_];
      top_.issue_insn_i = entry.insn;
      top_.issue_rs1_i = entry.ops.rs1;
      top_.issue_rs2_i = entry.ops.rs2;
      top_.issue_frm_i = entry.ops.frm;
      top_.issue_tag_i = entry.tag;
    }
  }

  void accept_issue() {
    Entry &entry = window_[offer_index_];
    entry.accepted = true;
    entry.accept_cycle = cycle_;
    entry.commit_at = cycle_ + random_.range(0, knobs_.commit_delay_max);
    offering_ = false;
    if (on_accept) on_accept(entry.tag, entry.insn, entry.pc, !(entry.probe || entry.wrong_path || entry.zombie));
    // Once the last entry of a wrong-path group is taken, the group is killed
    // from its first entry.
    const size_t next = offer_index_ + 1;
    const bool group_done = next >= window_.size() || !(window_[next].wrong_path || window_[next].zombie);
    if ((entry.zombie || entry.wrong_path) && group_done && !kill_pending_) {
      size_t first = offer_index_;
      while (first > 0 && (window_[first - 1].wrong_path || window_[first - 1].zombie)) --first;
      kill_pending_ = true;
      kill_at_ = cycle_ + random_.range(0, 6);
      kill_tag_ = window_[first].tag;
    }
  }

  void drive_commit_kill() {
    top_.commit_valid_i = 0;
    top_.commit_tag_i = 0;
    for (auto &entry : window_) {
      if (entry.wrong_path || entry.zombie) break;
      if (!entry.accepted) break;
      if (entry.commit_sent) continue;
      if (entry.commit_at <= cycle_) {
        top_.commit_valid_i = 1;
        top_.commit_tag_i = entry.tag;
      }
      break;
    }
    top_.kill_valid_i = kill_pending_ && kill_at_ <= cycle_ && !fence_holds_kill_;
    top_.kill_tag_i = kill_tag_;
  }

  void on_commit_sent() {
    for (auto &entry : window_)
      if (entry.tag == top_.commit_tag_i && entry.accepted && !entry.commit_sent) {
        entry.commit_sent = true;
        entry.commit_cycle = cycle_;
        return;
      }
  }

  void on_kill_sent() {
    if (forced_kill_) {
      apply_forced_kill(top_.kill_tag_i);
      return;
    }
    kill_pending_ = false;
    ++kills;
    for (size_t i = 0; i < window_.size(); ++i) {
      if (window_[i].tag != top_.kill_tag_i || !(window_[i].wrong_path || window_[i].zombie)) continue;
      window_.erase(window_.begin() + i, window_.begin() + i + 1);
      while (i < window_.size() && (window_[i].wrong_path || window_[i].zombie)) window_.erase(window_.begin() + i);
      if (offering_ && offer_index_ > i) --offer_index_;
      return;
    }
  }

  // The killed instruction and every younger entry leave the window, and the
  // hart runs again from the oldest of them. An entry on offer cannot be
  // withdrawn, so it stays as a zombie. A fence that named a killed
  // instruction now waits for the youngest survivor older than the kill.
  void apply_forced_kill(unsigned tag) {
    forced_kill_ = false;
    ++kills;
    size_t first = window_.size();
    for (size_t i = 0; i < window_.size() && first == window_.size(); ++i)
      if (window_[i].tag == tag && window_[i].accepted && !window_[i].wrong_path && !window_[i].zombie) first = i;
    if (first == window_.size()) {
      report_.error(cycle_, "forced kill of tag " + std::to_string(tag) + ", which the unit does not hold");
      return;
    }
    const Entry killed = window_[first];
    bool named_killed = false;
    for (size_t i = first; i < window_.size(); ++i)
      if (window_[i].fence_named) {
        named_killed = true;
        killed_named_pc_ = window_[i].pc;
      }

    std::deque<Entry> kept(window_.begin(), window_.begin() + long(first));
    if (offering_ && offer_index_ >= first) {
      kept.push_back(window_[offer_index_]);
      kept.back().zombie = true;
      kept.back().fence_waited = false;
      offer_index_ = kept.size() - 1;
    }
    window_.swap(kept);
    const auto held = [this](unsigned held_tag) {
      return std::any_of(window_.begin(), window_.end(), [&](const Entry &entry) { return entry.tag == held_tag; });
    };
    if (kill_pending_ && !held(kill_tag_)) kill_pending_ = false;
    if (wait_active_ && !held(wait_tag_)) wait_active_ = false;

    for (auto &entry : window_)
      if (entry.accepted && !entry.commit_sent && !entry.wrong_path && !entry.zombie)
        entry.commit_at = std::max(entry.commit_at, kill_hold_until_);

    if (named_killed && fence_ && fence_has_tag_) {
      fence_name_killed_ = true;
      Entry *survivor = nullptr;
      for (auto &entry : window_)
        if (entry.accepted && !entry.wrong_path && !entry.zombie) survivor = &entry;
      if (survivor) survivor->fence_named = true;
      else if (fence_forced_) forced_retirement_ = retirements;
    }
    issued_ = killed.sequence - 1;
    restore_hart(killed.snapshot);
  }

  void on_response() {
    const unsigned kind = top_.rsp_kind_o;
    const unsigned tag = top_.rsp_tag_o;
    last_progress = cycle_;

    if (kind == 0) {
      ++early;
      for (auto &entry : window_) {
        if (entry.tag != tag || !entry.accepted || entry.wrong_path || entry.zombie) continue;
        if ((entry.insn & 0x707f) != 0x7057) report_.error(cycle_, "early result for a non-vsetvl instruction");
        if (entry.early_seen) report_.error(cycle_, "second early result for tag " + std::to_string(tag));
        entry.early_seen = true;
        entry.early_vl = top_.rsp_vl_o;
        if (entry.waited && wait_active_ && entry.tag == wait_tag_) {
          wait_ready_ = true;
          wait_value_ = top_.rsp_vl_o;
        }
        return;
      }
      report_.error(cycle_, "early result for tag " + std::to_string(tag) + " that is not live");
      return;
    }
    if (kind == 2) {
      const unsigned fflags = top_.rsp_fflags_o;
      if (flags_expected_.empty()) {
        report_.error(cycle_, "flags update for tag " + std::to_string(tag) + " with none owed");
        return;
      }
      const FlagsOwed expected = flags_expected_.front();
      flags_expected_.pop_front();
      const bool unsure = expected.fflags != fflags && expected.sources && regs_may_be_poisoned &&
                          regs_may_be_poisoned(expected.sources, expected.since);
      if (unsure) ++flags_excused;
      if (expected.tag != tag || (expected.fflags != fflags && !unsure))
        report_.error(cycle_, "flags update tag " + std::to_string(tag) + " fflags " + std::to_string(fflags) +
                                  ", expected tag " + std::to_string(expected.tag) + " fflags " +
                                  std::to_string(expected.fflags));
      hart_.fcsr |= fflags & 0x1f;
      accrued_ |= fflags & 0x1f;
      return;
    }
    if (kind != 1) {
      report_.error(cycle_, "response kind " + std::to_string(kind));
      return;
    }

    // RETIREMENT
    size_t index = 0;
    while (index < window_.size() && !window_[index].accepted) ++index;
    if (index >= window_.size() || window_[index].tag != tag || window_[index].wrong_path ||
        window_[index].zombie) {
      report_.error(cycle_, "retirement for tag " + std::to_string(tag) + " out of program order");
      return;
    }
    for (size_t j = 0; j < index; ++j)
      if (window_[j].accepted) report_.error(cycle_, "retirement skipped an older instruction");
    Entry entry = window_[index];
    window_.erase(window_.begin() + index);
    if (offering_ && offer_index_ > index) --offer_index_;
    ++retired;
    if (!entry.commit_sent) report_.error(cycle_, "retirement of tag " + std::to_string(tag) + " before its commit");
    writes_.owner = ++retirements;
    writes_.tag = entry.tag;
    writes_.accepted = entry.accept_cycle;
    writes_.committed = entry.commit_cycle;
    if (entry.fence_named && fence_forced_) forced_retirement_ = retirements;
    if (entry.fence_waited) fence_retirement_ = retirements;
    if (entry.fence_named && fence_forced_ && on_fenced_retired) on_fenced_retired();
    if (on_retirement)
      on_retirement(entry.insn, retirements, hex(entry.pc) + " " + hex(entry.insn) + " tag " + std::to_string(tag));
    retire(entry);
  }

  void print_trap(const std::string &where, uint64_t vstart) const {
    std::printf("INFO cycle %llu: trap cause %u tval %s vstart %llu at %s\n", (unsigned long long)cycle_,
                unsigned(top_.rsp_cause_o), hex(top_.rsp_tval_o).c_str(), (unsigned long long)vstart, where.c_str());
  }

  void retire(Entry &entry) {
    if (entry.log_csr) {
      retire_log(entry);
      return;
    }
    if (owns_csr && (entry.insn & 0x7f) == 0x73 && owns_csr(entry.insn >> 20)) {
      retire_unit_csr(entry);
      return;
    }
    const unsigned status = top_.rsp_status_o;
    const uint64_t rsp_vl = top_.rsp_vl_o;
    const uint64_t rsp_vstart = top_.rsp_vstart_o;
    const uint64_t rsp_scalar = top_.rsp_scalar_o;
    const std::string where = hex(entry.pc) + " " + hex(entry.insn) + " tag " + std::to_string(entry.tag);
    const bool is_store = (entry.insn & 0x7f) == 0x27;
    const bool index_poisoned = index_may_be_poisoned && index_may_be_poisoned(entry.insn, entry.accept_cycle);
    const bool scalar_poisoned = scalar_may_be_poisoned && scalar_may_be_poisoned(entry.insn, entry.accept_cycle);
    const bool soak_store = is_store && data_state && RefModel::is_memory(entry.insn);
    const std::vector<MaskWord> mask_words = is_store ? std::vector<MaskWord>() : poisoned_mask_words(entry);

    if (status == 2) {
      ++interrupts;
      if (irq_forced_)
        std::printf("INFO cycle %llu: forced interrupt taken at %s, vstart %llu\n", (unsigned long long)cycle_,
                    where.c_str(), (unsigned long long)rsp_vstart);
      irq_ = false;
      // Stopped before its first element: nothing ran, not even the legality
      // checks, because an interrupt and a trap race to the commit point.
      const bool memory = RefModel::is_memory(entry.insn) && rsp_vstart != model_.vstart;
      if (!memory) {
        if (rsp_vstart != model_.vstart)
          report_.error(cycle_, "interrupted before start with vstart " + std::to_string(rsp_vstart) + ", expected " +
                                    std::to_string(model_.vstart) + " at " + where);
      } else {
        if (rsp_vstart < model_.vstart) report_.error(cycle_, "interrupt moved vstart backwards at " + where);
        const bool whole_register = ((entry.insn >> 26) & 3) == 0 && ((entry.insn >> 20) & 31) == 8;
        if (irq_exact && !whole_register && rsp_vstart >= model_.vl)
          report_.error(cycle_, "interrupted response with vstart " + std::to_string(rsp_vstart) + " not below vl " +
                                    std::to_string(model_.vl) + " at " + where);
        const std::vector<uint8_t> before = model_.vreg;
        std::vector<ByteSource> may_drop;
        const Outcome out = soak_store ? run_store(entry, rsp_vstart, may_drop)
                                       : model_.execute(entry.insn, entry.ops, rsp_vstart);
        writes_.on_model_read(out.reads);
        if (on_executed) on_executed(before, where);
        if (out.trap)
          report_.error(cycle_, "interrupted at element " + std::to_string(rsp_vstart) +
                                    " past a fault the model takes at " + std::to_string(model_.vstart) + " in " + where);
        check_mask_words(mask_words, rsp_vstart, where);
        expect_writes(out, may_drop);
        model_.vstart = rsp_vstart;
      }
      if (irq_exact && is_store) {
        const std::string past = writes_.take_unexpected();
        if (!past.empty())
          report_.error(cycle_, "interrupted store with vstart " + std::to_string(rsp_vstart) + " has written " + past +
                                    " at " + where);
      }
      check_csr_state(rsp_vl, where);
      squash_after(entry);
      if (!entry.probe) restore_hart(entry.snapshot);
      return;
    }

    // The model does not know about flips. A masked load that met a poisoned
    // v0 word traps with cause 19 at the first element at or above vstart
    // that the word governs, and an indexed access that met a poisoned index
    // word traps at some element. The model runs only up to the unit's
    // vstart and must not fault below it. A scalar-returning instruction
    // whose source could hold poison traps before it starts.
    if (status == 1 && top_.rsp_cause_o == CAUSE_HW_ERROR &&
        (!mask_words.empty() || index_poisoned || scalar_poisoned)) {
      ++traps;
      ++poison_traps;
      if (trap_trace) print_trap(where, rsp_vstart);
      if (top_.rsp_tval_o != 0)
        report_.error(cycle_, "hardware-error trap with tval " + hex(top_.rsp_tval_o) + " at " + where);
      if (!index_poisoned && !scalar_poisoned) check_mask_trap(mask_words, entry, rsp_vstart, where);
      const std::vector<uint8_t> before = model_.vreg;
      const uint64_t first = model_.vstart;
      const Outcome out = model_.execute(entry.insn, entry.ops, rsp_vstart);
      writes_.on_model_read(out.reads);
      if (on_executed) on_executed(before, where);
      if (out.trap || out.trimmed)
        report_.error(cycle_, "hardware-error trap at element " + std::to_string(rsp_vstart) +
                                  " past a fault the model takes at " + std::to_string(model_.vstart) + " in " + where);
      else if (rsp_vstart < first || model_.vstart != rsp_vstart)
        report_.error(cycle_, "hardware-error trap at element " + std::to_string(rsp_vstart) + " outside the body from " +
                                  std::to_string(first) + " at " + where);
      expect_writes(out, {});
      model_.vstart = rsp_vstart;
      check_csr_state(rsp_vl, where);
      squash_after(entry);
      if (!entry.probe) {
        restore_hart(entry.snapshot);
        hart_.take_trap(CAUSE_HW_ERROR, 0);
      }
      return;
    }

    const std::vector<uint8_t> before = model_.vreg;
    const uint64_t vl_before = model_.vl;
    std::vector<ByteSource> may_drop;
    const Outcome out = soak_store ? run_store(entry, ~0ull, may_drop) : model_.execute(entry.insn, entry.ops);
    writes_.on_model_read(out.reads);
    if (on_executed) on_executed(before, where);
    check_mask_words(mask_words, out.trap ? model_.vstart : out.trimmed ? model_.vl : vl_before, where);
    expect_writes(out, may_drop);

    if (status == 1) {
      ++traps;
      last_trap = {cycle_, entry.insn, entry.accept_cycle, out.reads};
      if (trap_trace) print_trap(where, rsp_vstart);
      if (!out.trap)
        report_.error(cycle_, "unit trapped (cause " + std::to_string(top_.rsp_cause_o) + ") where the model did not at " +
                                  where);
      else if (top_.rsp_cause_o != out.cause || top_.rsp_tval_o != out.tval || rsp_vstart != model_.vstart)
        report_.error(cycle_, "trap cause " + std::to_string(top_.rsp_cause_o) + " tval " + hex(top_.rsp_tval_o) +
                                  " vstart " + std::to_string(rsp_vstart) + ", model " + std::to_string(out.cause) + " " +
                                  hex(out.tval) + " " + std::to_string(model_.vstart) + " at " + where);
      check_csr_state(rsp_vl, where);
      squash_after(entry);
      if (!entry.probe) {
        restore_hart(entry.snapshot);
        hart_.take_trap(out.trap ? out.cause : top_.rsp_cause_o, out.trap ? out.tval : top_.rsp_tval_o);
      }
      return;
    }

    if (status != 0) report_.error(cycle_, "retirement status " + std::to_string(status) + " at " + where);
    if (out.trap)
      report_.error(cycle_, "model traps with cause " + std::to_string(out.cause) + " tval " + hex(out.tval) +
                                " where the unit retired at " + where);
    const uint64_t expected_scalar = out.has_scalar ? out.scalar : 0;
    if (rsp_scalar != expected_scalar)
      report_.error(cycle_, "scalar " + hex(rsp_scalar) + ", model " + hex(expected_scalar) + " at " + where);
    if (entry.early_seen && entry.early_vl != model_.vl)
      report_.error(cycle_, "early vl " + std::to_string(entry.early_vl) + ", model " + std::to_string(model_.vl) +
                                " at " + where);
    if ((entry.insn & 0x707f) == 0x7057 && !entry.early_seen)
      report_.error(cycle_, "vsetvl retired without an early result at " + where);
    check_csr_state(rsp_vl, where);

    if (out.is_fp) flags_expected_.push_back({entry.tag, out.fflags, fp_sources(entry.insn), entry.accept_cycle});
    if (entry.waited && wait_active_ && entry.tag == wait_tag_ && !wait_ready_) {
      wait_ready_ = true;
      wait_value_ = rsp_scalar;
    }
    if (entry.probe) compare_pending = true;
  }

  // BIT-FLIP SOAK
  // A v0 word that was poisoned, or whose poison changed, between the accept
  // of a masked access and its retirement, with the first element from
  // vstart to vl-1 that it governs
  // Register-file lane words, which poison covers whole
  static constexpr unsigned WORD_BYTES = Soak::WORD_BYTES;
  static constexpr unsigned WORD_BITS = 8 * WORD_BYTES;

  struct MaskWord {
    unsigned word;
    uint64_t first;
    unsigned state;
  };

  static bool is_masked_access(uint32_t insn) {
    const uint32_t opcode = insn & 0x7f;
    return (opcode == 0x07 || opcode == 0x27) && RefModel::is_memory(insn) && !((insn >> 25) & 1);
  }

  std::vector<MaskWord> poisoned_mask_words(const Entry &entry) const {
    std::vector<MaskWord> words;
    if (!v0_states || !is_masked_access(entry.insn)) return words;
    const std::vector<unsigned> states = v0_states(entry.accept_cycle);
    for (unsigned word = 0; word < states.size(); ++word) {
      const uint64_t first = std::max<uint64_t>(model_.vstart, uint64_t(WORD_BITS) * word);
      if (states[word] != Soak::WORD_CLEAN && first < model_.vl && first < uint64_t(WORD_BITS) * (word + 1))
        words.push_back({word, first, states[word]});
    }
    return words;
  }

  // A hardware-error trap of a masked load is taken at the first element of
  // a poisoned word, and never past a word that was poisoned all along.
  void check_mask_trap(const std::vector<MaskWord> &words, const Entry &entry, uint64_t at, const std::string &where) {
    const MaskWord *hit = nullptr;
    for (const auto &word : words) {
      if (word.first == at) hit = &word;
      if (word.first < at && word.state == Soak::WORD_POISONED)
        report_.error(cycle_, "hardware-error trap at element " + std::to_string(at) + " past the poisoned v0 word " +
                                  std::to_string(word.word) + " from element " + std::to_string(word.first) + " at " +
                                  where);
    }
    if (!hit)
      report_.error(cycle_, "hardware-error trap at element " + std::to_string(at) +
                                ", where no poisoned v0 word governs its first element, at " + where);
    else if (on_v0_read)
      on_v0_read(hit->word, entry.accept_cycle);
  }

  // Elements below stop were done without a hardware-error trap, so none of
  // them may be governed by a word that was poisoned all along. An element
  // that the model faults on may be reported either way.
  void check_mask_words(const std::vector<MaskWord> &words, uint64_t stop, const std::string &where) {
    for (const auto &word : words) {
      if (word.state != Soak::WORD_POISONED || word.first >= stop) continue;
      report_.error(cycle_, "masked load went past element " + std::to_string(word.first) +
                                " of the poisoned v0 word " + std::to_string(word.word) + " without a trap at " + where);
    }
  }

  // The unit may have dropped the elements of a v0 word whose poison changed
  // while the store ran. Where the model faults on such an element and the
  // unit did not, the model goes on from there with the word cleared.
  Outcome skip_unsure_mask(const Entry &entry, Outcome out, uint64_t limit, const std::vector<MaskWord> &words) {
    std::set<uint64_t> skipped;
    while (out.trap) {
      const bool unit_trap = top_.rsp_status_o == 1;
      if (unit_trap && top_.rsp_cause_o == out.cause && top_.rsp_tval_o == out.tval &&
          top_.rsp_vstart_o == model_.vstart)
        break;
      if (unit_trap && top_.rsp_vstart_o < model_.vstart) break;
      const uint64_t word = model_.vstart / WORD_BITS;
      const bool unsure = std::any_of(words.begin(), words.end(), [&](const MaskWord &candidate) {
        return candidate.word == word && candidate.state == Soak::WORD_MIXED;
      });
      if (!unsure || skipped.count(word)) break;
      skipped.insert(word);
      std::fill(model_.vreg.begin() + WORD_BYTES * word, model_.vreg.begin() + WORD_BYTES * (word + 1), 0);
      std::vector<ByteWrite> writes = std::move(out.writes);
      out = model_.execute(entry.insn, entry.ops, limit);
      writes.insert(writes.end(), out.writes.begin(), out.writes.end());
      out.writes = std::move(writes);
    }
    return out;
  }

  // Vector registers whose data can reach the flags of an FP instruction:
  // vs2, vs1 of the .vv forms, vd of the multiply-add forms and v0 when
  // masked. Widening and narrowing operands span twice the group.
  uint32_t fp_sources(uint32_t insn) const {
    const unsigned funct3 = (insn >> 12) & 7;
    const unsigned funct6 = insn >> 26;
    const unsigned group = model_.lmul_log2() > 0 ? 1u << model_.lmul_log2() : 1u;
    const bool wide_vs2 = (funct6 >= 0x34 && funct6 <= 0x37) || funct6 == 0x12;
    const bool reduction = funct6 == 0x01 || funct6 == 0x03 || funct6 == 0x05 || funct6 == 0x07 ||
                           funct6 == 0x31 || funct6 == 0x33;
    const bool unary = funct6 == 0x10 || funct6 == 0x12 || funct6 == 0x13;
    const bool multiply_add = (funct6 >= 0x28 && funct6 <= 0x2f) || funct6 >= 0x3c;
    uint32_t regs = 0;
    const auto span = [&](unsigned first, unsigned count) {
      for (unsigned reg = first; reg < std::min(32u, first + count); ++reg) regs |= 1u << reg;
    };
    span((insn >> 20) & 31, wide_vs2 ? 2 * group : group);
    if (funct3 == 1 && !unary) span((insn >> 15) & 31, reduction ? 1 : group);
    if (multiply_add) span((insn >> 7) & 31, funct6 >= 0x3c ? 2 * group : group);
    if (!((insn >> 25) & 1)) regs |= 1;
    return regs;
  }

  // Registers of the data group of a store
  unsigned data_regs(uint32_t insn) const {
    const unsigned data = (insn >> 7) & 31;
    const unsigned mop = (insn >> 26) & 3;
    const unsigned fields = ((insn >> 29) & 7) + 1;
    const unsigned lumop = (insn >> 20) & 31;
    const unsigned width = (insn >> 12) & 7;
    unsigned regs = 1;
    if (mop == 0 && lumop == 8) {
      regs = fields;
    } else if (!(mop == 0 && lumop == 0xb)) {
      const int eew_log2 = width == 0 ? 3 : width == 5 ? 4 : width == 6 ? 5 : 6;
      const int sew_log2 = 3 + int((model_.vtype >> 3) & 7);
      const int emul_log2 = (mop & 1) ? model_.lmul_log2() : eew_log2 - sew_log2 + model_.lmul_log2();
      regs = (emul_log2 > 0 ? 1u << emul_log2 : 1u) * fields;
    }
    return std::min(regs, 32 - data);
  }

  struct ModelState {
    std::vector<uint8_t> vreg;
    uint64_t vl, vtype, vstart, vxsat, vxrm;
  };

  ModelState save_model() const {
    return {model_.vreg, model_.vl, model_.vtype, model_.vstart, model_.vxsat, model_.vxrm};
  }

  void restore_model(const ModelState &state) {
    model_.vreg = state.vreg;
    model_.vl = state.vl;
    model_.vtype = state.vtype;
    model_.vstart = state.vstart;
    model_.vxsat = state.vxsat;
    model_.vxrm = state.vxrm;
  }

  // Runs a store as the unit must run it in the soak. Elements governed by a
  // v0 word that was poisoned all along are dropped without translation, and
  // elements whose data word was poisoned all along are translated but not
  // written. Bytes from a data word that may be poisoned in some copy only,
  // or whose poison changed, may be written or dropped, and so may every
  // byte of a store whose v0 poison changed while it ran. A second run with
  // every data byte set to the number of its word tells which word each
  // stored byte comes from.
  Outcome run_store(const Entry &entry, uint64_t limit, std::vector<ByteSource> &sources) {
    const unsigned words_per_reg = model_.vlenb / WORD_BYTES;
    const unsigned data = (entry.insn >> 7) & 31;
    const unsigned regs = data_regs(entry.insn);
    std::vector<unsigned> states;
    std::vector<int> rewrites;
    // A store reads its data only after the older writers of that data, so a
    // word poisoned up to the retirement that an older retired instruction
    // has yet to write is read as that instruction leaves it.
    for (unsigned reg = data; reg < data + regs; ++reg)
      for (unsigned word = 0; word < words_per_reg; ++word) {
        unsigned state = data_state(reg, word, entry.accept_cycle);
        const int rewrite = state == Soak::WORD_POISONED && watch_rewrite ? watch_rewrite(reg, word) : -1;
        if (rewrite >= 0) {
          state = Soak::WORD_MIXED;
          ++owed_words;
        }
        states.push_back(state);
        rewrites.push_back(rewrite);
      }

    const std::vector<MaskWord> mask_words = poisoned_mask_words(entry);
    const std::vector<uint8_t> v0(model_.vreg.begin(), model_.vreg.begin() + model_.vlenb);
    bool unsure = false;
    for (const auto &word : mask_words) {
      if (word.state != Soak::WORD_POISONED) {
        unsure = true;
        continue;
      }
      std::fill(model_.vreg.begin() + WORD_BYTES * word.word, model_.vreg.begin() + WORD_BYTES * (word.word + 1), 0);
      ++mask_drops;
    }
    if (unsure) ++unsure_stores;

    // Tags in v0 would change the mask of a masked store of v0, so such a
    // store may drop any byte while one of its data words may be poisoned.
    const bool tag = !(data == 0 && is_masked_access(entry.insn));
    if (!tag) unsure = unsure || std::any_of(states.begin(), states.end(), [](unsigned state) { return state != 0; });

    // Tag run
    const ModelState state = save_model();
    const std::vector<uint8_t> memory = hart_.mem.bytes;
    std::vector<ByteWrite> tagged;
    if (tag) {
      for (size_t word = 0; word < states.size(); ++word)
        std::fill(model_.vreg.begin() + WORD_BYTES * (data * words_per_reg + word),
                  model_.vreg.begin() + WORD_BYTES * (data * words_per_reg + word + 1), uint8_t(word + 1));
      tagged = model_.execute(entry.insn, entry.ops, limit).writes;
      restore_model(state);
      hart_.mem.bytes = memory;
    }

    Outcome out = model_.execute(entry.insn, entry.ops, limit);
    if (unsure) out = skip_unsure_mask(entry, out, limit, mask_words);
    std::copy(v0.begin(), v0.end(), model_.vreg.begin());

    // Mask words read before the stop point must be logged
    const uint64_t stop = out.trap ? model_.vstart : limit;
    for (const auto &word : mask_words)
      if (word.state == Soak::WORD_POISONED && word.first < stop && on_v0_read) on_v0_read(word.word, entry.accept_cycle);

    sources.assign(out.writes.size(), ByteSource{unsure});
    std::vector<bool> dropped(out.writes.size(), false);
    if (tag && !unsure) {
      bool aligned = tagged.size() == out.writes.size();
      for (size_t i = 0; aligned && i < tagged.size(); ++i)
        aligned = tagged[i].pa == out.writes[i].pa && tagged[i].value >= 1 && tagged[i].value <= states.size();
      if (!aligned) {
        report_.error(cycle_, "cannot tell the data words of the store at " + hex(entry.pc));
        return out;
      }
      for (size_t i = 0; i < tagged.size(); ++i) {
        const unsigned word = tagged[i].value - 1;
        if (states[word] == Soak::WORD_POISONED) {
          dropped[i] = true;
        } else if (states[word] == Soak::WORD_MIXED && rewrites[word] < 0) {
          sources[i].may_drop = true;
        } else {
          sources[i].word = int(data * words_per_reg + word);
          sources[i].since = entry.accept_cycle;
          sources[i].until = cycle_ + LATE_WRITE_CYCLES;
          sources[i].rewrite = rewrites[word];
        }
      }
    }

    // Dropped bytes keep the memory value from before the store, and bytes
    // the unit may drop keep it until their write is seen on the bus.
    std::set<uint64_t> touched;
    for (size_t i = 0; i < out.writes.size(); ++i) {
      if (!hart_.mem.contains(out.writes[i].pa)) continue;
      sources[i].on_bus = sources[i].may_drop || sources[i].word >= 0;
      if (dropped[i] || sources[i].on_bus) touched.insert(out.writes[i].pa);
    }
    for (uint64_t pa : touched) {
      uint8_t value = memory[pa - RAM_BASE];
      for (size_t i = 0; i < out.writes.size(); ++i)
        if (out.writes[i].pa == pa && !dropped[i] && !sources[i].on_bus) value = out.writes[i].value;
      hart_.mem.bytes[pa - RAM_BASE] = value;
    }
    if (std::none_of(dropped.begin(), dropped.end(), [](bool drop) { return drop; })) return out;
    std::vector<ByteWrite> kept;
    std::vector<ByteSource> kept_sources;
    for (size_t i = 0; i < out.writes.size(); ++i) {
      if (dropped[i]) {
        ++data_drops;
        continue;
      }
      kept.push_back(out.writes[i]);
      kept_sources.push_back(sources[i]);
    }
    out.writes = std::move(kept);
    sources = std::move(kept_sources);
    return out;
  }

  void check_csr_state(uint64_t rsp_vl, const std::string &where) {
    if (rsp_vl != model_.vl)
      report_.error(cycle_, "vl " + std::to_string(rsp_vl) + " after retirement, model " + std::to_string(model_.vl) +
                                " at " + where);
  }

  void expect_writes(const Outcome &out, const std::vector<ByteSource> &sources) {
    for (size_t i = 0; i < out.writes.size(); ++i)
      writes_.expect(out.writes[i].pa, out.writes[i].value, report_, cycle_,
                     i < sources.size() ? sources[i] : ByteSource{});
  }

  // Everything younger than a trapping or interrupted entry is dead. An
  // instruction still on offer cannot be withdrawn, so it is killed once taken.
  // A probe is not the hart's, so after a probe the hart rolls back to the
  // oldest of its own squashed instructions.
  void squash_after(const Entry &entry) {
    if (entry.probe) {
      for (const auto &other : window_) {
        if (other.probe || other.wrong_path || other.zombie) continue;
        restore_hart(other.snapshot);
        break;
      }
    }
    std::deque<Entry> kept;
    if (offering_) {
      kept.push_back(window_[offer_index_]);
      kept.back().zombie = true;
      kept.back().fence_waited = false;
      offer_index_ = 0;
    }
    window_.swap(kept);
    kill_pending_ = false;
    wait_active_ = false;
    probe_wanted_ = true;
    log_draining_ = false;
  }
};

}  // namespace pv
