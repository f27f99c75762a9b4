#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "pv_refmodel.h"

namespace pv {

// MEMORY MAP
constexpr uint64_t RAM_BASE = 0x80000000ull;
constexpr uint64_t RAM_SIZE = 0x200000ull;

// Flat RAM with Sv39 translation of data accesses under MPRV.
class Memory : public MemPort {
 public:
  Memory() : bytes(RAM_SIZE, 0) {}

  uint64_t translate(uint64_t va, bool store, uint64_t &pa) override;
  bool read(uint64_t pa, uint8_t &value) override;
  bool write(uint64_t pa, uint8_t value) override;

  bool contains(uint64_t pa) const { return pa >= RAM_BASE && pa < RAM_BASE + RAM_SIZE; }
  bool read_u64(uint64_t pa, uint64_t &value);

  // Page walk result for the MMU port: ppn, level of the leaf (0 for 4 KiB).
  uint64_t walk(uint64_t va, bool store, uint64_t &pa, unsigned &level);

  bool read_error(uint64_t pa) override { return bad_read_beats && bad_read_beats->count(pa & ~31ull); }

  std::vector<uint8_t> bytes;
  const std::set<uint64_t> *bad_read_beats = nullptr;
  bool translating = false;  // MPRV with an effective mode below M
  uint64_t satp = 0;
};

struct ElfImage {
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> segments;
  std::map<std::string, uint64_t> symbols;
  uint64_t entry = 0;
};

bool load_elf(const std::string &path, ElfImage &image, std::string &error);

// Result of handing a vector instruction to the owner of the vector unit.
struct VectorReply {
  bool stall = false;  // result not yet known, retry the same instruction
  bool trap = false;
  uint64_t cause = 0;
  uint64_t tval = 0;
  bool has_scalar = false;
  uint64_t scalar = 0;
  unsigned fflags = 0;
};

// RV64IM hart with Zicsr, F register moves and a minimal M-mode trap path.
class Hart {
 public:
  explicit Hart(Memory &memory) : mem(memory) {}

  // STATE
  uint64_t x[32] = {};
  uint64_t f[32] = {};
  uint64_t pc = RAM_BASE;
  uint64_t mstatus = 0;
  uint64_t mtvec = 0;
  uint64_t mepc = 0;
  uint64_t mcause = 0;
  uint64_t mtval = 0;
  uint64_t mscratch = 0;
  uint64_t satp = 0;
  uint64_t fcsr = 0;
  uint64_t retired = 0;

  Memory &mem;

  // Vector instructions and vector CSR accesses go through this hook.
  std::function<VectorReply(uint32_t insn, const Operands &ops)> vector;
  // sfence.vma; returns false to stall and retry.
  std::function<bool()> sfence;
  // Any other SYSTEM instruction that is not a vector CSR access; returns
  // false to stall and retry.
  std::function<bool(uint32_t insn)> system;
  // Scalar data access to pa; returns false to stall and retry.
  std::function<bool(uint64_t pa, bool store)> scalar_access;
  // Entry to a trap raised by the hart itself; returns false to stall and
  // retry. A core takes such a trap only once every older vector
  // instruction has retired, because the trap entry changes the translation
  // mode that their accesses still use.
  std::function<bool()> scalar_trap_ready;
  // Store to pa, for mirroring into a second memory.
  std::function<void(uint64_t pa, unsigned size, uint64_t value)> store_hook;

  uint64_t tohost = 0;
  bool exited = false;
  uint64_t exit_code = 0;

  enum class Step { RETIRED, TRAPPED, STALLED, EXITED };
  Step step();

  void take_trap(uint64_t cause, uint64_t tval);
  void update_translation();

  struct Snapshot {
    uint64_t x[32];
    uint64_t f[32];
    uint64_t pc, mstatus, mtvec, mepc, mcause, mtval, mscratch, satp, fcsr, retired;
  };
  Snapshot save() const;
  void restore(const Snapshot &snapshot);

 private:
  bool load(uint64_t va, unsigned size, uint64_t &value, bool &stall);
  bool store(uint64_t va, unsigned size, uint64_t value, bool &stall);
  bool csr(uint32_t insn, bool &stall);
  Step scalar_trap(uint64_t cause, uint64_t tval);
  bool raise(uint64_t cause, uint64_t tval, bool &stall);
};

}  // namespace pv
