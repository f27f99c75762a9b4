#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <set>
#include <vector>

#include "pv_hart.h"
#include "pv_refmodel.h"
#include "pv_tb_util.h"

namespace pv {

constexpr unsigned TCM_BEAT_BYTES = 8;
constexpr unsigned TCM_MAX_PENDING = 8;
constexpr unsigned RANGE_REGIONS = 4;
constexpr uint32_t CSR_PVRGNB0 = 0x8D0;

// TCM WINDOW
// A harness built with PV_TCM_BASE has the TCM_BASE parameter of pv_vpu_e
// moved there. The window then has bytes of its own, and the program's RAM
// is reached through a range region only.
#ifdef PV_TCM_BASE
constexpr uint64_t TCM_BASE = PV_TCM_BASE;
#else
constexpr uint64_t TCM_BASE = RAM_BASE;
#endif
constexpr uint64_t TCM_BYTES = RAM_SIZE;
constexpr bool TCM_MOVED = TCM_BASE != RAM_BASE;

// Memory past the TCM window, reachable only through a range region. Programs
// place it with the symbol outer_base.
constexpr uint64_t OUTER_BASE = RAM_BASE + RAM_SIZE;
constexpr uint64_t OUTER_SIZE = 0x40000;
static_assert(TCM_BASE % 0x1000 == 0 && TCM_BASE + TCM_BYTES <= (1ull << 32), "TCM window past 4 GiB");
static_assert(!TCM_MOVED || TCM_BASE >= OUTER_BASE + OUTER_SIZE || TCM_BASE + TCM_BYTES <= RAM_BASE,
              "a moved TCM window overlaps the RAM or the outer area");

// RANGE REGIONS
struct RangeRegions {
  uint64_t base[RANGE_REGIONS] = {};
  uint64_t control[RANGE_REGIONS] = {};

  static bool in_window(uint64_t pa) { return pa >= TCM_BASE && pa < TCM_BASE + TCM_BYTES; }

  static bool owns(unsigned csr) { return csr >= CSR_PVRGNB0 && csr < CSR_PVRGNB0 + 2 * RANGE_REGIONS; }

  void reset() {
    for (unsigned i = 0; i < RANGE_REGIONS; ++i) base[i] = control[i] = 0;
  }

  // Zicsr semantics on the kept bits: base 31 to 12, limit 32 to 12 and the
  // enable, write and read bits.
  uint64_t access(uint32_t insn, uint64_t rs1_value) {
    const unsigned csr = insn >> 20;
    const unsigned f3 = (insn >> 12) & 7;
    const unsigned rs1 = (insn >> 15) & 31;
    const uint64_t operand = f3 & 4 ? rs1 : rs1_value;
    const unsigned region = (csr - CSR_PVRGNB0) / 2;
    const bool is_base = (csr & 1) == 0;
    uint64_t &target = is_base ? base[region] : control[region];
    const uint64_t old_value = target;
    if ((f3 & 3) != 1 && rs1 == 0) return old_value;
    uint64_t value = operand;
    if ((f3 & 3) == 2) value = old_value | operand;
    if ((f3 & 3) == 3) value = old_value & ~operand;
    target = value & (is_base ? 0xfffff000ull : 0x1fffff007ull);
    return old_value;
  }

  // One check covers a whole 4 KiB granule.
  bool allows(uint64_t pa, bool store) const {
    if (pa >> 32) return false;
    if (in_window(pa)) return true;
    const uint64_t permission = store ? 2 : 1;
    for (unsigned i = 0; i < RANGE_REGIONS; ++i) {
      if (!(control[i] & 4) || !(control[i] & permission)) continue;
      const uint64_t limit = control[i] & ~0xfffull;
      if (pa >= base[i] && pa < limit) return true;
    }
    return false;
  }
};

// Reference memory of PV-E: physical addresses, the range check in place of
// translation, the outer area and read errors by 8-byte beat. The scalar
// core reaches its own RAM wherever the window is, so the hart's view passes
// RAM, while the unit's view (vector) applies the range check alone.
class TcmMemory : public Memory {
 public:
  TcmMemory() : outer(OUTER_SIZE, 0), window(TCM_MOVED ? TCM_BYTES : 0, 0), vector(*this) {}

  RangeRegions regions;
  std::vector<uint8_t> outer;
  std::vector<uint8_t> window;  // bytes of a moved window
  std::set<uint64_t> bad_beats;

