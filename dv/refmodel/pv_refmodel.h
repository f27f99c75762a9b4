#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

namespace pv {

// TRAP CAUSES
enum Cause : uint64_t {
  CAUSE_NONE = ~0ull,
  CAUSE_ILLEGAL = 2,
  CAUSE_LD_ACCESS = 5,
  CAUSE_ST_ACCESS = 7,
  CAUSE_LD_PAGE = 13,
  CAUSE_ST_PAGE = 15,
  CAUSE_HW_ERROR = 19,
};

// CSR ADDRESSES
enum CsrAddr : uint32_t {
  CSR_VSTART = 0x008,
  CSR_VXSAT = 0x009,
  CSR_VXRM = 0x00A,
  CSR_VCSR = 0x00F,
  CSR_VL = 0xC20,
  CSR_VTYPE = 0xC21,
  CSR_VLENB = 0xC22,
};

struct Config {
  unsigned vlen = 512;
  unsigned elen = 64;  // also the lane width
  bool has_perm = true;  // scalar moves, vid, vcpop and vfirst
  bool has_mul = true;   // multiply, divide and vsmul
  bool has_fp = true;    // FP32, and FP64 at ELEN 64
  // Access forms beyond unit-stride, strided and whole-register. An access
  // that uses a form left out here is illegal.
  bool has_fof = true;
  bool has_mask_access = true;  // vlm.v and vsm.v
  bool has_indexed = true;
  bool has_segment = true;
  // vfredusum and vfwredusum in element order, as Spike adds them, instead
  // of the tree order of the permute unit.
  bool float_sum_in_order = false;
  unsigned lanes = 4;
};

Config config_pv_a();
Config config_pv_e();

// Translation and physical access, supplied by the owner of memory.
// translate() returns CAUSE_NONE or a page or access fault cause.
class MemPort {
 public:
  virtual ~MemPort() = default;
  virtual uint64_t translate(uint64_t va, bool store, uint64_t &pa) = 0;
  virtual bool read(uint64_t pa, uint8_t &value) = 0;
  virtual bool write(uint64_t pa, uint8_t value) = 0;
  // A read of this byte returns a bus error (load access fault).
  virtual bool read_error(uint64_t) { return false; }
};

// One byte written to memory by a vector store, in program order.
struct ByteWrite {
  uint64_t pa;
  uint8_t value;
};

struct Outcome {
  bool trap = false;
  uint64_t cause = CAUSE_NONE;
  uint64_t tval = 0;
  bool has_scalar = false;  // the response carries a scalar
  uint64_t scalar = 0;
  bool stopped = false;  // ended at the element limit
  bool trimmed = false;  // fault-only-first trimmed vl
  bool is_vector = false;
  bool is_memory = false;
  bool is_store = false;
  std::vector<ByteWrite> writes;
  std::vector<uint64_t> reads;  // physical bytes read, in order
  bool is_fp = false;           // owes a flags update
  unsigned fflags = 0;
};

// Operands that the core supplies with a vector instruction.
struct Operands {
  uint64_t rs1 = 0;
  uint64_t rs2 = 0;
  uint64_t frs1 = 0;
  unsigned frm = 0;
};

class RefModel {
 public:
  RefModel(const Config &config, MemPort &mem);

  static bool is_vector_insn(uint32_t insn);
  static bool is_vector_csr(uint32_t csr);
  static bool writes_scalar(uint32_t insn);
  static bool reads_rs1(uint32_t insn);
  static bool reads_rs2(uint32_t insn);
  static bool reads_frs1(uint32_t insn);
  static bool is_memory(uint32_t insn);

  // Executes one vector instruction or vector CSR access. Elements from
  // limit on are left to a restart, as after an interrupt.
  Outcome execute(uint32_t insn, const Operands &ops, uint64_t limit = ~0ull);

  // CSR access with Zicsr semantics; an unknown address is illegal.
  bool csr_access(uint32_t insn, uint64_t rs1_value, uint64_t &old_value);

  void reset();

  // STATE
  const Config config;
  const unsigned vlenb;
  std::vector<uint8_t> vreg;
  uint64_t vl = 0;
  uint64_t vtype = 1ull << 63;
  uint64_t vstart = 0;
  uint64_t vxsat = 0;
  uint64_t vxrm = 0;

  uint64_t vlmax() const;
  uint64_t sew() const { return 8u << ((vtype >> 3) & 7); }
  bool vill() const { return vtype >> 63; }
  int lmul_log2() const;

  uint64_t element(unsigned reg, uint64_t index, unsigned width) const;
  void set_element(unsigned reg, uint64_t index, unsigned width, uint64_t value);
  bool mask_bit(unsigned reg, uint64_t index) const;
  void set_mask_bit(unsigned reg, uint64_t index, bool value);

 private:
  MemPort &mem_;

  Outcome exec_vset(uint32_t insn, const Operands &ops);
  Outcome exec_memory(uint32_t insn, const Operands &ops, uint64_t limit);
  Outcome exec_arith(uint32_t insn, const Operands &ops, uint64_t limit);
  Outcome exec_permute(uint32_t insn, const Operands &ops, uint64_t limit);
  Outcome exec_float(uint32_t insn, const Operands &ops, uint64_t limit);
  Outcome illegal(uint32_t insn);
  uint64_t tree_reduce(unsigned width, unsigned source_width, unsigned op, uint64_t start,
                       const std::vector<uint64_t> &leaves, const std::vector<bool> &present, unsigned mode,
                       unsigned &flags) const;
  uint64_t in_order_sum(unsigned width, uint64_t start, const std::vector<uint64_t> &leaves,
                        const std::vector<bool> &present, unsigned mode, unsigned &flags) const;

  bool access(uint64_t va, unsigned size, bool store, uint64_t &data, Outcome &out);
  uint64_t round_shift(unsigned __int128 value, unsigned shift, bool is_signed) const;
};

std::string hex(uint64_t value);

}  // namespace pv
