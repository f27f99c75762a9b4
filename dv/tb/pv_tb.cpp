#include <cctype>
#include <cstdio>
#include <cstring>
#include <map>
#include <memory>
#include <string>
#include <vector>

#ifdef PV_TB_TOP_HEADER
#include PV_TB_TOP_HEADER
#elif defined(PV_BUILD_E)
#include "Vpv_vpu_e.h"
#include "Vpv_vpu_e__Dpi.h"
using Vtop = Vpv_vpu_e;
#else
#include "Vpv_vpu_a.h"
#include "Vpv_vpu_a__Dpi.h"
using Vtop = Vpv_vpu_a;
#endif
#include "pv_axi_slave.h"
#include "pv_core_model.h"
#include "pv_fence_hold.h"
#include "pv_forced_points.h"
#include "pv_hart.h"
#include "pv_mmu_model.h"
#include "pv_refmodel.h"
#include "pv_reset_trigger.h"
#include "pv_retire_check.h"
#include "pv_soak.h"
#include "pv_tb_util.h"
#include "pv_tcm_model.h"
#include "pv_tcm_timing.h"
#include "pv_trap_events.h"
#include "pv_trap_timer.h"
#include "svdpi.h"
#include "verilated.h"

using namespace pv;

namespace {

#ifdef PV_BUILD_E
constexpr unsigned VLENB = 32;
constexpr unsigned DLEN_BYTES = 8;
constexpr unsigned LANE_BYTES = 4;
constexpr const char *TOP_SCOPE = "TOP.pv_vpu_e";
#else
constexpr unsigned VLENB = 64;
constexpr unsigned DLEN_BYTES = 32;
constexpr unsigned LANE_BYTES = 8;
constexpr const char *TOP_SCOPE = "TOP.pv_vpu_a";
#endif
constexpr unsigned CLEAR_WALK_LIMIT = 256;
constexpr uint64_t MSTATUS_FS_VS = 0x2200;

std::vector<uint8_t> shadow(32 * VLENB, 0);
static_assert(Soak::WORD_BYTES == LANE_BYTES, "the soak counts register words in lane words");
std::vector<uint8_t> shadow_poison(32 * VLENB / LANE_BYTES, 0);  // per lane word
uint64_t monitor_writes = 0;
RetireCheck *retire_check = nullptr;
Soak *soak = nullptr;
TrapEvents<Vtop> *trap_events = nullptr;

std::string plusarg(const char *name, const std::string &fallback) {
  const std::string prefix = std::string(name) + "=";
  const char *match = Verilated::commandArgsPlusMatch(prefix.c_str());
  if (!match || !*match) return fallback;
  return std::string(match).substr(prefix.size() + 1);
}

double plusarg_real(const char *name, double fallback) {
  const std::string text = plusarg(name, "");
  return text.empty() ? fallback : std::stod(text);
}

// A behavioural model of the top may need the memories; the RTL does not.
template <class Top>
void attach_backdoor(Top &, std::vector<uint8_t> &, Memory &, const std::set<uint64_t> &) {}

uint64_t plusarg_int(const char *name, uint64_t fallback) {
  const std::string text = plusarg(name, "");
  return text.empty() ? fallback : std::stoull(text, nullptr, 0);
}

// Access forms the model takes as legal, one switch each, so that a form can
// be checked as soon as it is built. +mem_forms=1 turns on all of them.
struct MemForms {
  bool fof = false;
  bool mask = false;
  bool indexed = false;
  bool segment = false;
};

MemForms plusarg_forms() {
  const bool all = plusarg_int("mem_forms", 0) != 0;
  MemForms forms;
  forms.fof = all || plusarg_int("mem_fof", 0) != 0;
  forms.mask = all || plusarg_int("mem_mask", 0) != 0;
  forms.indexed = all || plusarg_int("mem_indexed", 0) != 0;
  forms.segment = all || plusarg_int("mem_segment", 0) != 0;
  return forms;
}

}  // namespace

// MONITOR DPI
extern "C" void pv_vrf_mon_group(int grp, const svBitVecVal *data, const svBitVecVal *poison) {
  const unsigned offset = unsigned(grp) * DLEN_BYTES;
  if (offset + DLEN_BYTES > shadow.size()) return;
  for (unsigned b = 0; b < DLEN_BYTES; ++b) shadow[offset + b] = uint8_t(data[b / 4] >> (8 * (b % 4)));
  for (unsigned l = 0; l < DLEN_BYTES / LANE_BYTES; ++l) shadow_poison[offset / LANE_BYTES + l] = (poison[0] >> l) & 1;
  ++monitor_writes;
  if (retire_check) retire_check->observe(unsigned(grp), &shadow[offset], poison[0]);
  if (trap_events) trap_events->on_register_write(unsigned(grp));
  if (soak) {
    const unsigned reg = offset / VLENB;
    bool poisoned = false;
    for (unsigned word = 0; word < Soak::REG_WORDS; ++word) poisoned |= shadow_poison[reg * Soak::REG_WORDS + word] != 0;
    soak->on_poison(reg, poisoned);
    for (unsigned l = 0; l < DLEN_BYTES / LANE_BYTES; ++l)
      soak->on_word_poison(reg, (offset % VLENB) / LANE_BYTES + l, shadow_poison[offset / LANE_BYTES + l] != 0);
  }
}

extern "C" void pv_vrf_mon_lanes(int grp, const svBitVecVal *touched, const svBitVecVal *whole,
                                 const svBitVecVal *fresh_poison) {
  if (!soak) return;
  soak->on_write(unsigned(grp), touched[0], whole[0]);
  if (fresh_poison[0]) soak->on_fresh_poison();
}

extern "C" void pv_trim_mon_end(int tag) {
  if (trap_events) trap_events->on_end_event(unsigned(tag));
}

extern "C" void pv_vrf_mon_clear() {
  std::fill(shadow.begin(), shadow.end(), 0);
  std::fill(shadow_poison.begin(), shadow_poison.end(), 0);
  if (retire_check) retire_check->reset();
}

// REGISTER-FILE COPIES
// One scope per RAM of a read-port or merge copy, and one per v0 copy.
svScope copy_scope(unsigned bank, unsigned copy, unsigned lane) {
  static std::map<unsigned, svScope> scopes;
  const unsigned key = (bank * Soak::COPIES + copy) * Soak::LANES + lane;
  const auto found = scopes.find(key);
  if (found != scopes.end()) return found->second;
  std::string path = std::string(TOP_SCOPE) + ".u_vrf.g_bank[" + std::to_string(bank) + "].u_bank";
  if (copy == Soak::V0_COPY) path += ".u_v0_copy";
  else path += ".g_copy[" + std::to_string(copy) + "].g_lane[" + std::to_string(lane) + "].u_ram";
  return scopes[key] = svGetScopeFromName(path.c_str());
}

bool flip_register_bit(unsigned bank, unsigned copy, unsigned lane, unsigned address, unsigned bit) {
  const svScope scope = copy_scope(bank, copy, lane);
  if (!scope) return false;
  svSetScope(scope);
  if (copy == Soak::V0_COPY) pv_regs_flip_bit(address, bit);
  else pv_ram_flip_bit(address, bit);
  return true;
}

// The v0 copy is read back through the write monitor, which is bound into the top.
int peek_register_bit(unsigned bank, unsigned copy, unsigned lane, unsigned address, unsigned bit) {
  if (copy == Soak::V0_COPY) {
    static const svScope monitor = svGetScopeFromName((std::string(TOP_SCOPE) + ".u_pv_vrf_mon").c_str());
    if (!monitor || bit >= Soak::CODEWORD_BITS) return -1;
    svSetScope(monitor);
    svBitVecVal codeword[(Soak::CODEWORD_BITS + 31) / 32] = {};
    pv_vrf_mon_v0_word(int(bank), int(address), codeword);
    return (codeword[bit / 32] >> (bit % 32)) & 1;
  }
  const svScope scope = copy_scope(bank, copy, lane);
  if (!scope) return -1;
  svSetScope(scope);
  return pv_ram_peek_bit(address, bit);
}