  uint64_t translate(uint64_t va, bool store, uint64_t &pa) override {
    pa = va;
    if (contains(va) || regions.allows(va, store)) return CAUSE_NONE;
    return store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
  }
  bool read(uint64_t pa, uint8_t &value) override {
    if (uint8_t *source = own_byte(pa)) {
      value = *source;
      return true;
    }
    return Memory::read(pa, value);
  }
  bool write(uint64_t pa, uint8_t value) override {
    if (uint8_t *target = own_byte(pa)) {
      *target = value;
      return true;
    }
    return Memory::write(pa, value);
  }
  bool read_error(uint64_t pa) override { return bad_beats.count(pa & ~uint64_t(TCM_BEAT_BYTES - 1)) != 0; }

  static bool in_outer(uint64_t pa) { return pa >= OUTER_BASE && pa < OUTER_BASE + OUTER_SIZE; }

  class VectorView : public MemPort {
   public:
    explicit VectorView(TcmMemory &memory) : memory_(memory) {}
    uint64_t translate(uint64_t va, bool store, uint64_t &pa) override {
      pa = va;
      if (memory_.regions.allows(va, store)) return CAUSE_NONE;
      return store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
    }
    bool read(uint64_t pa, uint8_t &value) override { return memory_.read(pa, value); }
    bool write(uint64_t pa, uint8_t value) override { return memory_.write(pa, value); }
    bool read_error(uint64_t pa) override { return memory_.read_error(pa); }

   private:
    TcmMemory &memory_;
  };
  VectorView vector;

 private:
  uint8_t *own_byte(uint64_t pa) {
    if (in_outer(pa)) return &outer[pa - OUTER_BASE];
    if (TCM_MOVED && RangeRegions::in_window(pa)) return &window[pa - TCM_BASE];
    return nullptr;
  }
};

// TCM behind the PV-E port: random ready, one response per request in
// request order after a random latency, read errors on chosen beats and
// random write errors. Requests are performed when accepted.
template <class Top>
class TcmModel {
 public:
  TcmModel(Top &top, Knobs &knobs, Random &random, Report &report, const uint64_t &cycle)
      : memory(RAM_SIZE, 0), outer(OUTER_SIZE, 0), window(TCM_MOVED ? TCM_BYTES : 0, 0), top_(top), knobs_(knobs),
        random_(random), report_(report), cycle_(cycle) {}

  std::vector<uint8_t> memory;
  std::vector<uint8_t> outer;
  std::vector<uint8_t> window;  // bytes of a moved window
  std::set<uint64_t> bad_beats;  // beat addresses whose reads answer with an error
  std::function<void(uint64_t pa, uint8_t value)> on_write_byte;
  uint64_t read_beats = 0;
  uint64_t write_beats = 0;
  uint64_t read_errors = 0;
  uint64_t write_errors = 0;
  uint64_t requests = 0;
  uint64_t responses = 0;
  unsigned most_pending = 0;
  bool trace = false;  // print every request taken

  void reset() {
    pending_.clear();
    write_errors = 0;
    responses = requests;
    held_ = false;
  }

  bool idle() const { return pending_.empty(); }
  bool writes_idle() const {
    for (const auto &request : pending_)
      if (request.write) return false;
    return true;
  }

  void describe() const {
    std::printf("INFO TCM: %zu requests awaiting responses, request valid %d at %s (%s), last request in cycle %llu\n",
                pending_.size(), int(top_.tcm_req_valid_o), hex(uint64_t(top_.tcm_req_addr_o)).c_str(),
                top_.tcm_req_we_o ? "write" : "read", (unsigned long long)last_request_cycle_);
  }

  uint8_t *byte(uint64_t pa) {
    if (pa >= RAM_BASE && pa < RAM_BASE + RAM_SIZE) return &memory[pa - RAM_BASE];
    if (TcmMemory::in_outer(pa)) return &outer[pa - OUTER_BASE];
    if (TCM_MOVED && RangeRegions::in_window(pa)) return &window[pa - TCM_BASE];
    return nullptr;
  }

  void drive() {
    top_.tcm_req_ready_i = random_.chance(knobs_.tcm_ready);
    top_.tcm_rsp_valid_i = 0;
    top_.tcm_rsp_rdata_i = 0;
    top_.tcm_rsp_err_i = 0;
    if (pending_.empty() || pending_.front().due > cycle_) return;
    const Request &head = pending_.front();
    top_.tcm_rsp_valid_i = 1;
    top_.tcm_rsp_rdata_i = head.write ? random_.next() : head.data;
    top_.tcm_rsp_err_i = head.error;
  }

