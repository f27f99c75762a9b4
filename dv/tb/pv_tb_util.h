#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>

namespace pv {

// Failures are counted and the first few printed; the run ends as FAIL.
class Report {
 public:
  void error(uint64_t cycle, const std::string &text) {
    if (errors_ < 20) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, text.c_str());
    if (errors_ == 20) std::printf("ERROR further errors suppressed\n");
    ++errors_;
  }
  unsigned errors() const { return errors_; }

 private:
  unsigned errors_ = 0;
};

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(engine_) < p; }
  unsigned range(unsigned low, unsigned high) {
    return std::uniform_int_distribution<unsigned>(low, high)(engine_);
  }

 private:
  std::mt19937_64 engine_;
};

// Knobs shared by the port models, set from plusargs.
struct Knobs {
  double axi_ready = 0.7;       // probability of ready on AR, AW, W
  double r_valid = 0.8;         // probability of offering a ready R beat
  double b_valid = 0.8;
  unsigned read_latency_min = 4;
  unsigned read_latency_max = 60;
  unsigned write_latency_min = 2;
  unsigned write_latency_max = 40;
  double write_error = 0.0;     // probability of SLVERR on a B response
  unsigned mmu_latency_min = 0;
  unsigned mmu_latency_max = 20;
  double mmu_ready = 0.7;
  double rsp_ready = 0.8;
  double issue_offer = 0.8;
  unsigned commit_delay_max = 12;
  double wrong_path = 0.03;
  double irq = 0.0;
  uint64_t irq_at_cycle = 0;        // forced interrupt request at this cycle
  uint64_t irq_at_beat = 0;         // forced interrupt request once this many R beats are in
  bool fence_early = false;         // fence on the youngest in-flight instruction
  double fence_speculative = 0.5;   // chance of a speculative load behind such a fence
  double shootdown = 0.0;           // chance per cycle of a shootdown not raised by the program
  unsigned scalar_per_cycle = 64;
  double tcm_ready = 0.7;
  unsigned tcm_latency_min = 1;
  unsigned tcm_latency_max = 3;
};

}  // namespace pv