class Testbench {
 public:
  Testbench(VerilatedContext &context, const ElfImage &image, uint64_t seed, const Knobs &knobs, bool has_units,
            const MemForms &forms)
      : top(&context),
        knobs_(knobs),
        random_(seed),
        image_(image),
        hart_(memory_),
#ifdef PV_BUILD_E
        model_(make_config(has_units, forms), memory_.vector),
#else
        model_(make_config(has_units, forms), memory_),
#endif
#ifdef PV_BUILD_E
        tcm_(top, knobs_, random_, report, cycle),
#else
        axi_(top, knobs_, random_, report, cycle),
        mmu_(top, memory_, knobs_, random_, report, cycle),
#endif
        core_(top, hart_, model_, knobs_, random_, report, writes_, cycle) {
#ifdef PV_BUILD_E
    tcm_.on_write_byte = [this](uint64_t pa, uint8_t value) { writes_.observe(pa, value, report, cycle); };
    hart_.store_hook = [this](uint64_t pa, unsigned size, uint64_t value) {
      for (unsigned b = 0; b < size; ++b)
        if (uint8_t *target = tcm_.byte(pa + b)) *target = uint8_t(value >> (8 * b));
    };
    core_.owns_csr = RangeRegions::owns;
    core_.csr_access = [this](uint32_t insn, uint64_t rs1_value) { return memory_.regions.access(insn, rs1_value); };
    core_.bus_byte = [this](uint64_t pa, uint8_t &value) {
      const uint8_t *source = tcm_.byte(pa);
      if (source) value = *source;
      return source != nullptr;
    };
#else
    axi_.on_write_byte = [this](uint64_t pa, uint8_t value) { writes_.observe(pa, value, report, cycle); };
    hart_.store_hook = [this](uint64_t pa, unsigned size, uint64_t value) {
      for (unsigned b = 0; b < size; ++b)
        if (pa + b >= RAM_BASE && pa + b < RAM_BASE + RAM_SIZE) axi_.memory[pa + b - RAM_BASE] = uint8_t(value >> (8 * b));
    };
    memory_.bad_read_beats = &axi_.bad_beats;
    core_.bus_byte = [this](uint64_t pa, uint8_t &value) {
      if (pa < RAM_BASE || pa >= RAM_BASE + RAM_SIZE) return false;
      value = axi_.memory[pa - RAM_BASE];
      return true;
    };
    attach_backdoor(top, axi_.memory, memory_, axi_.bad_beats);
#endif
    retire_check = &write_check;
    write_check.clock = &cycle;
    soak = &soak_;
    soak_.flip_bit = flip_register_bit;
    soak_.peek_bit = peek_register_bit;
    soak_.v0_word = [](unsigned word, uint64_t &data) {
      data = 0;
      std::memcpy(&data, &shadow[word * LANE_BYTES], LANE_BYTES);
      return !shadow_poison[word];
    };
    core_.on_log_record = [this](uint64_t info, uint64_t address) { on_log_record(info, address); };
    core_.index_may_be_poisoned = [this](uint32_t insn, uint64_t since) {
      return index_may_be_poisoned(insn, since);
    };
    core_.on_executed = [this](const std::vector<uint8_t> &before, const std::string &where) {
      write_check.expect(before, model_.vreg, where, cycle);
    };
    attach_trap_events();
    attach_forced_points();
    attach_fence_hold();
  }

  ~Testbench() {
    retire_check = nullptr;
    soak = nullptr;
    trap_events = nullptr;
  }

  Vtop top;
  Report report;
  uint64_t cycle = 0;
  uint64_t trap_latency_max = 0;
  RetireCheck write_check{VLENB, DLEN_BYTES, LANE_BYTES};
  TrapEvents<Vtop> events{top, report, cycle, VLENB / DLEN_BYTES};
  uint64_t soak_tail = 200000;  // idle cycles allowed for the last flips to be found
  uint64_t poison_pc = 0;        // a register word is poisoned at the accept of this instruction
  unsigned poison_reg = 0, poison_word = 0;
  bool vector_on_reset = false;  // the hart leaves reset with FS and VS on
  bool no_excused_bytes = false;  // a store byte excused as possibly poisoned fails the run
  FencePoint fence_point;
  uint64_t named_response_hold = 0;  // cycles rsp_ready_i stays low from the offer of the named response
  IrqSweep irq_sweep;
  ReadyHold ready_hold;
  FenceDeadline fence_deadline;
  FenceYounger fence_younger;
  uint64_t trap_hold = 0;  // cycles rsp_ready_i stays low from the offer of a waited trap response

  void hold_younger_at_fences(bool on) { core_.hold_younger = on; }
  ResetTrigger<Vtop> reset_trigger{top};

  void soak_only_copy(int copy) { soak_.only_copy = copy < int(Soak::COPIES) ? copy : -1; }

  void plan_poison(uint64_t pc, unsigned reg, unsigned word) {
    poison_planned_ = true;
    poison_pc_ = pc;
    poison_reg_ = reg;
    poison_word_ = word;
    soak_.directed = true;
    hold_for_poison();
  }

  bool poison_missed() const { return poison_planned_ && !poison_placed_; }

  void start_soak(uint64_t interval, unsigned double_every) {
    soak_.interval = interval;
    soak_.double_every = double_every;
    write_check.poison_matches = soak_.enabled();
    writes_.tolerant = soak_.enabled();
    if (!soak_.enabled()) return;
    core_.on_log_overflow = [this](uint64_t value, bool clear) { soak_.on_log_overflow(value, clear); };
    core_.v0_states = [this](uint64_t since) {
      std::vector<unsigned> states;
      for (unsigned word = 0; word < Soak::REG_WORDS; ++word) states.push_back(soak_.v0_state(word, since));
      return states;
    };
    core_.on_v0_read = [this](unsigned word, uint64_t since) { soak_.on_v0_read(word, since); };
    core_.watch_rewrite = [this](unsigned reg, unsigned word) {
      const unsigned byte = reg * VLENB + word * LANE_BYTES;
      return write_check.watch(byte / DLEN_BYTES, (byte % DLEN_BYTES) / LANE_BYTES);
    };
    writes_.rewritten_clean = [this](int watch, uint64_t &clean) { return write_check.rewritten_clean(watch, clean); };
    writes_.word_flipped = [this](unsigned word, uint64_t after, uint64_t until) {
      return soak_.flipped(word / Soak::REG_WORDS, word % Soak::REG_WORDS, after, until);
    };
    writes_.drop_logged = [this](unsigned tag, uint64_t since) { return soak_.drop_logged(tag, since); };
    core_.scalar_may_be_poisoned = [this](uint32_t insn, uint64_t since) {
      return scalar_may_be_poisoned(insn, since);
    };
    core_.data_state = [this](unsigned reg, unsigned word, uint64_t since) {
      return unsigned(soak_.data_state(reg, word, since));
    };
    writes_.word_may_be_poisoned = [this](unsigned word, uint64_t since, uint64_t until) {
      return soak_.data_state(word / Soak::REG_WORDS, word % Soak::REG_WORDS, since, until) != Soak::WORD_CLEAN;
    };
    core_.regs_may_be_poisoned = [this](uint32_t regs, uint64_t since) {
      for (unsigned reg = 0; reg < 32; ++reg)
        if (((regs >> reg) & 1) && soak_.may_be_poisoned(reg, since)) return true;
      return false;
    };
    writes_.on_bus_write = [this](uint64_t pa, uint8_t value) {
      if (memory_.contains(pa)) memory_.bytes[pa - RAM_BASE] = value;
    };
  }

  // Holds reset for the given cycles with every model reset and the program reloaded.
  void reset(unsigned cycles) {
    load_program();
    core_.reset();
#ifdef PV_BUILD_E
    tcm_.reset();
    tcm_timing_.reset();
#else
    axi_.reset();
    mmu_.reset();
#endif
    writes_.reset();
    soak_.reset();
    events.reset();
    trap_timer_.reset();
    fence_deadline.reset();
    pv_vrf_mon_clear();
    top.rst_i = 1;
    quiet_inputs();
    reset_start_ = cycle;
    reset_cycles_ = cycles;
    for (unsigned i = 0; i < cycles; ++i) tick(true);
    top.rst_i = 0;
    reset_end_ = cycle;
    ready_seen_ = false;
  }

  // Runs until the program ends and the unit state is compared, or a limit hits.
  bool run(uint64_t max_cycles, uint64_t watchdog, uint64_t reset_at, unsigned reset_cycles, bool reset_only) {
    bool final_probe = false;
    uint64_t compare_at = 0;
    bool final_compare = false;

    while (cycle < max_cycles) {
      if (reset_at && cycle == reset_at) {
        std::printf("INFO cycle %llu: reset in mid-traffic for %u cycles\n", (unsigned long long)cycle, reset_cycles);
        reset(reset_cycles);
        final_probe = false;
        compare_at = 0;
      }

      tick(false);
      if (reset_due_) {
        reset_due_ = false;
        reset(reset_cycles);
        final_probe = false;
        compare_at = 0;
        continue;
      }
      if (soak_.enabled()) soak_step(true);

      if (!ready_seen_) {
        if (top.issue_ready_o) ready_seen_ = true;
        else if (cycle - reset_end_ > CLEAR_WALK_LIMIT + 4) {
          report.error(cycle, "issue_ready_o still low after the register clear walk");
          return false;
        }
      }

      if (core_.compare_pending) {
        core_.compare_pending = false;
        compare_at = cycle + 3;
        final_compare = final_probe;
      }
      if (compare_at && cycle >= compare_at) {
        compare_at = 0;
        compare_registers(final_compare ? "end of program" : reset_only ? "reset" : "trap or interrupt");
        if (final_compare || reset_only) {
          reset_trigger.close();
          if (reset_only) final_reset_checks();
          if (soak_.enabled() && !soak_tail_run()) return false;
          finish();
          return report.errors() == 0;
        }
      }

      if (hart_.exited && !final_probe && core_.window_empty()) {
        final_probe = true;
        core_.request_probe();
      }

      if (cycle % 64 == 0) write_check.poll(cycle, report);

      if (cycle - core_.last_progress > watchdog && (!core_.window_empty() || !hart_.exited)) {
        report.error(cycle, "no response for " + std::to_string(watchdog) + " cycles (hang), hart pc " + hex(hart_.pc));
        core_.describe();
#ifdef PV_BUILD_E
        tcm_.describe();
#endif
        return false;
      }
      if (report.errors() > 50) return false;
    }
    report.error(cycle, "cycle limit reached, hart pc " + hex(hart_.pc));
    return false;
  }

