#include <cstdio>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#ifdef PV_TB_TOP_HEADER
#include PV_TB_TOP_HEADER
#else
#include "Vpv_vpu_a.h"
#include "Vpv_vpu_a__Dpi.h"
using Vtop = Vpv_vpu_a;
#endif
#include "pv_axi_slave.h"
#include "pv_core_model.h"
#include "pv_hart.h"
#include "pv_mmu_model.h"
#include "pv_refmodel.h"
#include "pv_tb_util.h"
#include "svdpi.h"
#include "verilated.h"

using namespace pv;

namespace {

constexpr unsigned VLENB = 64;
constexpr unsigned DLEN_BYTES = 32;
constexpr unsigned CLEAR_WALK_LIMIT = 256;

std::vector<uint8_t> shadow(32 * VLENB, 0);
std::vector<uint8_t> shadow_poison(32 * VLENB / 8, 0);
uint64_t monitor_writes = 0;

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

}  // namespace

// MONITOR DPI
extern "C" void pv_vrf_mon_group(int grp, const svBitVecVal *data, const svBitVecVal *poison) {
  const unsigned offset = unsigned(grp) * DLEN_BYTES;
  if (offset + DLEN_BYTES > shadow.size()) return;
  for (unsigned b = 0; b < DLEN_BYTES; ++b) shadow[offset + b] = uint8_t(data[b / 4] >> (8 * (b % 4)));
  for (unsigned l = 0; l < DLEN_BYTES / 8; ++l) shadow_poison[offset / 8 + l] = (poison[0] >> l) & 1;
  ++monitor_writes;
}

extern "C" void pv_vrf_mon_clear() {
  std::fill(shadow.begin(), shadow.end(), 0);
  std::fill(shadow_poison.begin(), shadow_poison.end(), 0);
}

class Testbench {
 public:
  Testbench(VerilatedContext &context, const ElfImage &image, uint64_t seed, const Knobs &knobs, bool has_units,
            bool has_mem_forms)
      : top(&context),
        knobs_(knobs),
        random_(seed),
        image_(image),
        hart_(memory_),
        model_(make_config(has_units, has_mem_forms), memory_),
        axi_(top, knobs_, random_, report, cycle),
        mmu_(top, memory_, knobs_, random_, report, cycle),
        core_(top, hart_, model_, knobs_, random_, report, writes_, cycle) {
    axi_.on_write_byte = [this](uint64_t pa, uint8_t value) { writes_.observe(pa, value, report, cycle); };
    hart_.store_hook = [this](uint64_t pa, unsigned size, uint64_t value) {
      for (unsigned b = 0; b < size; ++b)
        if (pa + b >= RAM_BASE && pa + b < RAM_BASE + RAM_SIZE) axi_.memory[pa + b - RAM_BASE] = uint8_t(value >> (8 * b));
    };
    memory_.bad_read_beats = &axi_.bad_beats;
    attach_backdoor(top, axi_.memory, memory_, axi_.bad_beats);
  }

  Vtop top;
  Report report;
  uint64_t cycle = 0;
  uint64_t trap_latency_max = 0;

