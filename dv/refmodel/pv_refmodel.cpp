#include "pv_refmodel.h"

#include <algorithm>
#include <cstdio>

namespace pv {

namespace {

// FIELDS
inline unsigned bits(uint32_t insn, unsigned hi, unsigned lo) {
  return (insn >> lo) & ((1u << (hi - lo + 1)) - 1);
}
inline unsigned opcode(uint32_t insn) { return insn & 0x7f; }
inline unsigned funct3(uint32_t insn) { return bits(insn, 14, 12); }
inline unsigned funct6(uint32_t insn) { return bits(insn, 31, 26); }
inline unsigned field_vd(uint32_t insn) { return bits(insn, 11, 7); }
inline unsigned field_vs1(uint32_t insn) { return bits(insn, 19, 15); }
inline unsigned field_vs2(uint32_t insn) { return bits(insn, 24, 20); }
inline bool field_vm(uint32_t insn) { return bits(insn, 25, 25); }

constexpr unsigned OPC_LOAD_FP = 0x07;
constexpr unsigned OPC_STORE_FP = 0x27;
constexpr unsigned OPC_OP_V = 0x57;
constexpr unsigned OPC_SYSTEM = 0x73;

enum Category { OPIVV = 0, OPFVV = 1, OPMVV = 2, OPIVI = 3, OPIVX = 4, OPFVF = 5, OPMVX = 6, OPCFG = 7 };

inline uint64_t width_mask(unsigned width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

inline int64_t sign_extend(uint64_t value, unsigned width) {
  if (width >= 64) return static_cast<int64_t>(value);
  const unsigned shift = 64 - width;
  return static_cast<int64_t>(value << shift) >> shift;
}

inline bool is_vector_width(unsigned width) { return width == 0 || width >= 5; }

inline unsigned memory_eew(unsigned width) {
  switch (width) {
    case 0: return 8;
    case 5: return 16;
    case 6: return 32;
    default: return 64;
  }
}

// Register group of emul_log2 must start on a multiple of its size.
inline bool aligned(unsigned reg, int emul_log2) {
  if (emul_log2 <= 0) return true;
  return (reg & ((1u << emul_log2) - 1)) == 0;
}

inline unsigned group_regs(int emul_log2) { return emul_log2 <= 0 ? 1u : (1u << emul_log2); }

// Two register groups overlap.
inline bool overlap(unsigned a, int a_log2, unsigned b, int b_log2) {
  const unsigned a_end = a + group_regs(a_log2);
  const unsigned b_end = b + group_regs(b_log2);
  return a < b_end && b < a_end;
}

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", static_cast<unsigned long long>(value));
  return text;
}

Config config_pv_a() { return Config{512, 64}; }
Config config_pv_e() {
  Config config{256, 32};
  config.lanes = 2;
  return config;
}

RefModel::RefModel(const Config &cfg, MemPort &mem)
    : config(cfg), vlenb(cfg.vlen / 8), vreg(32 * (cfg.vlen / 8), 0), mem_(mem) {}

void RefModel::reset() {
  std::fill(vreg.begin(), vreg.end(), 0);
  vl = 0;
  vtype = 1ull << 63;
  vstart = 0;
  vxsat = 0;
  vxrm = 0;
}

// CLASSIFICATION
bool RefModel::is_memory(uint32_t insn) {
  const unsigned op = opcode(insn);
  return (op == OPC_LOAD_FP || op == OPC_STORE_FP) && is_vector_width(funct3(insn));
}

bool RefModel::is_vector_csr(uint32_t csr) {
  switch (csr) {
    case CSR_VSTART:
    case CSR_VXSAT:
    case CSR_VXRM:
    case CSR_VCSR:
    case CSR_VL:
    case CSR_VTYPE:
    case CSR_VLENB: return true;
    default: return false;
  }
}

bool RefModel::is_vector_insn(uint32_t insn) {
  const unsigned op = opcode(insn);
  if (op == OPC_OP_V) return true;
  if (is_memory(insn)) return true;
  if (op == OPC_SYSTEM && (funct3(insn) & 3) != 0) return is_vector_csr(insn >> 20);
  return false;
}

bool RefModel::writes_scalar(uint32_t insn) {
  const unsigned op = opcode(insn);
  if (op == OPC_SYSTEM) return field_vd(insn) != 0;
  if (op != OPC_OP_V) return false;
  const unsigned f3 = funct3(insn);
  if (f3 == OPCFG) return field_vd(insn) != 0;
  if (f3 == OPMVV && funct6(insn) == 0x10) return field_vd(insn) != 0;
  if (f3 == OPFVV && funct6(insn) == 0x10) return true;
  return false;
}

bool RefModel::reads_rs1(uint32_t insn) {
  const unsigned op = opcode(insn);
  if (op == OPC_SYSTEM) return (funct3(insn) & 4) == 0;
  if (is_memory(insn)) return true;
  if (op != OPC_OP_V) return false;
  const unsigned f3 = funct3(insn);
  if (f3 == OPCFG) return bits(insn, 31, 30) != 3;
  return f3 == OPIVX || f3 == OPMVX;
}

bool RefModel::reads_rs2(uint32_t insn) {
  if (is_memory(insn)) {
    const unsigned mop = bits(insn, 27, 26);
    return mop == 2;
  }
  return opcode(insn) == OPC_OP_V && funct3(insn) == OPCFG && bits(insn, 31, 25) == 0x40;
}

bool RefModel::reads_frs1(uint32_t insn) {
  return opcode(insn) == OPC_OP_V && funct3(insn) == OPFVF;
}

// VTYPE
int RefModel::lmul_log2() const {
  const unsigned code = vtype & 7;
  return code >= 4 ? static_cast<int>(code) - 8 : static_cast<int>(code);
}

uint64_t RefModel::vlmax() const {
  if (vill()) return 0;
  const int shift = lmul_log2();
  const uint64_t base = config.vlen / sew();
  return shift >= 0 ? base << shift : base >> (-shift);
}

// REGISTER ACCESS
uint64_t RefModel::element(unsigned reg, uint64_t index, unsigned width) const {
  const uint64_t offset = reg * vlenb + index * width / 8;
  uint64_t value = 0;
  for (unsigned b = 0; b < width / 8; ++b) value |= uint64_t(vreg[(offset + b) % vreg.size()]) << (8 * b);
  return value;
}

void RefModel::set_element(unsigned reg, uint64_t index, unsigned width, uint64_t value) {
  const uint64_t offset = reg * vlenb + index * width / 8;
  for (unsigned b = 0; b < width / 8; ++b) vreg[(offset + b) % vreg.size()] = uint8_t(value >> (8 * b));
}

bool RefModel::mask_bit(unsigned reg, uint64_t index) const {
  return (vreg[reg * vlenb + index / 8] >> (index % 8)) & 1;
}

void RefModel::set_mask_bit(unsigned reg, uint64_t index, bool value) {
  uint8_t &byte = vreg[reg * vlenb + index / 8];
  byte = uint8_t((byte & ~(1u << (index % 8))) | (unsigned(value) << (index % 8)));
}

Outcome RefModel::illegal(uint32_t insn) {
  Outcome out;
  out.is_vector = true;
  out.trap = true;
  out.cause = CAUSE_ILLEGAL;
  out.tval = insn;
  return out;
}

// TOP LEVEL
Outcome RefModel::execute(uint32_t insn, const Operands &ops, uint64_t limit) {
  const unsigned op = opcode(insn);
  if (op == OPC_OP_V && funct3(insn) == OPCFG) return exec_vset(insn, ops);
  if (is_memory(insn)) return exec_memory(insn, ops, limit);
  if (op == OPC_OP_V) return exec_arith(insn, ops, limit);
  if (op == OPC_SYSTEM) {
    Outcome out;
    out.is_vector = true;
    uint64_t old_value = 0;
    if (!csr_access(insn, ops.rs1, old_value)) return illegal(insn);
    out.has_scalar = true;
    out.scalar = old_value;
    return out;
  }
  return illegal(insn);
}

// CSR ACCESS
bool RefModel::csr_access(uint32_t insn, uint64_t rs1_value, uint64_t &old_value) {
  const unsigned csr = insn >> 20;
  const unsigned f3 = funct3(insn);
  const unsigned rs1 = field_vs1(insn);
  const uint64_t operand = (f3 & 4) ? rs1 : rs1_value;
  const bool do_write = (f3 & 3) == 1 || rs1 != 0;

  switch (csr) {
    case CSR_VSTART: old_value = vstart; break;
    case CSR_VXSAT: old_value = vxsat; break;
    case CSR_VXRM: old_value = vxrm; break;
    case CSR_VCSR: old_value = (vxrm << 1) | vxsat; break;
    case CSR_VL: old_value = vl; break;
    case CSR_VTYPE: old_value = vtype; break;
    case CSR_VLENB: old_value = vlenb; break;
    default: return false;
  }
  if (!do_write) return true;
  if (csr == CSR_VL || csr == CSR_VTYPE || csr == CSR_VLENB) return false;

  uint64_t value = operand;
  if ((f3 & 3) == 2) value = old_value | operand;
  if ((f3 & 3) == 3) value = old_value & ~operand;
  switch (csr) {
    case CSR_VSTART: vstart = value & (config.vlen - 1); break;
    case CSR_VXSAT: vxsat = value & 1; break;
    case CSR_VXRM: vxrm = value & 3; break;
    case CSR_VCSR:
      vxsat = value & 1;
      vxrm = (value >> 1) & 3;
      break;
  }
  return true;
}

// VSETVL FAMILY
Outcome RefModel::exec_vset(uint32_t insn, const Operands &ops) {
  Outcome out;
  out.is_vector = true;
  uint64_t new_vtype;
  uint64_t avl;
  const unsigned rd = field_vd(insn);
  const unsigned rs1 = field_vs1(insn);
  bool keep_vl = false;

  if (bits(insn, 31, 30) == 3) {
    new_vtype = bits(insn, 29, 20);
    avl = rs1;
  } else {
    if (bits(insn, 31, 31) == 0)
      new_vtype = bits(insn, 30, 20);
    else if (bits(insn, 31, 25) == 0x40)
      new_vtype = ops.rs2;
    else
      return illegal(insn);
    if (rs1 != 0)
      avl = ops.rs1;
    else if (rd != 0)
      avl = ~0ull;
    else {
      avl = vl;
      keep_vl = true;
    }
  }

  // Legality of the new vtype
  const unsigned vsew = (new_vtype >> 3) & 7;
  const unsigned vlmul = new_vtype & 7;
  bool bad = (new_vtype >> 8) != 0 || vlmul == 4 || vsew > 3 || (8u << vsew) > config.elen;
  if (!bad && vlmul >= 5) {
    const unsigned fraction = 1u << (8 - vlmul);
    if ((8u << vsew) * fraction > config.elen) bad = true;
  }

  if (bad) {
    vtype = 1ull << 63;
    vl = 0;
  } else {
    vtype = new_vtype;
    const uint64_t max = vlmax();
    vl = std::min(avl, max);
    if (keep_vl && avl > max) vl = max;
  }
  vstart = 0;
  out.has_scalar = true;
  out.scalar = vl;
  return out;
}

// MEMORY ACCESS
// One element of size bytes at va. Pages are translated in address order
// before any byte moves, so a straddling element faults as a whole.
bool RefModel::access(uint64_t va, unsigned size, bool store, uint64_t &data, Outcome &out) {
  uint64_t pa[8];
  uint64_t page_pa = 0;
  uint64_t page_va = ~0ull;
  for (unsigned b = 0; b < size; ++b) {
    const uint64_t byte_va = va + b;
    if ((byte_va >> 12) != page_va) {
      page_va = byte_va >> 12;
      const uint64_t cause = mem_.translate(byte_va, store, page_pa);
      if (cause != CAUSE_NONE) {
        out.trap = true;
        out.cause = cause;
        out.tval = va;
        return false;
      }
      page_pa -= byte_va & 0xfff;
    }
    pa[b] = page_pa + (byte_va & 0xfff);
  }

  for (unsigned b = 0; b < size; ++b) {
    uint8_t probe;
    if (!mem_.read(pa[b], probe) || (!store && mem_.read_error(pa[b]))) {
      out.trap = true;
      out.cause = store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
      out.tval = va;
      return false;
    }
  }

  if (store) {
    for (unsigned b = 0; b < size; ++b) {
      const uint8_t value = uint8_t(data >> (8 * b));
      if (!mem_.write(pa[b], value)) {
        out.trap = true;
        out.cause = CAUSE_ST_ACCESS;
        out.tval = va;
        return false;
      }
      out.writes.push_back({pa[b], value});
    }
  } else {
    data = 0;
    for (unsigned b = 0; b < size; ++b) {
      uint8_t value;
      mem_.read(pa[b], value);
      data |= uint64_t(value) << (8 * b);
      out.reads.push_back(pa[b]);
    }
  }
  return true;
}

Outcome RefModel::exec_memory(uint32_t insn, const Operands &ops, uint64_t limit) {
  const bool store = opcode(insn) == OPC_STORE_FP;
  const unsigned nf = bits(insn, 31, 29) + 1;
  const bool mew = bits(insn, 28, 28);
  const unsigned mop = bits(insn, 27, 26);
  const bool vm = field_vm(insn);
  const unsigned umop = field_vs2(insn);
  const unsigned vd = field_vd(insn);
  const unsigned vs2 = field_vs2(insn);
  const unsigned eew = memory_eew(funct3(insn));

  if (mew) return illegal(insn);

  const bool unit = mop == 0;
  const bool indexed = mop == 1 || mop == 3;
  const bool whole = unit && umop == 0x08;
  const bool mask_access = unit && umop == 0x0b;
  const bool first_only = unit && umop == 0x10 && !store;
  if (unit && !(umop == 0 || whole || mask_access || first_only)) return illegal(insn);
  if ((indexed && !config.has_indexed) || (mask_access && !config.has_mask_access) ||
      (first_only && !config.has_fof) || (nf > 1 && !whole && !config.has_segment))
    return illegal(insn);

  uint64_t evl;
  unsigned data_width;
  int data_emul;
  unsigned fields = nf;

  if (whole) {
    if (nf != 1 && nf != 2 && nf != 4 && nf != 8) return illegal(insn);
    if (store && funct3(insn) != 0) return illegal(insn);
    if (vd % nf || eew > config.elen) return illegal(insn);
    data_width = eew;
    data_emul = nf == 1 ? 0 : nf == 2 ? 1 : nf == 4 ? 2 : 3;
    evl = uint64_t(nf) * config.vlen / eew;
    fields = 1;
    if (!vm) return illegal(insn);
  } else {
    if (vill()) return illegal(insn);
    if (mask_access) {
      if (eew != 8 || nf != 1 || !vm) return illegal(insn);
      data_width = 8;
      data_emul = 0;
      evl = (vl + 7) / 8;
    } else {
      if (eew > config.elen) return illegal(insn);
      data_width = indexed ? unsigned(sew()) : eew;
      if (data_width > config.elen) return illegal(insn);
      const int eew_log2 = __builtin_ctz(eew);
      const int sew_log2 = __builtin_ctz(unsigned(sew()));
      const int index_emul = eew_log2 - sew_log2 + lmul_log2();
      data_emul = indexed ? lmul_log2() : index_emul;
      if (index_emul < -3 || index_emul > 3) return illegal(insn);
      if (int(group_regs(data_emul)) * int(nf) > 8) return illegal(insn);
      if (vd + group_regs(data_emul) * nf > 32) return illegal(insn);
      if (!aligned(vd, data_emul)) return illegal(insn);
      if (!vm && vd == 0) return illegal(insn);
      if (indexed) {
        if (!aligned(vs2, index_emul)) return illegal(insn);
        // One register may not be read at two EEWs (RISC-V V specification,
        // section 5.2), and v0 as a mask counts as EEW 1. A masked access
        // cannot take its indices from v0, and a store cannot take data and
        // indices of different widths from the same register.
        if (!vm && vs2 == 0) return illegal(insn);
        if (store && eew != data_width)
          for (unsigned f = 0; f < nf; ++f)
            if (overlap(vd + f * group_regs(data_emul), data_emul, vs2, index_emul)) return illegal(insn);
        // An indexed load may overlap its index group only as the mixed-EEW
        // rules allow, and a segment load not at all.
        if (!store) {
          for (unsigned f = 0; f < nf; ++f) {
            const unsigned reg = vd + f * group_regs(data_emul);
            if (!overlap(reg, data_emul, vs2, index_emul)) continue;
            if (eew == data_width && reg == vs2 && nf == 1) continue;
            if (eew < data_width && index_emul >= 0 &&
                reg + group_regs(data_emul) == vs2 + group_regs(index_emul) && nf == 1)
              continue;
            if (eew > data_width && reg == vs2 && nf == 1) continue;
            return illegal(insn);
          }
        }
      }
      evl = vl;
    }
  }

  Outcome out;
  out.is_vector = true;
  out.is_memory = true;
  out.is_store = store;

  const uint64_t end = std::min(evl, limit);
  const int64_t stride = static_cast<int64_t>(ops.rs2);
  const unsigned field_bytes = data_width / 8;
  const unsigned field_step = group_regs(data_emul);

  for (uint64_t i = vstart; i < end; ++i) {
    if (!vm && !mask_bit(0, i)) continue;
    // Fields of a segment are written when the segment is done, so that a
    // trimmed fault-only-first segment leaves every field untouched.
    std::vector<uint64_t> segment;
    for (unsigned f = 0; f < fields; ++f) {
      uint64_t address;
      if (mop == 2)
        address = ops.rs1 + uint64_t(stride) * i + f * field_bytes;
      else if (indexed)
        address = ops.rs1 + element(vs2, i, eew) + f * field_bytes;
      else
        address = ops.rs1 + (i * fields + f) * field_bytes;

      const unsigned reg = vd + f * field_step;
      uint64_t data = store ? element(reg, i, data_width) : 0;
      if (!access(address, field_bytes, store, data, out)) {
        if (first_only && i > 0) {
          out.trap = false;
          out.cause = CAUSE_NONE;
          out.tval = 0;
          out.trimmed = true;
          vl = i;
          vstart = 0;
          return out;
        }
        if (!store)
          for (unsigned done = 0; done < f; ++done) set_element(vd + done * field_step, i, data_width, segment[done]);
        vstart = i;
        return out;
      }
      segment.push_back(data);
    }
    if (!store)
      for (unsigned f = 0; f < fields; ++f) set_element(vd + f * field_step, i, data_width, segment[f]);
  }

  if (limit < evl && vstart < evl) {
    vstart = std::max(vstart, limit);
    out.stopped = true;
    return out;
  }
  vstart = 0;
  return out;
}

// FIXED-POINT ROUNDING
uint64_t RefModel::round_shift(unsigned __int128 value, unsigned shift, bool is_signed) const {
  if (shift == 0) return uint64_t(value);
  const unsigned __int128 one = 1;
  const bool lsb = (value >> shift) & 1;
  const bool half = (value >> (shift - 1)) & 1;
  const bool below = shift >= 2 && (value & ((one << (shift - 1)) - 1)) != 0;
  const bool any = (value & ((one << shift) - 1)) != 0;
  unsigned increment = 0;
  switch (vxrm) {
    case 0: increment = half; break;
    case 1: increment = half && (below || lsb); break;
    case 2: increment = 0; break;
    case 3: increment = !lsb && any; break;
  }
  unsigned __int128 shifted;
  if (is_signed)
    shifted = static_cast<unsigned __int128>(static_cast<__int128>(value) >> shift);
  else
    shifted = value >> shift;
  return uint64_t(shifted + increment);
}

// ARITHMETIC
Outcome RefModel::exec_arith(uint32_t insn, const Operands &ops, uint64_t limit) {
  const unsigned f3 = funct3(insn);
  const unsigned f6 = funct6(insn);
  const bool vm = field_vm(insn);
  const unsigned vd = field_vd(insn);
  const unsigned vs1 = field_vs1(insn);
  const unsigned vs2 = field_vs2(insn);
  const bool is_vv = f3 == OPIVV || f3 == OPMVV;
  const bool is_vi = f3 == OPIVI;

  if (f3 == OPFVV || f3 == OPFVF) return exec_float(insn, ops, limit);

  // Whole-register move takes its group size from the encoding, not from LMUL.
  if (f3 == OPIVI && f6 == 0x27) {
    const unsigned count = vs1 + 1;
    if (!vm || (count != 1 && count != 2 && count != 4 && count != 8)) return illegal(insn);
    if (vd % count || vs2 % count) return illegal(insn);
    if (vill()) return illegal(insn);
    const unsigned width = unsigned(sew());
    const uint64_t evl = uint64_t(count) * config.vlen / width;
    const uint64_t end = std::min(evl, limit);
    for (uint64_t i = vstart; i < end; ++i) set_element(vd, i, width, element(vs2, i, width));
    Outcome out;
    out.is_vector = true;
    if (limit < evl && vstart < evl) {
      vstart = std::max(vstart, limit);
      out.stopped = true;
    } else {
      vstart = 0;
    }
    return out;
  }

  if (vill()) return illegal(insn);

  const unsigned width = unsigned(sew());
  const int lmul = lmul_log2();

  // PERMUTE AND REDUCE
  {
    const bool opi = f3 == OPIVV || f3 == OPIVX || f3 == OPIVI;
    const bool gather = opi && (f6 == 0x0c || (f6 == 0x0e && f3 == OPIVV));
    const bool slide = (opi && f3 != OPIVV && (f6 == 0x0e || f6 == 0x0f)) || (f3 == OPMVX && (f6 == 0x0e || f6 == 0x0f));
    const bool reduce = (f3 == OPMVV && f6 <= 0x07) || (f3 == OPIVV && (f6 == 0x30 || f6 == 0x31));
    const bool compress = f3 == OPMVV && f6 == 0x17;
    const bool mask_unary = f3 == OPMVV && f6 == 0x14 && vs1 != 0x11;
    if (gather || slide || reduce || compress || mask_unary) {
      if (!config.has_perm) return illegal(insn);
      return exec_permute(insn, ops, limit);
    }
  }

  // SCALAR MOVES, MASK COUNTS AND ELEMENT INDEX
  if ((f3 == OPMVV || f3 == OPMVX) && (f6 == 0x10 || f6 == 0x14)) {
    if (!config.has_perm) return illegal(insn);
    Outcome out;
    out.is_vector = true;
    if (f6 == 0x10 && f3 == OPMVV && vs1 == 0x00 && vm) {
      out.has_scalar = true;
      out.scalar = uint64_t(sign_extend(element(vs2, 0, width), width));
      vstart = 0;
      return out;
    }
    if (f6 == 0x10 && f3 == OPMVX && vs2 == 0 && vm) {
      if (vstart < vl) set_element(vd, 0, width, ops.rs1 & width_mask(width));
      vstart = 0;
      return out;
    }
    if (f6 == 0x10 && f3 == OPMVV && (vs1 == 0x10 || vs1 == 0x11)) {
      if (vstart != 0) return illegal(insn);
      uint64_t count = 0;
      int64_t first = -1;
      for (uint64_t i = 0; i < vl; ++i) {
        if (!vm && !mask_bit(0, i)) continue;
        if (!mask_bit(vs2, i)) continue;
        ++count;
        if (first < 0) first = int64_t(i);
      }
      out.has_scalar = true;
      out.scalar = vs1 == 0x10 ? count : uint64_t(first);
      return out;
    }
    if (f6 == 0x14 && f3 == OPMVV && vs1 == 0x11 && vs2 == 0) {
      if (!aligned(vd, lmul) || (!vm && vd == 0)) return illegal(insn);
      const uint64_t end = std::min(vl, limit);
      for (uint64_t i = vstart; i < end; ++i)
        if (vm || mask_bit(0, i)) set_element(vd, i, width, i);
      out.stopped = limit < vl && vstart < vl;
      vstart = out.stopped ? std::max(vstart, limit) : 0;
      return out;
    }
    return illegal(insn);
  }
  const uint64_t scalar_raw = is_vi ? uint64_t(sign_extend(vs1, 5)) : ops.rs1;
  const uint64_t uimm = vs1;

  Outcome out;
  out.is_vector = true;

  // Kinds of operation
  enum Kind { SIMPLE, WIDEN, WIDEN_W, NARROW, MASK_OUT, CARRY, MASK_LOGIC, EXTEND, MERGE };
  Kind kind = SIMPLE;
  bool valid = false;

  if (f3 == OPIVV || f3 == OPIVX || f3 == OPIVI) {
    switch (f6) {
      case 0x00: case 0x09: case 0x0a: case 0x0b:
      case 0x20: case 0x21: case 0x25: case 0x28: case 0x29:
      case 0x2a: case 0x2b:
        valid = true;
        break;
      case 0x27: valid = !is_vi && config.has_mul; break;
      case 0x02: case 0x22: case 0x23: valid = !is_vi; break;
      case 0x03: valid = !is_vv; break;
      case 0x04: case 0x05: case 0x06: case 0x07: valid = !is_vi; break;
      case 0x10: case 0x12:
        kind = CARRY;
        valid = !(f6 == 0x12 && is_vi) && !vm;
        break;
      case 0x11: case 0x13:
        kind = MASK_OUT;
        valid = !(f6 == 0x13 && is_vi);
        break;
      case 0x17: kind = MERGE; valid = vm ? vs2 == 0 : true; break;
      case 0x18: case 0x19: case 0x1c: case 0x1d: kind = MASK_OUT; valid = true; break;
      case 0x1a: case 0x1b: kind = MASK_OUT; valid = !is_vi; break;
      case 0x1e: case 0x1f: kind = MASK_OUT; valid = !is_vv; break;
      case 0x2c: case 0x2d: case 0x2e: case 0x2f: kind = NARROW; valid = true; break;
      default: valid = false;
    }
  } else if (f3 == OPMVV || f3 == OPMVX) {
    switch (f6) {
      case 0x08: case 0x09: case 0x0a: case 0x0b: valid = true; break;
      case 0x12: kind = EXTEND; valid = f3 == OPMVV; break;
      case 0x18: case 0x19: case 0x1a: case 0x1b:
      case 0x1c: case 0x1d: case 0x1e: case 0x1f:
        kind = MASK_LOGIC;
        valid = f3 == OPMVV && vm;
        break;
      case 0x30: case 0x31: case 0x32: case 0x33: kind = WIDEN; valid = true; break;
      case 0x20: case 0x21: case 0x22: case 0x23:
      case 0x24: case 0x25: case 0x26: case 0x27:
      case 0x29: case 0x2b: case 0x2d: case 0x2f:
        valid = config.has_mul;
        break;
      case 0x38: case 0x3a: case 0x3b: case 0x3c: case 0x3d: case 0x3f:
        kind = WIDEN;
        valid = config.has_mul;
        break;
      case 0x3e: kind = WIDEN; valid = config.has_mul && f3 == OPMVX; break;
      case 0x34: case 0x35: case 0x36: case 0x37: kind = WIDEN_W; valid = true; break;
      default: valid = false;
    }
  }
  if (!valid) return illegal(insn);

  // MASK-REGISTER LOGICAL
  if (kind == MASK_LOGIC) {
    const uint64_t end = std::min(vl, limit);
    for (uint64_t i = vstart; i < end; ++i) {
      const bool a = mask_bit(vs2, i);
      const bool b = mask_bit(vs1, i);
      bool r = false;
      switch (f6) {
        case 0x18: r = a && !b; break;
        case 0x19: r = a && b; break;
        case 0x1a: r = a || b; break;
        case 0x1b: r = a != b; break;
        case 0x1c: r = a || !b; break;
        case 0x1d: r = !(a && b); break;
        case 0x1e: r = !(a || b); break;
        case 0x1f: r = a == b; break;
      }
      set_mask_bit(vd, i, r);
    }
    out.stopped = limit < vl && vstart < vl;
    vstart = out.stopped ? std::max(vstart, limit) : 0;
    return out;
  }

  // Operand widths and register groups
  unsigned vs2_width = width;
  unsigned dst_width = width;
  int vs2_emul = lmul;
  int vs1_emul = lmul;
  int vd_emul = lmul;
  unsigned extend_factor = 1;

  switch (kind) {
    case WIDEN:
      dst_width = 2 * width;
      vd_emul = lmul + 1;
      break;
    case WIDEN_W:
      dst_width = 2 * width;
      vs2_width = 2 * width;
      vd_emul = lmul + 1;
      vs2_emul = lmul + 1;
      break;
    case NARROW:
      vs2_width = 2 * width;
      vs2_emul = lmul + 1;
      break;
    case EXTEND: {
      const unsigned code = vs1;
      if (code == 2 || code == 3) extend_factor = 8;
      else if (code == 4 || code == 5) extend_factor = 4;
      else if (code == 6 || code == 7) extend_factor = 2;
      else return illegal(insn);
      vs2_width = width / extend_factor;
      if (vs2_width < 8) return illegal(insn);
      vs2_emul = lmul - __builtin_ctz(extend_factor);
      if (vs2_emul < -3) return illegal(insn);
      break;
    }
    default: break;
  }
  if ((kind == WIDEN || kind == WIDEN_W || kind == NARROW) && (2 * width > config.elen || lmul >= 3))
    return illegal(insn);

  const bool mask_dst = kind == MASK_OUT;
  if (!mask_dst && !aligned(vd, vd_emul)) return illegal(insn);
  if (!aligned(vs2, vs2_emul)) return illegal(insn);
  if (is_vv && kind != EXTEND && !aligned(vs1, vs1_emul)) return illegal(insn);
  if (!mask_dst && !vm && vd == 0) return illegal(insn);
  if (kind == CARRY && vd == 0) return illegal(insn);

  // Overlap rules
  if (kind == WIDEN || kind == WIDEN_W || kind == EXTEND) {
    auto check_narrow_source = [&](unsigned src, int src_emul) {
      if (!overlap(vd, vd_emul, src, src_emul)) return true;
      if (src_emul < 0) return false;
      return src + group_regs(src_emul) == vd + group_regs(vd_emul);
    };
    if (kind != WIDEN_W && !check_narrow_source(vs2, vs2_emul)) return illegal(insn);
    if (is_vv && kind != EXTEND && !check_narrow_source(vs1, vs1_emul)) return illegal(insn);
  }
  if (kind == NARROW) {
    if (vd != vs2 && overlap(vd, vd_emul, vs2, vs2_emul)) return illegal(insn);
  }
  if (mask_dst) {
    if (vd != vs2 && overlap(vd, 0, vs2, vs2_emul)) return illegal(insn);
    if (is_vv && vd != vs1 && overlap(vd, 0, vs1, vs1_emul)) return illegal(insn);
  }

  const uint64_t end = std::min(vl, limit);
  const uint64_t smask = width_mask(width);
  bool saturated = false;

  for (uint64_t i = vstart; i < end; ++i) {
    const bool mask_enable = vm || mask_bit(0, i);
    const bool carry_op = kind == CARRY || kind == MERGE || f6 == 0x11 || f6 == 0x13;
    if (!carry_op && !mask_enable) continue;

    const uint64_t a = element(vs2, i, vs2_width);
    uint64_t b;
    if (is_vv)
      b = element(vs1, i, width);
    else
      b = scalar_raw & smask;
    const int64_t sa = sign_extend(a, vs2_width);
    const int64_t sb = sign_extend(b, width);
    uint64_t result = 0;

    if (kind == MASK_OUT) {
      bool bit = false;
      const bool carry = !vm && mask_bit(0, i);
      switch (f6) {
        case 0x11: {
          const unsigned __int128 sum = (unsigned __int128)a + b + (f6 == 0x11 && !vm ? carry : 0);
          bit = (sum >> width) & 1;
          break;
        }
        case 0x13: {
          const unsigned __int128 diff = (unsigned __int128)a - b - (!vm ? carry : 0);
          bit = (diff >> width) & 1;
          break;
        }
        case 0x18: bit = a == b; break;
        case 0x19: bit = a != b; break;
        case 0x1a: bit = a < b; break;
        case 0x1b: bit = sa < sb; break;
        case 0x1c: bit = a <= b; break;
        case 0x1d: bit = sa <= sb; break;
        case 0x1e: bit = a > b; break;
        case 0x1f: bit = sa > sb; break;
      }
      if ((f6 == 0x11 || f6 == 0x13) || mask_enable) set_mask_bit(vd, i, bit);
      continue;
    }

    if (kind == CARRY) {
      const uint64_t carry = mask_bit(0, i);
      result = f6 == 0x10 ? a + b + carry : a - b - carry;
      set_element(vd, i, width, result & smask);
      continue;
    }

    if (kind == MERGE) {
      result = (vm || mask_bit(0, i)) ? b : a;
      set_element(vd, i, width, result);
      continue;
    }

    if (kind == EXTEND) {
      const bool is_signed = vs1 & 1;
      result = is_signed ? uint64_t(sign_extend(a, vs2_width)) : a;
      set_element(vd, i, width, result & smask);
      continue;
    }

    if (kind == WIDEN && f6 >= 0x38) {
      const unsigned wide = 2 * width;
      const bool vs2_signed = f6 == 0x3a || f6 == 0x3b || f6 == 0x3d || f6 == 0x3e;
      const bool vs1_signed = f6 == 0x3b || f6 == 0x3d || f6 == 0x3f;
      const __int128 x = vs2_signed ? __int128(sign_extend(a, width)) : __int128(a);
      const __int128 y = vs1_signed ? __int128(sign_extend(b, width)) : __int128(b);
      uint64_t product = uint64_t(x * y);
      if (f6 >= 0x3c) product += element(vd, i, wide);
      set_element(vd, i, wide, product & width_mask(wide));
      continue;
    }

    if (kind == WIDEN || kind == WIDEN_W) {
      const bool is_signed = f6 & 1;
      const unsigned wide = 2 * width;
      const uint64_t wa = kind == WIDEN_W ? a : (is_signed ? uint64_t(sign_extend(a, width)) : a);
      const uint64_t wb = is_signed ? uint64_t(sign_extend(b, width)) : b;
      result = (f6 & 2) ? wa - wb : wa + wb;
      set_element(vd, i, wide, result & width_mask(wide));
      continue;
    }

    if (kind == NARROW) {
      const unsigned amount = unsigned((is_vi ? uimm : b) & (2 * width - 1));
      const bool is_signed = f6 & 1;
      if (f6 == 0x2c || f6 == 0x2d) {
        result = is_signed ? uint64_t(sign_extend(a, vs2_width) >> amount) : (a >> amount);
      } else if (f6 == 0x2e) {
        const uint64_t rounded = round_shift(a, amount, false);
        result = rounded > smask ? (saturated = true, smask) : rounded;
      } else {
        const __int128 value = sign_extend(a, vs2_width);
        const __int128 rounded =
            static_cast<__int128>(static_cast<int64_t>(round_shift(static_cast<unsigned __int128>(value), amount, true)));
        const __int128 max = (__int128(1) << (width - 1)) - 1;
        const __int128 min = -(__int128(1) << (width - 1));
        if (rounded > max) {
          result = uint64_t(max);
          saturated = true;
        } else if (rounded < min) {
          result = uint64_t(min);
          saturated = true;
        } else {
          result = uint64_t(rounded);
        }
      }
      set_element(vd, i, width, result & smask);
      continue;
    }

    // SIMPLE
    const uint64_t shift_amount = (is_vi ? uimm : b) & (width - 1);
    if ((f3 == OPMVV || f3 == OPMVX) && f6 >= 0x20) {
      const __int128 min = -(__int128(1) << (width - 1));
      switch (f6) {
        case 0x20: result = b == 0 ? smask : a / b; break;
        case 0x21:
          result = sb == 0 ? smask : (__int128(sa) == min && sb == -1) ? a : uint64_t(sa / sb);
          break;
        case 0x22: result = b == 0 ? a : a % b; break;
        case 0x23: result = sb == 0 ? a : (__int128(sa) == min && sb == -1) ? 0 : uint64_t(sa % sb); break;
        case 0x24: result = uint64_t((static_cast<unsigned __int128>(a) * b) >> width); break;
        case 0x25: result = a * b; break;
        case 0x26: result = uint64_t((__int128(sa) * __int128(b)) >> width); break;
        case 0x27: result = uint64_t((__int128(sa) * __int128(sb)) >> width); break;
        case 0x29: result = b * element(vd, i, width) + a; break;
        case 0x2b: result = a - b * element(vd, i, width); break;
        case 0x2d: result = b * a + element(vd, i, width); break;
        case 0x2f: result = element(vd, i, width) - b * a; break;
      }
    } else if ((f3 == OPIVV || f3 == OPIVX) && f6 == 0x27) {
      const __int128 min = -(__int128(1) << (width - 1));
      if (__int128(sa) == min && __int128(sb) == min) {
        result = uint64_t(-(min + 1));
        saturated = true;
      } else {
        const __int128 product = __int128(sa) * __int128(sb);
        result = round_shift(static_cast<unsigned __int128>(product), width - 1, true);
      }
    } else if (f3 == OPMVV || f3 == OPMVX) {
      const bool is_signed = f6 & 1;
      __int128 wide_a = is_signed ? __int128(sa) : __int128(a);
      __int128 wide_b = is_signed ? __int128(sb) : __int128(b);
      const __int128 sum = (f6 & 2) ? wide_a - wide_b : wide_a + wide_b;
      result = round_shift(static_cast<unsigned __int128>(sum), 1, is_signed);
    } else {
      switch (f6) {
        case 0x00: result = a + b; break;
        case 0x02: result = a - b; break;
        case 0x03: result = b - a; break;
        case 0x04: result = std::min(a, b); break;
        case 0x05: result = uint64_t(std::min(sa, sb)); break;
        case 0x06: result = std::max(a, b); break;
        case 0x07: result = uint64_t(std::max(sa, sb)); break;
        case 0x09: result = a & b; break;
        case 0x0a: result = a | b; break;
        case 0x0b: result = a ^ b; break;
        case 0x20: {
          const unsigned __int128 sum = (unsigned __int128)a + b;
          result = sum > smask ? (saturated = true, smask) : uint64_t(sum);
          break;
        }
        case 0x22: result = a < b ? (saturated = true, 0) : a - b; break;
        case 0x21:
        case 0x23: {
          const __int128 value = f6 == 0x21 ? __int128(sa) + sb : __int128(sa) - sb;
          const __int128 max = (__int128(1) << (width - 1)) - 1;
          const __int128 min = -(__int128(1) << (width - 1));
          if (value > max) {
            result = uint64_t(max);
            saturated = true;
          } else if (value < min) {
            result = uint64_t(min);
            saturated = true;
          } else {
            result = uint64_t(value);
          }
          break;
        }
        case 0x25: result = a << shift_amount; break;
        case 0x28: result = a >> shift_amount; break;
        case 0x29: result = uint64_t(sa >> shift_amount); break;
        case 0x2a: result = round_shift(a, unsigned(shift_amount), false); break;
        case 0x2b:
          result = round_shift(static_cast<unsigned __int128>(__int128(sa)), unsigned(shift_amount), true);
          break;
      }
    }
    set_element(vd, i, dst_width, result & width_mask(dst_width));
  }

  if (saturated) vxsat = 1;
  if (limit < vl && vstart < vl) {
    vstart = std::max(vstart, limit);
    out.stopped = true;
  } else {
    vstart = 0;
  }
  return out;
}

// PERMUTE AND REDUCE
Outcome RefModel::exec_permute(uint32_t insn, const Operands &ops, uint64_t limit) {
  const unsigned f3 = funct3(insn);
  const unsigned f6 = funct6(insn);
  const bool vm = field_vm(insn);
  const unsigned vd = field_vd(insn);
  const unsigned vs1 = field_vs1(insn);
  const unsigned vs2 = field_vs2(insn);
  const unsigned width = unsigned(sew());
  const int lmul = lmul_log2();
  const uint64_t smask = width_mask(width);
  const uint64_t max = vlmax();
  const uint64_t end = std::min(vl, limit);
  Outcome out;
  out.is_vector = true;

  auto active = [&](uint64_t i) { return vm || mask_bit(0, i); };
  auto finish = [&]() {
    out.stopped = limit < vl && vstart < vl;
    vstart = out.stopped ? std::max(vstart, limit) : 0;
    return out;
  };
  // A reduction writes a scalar, so its destination may be v0 under a mask
  const bool reduction = (f3 == OPMVV && f6 <= 0x07) || (f3 == OPIVV && (f6 == 0x30 || f6 == 0x31));
  if (!vm && vd == 0 && !reduction) return illegal(insn);

  // REDUCTIONS
  if (reduction) {
    if (vstart != 0) return illegal(insn);
    const bool widening = f3 == OPIVV;
    if (widening && (2 * width > config.elen)) return illegal(insn);
    if (!aligned(vs2, lmul)) return illegal(insn);
    const unsigned acc_width = widening ? 2 * width : width;
    if (vl == 0) return finish();
    uint64_t acc = element(vs1, 0, acc_width);
    for (uint64_t i = 0; i < vl; ++i) {
      if (!active(i)) continue;
      const uint64_t raw = element(vs2, i, width);
      if (widening) {
        const uint64_t value = f6 == 0x31 ? uint64_t(sign_extend(raw, width)) : raw;
        acc = (acc + value) & width_mask(acc_width);
        continue;
      }
      const int64_t sa = sign_extend(acc, width);
      const int64_t sv = sign_extend(raw, width);
      switch (f6) {
        case 0x00: acc = acc + raw; break;
        case 0x01: acc &= raw; break;
        case 0x02: acc |= raw; break;
        case 0x03: acc ^= raw; break;
        case 0x04: acc = std::min(acc, raw); break;
        case 0x05: acc = uint64_t(std::min(sa, sv)); break;
        case 0x06: acc = std::max(acc, raw); break;
        case 0x07: acc = uint64_t(std::max(sa, sv)); break;
      }
      acc &= smask;
    }
    set_element(vd, 0, acc_width, acc);
    vstart = 0;
    return out;
  }

  // MASK SET-BEFORE-FIRST FAMILY AND IOTA
  if (f6 == 0x14) {
    if (vstart != 0) return illegal(insn);
    if (vs1 == 0x10) {
      if (!aligned(vd, lmul) || overlap(vd, lmul, vs2, 0)) return illegal(insn);
      uint64_t count = 0;
      for (uint64_t i = 0; i < end; ++i) {
        if (!active(i)) continue;
        set_element(vd, i, width, count & smask);
        count += mask_bit(vs2, i);
      }
      return finish();
    }
    if (vs1 != 0x01 && vs1 != 0x02 && vs1 != 0x03) return illegal(insn);
    if (vd == vs2 || (!vm && vd == 0)) return illegal(insn);
    bool found = false;
    for (uint64_t i = 0; i < vl; ++i) {
      if (!active(i)) continue;
      const bool bit = mask_bit(vs2, i);
      bool result = false;
      if (vs1 == 0x01) result = !found && !bit;
      if (vs1 == 0x02) result = !found && bit;
      if (vs1 == 0x03) result = !found;
      set_mask_bit(vd, i, result);
      found |= bit;
    }
    vstart = 0;
    return out;
  }

  // COMPRESS
  if (f6 == 0x17) {
    if (!vm || vstart != 0) return illegal(insn);
    if (!aligned(vd, lmul) || !aligned(vs2, lmul) || overlap(vd, lmul, vs2, lmul) || overlap(vd, lmul, vs1, 0))
      return illegal(insn);
    uint64_t next = 0;
    for (uint64_t i = 0; i < vl; ++i)
      if (mask_bit(vs1, i)) set_element(vd, next++, width, element(vs2, i, width));
    vstart = 0;
    return out;
  }

  // GATHERS
  if (f6 == 0x0c || (f6 == 0x0e && f3 == OPIVV)) {
    if (f6 == 0x0e || f3 == OPIVV) {
      const bool ei16 = f6 == 0x0e;
      const unsigned index_width = ei16 ? 16 : width;
      const int index_emul = ei16 ? 4 - int(__builtin_ctz(width)) + lmul : lmul;
      if (index_emul < -3 || index_emul > 3) return illegal(insn);
      if (!aligned(vd, lmul) || !aligned(vs2, lmul) || !aligned(vs1, index_emul)) return illegal(insn);
      if (overlap(vd, lmul, vs2, lmul) || overlap(vd, lmul, vs1, index_emul)) return illegal(insn);
      const std::vector<uint8_t> source = vreg;
      for (uint64_t i = vstart; i < end; ++i) {
        if (!active(i)) continue;
        const uint64_t index = element(vs1, i, index_width);
        uint64_t value = 0;
        if (index < max) {
          const uint64_t offset = vs2 * vlenb + index * width / 8;
          for (unsigned b = 0; b < width / 8; ++b) value |= uint64_t(source[offset + b]) << (8 * b);
        }
        set_element(vd, i, width, value);
      }
      return finish();
    }
    if (!aligned(vd, lmul) || !aligned(vs2, lmul) || overlap(vd, lmul, vs2, lmul)) return illegal(insn);
    const uint64_t index = f3 == OPIVI ? vs1 : ops.rs1;
    const uint64_t value = index < max ? element(vs2, index, width) : 0;
    for (uint64_t i = vstart; i < end; ++i)
      if (active(i)) set_element(vd, i, width, value);
    return finish();
  }

  // SLIDES
  if (!aligned(vd, lmul) || !aligned(vs2, lmul)) return illegal(insn);
  const bool up = f6 == 0x0e;
  const bool one = f3 == OPMVX;
  if (up && overlap(vd, lmul, vs2, lmul)) return illegal(insn);
  const uint64_t offset = one ? 1 : (f3 == OPIVI ? vs1 : ops.rs1);
  const std::vector<uint8_t> source = vreg;
  auto source_element = [&](uint64_t index) {
    uint64_t value = 0;
    const uint64_t base = vs2 * vlenb + index * width / 8;
    for (unsigned b = 0; b < width / 8; ++b) value |= uint64_t(source[base + b]) << (8 * b);
    return value;
  };
  for (uint64_t i = vstart; i < end; ++i) {
    if (!active(i)) continue;
    if (up) {
      if (one && i == 0) {
        set_element(vd, 0, width, ops.rs1 & smask);
        continue;
      }
      if (i < offset) continue;
      set_element(vd, i, width, source_element(i - offset));
    } else {
      if (one && i == vl - 1) {
        set_element(vd, i, width, ops.rs1 & smask);
        continue;
      }
      const bool inside = offset < max && i + offset < max;
      set_element(vd, i, width, inside ? source_element(i + offset) : 0);
    }
  }
  return finish();
}

}  // namespace pv