  void summary() const {
#ifdef PV_BUILD_E
    std::printf(
        "INFO cycles %llu, scalar %llu, retired %llu, traps %llu, interrupts %llu, kills %llu, wrong-path %llu, "
        "early %llu, fences %llu (tagged %llu, speculative loads behind %llu, scalar loads checked at the ack %llu), "
        "TCM read beats %llu (errors %llu), write beats %llu (errors %llu), most requests pending %u, "
        "register writes %llu, "
        "retired group values checked %llu\n",
        (unsigned long long)cycle, (unsigned long long)hart_.retired, (unsigned long long)core_.retired,
        (unsigned long long)core_.traps, (unsigned long long)core_.interrupts, (unsigned long long)core_.kills,
        (unsigned long long)core_.wrong_path, (unsigned long long)core_.early, (unsigned long long)core_.fences,
        (unsigned long long)core_.tagged_fences, (unsigned long long)core_.speculative_loads,
        (unsigned long long)core_.fence_loads,
        (unsigned long long)tcm_.read_beats, (unsigned long long)tcm_.read_errors,
        (unsigned long long)tcm_.write_beats, (unsigned long long)tcm_.write_errors, tcm_.most_pending,
        (unsigned long long)monitor_writes, (unsigned long long)write_check.checked);
#else
    std::printf(
        "INFO cycles %llu, scalar %llu, retired %llu, traps %llu, interrupts %llu, kills %llu, wrong-path %llu, "
        "early %llu, fences %llu (tagged %llu, speculative loads behind %llu, scalar loads checked at the ack %llu), "
        "shootdowns %llu (remote %llu), MMU requests %llu (faults %llu), read beats %llu (errors %llu), "
        "write beats %llu (errors %llu), "
        "register writes %llu, "
        "retired group values checked %llu\n",
        (unsigned long long)cycle, (unsigned long long)hart_.retired, (unsigned long long)core_.retired,
        (unsigned long long)core_.traps, (unsigned long long)core_.interrupts, (unsigned long long)core_.kills,
        (unsigned long long)core_.wrong_path, (unsigned long long)core_.early, (unsigned long long)core_.fences,
        (unsigned long long)core_.tagged_fences, (unsigned long long)core_.speculative_loads,
        (unsigned long long)core_.fence_loads,
        (unsigned long long)core_.shootdowns, (unsigned long long)core_.remote_shootdowns,
        (unsigned long long)mmu_.requests, (unsigned long long)mmu_.faults, (unsigned long long)axi_.read_beats,
        (unsigned long long)axi_.read_errors, (unsigned long long)axi_.write_beats, (unsigned long long)axi_.write_errors,
        (unsigned long long)monitor_writes, (unsigned long long)write_check.checked);
#endif
  }

  // Targets: trap report latency, read channel use and the gap from the last
  // read beat to the last write beat, checked when asked for.
  void check_targets(uint64_t latency_limit, double read_use_min, uint64_t chain_gap_max) {
    if (latency_limit && !traps_timed_) report.error(cycle, "no trap report to time against the latency limit");
    if (latency_limit && traps_unmatched_)
      report.error(cycle, std::to_string(traps_unmatched_) + " trap reports whose faulting response was not found");
#ifdef PV_BUILD_E
    std::printf("INFO trap report latency max %llu cycles\n", (unsigned long long)trap_latency_max);
    if (latency_limit && trap_latency_max > latency_limit)
      report.error(cycle, "trap report latency " + std::to_string(trap_latency_max) + " over " +
                              std::to_string(latency_limit) + " cycles");
    if (read_use_min > 0 || chain_gap_max)
      report.error(cycle, "read use and chain gap targets are measured on PV-A only");
#else
    const uint64_t span = axi_.last_read_cycle - axi_.first_read_cycle + 1;
    const double read_use = axi_.read_beats ? double(axi_.read_beats) / double(span) : 0.0;
    std::printf("INFO trap report latency max %llu cycles, read channel carried data in %.1f%% of %llu cycles\n",
                (unsigned long long)trap_latency_max, 100.0 * read_use, (unsigned long long)span);
    if (latency_limit && trap_latency_max > latency_limit)
      report.error(cycle, "trap report latency " + std::to_string(trap_latency_max) + " over " +
                              std::to_string(latency_limit) + " cycles");
    if (read_use_min > 0 && read_use < read_use_min)
      report.error(cycle, "read channel use below " + std::to_string(int(100 * read_use_min)) + "%");
    if (chain_gap_max) {
      const long long gap = (long long)axi_.last_write_cycle - (long long)axi_.last_read_cycle;
      std::printf("INFO last write beat %lld cycles after the last read beat\n", gap);
      if (!axi_.write_beats || !axi_.read_beats)
        report.error(cycle, "no read or write beats to time the chained store against");
      else if (gap > (long long)chain_gap_max)
        report.error(cycle, "last write beat " + std::to_string(gap) + " cycles after the last read beat, over " +
                                std::to_string(chain_gap_max));
    }
#endif
  }

  // The register dump of the exit code stores outside the data region, so
  // timing only the data region keeps it out of the chained store figure.
  // PV-E has no AXI slave, and check_targets refuses the figure there.
  void time_writes_in(uint64_t base, uint64_t size) {
#ifdef PV_BUILD_E
    (void)base;
    (void)size;
#else
    axi_.timed_low = base;
    axi_.timed_high = base + size;
#endif
  }

  // Burst counts of a directed program whose accesses must go in full bursts.
  // Only bursts in the data region count, which leaves out the register dump.
  void check_bursts(uint64_t read_max, uint64_t write_max) {
    if (!read_max && !write_max) return;
#ifdef PV_BUILD_E
    report.error(cycle, "burst counts are measured on PV-A only");
#else
    const uint64_t reads = axi_.timed_read_bursts;
    const uint64_t writes = axi_.timed_write_bursts;
    std::printf("INFO %llu read and %llu write bursts in the data region, %llu and %llu in all\n",
                (unsigned long long)reads, (unsigned long long)writes, (unsigned long long)axi_.read_bursts,
                (unsigned long long)axi_.write_bursts);
    if (read_max && reads > read_max)
      report.error(cycle, std::to_string(reads) + " read bursts, over " + std::to_string(read_max));
    if (write_max && writes > write_max)
      report.error(cycle, std::to_string(writes) + " write bursts, over " + std::to_string(write_max));
#endif
  }

  void choose_bad_beats(unsigned count, uint64_t base, uint64_t size) {
    for (unsigned i = 0; i < count; ++i) add_bad_beat(base + random_.next() % size);
  }

  void trace_traps() { core_.trap_trace = true; }
  void check_interrupts_exactly() { core_.irq_exact = true; }
#ifdef PV_BUILD_E
  void trace_tcm(bool on) { tcm_.trace = on; }
#endif

  void slow_page(uint64_t address, unsigned latency) {
#ifdef PV_BUILD_E
    (void)address;
    (void)latency;
    report.error(cycle, "+mmu_slow_page is taken on PV-A only");
#else
    mmu_.slow_vpn = address >> 12;
    mmu_.slow_latency = latency;
#endif
  }

  void add_bad_beat(uint64_t address) {
#ifdef PV_BUILD_E
    const uint64_t beat = address & ~uint64_t(TCM_BEAT_BYTES - 1);
    tcm_.bad_beats.insert(beat);
    memory_.bad_beats.insert(beat);
#else
    axi_.bad_beats.insert(address & ~31ull);
#endif
  }

 private:
  Knobs knobs_;
  Random random_;
  const ElfImage &image_;
#ifdef PV_BUILD_E
  TcmMemory memory_;
#else
  Memory memory_;
#endif
  Hart hart_;
  RefModel model_;
  WriteTracker writes_;
#ifdef PV_BUILD_E
  TcmModel<Vtop> tcm_;
  TcmTiming<Vtop> tcm_timing_{top, cycle};
#else
  AxiSlave<Vtop> axi_;
  MmuModel<Vtop> mmu_;
#endif
  CoreModel<Vtop> core_;
#ifdef PV_BUILD_E
  TrapTimer trap_timer_{TCM_BEAT_BYTES};
#else
  TrapTimer trap_timer_{BEAT_BYTES};
#endif
  uint64_t reset_end_ = 0;
  uint64_t reset_start_ = 0;
  unsigned reset_cycles_ = 0;
  bool reset_due_ = false;  // the reset trigger fired before this cycle's edge
  uint64_t traps_timed_ = 0;
  uint64_t traps_unmatched_ = 0;
  bool irq_forced_ = false;
  bool ready_seen_ = false;
  bool poison_planned_ = false;
  bool poison_placed_ = false;
  uint64_t poison_pc_ = 0;
  unsigned poison_reg_ = 0;
  unsigned poison_word_ = 0;
  Soak soak_{random_, report, cycle};
  uint64_t shootdown_write_bursts_ = 0;
  uint64_t shootdown_mmu_requests_ = 0;