  // Holds reset for the given cycles with every model reset and the program reloaded.
  void reset(unsigned cycles) {
    load_program();
    core_.reset();
    axi_.reset();
    mmu_.reset();
    writes_.reset();
    pv_vrf_mon_clear();
    top.rst_i = 1;
    quiet_inputs();
    for (unsigned i = 0; i < cycles; ++i) {
      tick(true);
      check_reset_outputs();
    }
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
          if (reset_only) final_reset_checks();
          finish();
          return report.errors() == 0;
        }
      }

      if (hart_.exited && !final_probe && core_.window_empty()) {
        final_probe = true;
        core_.request_probe();
      }

      if (cycle - core_.last_progress > watchdog && (!core_.window_empty() || !hart_.exited)) {
        report.error(cycle, "no response for " + std::to_string(watchdog) + " cycles (hang), hart pc " + hex(hart_.pc));
        core_.describe();
        return false;
      }
      if (report.errors() > 50) return false;
    }
    report.error(cycle, "cycle limit reached, hart pc " + hex(hart_.pc));
    return false;
  }

  void summary() const {
    std::printf(
        "INFO cycles %llu, scalar %llu, retired %llu, traps %llu, interrupts %llu, kills %llu, wrong-path %llu, "
        "early %llu, fences %llu, shootdowns %llu, MMU requests %llu (faults %llu), read beats %llu, write beats %llu "
        "(errors %llu), register writes %llu\n",
        (unsigned long long)cycle, (unsigned long long)hart_.retired, (unsigned long long)core_.retired,
        (unsigned long long)core_.traps, (unsigned long long)core_.interrupts, (unsigned long long)core_.kills,
        (unsigned long long)core_.wrong_path, (unsigned long long)core_.early, (unsigned long long)core_.fences,
        (unsigned long long)core_.shootdowns, (unsigned long long)mmu_.requests, (unsigned long long)mmu_.faults,
        (unsigned long long)axi_.read_beats, (unsigned long long)axi_.write_beats,
        (unsigned long long)axi_.write_errors, (unsigned long long)monitor_writes);
  }

  // Targets: trap report latency and read channel use, checked when asked for.
  void check_targets(uint64_t latency_limit, double read_use_min) {
    const uint64_t span = axi_.last_read_cycle - axi_.first_read_cycle + 1;
    const double read_use = axi_.read_beats ? double(axi_.read_beats) / double(span) : 0.0;
    std::printf("INFO trap report latency max %llu cycles, read channel carried data in %.1f%% of %llu cycles\n",
                (unsigned long long)trap_latency_max, 100.0 * read_use, (unsigned long long)span);
    if (latency_limit && trap_latency_max > latency_limit)
      report.error(cycle, "trap report latency " + std::to_string(trap_latency_max) + " over " +
                              std::to_string(latency_limit) + " cycles");
    if (read_use_min > 0 && read_use < read_use_min)
      report.error(cycle, "read channel use below " + std::to_string(int(100 * read_use_min)) + "%");
  }

  void choose_bad_beats(unsigned count, uint64_t base, uint64_t size) {
    for (unsigned i = 0; i < count; ++i) axi_.bad_beats.insert((base + random_.next() % size) & ~31ull);
  }

 private:
  Knobs knobs_;
  Random random_;
  const ElfImage &image_;
  Memory memory_;
  Hart hart_;
  RefModel model_;
  WriteTracker writes_;
  AxiSlave<Vtop> axi_;
  MmuModel<Vtop> mmu_;
  CoreModel<Vtop> core_;
  uint64_t reset_end_ = 0;
  uint64_t last_trap_cycle_ = 0;
  bool ready_seen_ = false;

  static Config make_config(bool has_units, bool has_mem_forms) {
    Config config = config_pv_a();
    config.has_perm = has_units;
    config.has_mul = has_units;
    config.has_fp = true;
    config.has_mem_forms = has_mem_forms;
    return config;
  }

  void load_program() {
    std::fill(memory_.bytes.begin(), memory_.bytes.end(), 0);
    for (const auto &segment : image_.segments)
      for (size_t b = 0; b < segment.second.size(); ++b) memory_.write(segment.first + b, segment.second[b]);
    axi_.memory = memory_.bytes;
    Hart::Snapshot blank = {};
    blank.pc = image_.entry;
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
    top.sfence_req_i = 0;
    top.mmu_req_ready_i = 0;
    top.mmu_rsp_valid_i = 0;
    top.m_axi_arready_i = 0;
    top.m_axi_awready_i = 0;
    top.m_axi_wready_i = 0;
    top.m_axi_rvalid_i = 0;
    top.m_axi_bvalid_i = 0;
  }

  void tick(bool in_reset) {
    top.clk_i = 0;
    top.eval();
    if (!in_reset) {
      core_.drive();
      axi_.drive();
      mmu_.drive();
      top.eval();
      core_.sample();
      axi_.sample();
      mmu_.sample();
      measure_trap();
    }
    top.clk_i = 1;
    top.eval();
    ++cycle;
  }

  // Trap report latency, from the later of the last faulting translation and
  // the last read beat to the trap response.
  void measure_trap() {
    if (!(top.rsp_valid_o && top.rsp_ready_i && top.rsp_kind_o == 1 && top.rsp_status_o == 1)) return;
    const unsigned cause = top.rsp_cause_o;
    if (cause != CAUSE_LD_PAGE && cause != CAUSE_ST_PAGE) return;
    if (mmu_.last_fault_cycle <= last_trap_cycle_) return;
    const uint64_t start = std::max(mmu_.last_fault_cycle, axi_.last_read_cycle);
    trap_latency_max = std::max(trap_latency_max, cycle - start);
    last_trap_cycle_ = cycle;
  }

  void check_reset_outputs() {
    if (top.issue_ready_o || top.rsp_valid_o || top.fence_ack_o || top.mmu_req_valid_o || top.sfence_ack_o ||
        top.m_axi_arvalid_o || top.m_axi_awvalid_o || top.m_axi_wvalid_o || top.m_axi_rready_o ||
        top.m_axi_bready_o)
      report.error(cycle, "a valid, ready or ack output is high during reset");
  }

  void compare_registers(const char *when) {
    unsigned shown = 0;
    for (unsigned byte = 0; byte < shadow.size(); byte += 8) {
      uint64_t got = 0, expected = 0;
      std::memcpy(&got, &shadow[byte], 8);
      std::memcpy(&expected, &model_.vreg[byte], 8);
      if (got != expected && shown++ < 4)
        report.error(cycle, std::string("at ") + when + " v" + std::to_string(byte / VLENB) + " word " +
                                std::to_string((byte % VLENB) / 8) + " holds " + hex(got) + ", model " + hex(expected));
      if (shadow_poison[byte / 8] && shown++ < 4)
        report.error(cycle, std::string("at ") + when + " v" + std::to_string(byte / VLENB) + " word " +
                                std::to_string((byte % VLENB) / 8) + " is poisoned");
    }
  }

  // A run of reset alone checks the ports and the state after the clear walk.
  void final_reset_checks() {
    if (!axi_.idle()) report.error(cycle, "AXI transactions after reset alone");
    if (!mmu_.idle()) report.error(cycle, "MMU requests after reset alone");
  }

  void finish() {
    writes_.finish(report, cycle);
    if (!axi_.idle()) report.error(cycle, "AXI transactions outstanding at the end");
    if (!mmu_.idle()) report.error(cycle, "MMU requests outstanding at the end");
    if (core_.flags_outstanding()) report.error(cycle, "flags updates still owed at the end");
    unsigned shown = 0;
    for (size_t b = 0; b < memory_.bytes.size(); ++b) {
      if (memory_.bytes[b] != axi_.memory[b] && shown++ < 4)
        report.error(cycle, "memory byte " + hex(RAM_BASE + b) + " holds " + hex(axi_.memory[b]) + ", model " +
                                hex(memory_.bytes[b]));
    }
    if (hart_.exit_code != 0) report.error(cycle, "program reported failure code " + std::to_string(hart_.exit_code));

    // Write response errors are logged and never popped by these programs.
    if (axi_.write_errors && !top.err_irq_o) report.error(cycle, "no error interrupt after a write response error");
    if (!axi_.write_errors && top.err_irq_o) report.error(cycle, "error interrupt with no error injected");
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
  knobs.mmu_latency_max = unsigned(plusarg_int("mmu_latency_max", knobs.mmu_latency_max));
  knobs.rsp_ready = plusarg_real("rsp_ready", knobs.rsp_ready);
  knobs.commit_delay_max = unsigned(plusarg_int("commit_delay_max", knobs.commit_delay_max));
  knobs.wrong_path = plusarg_real("wrong_path", knobs.wrong_path);
  knobs.irq = plusarg_real("irq", knobs.irq);
  knobs.issue_offer = plusarg_real("issue_offer", knobs.issue_offer);
  knobs.mmu_ready = plusarg_real("mmu_ready", knobs.mmu_ready);
  knobs.write_latency_min = unsigned(plusarg_int("write_latency_min", knobs.write_latency_min));
  knobs.write_latency_max = unsigned(plusarg_int("write_latency_max", knobs.write_latency_max));
  const uint64_t seed = plusarg_int("seed", 1);
  const uint64_t max_cycles = plusarg_int("max_cycles", 3000000);
  const uint64_t watchdog = plusarg_int("watchdog", 20000);
  const uint64_t reset_at = plusarg_int("reset_at", 0);
  const unsigned reset_cycles = unsigned(plusarg_int("reset_cycles", 3));
  const unsigned bad_beats = unsigned(plusarg_int("bad_beats", 0));
  // Multiply, divide, FP and permute instructions are illegal until their units land.
  const bool has_units = plusarg_int("units", 0) != 0;
  // Indexed, segment, fault-only-first and mask accesses are illegal until the address pipeline takes them.
  const bool has_mem_forms = plusarg_int("mem_forms", 0) != 0;
  const bool reset_only = plusarg_int("reset_only", 0) != 0;
  const uint64_t trap_latency_limit = plusarg_int("trap_latency_max", 0);
  const double read_use_min = plusarg_real("read_use_min", 0.0);

  Testbench bench(*context, image, seed, knobs, has_units, has_mem_forms);
  if (bad_beats && image.symbols.count("data_base"))
    bench.choose_bad_beats(bad_beats, image.symbols.at("data_base"), 0x20000);

  bench.reset(5);
  const bool passed = bench.run(max_cycles, watchdog, reset_at, reset_cycles, reset_only);
  bench.check_targets(trap_latency_limit, read_use_min);
  bench.summary();
  bench.top.final();

  if (passed && bench.report.errors() == 0) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s (seed %llu, %u errors)\n", name.c_str(), (unsigned long long)seed, bench.report.errors());
  return 1;
}