  // Called after eval with inputs applied, before the rising edge.
  void sample() {
    check_stable();
    if (top_.tcm_rsp_valid_i) {
      pending_.pop_front();
      ++responses;
    }
    if (top_.tcm_req_valid_o && top_.tcm_req_ready_i) accept();
  }

 private:
  struct Request {
    uint64_t address;
    bool write;
    bool error;
    uint64_t data;
    uint64_t due;
  };

  Top &top_;
  Knobs &knobs_;
  Random &random_;
  Report &report_;
  const uint64_t &cycle_;
  std::deque<Request> pending_;
  uint64_t last_request_cycle_ = 0;
  bool held_ = false;  // a request offered and not taken, for the stability check
  uint64_t held_address_ = 0;
  bool held_write_ = false;
  uint64_t held_data_ = 0;
  unsigned held_strobe_ = 0;

  void accept() {
    const uint64_t address = top_.tcm_req_addr_o;
    const bool write = top_.tcm_req_we_o;
    const unsigned strobe = top_.tcm_req_strb_o;
    const uint64_t data = top_.tcm_req_wdata_o;
    ++requests;
    last_request_cycle_ = cycle_;
    if (trace)
      std::printf("INFO cycle %llu: TCM %s %s\n", (unsigned long long)cycle_, write ? "write" : "read",
                  hex(address).c_str());

    if (address % TCM_BEAT_BYTES) report_.error(cycle_, "TCM address " + hex(address) + " not 8-byte aligned");
    if (!write && strobe) report_.error(cycle_, "TCM read at " + hex(address) + " with strobes " + hex(strobe));
    if (pending_.size() >= TCM_MAX_PENDING)
      report_.error(cycle_, "TCM request with " + std::to_string(pending_.size()) + " already awaiting responses");
    most_pending = std::max<unsigned>(most_pending, unsigned(pending_.size()) + 1);

    // A read must not overlap a write still awaiting its response.
    if (!write)
      for (const auto &older : pending_)
        if (older.write && older.address == address)
          report_.error(cycle_, "TCM read of " + hex(address) + " before the write there was answered");

    Request request{address, write, false, 0, 0};
    uint8_t *base = byte(address);
    if (!base || !byte(address + TCM_BEAT_BYTES - 1)) {
      report_.error(cycle_, "TCM request at " + hex(address) + " outside the memory");
      request.error = true;
    } else if (write) {
      ++write_beats;
      for (unsigned b = 0; b < TCM_BEAT_BYTES; ++b) {
        if (!((strobe >> b) & 1)) continue;
        base[b] = uint8_t(data >> (8 * b));
        if (on_write_byte) on_write_byte(address + b, base[b]);
      }
      request.error = knobs_.write_error > 0 && random_.chance(knobs_.write_error);
      if (request.error) ++write_errors;
    } else {
      ++read_beats;
      for (unsigned b = 0; b < TCM_BEAT_BYTES; ++b) request.data |= uint64_t(base[b]) << (8 * b);
      request.error = bad_beats.count(address) != 0;
      if (request.error) ++read_errors;
    }

    // In order, one response per cycle, at least one cycle after acceptance
    const unsigned latency = random_.range(knobs_.tcm_latency_min, knobs_.tcm_latency_max);
    request.due = cycle_ + std::max(latency, 1u);
    if (!pending_.empty()) request.due = std::max(request.due, pending_.back().due + 1);
    pending_.push_back(request);
  }

  // A request offered and not taken keeps its payload.
  void check_stable() {
    if (held_ && top_.tcm_req_valid_o &&
        (top_.tcm_req_addr_o != held_address_ || top_.tcm_req_we_o != held_write_ ||
         (held_write_ && (top_.tcm_req_wdata_o != held_data_ || top_.tcm_req_strb_o != held_strobe_))))
      report_.error(cycle_, "TCM request changed while waiting for ready");
    if (held_ && !top_.tcm_req_valid_o) report_.error(cycle_, "TCM request withdrawn before ready");
    held_ = top_.tcm_req_valid_o && !top_.tcm_req_ready_i;
    held_address_ = top_.tcm_req_addr_o;
    held_write_ = top_.tcm_req_we_o;
    held_data_ = top_.tcm_req_wdata_o;
    held_strobe_ = top_.tcm_req_strb_o;
  }
};

}  // namespace pv