  static Config make_config(bool has_units, const MemForms &forms) {
#ifdef PV_BUILD_E
    Config config = config_pv_e();
#else
    Config config = config_pv_a();
#endif
    config.has_perm = true;
    config.has_mul = true;
    config.has_fp = true;
    config.has_fof = forms.fof;
    config.has_mask_access = forms.mask;
    config.has_indexed = forms.indexed;
    config.has_segment = forms.segment;
    return config;
  }

  void load_program() {
    std::fill(memory_.bytes.begin(), memory_.bytes.end(), 0);
    for (const auto &segment : image_.segments)
      for (size_t b = 0; b < segment.second.size(); ++b) memory_.write(segment.first + b, segment.second[b]);
#ifdef PV_BUILD_E
    std::fill(memory_.outer.begin(), memory_.outer.end(), 0);
    std::fill(memory_.window.begin(), memory_.window.end(), 0);
    memory_.regions.reset();
    tcm_.memory = memory_.bytes;
    tcm_.outer = memory_.outer;
    tcm_.window = memory_.window;
#else
    axi_.memory = memory_.bytes;
#endif
    Hart::Snapshot blank = {};
    blank.pc = image_.entry;
    if (vector_on_reset) blank.mstatus = MSTATUS_FS_VS;
    hart_.restore(blank);
    hart_.tohost = image_.symbols.at("tohost");
    hart_.exited = false;
    model_.reset();
  }

  void quiet_inputs() {
    top.issue_valid_i = 0;
    top.commit_valid_i = 0;
    top.kill_valid_i = 0;
    top.rsp_ready_i = 0;
    top.irq_req_i = 0;
    top.fence_req_i = 0;
#ifdef PV_BUILD_E
    top.tcm_req_ready_i = 0;
    top.tcm_rsp_valid_i = 0;
    top.tcm_rsp_err_i = 0;
#else
    top.sfence_req_i = 0;
    top.mmu_req_ready_i = 0;
    top.mmu_rsp_valid_i = 0;
    top.m_axi_arready_i = 0;
    top.m_axi_awready_i = 0;
    top.m_axi_wready_i = 0;
    top.m_axi_rvalid_i = 0;
    top.m_axi_bvalid_i = 0;
#endif
  }

  void tick(bool in_reset) {
    top.clk_i = 0;
    top.eval();
    if (in_reset) {
      check_reset_outputs(top, report, cycle, cycle - reset_start_ + 1, reset_cycles_);
    } else {
#ifdef PV_BUILD_E
      core_.drive();
      drive_forced_points();
      drive_fence_hold();
      tcm_.drive();
      if (ready_hold.holding(cycle)) top.tcm_req_ready_i = 0;
      top.eval();
      if (reset_trigger.due(cycle)) {
        reset_due_ = true;
        return;
      }
      const bool writes_idle = tcm_.writes_idle();
      core_.sample();
      tcm_.sample();
      tcm_timing_.sample();
      record_trap_traffic();
      measure_trap();
      force_interrupt();
      check_fence_deadline();
      if (core_.fence_acked_now && !writes_idle) report.error(cycle, "fence ack while a TCM write awaits its response");
#else
      core_.drive();
      drive_forced_points();
      drive_fence_hold();
      axi_.drive();
      mmu_.drive();
      top.eval();
      if (reset_trigger.due(cycle)) {
        reset_due_ = true;
        return;
      }
      const uint64_t write_bursts = axi_.write_bursts;
      const uint64_t mmu_requests = mmu_.requests;
      core_.sample();
      axi_.sample();
      mmu_.sample();
      record_trap_traffic();
      measure_trap();
      force_interrupt();
      events.sample(mmu_.requests, mmu_.answered, axi_.write_bursts);
      events.sample_write_channel(top.m_axi_awvalid_o && top.m_axi_awready_i, top.m_axi_wvalid_o,
                                  top.m_axi_wvalid_o && top.m_axi_wready_i, top.m_axi_wlast_o);
      check_fence_and_shootdown(write_bursts, mmu_requests);
      check_fence_deadline();
#endif
    }
    top.clk_i = 1;
    top.eval();
    if (!in_reset) events.check_end_events();
    ++cycle;
  }

  // TRAP REPORT LATENCY
  // A trap report is timed from the faulting response of its own access: the
  // faulting translation response, or the R beat or TCM response that
  // carries the read error. A load that faults in translation waits for the
  // beats of its own earlier elements, so its clock starts at the later of
  // its faulting response and the last of those beats. A range fault of PV-E
  // shows on no port and is not timed.
  void record_trap_traffic() {
#ifdef PV_BUILD_E
    if (top.tcm_rsp_valid_i) trap_timer_.on_response(cycle, top.tcm_rsp_err_i);
    if (top.tcm_req_valid_o && top.tcm_req_ready_i)
      trap_timer_.on_request(cycle, top.tcm_req_addr_o, 1, top.tcm_req_we_o);
#else
    if (top.mmu_rsp_valid_i) trap_timer_.on_translation_response(cycle, top.mmu_rsp_fault_i != 0);
    if (top.mmu_req_valid_o && top.mmu_req_ready_i) trap_timer_.on_translation_request(cycle, top.mmu_req_vpn_o);
    if (top.m_axi_rvalid_i && top.m_axi_rready_o) trap_timer_.on_response(cycle, top.m_axi_rresp_i != 0);
    if (top.m_axi_arvalid_o && top.m_axi_arready_i)
      trap_timer_.on_request(cycle, top.m_axi_araddr_o, (top.m_axi_arlen_o & 3) + 1, false);
#endif
  }

  void measure_trap() {
    if (!(top.rsp_valid_o && top.rsp_ready_i && top.rsp_kind_o == 1 && top.rsp_status_o == 1)) return;
    const unsigned cause = top.rsp_cause_o;
    const CoreModel<Vtop>::TrapRecord &trap = core_.last_trap;
    if (trap.cycle != cycle) return;
    const uint64_t first_byte = top.rsp_tval_o;
    const uint64_t last_byte = first_byte + element_bytes(trap.insn) - 1;
    uint64_t start = 0;
    std::string from;
#ifdef PV_BUILD_E
    // Only a TCM read error leaves a response to time from.
    uint64_t pa = 0;
    if (cause != CAUSE_LD_ACCESS || memory_.vector.translate(first_byte, false, pa) != CAUSE_NONE ||
        memory_.vector.translate(last_byte, false, pa) != CAUSE_NONE)
      return;
    if (!first_error(first_byte, last_byte, ~0ull, trap.accept_cycle, start)) {
      unmatched_trap("no TCM read response with an error in the faulting element");
      return;
    }
    from = "the TCM read response with the error (cycle " + std::to_string(start) + ")";
#else
    if (cause != CAUSE_LD_ACCESS && cause != CAUSE_ST_ACCESS && cause != CAUSE_LD_PAGE && cause != CAUSE_ST_PAGE)
      return;
    // A straddling element faults on its second page when the first translates.
    if (trap_timer_.first_fault(first_byte >> 12, trap.accept_cycle, start) ||
        trap_timer_.first_fault(last_byte >> 12, trap.accept_cycle, start)) {
      from = "the faulting response (cycle " + std::to_string(start) + ")";
      uint64_t beat = 0;
      if (!trap.reads.empty()) {
        if (!trap_timer_.last_beat(trap.reads, trap.accept_cycle, beat)) {
          unmatched_trap("a read beat of the earlier elements was never returned");
          return;
        }
        from += " or the last read beat of its earlier elements (cycle " + std::to_string(beat) + ")";
        start = std::max(start, beat);
      }
    } else {
      // Beats are matched by page offset, which translation keeps.
      if (cause != CAUSE_LD_ACCESS || !first_error(first_byte, last_byte, 0xfff, trap.accept_cycle, start)) {
        unmatched_trap("no faulting translation response and no R beat with an error in the faulting element");
        return;
      }
      from = "the R beat with the error (cycle " + std::to_string(start) + ")";
    }
#endif
    std::printf("INFO cycle %llu: trap report %llu cycles after %s\n", (unsigned long long)cycle,
                (unsigned long long)(cycle - start), from.c_str());
    trap_latency_max = std::max(trap_latency_max, cycle - start);
    ++traps_timed_;
  }

  void unmatched_trap(const std::string &why) {
    ++traps_unmatched_;
    std::printf("INFO cycle %llu: trap report not timed, %s\n", (unsigned long long)cycle, why.c_str());
  }

  // Elements of indexed accesses have SEW, the others the EEW of the encoding.
  unsigned element_bytes(uint32_t insn) const {
    const unsigned mop = (insn >> 26) & 3;
    if (mop == 1 || mop == 3) return unsigned(model_.sew() / 8);
    switch ((insn >> 12) & 7) {
      case 5: return 2;
      case 6: return 4;
      case 7: return 8;
      default: return 1;
    }
  }

  // The first error response that holds a byte of the element
  bool first_error(uint64_t first_byte, uint64_t last_byte, uint64_t mask, uint64_t since, uint64_t &start) const {
    bool found = false;
    for (uint64_t byte = first_byte; byte <= last_byte; ++byte) {
      uint64_t response = 0;
      if (trap_timer_.first_error(byte, mask, since, response) && (!found || response < start)) {
        start = response;
        found = true;
      }
    }
    return found;
  }

  // Read beats returned and requested so far
  uint64_t read_beats_in() const {
#ifdef PV_BUILD_E
    return tcm_timing_.read_responses;
#else
    return axi_.read_beats;
#endif
  }

  uint64_t read_beats_requested() const {
#ifdef PV_BUILD_E
    return tcm_.read_beats;
#else
    return axi_.read_beats_requested;
#endif
  }

  // A forced interrupt request at a chosen cycle or read beat count, and the
  // read beats in and requested when the interrupted response comes.
  void force_interrupt() {
    if (!irq_forced_ && ((knobs_.irq_at_cycle && cycle >= knobs_.irq_at_cycle) ||
                         (knobs_.irq_at_beat && read_beats_in() >= knobs_.irq_at_beat))) {
      irq_forced_ = true;
      std::printf("INFO cycle %llu: interrupt request forced after %llu of %llu requested read beats\n",
                  (unsigned long long)cycle, (unsigned long long)read_beats_in(),
                  (unsigned long long)read_beats_requested());
      core_.force_irq();
    }
    if (top.rsp_valid_o && top.rsp_ready_i && top.rsp_kind_o == 1 && top.rsp_status_o == 2)
      std::printf("INFO cycle %llu: interrupted response with %llu of %llu requested read beats in\n",
                  (unsigned long long)cycle, (unsigned long long)read_beats_in(),
                  (unsigned long long)read_beats_requested());
  }

  // POISON AT A CHOSEN POINT
  // The vector instruction at the chosen address is held until every older
  // one has retired, and the double-bit error goes in before it is issued.
  // The program must complete the writes to the word before that address,
  // with a vector CSR read for instance.
  void hold_for_poison() {
    const auto issue = hart_.vector;
    hart_.vector = [this, issue](uint32_t insn, const Operands &ops) {
      if (poison_planned_ && !poison_placed_ && hart_.pc == poison_pc_) {
        if (!core_.window_empty()) {
          VectorReply reply;
          reply.stall = true;
          return reply;
        }
        poison_placed_ = true;
        std::printf("INFO cycle %llu: double-bit error placed in v%u word %u\n", (unsigned long long)cycle,
                    poison_reg_, poison_word_);
        soak_.poison_word(poison_reg_, poison_word_);
      }
      return issue(insn, ops);
    };
  }

  // The source of a scalar-returning instruction: vs2, and v0 when masked
  bool scalar_may_be_poisoned(uint32_t insn, uint64_t since) const {
    const unsigned funct3 = (insn >> 12) & 7;
    if (!soak_.enabled() || (insn & 0x7f) != 0x57 || (insn >> 26) != 0x10 || (funct3 != 1 && funct3 != 2))
      return false;
    const bool masked = !((insn >> 25) & 1);
    return soak_.may_be_poisoned((insn >> 20) & 31, since) || (masked && soak_.may_be_poisoned(0, since));
  }

  // COMMIT-POINT CHECKS
  void attach_trap_events() {
    trap_events = &events;
#ifdef PV_TRIM_END
    events.end_events_observed = true;
#endif
    events.raise_irq = [this]() { core_.force_irq(); };
    events.registers_owed = [this](uint64_t owner) { return write_check.owed(owner); };
    events.memory_owed = [this](uint64_t owner) { return writes_.owed(owner); };
    core_.on_accept = [this](unsigned tag, uint32_t insn, uint64_t pc, bool program) {
      if (program && poison_pc && pc == poison_pc) {
        poison_pc = 0;
        std::printf("INFO cycle %llu: v%u word %u poisoned in every copy\n", (unsigned long long)cycle, poison_reg,
                    poison_word);
        soak_.flip_word(poison_reg, poison_word);
      }
#ifdef PV_BUILD_E
      events.on_accept(tag, insn, pc, program, 0, 0, 0);
#else
      events.on_accept(tag, insn, pc, program, mmu_.requests, mmu_.answered, axi_.write_bursts);
#endif
    };
    core_.on_retirement = [this](uint32_t insn, uint64_t retirement, const std::string &where) {
      write_check.owner = retirement;
      events.on_retirement(insn, retirement, where, model_.vstart);
    };
  }

  // FORCED FENCE, INTERRUPT SWEEP AND READY HOLD
  void attach_forced_points() {
    fence_point.raise = [this](unsigned tag) { return core_.force_fence(tag); };
    fence_point.live = [this](unsigned tag) { return core_.live(tag); };
    fence_point.hold_commit = [this](unsigned tag, uint64_t until) { core_.hold_commit(tag, until); };
    fence_point.hold_responses = [this](uint64_t until) { core_.hold_responses(until); };
    fence_point.can_kill = [this](unsigned tag) { return core_.can_kill(tag); };
    fence_point.kill_now = [this](unsigned tag, uint64_t hold_until) { core_.force_kill(tag, hold_until); };
    irq_sweep.raise = [this]() { core_.force_irq(); };
    const auto accept = core_.on_accept;
    core_.on_accept = [this, accept](unsigned tag, uint32_t insn, uint64_t pc, bool program) {
      accept(tag, insn, pc, program);
      if (fence_point.chosen()) fence_point.on_accept(tag, pc, program, cycle);
      if (irq_sweep.chosen()) irq_sweep.on_accept(pc, program, cycle);
      ready_hold.on_accept(pc, program, cycle);
    };
  }

  void drive_forced_points() {
    unsigned offered_tag = 0;
    uint64_t offered_pc = 0;
    if (fence_point.from_accept && core_.offered(offered_tag, offered_pc) && offered_pc == fence_point.pc) {
      top.eval();
      fence_point.on_offer(cycle, offered_tag, offered_pc, top.issue_ready_o);
    }
    if (fence_point.chosen())
      fence_point.after_drive(cycle, top.commit_valid_i, top.commit_tag_i);
    if (named_response_hold) {
      top.eval();
      core_.hold_named_response(named_response_hold);
    }
    if (irq_sweep.chosen()) irq_sweep.tick(cycle);
  }

  // FENCE HOLD AND DEADLINE
  void attach_fence_hold() {
    fence_younger.hold_commit = [this](unsigned tag, uint64_t until) { core_.hold_commit(tag, until); };
    fence_younger.release_commit = [this](unsigned tag, uint64_t at) { core_.release_commit(tag, at); };
    fence_younger.raise_irq = [this]() { core_.force_irq(); };
    core_.on_fenced_retired = [this]() { fence_younger.on_fenced_retired(cycle); };
    const auto accept = core_.on_accept;
    core_.on_accept = [this, accept](unsigned tag, uint32_t insn, uint64_t pc, bool program) {
      accept(tag, insn, pc, program);
      if (!fence_younger.chosen()) return;
      if (program && fence_point.chosen() && pc == fence_point.pc) fence_younger.on_fenced_accept();
      else fence_younger.on_accept(tag, pc, program, cycle);
    };
  }

  void drive_fence_hold() {
    if (!trap_hold && !core_.hold_younger) return;
    top.eval();
    if (trap_hold) core_.hold_waited_trap(trap_hold);
    core_.hold_younger_response();
  }

  void check_fence_deadline() {
    if (!fence_deadline.enabled()) return;
    FenceDeadline::Traffic traffic;
#ifdef PV_BUILD_E
    traffic.writes_sent = tcm_.requests;
    traffic.writes_answered = tcm_.responses;
#else
    traffic.reads_sent = axi_.read_beats_requested;
    traffic.reads_in = axi_.read_beats;
    traffic.writes_sent = axi_.write_bursts;
    traffic.writes_answered = axi_.write_responses;
#endif
    const auto written = [this](uint64_t retirement) { return writes_.owed_up_to(retirement).empty(); };
    if (fence_deadline.sample(cycle, core_.fence_wait(), core_.fence_acked_now, written, traffic, report))
      core_.release_fence_hold();
  }

  void finish_fence_hold() {
    if (fence_deadline.enabled())
      std::printf("INFO fence deadline: %llu fences settled, %llu acknowledged after it, %llu missed, longest "
                  "%llu cycles from the last waited retirement to the last waited response and %llu from there to "
                  "the ack\n",
                  (unsigned long long)fence_deadline.settled, (unsigned long long)fence_deadline.acked,
                  (unsigned long long)fence_deadline.misses, (unsigned long long)fence_deadline.longest_settle,
                  (unsigned long long)fence_deadline.longest);
    if (core_.hold_younger) {
      std::printf("INFO fences that held younger responses: %llu, for %llu cycles in all\n",
                  (unsigned long long)core_.held_fences, (unsigned long long)core_.younger_holds);
      if (!core_.held_fences && !trap_hold) report.error(cycle, "no younger response was held back at a fence");
    }
    if (trap_hold) {
      std::printf("INFO waited trap responses held: %llu\n", (unsigned long long)core_.trap_holds);
      if (!core_.trap_holds) report.error(cycle, "no trap response that a fence waits for was held");
    }
    if (fence_younger.chosen()) fence_younger.finish(report, cycle, core_.interrupts);
  }

  // BIT-FLIP SOAK
  // The log is drained whenever a record needs service and, while a flip is
  // open, every half interval, so that corrected records never fill it.
  void soak_step(bool inject) {
    soak_.tick(inject);
    // Errors placed on purpose are drained at the rate of the usual soak
    // interval, because a drain holds every CSR access of the program.
    const uint64_t period = soak_.interval ? std::max<uint64_t>(soak_.interval / 2, 1) : 1000;
    if (top.err_irq_o || (cycle % period == 0 && soak_.open())) core_.drain_log();
  }

  // After the program the unit idles until every flip is logged or overwritten.
  bool soak_tail_run() {
    const uint64_t end = cycle + soak_tail;
    while (cycle < end && (soak_.open() || core_.log_draining() || !core_.window_empty() || top.err_irq_o)) {
      tick(false);
      soak_step(false);
      if (report.errors() > 50) return false;
    }
    soak_.finish();
    if (top.err_irq_o) report.error(cycle, "error interrupt still high after the log was drained");
    std::printf("INFO soak: %llu single and %llu double flips, %llu corrected and %llu uncorrectable records, "
                "%llu dropped store elements, %llu flips overwritten, %llu rewritten, %llu log reads, "
                "%llu records lost, %llu v0 copy words matched\n",
                (unsigned long long)soak_.singles, (unsigned long long)soak_.doubles,
                (unsigned long long)soak_.corrected, (unsigned long long)soak_.uncorrectable,
                (unsigned long long)soak_.dropped, (unsigned long long)soak_.overwritten,
                (unsigned long long)soak_.rewritten, (unsigned long long)core_.log_reads,
                (unsigned long long)soak_.lost, (unsigned long long)soak_.v0_copy_matches);
    return true;
  }

  // An indexed load or store whose index group (up to eight registers from vs2) could hold poison
  bool index_may_be_poisoned(uint32_t insn, uint64_t since) const {
    const uint32_t opcode = insn & 0x7f;
    const unsigned mop = (insn >> 26) & 3;
    if (!soak_.enabled() || (opcode != 0x07 && opcode != 0x27) || (mop != 1 && mop != 3)) return false;
    const unsigned index = (insn >> 20) & 31;
    for (unsigned reg = index; reg < std::min(index + 8, 32u); ++reg)
      if (soak_.may_be_poisoned(reg, since)) return true;
    return false;
  }

  void on_log_record(uint64_t info, uint64_t address) {
    soak_.on_record(info, address);
    if ((info & 7) == ERR_CORRECTED || (info & 7) == ERR_SCRUB_CORRECTED) return;
    std::printf("INFO cycle %llu: error log record %s address %s\n", (unsigned long long)cycle, hex(info).c_str(),
                hex(address).c_str());
  }

#ifndef PV_BUILD_E
  // A fence ack leaves no write without its B response. A shootdown ack
  // leaves no MMU request and no write burst from before the request open.
  void check_fence_and_shootdown(uint64_t write_bursts, uint64_t mmu_requests) {
    if (core_.fence_acked_now && !axi_.writes_idle())
      report.error(cycle, "fence ack while a write burst awaits its B response");
    if (core_.remote_requested_now) {
      shootdown_write_bursts_ = write_bursts;
      shootdown_mmu_requests_ = mmu_requests;
    }
    if (core_.remote_acked_now) {
      if (mmu_.answered < shootdown_mmu_requests_)
        report.error(cycle, "shootdown ack before an older MMU request was answered");
      if (axi_.write_responses < shootdown_write_bursts_)
        report.error(cycle, "shootdown ack before an older write burst got its B response");
    }
  }
#endif

  void compare_registers(const char *when) {
    write_check.settle(shadow, shadow_poison, cycle, report);
    unsigned shown = 0;
    for (unsigned byte = 0; byte < shadow.size(); byte += LANE_BYTES) {
      // A word poisoned by a double-bit flip no longer holds the program's data.
      if (shadow_poison[byte / LANE_BYTES] && soak_.enabled()) continue;
      uint64_t got = 0, expected = 0;
      std::memcpy(&got, &shadow[byte], LANE_BYTES);
      std::memcpy(&expected, &model_.vreg[byte], LANE_BYTES);
      if (got != expected && shown++ < 4)
        report.error(cycle, std::string("at ") + when + " v" + std::to_string(byte / VLENB) + " word " +
                                std::to_string((byte % VLENB) / LANE_BYTES) + " holds " + hex(got) + ", model " +
                                hex(expected));
      if (shadow_poison[byte / LANE_BYTES] && shown++ < 4)
        report.error(cycle, std::string("at ") + when + " v" + std::to_string(byte / VLENB) + " word " +
                                std::to_string((byte % VLENB) / LANE_BYTES) + " is poisoned");
    }
  }

  // A run of reset alone checks the ports and the state after the clear walk.
  void final_reset_checks() {
#ifdef PV_BUILD_E
    if (!tcm_.idle()) report.error(cycle, "TCM requests after reset alone");
#else
    if (!axi_.idle()) report.error(cycle, "AXI transactions after reset alone");
    if (!mmu_.idle()) report.error(cycle, "MMU requests after reset alone");
#endif
  }

  void finish() {
    writes_.finish(report, cycle);
    events.finish();
    if (fence_point.chosen()) fence_point.finish(report, cycle);
    if (named_response_hold) {
      std::printf("INFO retirement responses of named instructions held: %llu\n",
                  (unsigned long long)core_.named_holds);
      if (!core_.named_holds) report.error(cycle, "no retirement response of a named instruction was held");
    }
    if (irq_sweep.chosen()) irq_sweep.finish(report, cycle);
    finish_fence_hold();
    if (soak_.enabled())
      std::printf("INFO soak: %llu store bytes dropped for poisoned data and %llu v0 words of stores, %llu stores "
                  "with a v0 word that changed, %llu poisoned store data words that an older instruction still "
                  "owed, %llu bytes that may be poisoned never written, %llu masked loads trapped on a poisoned v0 "
                  "word, %llu flags updates that differ after a possibly poisoned operand\n",
                  (unsigned long long)core_.data_drops, (unsigned long long)core_.mask_drops,
                  (unsigned long long)core_.unsure_stores, (unsigned long long)core_.owed_words,
                  (unsigned long long)writes_.excused_bytes, (unsigned long long)core_.poison_traps,
                  (unsigned long long)core_.flags_excused);
    if (no_excused_bytes && writes_.excused_bytes)
      report.error(cycle, std::to_string(writes_.excused_bytes) + " store bytes excused as possibly poisoned, where "
                                                                  "every byte must be written");
#ifdef PV_BUILD_E
    if (!tcm_.idle()) report.error(cycle, "TCM requests outstanding at the end");
    const std::vector<uint8_t> &unit_memory = tcm_.memory;
    const uint64_t write_errors = tcm_.write_errors;
    for (size_t b = 0, shown = 0; b < memory_.outer.size(); ++b)
      if (memory_.outer[b] != tcm_.outer[b] && shown++ < 4)
        report.error(cycle, "memory byte " + hex(OUTER_BASE + b) + " holds " + hex(tcm_.outer[b]) + ", model " +
                                hex(memory_.outer[b]));
    for (size_t b = 0, shown = 0; b < memory_.window.size(); ++b)
      if (memory_.window[b] != tcm_.window[b] && shown++ < 4)
        report.error(cycle, "memory byte " + hex(TCM_BASE + b) + " holds " + hex(tcm_.window[b]) + ", model " +
                                hex(memory_.window[b]));
#else
    if (!axi_.idle()) report.error(cycle, "AXI transactions outstanding at the end");
    if (!mmu_.idle()) report.error(cycle, "MMU requests outstanding at the end");
    const std::vector<uint8_t> &unit_memory = axi_.memory;
    const uint64_t write_errors = axi_.write_errors;
#endif
    if (core_.flags_outstanding()) report.error(cycle, "flags updates still owed at the end");
    unsigned shown = 0;
    for (size_t b = 0; b < memory_.bytes.size(); ++b) {
      if (soak_.enabled() && writes_.excused_at(RAM_BASE + b)) continue;
      if (memory_.bytes[b] != unit_memory[b] && shown++ < 4)
        report.error(cycle, "memory byte " + hex(RAM_BASE + b) + " holds " + hex(unit_memory[b]) + ", model " +
                                hex(memory_.bytes[b]));
    }
    if (hart_.exit_code != 0) report.error(cycle, "program reported failure code " + std::to_string(hart_.exit_code));

    // Write response errors are logged and never popped by these programs.
    if (write_errors && !top.err_irq_o && !soak_.enabled())
      report.error(cycle, "no error interrupt after a write response error");
    if (!write_errors && top.err_irq_o) report.error(cycle, "error interrupt with no error injected");
  }
};

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Verilated::commandArgs(argc, argv);

  const std::string elf_path = plusarg("elf", "");
  const std::string name = plusarg("name", elf_path);
  if (elf_path.empty()) {
    std::printf("FAIL: no +elf= given\n");
    return 2;
  }
  ElfImage image;
  std::string error;
  if (!load_elf(elf_path, image, error) || !image.symbols.count("tohost")) {
    std::printf("FAIL %s: %s\n", name.c_str(), error.empty() ? "no tohost symbol" : error.c_str());
    return 2;
  }

  // KNOBS
  Knobs knobs;
  knobs.axi_ready = plusarg_real("axi_ready", knobs.axi_ready);
  knobs.r_valid = plusarg_real("r_valid", knobs.r_valid);
  knobs.b_valid = plusarg_real("b_valid", knobs.b_valid);
  knobs.read_latency_min = unsigned(plusarg_int("read_latency_min", knobs.read_latency_min));
  knobs.read_latency_max = unsigned(plusarg_int("read_latency_max", knobs.read_latency_max));
  knobs.write_error = plusarg_real("write_error", knobs.write_error);
  knobs.mmu_latency_min = unsigned(plusarg_int("mmu_latency_min", knobs.mmu_latency_min));
  knobs.mmu_latency_max = unsigned(plusarg_int("mmu_latency_max", knobs.mmu_latency_max));
  knobs.rsp_ready = plusarg_real("rsp_ready", knobs.rsp_ready);
  knobs.commit_delay_max = unsigned(plusarg_int("commit_delay_max", knobs.commit_delay_max));
  knobs.wrong_path = plusarg_real("wrong_path", knobs.wrong_path);
  knobs.irq = plusarg_real("irq", knobs.irq);
  knobs.irq_at_cycle = plusarg_int("irq_at_cycle", knobs.irq_at_cycle);
  knobs.irq_at_beat = plusarg_int("irq_at_beat", knobs.irq_at_beat);
  knobs.issue_offer = plusarg_real("issue_offer", knobs.issue_offer);
  knobs.mmu_ready = plusarg_real("mmu_ready", knobs.mmu_ready);
  knobs.write_latency_min = unsigned(plusarg_int("write_latency_min", knobs.write_latency_min));
  knobs.write_latency_max = unsigned(plusarg_int("write_latency_max", knobs.write_latency_max));
  knobs.fence_early = plusarg_int("fence_early", knobs.fence_early) != 0;
  knobs.fence_speculative = plusarg_real("fence_speculative", knobs.fence_speculative);
  knobs.shootdown = plusarg_real("shootdown", knobs.shootdown);
  knobs.tcm_ready = plusarg_real("tcm_ready", knobs.tcm_ready);
  knobs.tcm_latency_min = unsigned(plusarg_int("tcm_latency_min", knobs.tcm_latency_min));
  knobs.tcm_latency_max = unsigned(plusarg_int("tcm_latency_max", knobs.tcm_latency_max));
  const uint64_t seed = plusarg_int("seed", 1);
  const uint64_t max_cycles = plusarg_int("max_cycles", 3000000);
  const uint64_t watchdog = plusarg_int("watchdog", 20000);
  const uint64_t reset_at = plusarg_int("reset_at", 0);
  const unsigned reset_cycles = unsigned(plusarg_int("reset_cycles", 3));
  const unsigned bad_beats = unsigned(plusarg_int("bad_beats", 0));
  // FP and permute instructions are illegal until their units land.
  const bool has_units = plusarg_int("units", 0) != 0;
  // Indexed, segment, fault-only-first and mask accesses are illegal until the address pipeline takes them.
  const MemForms forms = plusarg_forms();
  const bool reset_only = plusarg_int("reset_only", 0) != 0;
  const uint64_t trap_latency_limit = plusarg_int("trap_latency_max", 0);
  const bool trap_trace = plusarg_int("trap_trace", 0) != 0;
  const double read_use_min = plusarg_real("read_use_min", 0.0);
  const uint64_t chain_gap_max = plusarg_int("chain_gap_max", 0);
  const uint64_t read_bursts_max = plusarg_int("read_bursts_max", 0);
  const uint64_t write_bursts_max = plusarg_int("write_bursts_max", 0);

  Testbench bench(*context, image, seed, knobs, has_units, forms);
  bench.write_check.limit = plusarg_int("retire_check_cycles", bench.write_check.limit);
  bench.soak_tail = plusarg_int("soak_tail", bench.soak_tail);
  bench.vector_on_reset = plusarg_int("vector_on", 0) != 0;
  // A double-bit error placed on purpose turns on the soak checks
  const std::string poison_at = plusarg("poison_at", "");
  if (!poison_at.empty()) {
    if (image.symbols.count(poison_at))
      bench.plan_poison(image.symbols.at(poison_at), unsigned(plusarg_int("poison_reg", 0)),
                        unsigned(plusarg_int("poison_word", 0)));
    else
      bench.report.error(0, "no symbol " + poison_at + " to place the double-bit error at");
  }
  // +poison_at_insn (a label) poisons word +poison_word of register
  // +poison_reg in every copy when that instruction is accepted. The soak
  // accounting then runs, with no random flips unless +flip_interval asks.
  const std::string poison_insn = plusarg("poison_at_insn", "");
  if (!poison_insn.empty()) {
    if (image.symbols.count(poison_insn)) bench.poison_pc = image.symbols.at(poison_insn);
    else bench.report.error(0, "no label " + poison_insn + " in the program for +poison_at_insn");
    bench.poison_reg = unsigned(plusarg_int("poison_reg", 0));
    bench.poison_word = unsigned(plusarg_int("poison_word", 0));
  }
  const uint64_t flip_interval = plusarg_int("flip_interval", 0);
  bench.start_soak(flip_interval ? flip_interval : poison_insn.empty() ? 0 : ~0ull,
                   unsigned(plusarg_int("flip_double", 0)));
  bench.soak_only_copy(int(plusarg_int("flip_copy", ~0ull)));
  bench.no_excused_bytes = plusarg_int("no_excused_bytes", 0) != 0;
  if (bad_beats && image.symbols.count("data_base"))
    bench.choose_bad_beats(bad_beats, image.symbols.at("data_base"), 0x20000);
  if (chain_gap_max || read_bursts_max || write_bursts_max) {
    if (image.symbols.count("data_base"))
      bench.time_writes_in(image.symbols.at("data_base"), 0x20000);
    else
      bench.report.error(0, "no data_base symbol to time the chained store or count bursts in");
  }
  // +mmu_slow_page names a page whose every translation the MMU answers after
  // +mmu_slow_latency cycles, and every later response waits behind it.
  const uint64_t slow_page = plusarg_int("mmu_slow_page", 0);
  if (slow_page) bench.slow_page(slow_page, unsigned(plusarg_int("mmu_slow_latency", 120)));
  const uint64_t bad_beat_at = plusarg_int("bad_beat_at", 0);
  if (bad_beat_at) bench.add_bad_beat(bad_beat_at);
  // +fence_at_insn (a label) raises a fence that names that instruction at
  // each of its accepts, +fence_gap cycles after its commit (before it when
  // negative), and +fence_gap_step moves the gap at each later accept, back
  // to the first gap every +fence_gap_span accepts. With +fence_from_accept=1
  // the gap counts from the accept, zero being the accept cycle itself, and
  // the commit comes 0 to +fence_commit_span - 1 cycles after the earliest
  // one, the next delay once per gap sweep. +fence_response_hold holds
  // rsp_ready_i low for that many cycles from each such fence, and
  // +fence_named_hold for that many cycles from the first offer of the named
  // instruction's retirement response. +fence_kill=1 also kills the named
  // instruction in its accept cycle, or with +fence_kill_at (a label) the
  // older instruction there, held uncommitted until then. The older
  // instructions still uncommitted at the kill commit no earlier than
  // +fence_kill_commit_hold cycles later.
  const std::string fence_insn = plusarg("fence_at_insn", "");
  if (!fence_insn.empty()) {
    if (image.symbols.count(fence_insn)) bench.fence_point.pc = image.symbols.at(fence_insn);
    else bench.report.error(0, "no label " + fence_insn + " in the program for +fence_at_insn");
    bench.fence_point.first_gap = int64_t(plusarg_int("fence_gap", 0));
    bench.fence_point.gap_step = int64_t(plusarg_int("fence_gap_step", 0));
    bench.fence_point.gap_span = plusarg_int("fence_gap_span", 0);
    bench.fence_point.from_accept = plusarg_int("fence_from_accept", 0) != 0;
    bench.fence_point.commit_span = plusarg_int("fence_commit_span", 1);
    bench.fence_point.response_hold = plusarg_int("fence_response_hold", 0);
    bench.named_response_hold = plusarg_int("fence_named_hold", 0);
    bench.fence_point.kill = plusarg_int("fence_kill", 0) != 0;
    bench.fence_point.kill_commit_hold = plusarg_int("fence_kill_commit_hold", 0);
    const std::string kill_insn = plusarg("fence_kill_at", "");
    if (!kill_insn.empty()) {
      if (image.symbols.count(kill_insn)) bench.fence_point.kill_pc = image.symbols.at(kill_insn);
      else bench.report.error(0, "no label " + kill_insn + " in the program for +fence_kill_at");
    }
    if (bench.fence_point.kill && (!bench.fence_point.from_accept || bench.fence_point.first_gap != 0 ||
                                   bench.fence_point.gap_step != 0))
      bench.report.error(0, "+fence_kill takes +fence_from_accept=1 with a gap of zero");
    if (bench.fence_point.from_accept && bench.fence_point.first_gap < 0)
      bench.report.error(0, "+fence_from_accept takes no negative gap");
  }
  // +fence_hold_younger=1 makes the core take retirement responses during a
  // fence only up to the last one that the fence waits for (the named
  // instruction's, or those owed when an untagged fence rose) and then hold
  // rsp_ready_i low until the ack, while it goes on issuing and committing.
  // Every fence must then be acknowledged within +fence_ack_deadline cycles
  // (1000 unless given, 0 for no limit) of the cycle in which its
  // instructions have retired, their bytes have been written and every read
  // and write sent by then has its response, and that cycle must come within
  // four times the deadline of their retirement. The deadline can be given
  // without the hold. With +fence_at_insn and +fence_from_accept=1,
  // +fence_hold_before=1 holds rsp_ready_i low from each accept of the chosen
  // instruction until its fence rises. +fence_trap_hold holds it low for that
  // many cycles from the first offer of a trap response that a fence waits
  // for. +fence_young_at (a label) keeps the first accept of that instruction
  // after each fenced accept uncommitted until +fence_young_commit_gap cycles
  // (2 unless given) after the fenced instruction retires, and
  // +fence_irq_at_retire=1 raises the interrupt request at that retirement
  // and holds it until an interrupted response.
  const bool hold_younger = plusarg_int("fence_hold_younger", 0) != 0;
  bench.hold_younger_at_fences(hold_younger);
  bench.fence_deadline.limit = plusarg_int("fence_ack_deadline", hold_younger ? 1000 : 0);
  bench.fence_point.hold_before = plusarg_int("fence_hold_before", 0) != 0;
  if (bench.fence_point.hold_before && (fence_insn.empty() || !bench.fence_point.from_accept))
    bench.report.error(0, "+fence_hold_before takes +fence_at_insn with +fence_from_accept=1");
  bench.trap_hold = plusarg_int("fence_trap_hold", 0);
  const std::string young_insn = plusarg("fence_young_at", "");
  if (!young_insn.empty()) {
    if (image.symbols.count(young_insn)) bench.fence_younger.pc = image.symbols.at(young_insn);
    else bench.report.error(0, "no label " + young_insn + " in the program for +fence_young_at");
  }
  bench.fence_younger.commit_gap = plusarg_int("fence_young_commit_gap", bench.fence_younger.commit_gap);
  bench.fence_younger.irq = plusarg_int("fence_irq_at_retire", 0) != 0;
  if (bench.fence_younger.chosen() && fence_insn.empty())
    bench.report.error(0, "+fence_young_at and +fence_irq_at_retire take +fence_at_insn");
  // +tcm_base names the TCM window that the PV-E harness was built with
  // (run_top.sh builds a harness for each window named in a list line).
#ifdef PV_BUILD_E
  if (plusarg_int("tcm_base", RAM_BASE) != TCM_BASE)
    bench.report.error(0, "+tcm_base " + plusarg("tcm_base", hex(RAM_BASE)) +
                              " on a harness built with its TCM window at " + hex(TCM_BASE));
#else
  if (!plusarg("tcm_base", "").empty()) bench.report.error(0, "+tcm_base moves the TCM window of PV-E only");
#endif
  // +irq_sweep_insn (a label) raises the interrupt request +irq_sweep_delay
  // cycles after the first accept of that instruction, and +irq_sweep_step
  // cycles later at each further accept. Interrupted loads and stores must
  // then name an element below vl, and an interrupted store must not have
  // written from its vstart on, so no younger store may write before the
  // older one retires.
  const std::string sweep_insn = plusarg("irq_sweep_insn", "");
  if (!sweep_insn.empty()) {
    if (image.symbols.count(sweep_insn)) bench.irq_sweep.pc = image.symbols.at(sweep_insn);
    else bench.report.error(0, "no label " + sweep_insn + " in the program for +irq_sweep_insn");
    bench.irq_sweep.first_delay = plusarg_int("irq_sweep_delay", 0);
    bench.irq_sweep.step = plusarg_int("irq_sweep_step", 1);
    bench.check_interrupts_exactly();
  }
  // +tcm_hold_insn (a label) holds the TCM request ready low for
  // +tcm_hold_cycles cycles from each accept of that instruction.
  const std::string hold_insn = plusarg("tcm_hold_insn", "");
  if (!hold_insn.empty()) {
#ifdef PV_BUILD_E
    if (image.symbols.count(hold_insn)) bench.ready_hold.pc = image.symbols.at(hold_insn);
    else bench.report.error(0, "no label " + hold_insn + " in the program for +tcm_hold_insn");
    bench.ready_hold.cycles = plusarg_int("tcm_hold_cycles", 20);
#else
    bench.report.error(0, "+tcm_hold_insn holds the TCM port of PV-E only");
#endif
  }
  // +reset_on (an output port) raises rst_i for +reset_cycles cycles in the
  // first cycle from +reset_on_after on in which that output is high. A valid
  // output with a ready input first has its ready held low for +reset_on_hold
  // cycles (3) in a row in which it is high. The run then goes on as after
  // +reset_at.
  const std::string reset_port = plusarg("reset_on", "");
  if (!reset_port.empty() && !bench.reset_trigger.choose(reset_port))
    bench.report.error(0, "+reset_on names " + reset_port +
                              ", which is no valid, ready, ack or request output of this build");
  bench.reset_trigger.after = plusarg_int("reset_on_after", 0);
  bench.reset_trigger.hold = unsigned(plusarg_int("reset_on_hold", 3));
#ifdef PV_BUILD_E
  // +tcm_trace=1 prints every TCM request taken.
  bench.trace_tcm(plusarg_int("tcm_trace", 0) != 0);
#endif
  // +trap_trace=1 prints every trap response with its cause, tval and vstart.
  if (trap_trace) bench.trace_traps();

  // Interrupt at a chosen point of one instruction. +irq_at_insn names the
  // nth program vector instruction accepted (from 1) or a label of the
  // program. From its accept, +irq_at_group counts the writes to its
  // destination registers (vd to vd+7), and +irq_at_mmu_req, +irq_at_mmu and
  // +irq_at_aw count MMU requests, MMU responses and AW handshakes. Without a
  // count the request is raised at the accept. +irq_latency_max bounds the
  // cycles from the request to the interrupted response, and +irq_vstart_min
  // and +irq_vstart_max the vstart of that response, which must then be the
  // chosen instruction's.
  const std::string irq_insn = plusarg("irq_at_insn", "");
  if (!irq_insn.empty()) {
    if (std::isdigit((unsigned char)irq_insn[0]))
      bench.events.irq_point.insn_number = std::stoull(irq_insn, nullptr, 0);
    else if (image.symbols.count(irq_insn))
      bench.events.irq_point.insn_pc = image.symbols.at(irq_insn);
    else
      bench.report.error(0, "no label " + irq_insn + " in the program for +irq_at_insn");
  }
  bench.events.irq_point.groups = plusarg_int("irq_at_group", 0);
  bench.events.irq_point.mmu_requests = plusarg_int("irq_at_mmu_req", 0);
  bench.events.irq_point.mmu_responses = plusarg_int("irq_at_mmu", 0);
  bench.events.irq_point.write_addresses = plusarg_int("irq_at_aw", 0);
  bench.events.irq_latency_limit = plusarg_int("irq_latency_max", 0);
  bench.events.irq_vstart_min = plusarg_int("irq_vstart_min", 0);
  bench.events.irq_vstart_max = plusarg_int("irq_vstart_max", ~0ull);
  bench.events.irq_vstart_checked = !plusarg("irq_vstart_min", "").empty() || !plusarg("irq_vstart_max", "").empty();
  // +end_event_trace=1 prints every end event owed and received.
  bench.events.trace = plusarg_int("end_event_trace", 0) != 0;
  // +aw_lead_max bounds the cycles from each AW handshake to the first offer of its W data.
  bench.events.aw_lead_limit = plusarg_int("aw_lead_max", 0);
  if ((bench.events.irq_point.groups || bench.events.irq_point.mmu_requests || bench.events.irq_point.mmu_responses ||
       bench.events.irq_point.write_addresses) && !bench.events.irq_point.chosen())
    bench.report.error(0, "an interrupt count without +irq_at_insn");

#ifdef PV_BUILD_E
  if (bench.events.irq_point.mmu_requests || bench.events.irq_point.mmu_responses ||
      bench.events.irq_point.write_addresses || bench.events.aw_lead_limit)
    bench.report.error(0, "MMU and AW counts are taken on PV-A only");
  if (bench.poison_pc) bench.report.error(0, "+poison_at_insn addresses the register-file copies of PV-A only");
#endif
  bench.reset(5);
  const bool passed = bench.run(max_cycles, watchdog, reset_at, reset_cycles, reset_only);
  if (bench.poison_missed()) bench.report.error(bench.cycle, "the double-bit error was never placed");
  if (bench.reset_trigger.missed())
    bench.report.error(bench.cycle, std::string("the reset at ") + bench.reset_trigger.name() + " was never raised");
  bench.check_targets(trap_latency_limit, read_use_min, chain_gap_max);
  bench.check_bursts(read_bursts_max, write_bursts_max);
  bench.summary();
  bench.top.final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  if (passed && bench.report.errors() == 0) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s (seed %llu, %u errors)\n", name.c_str(), (unsigned long long)seed, bench.report.errors());
  return 1;
}
