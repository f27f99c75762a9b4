#include "pv_hart.h"

#include <elf.h>

#include <cstring>
#include <fstream>
#include <iterator>

namespace pv {

namespace {

constexpr uint64_t MSTATUS_MIE = 1ull << 3;
constexpr uint64_t MSTATUS_MPIE = 1ull << 7;
constexpr uint64_t MSTATUS_MPP = 3ull << 11;
constexpr uint64_t MSTATUS_MPRV = 1ull << 17;
constexpr uint64_t MSTATUS_WRITABLE = MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_MPP | MSTATUS_MPRV |
                                      (3ull << 13) | (3ull << 9) | (1ull << 18) | (1ull << 19);

constexpr uint64_t PTE_V = 1, PTE_R = 2, PTE_W = 4, PTE_X = 8, PTE_U = 16, PTE_A = 64, PTE_D = 128;

inline int64_t sext(uint64_t value, unsigned width) {
  const unsigned shift = 64 - width;
  return static_cast<int64_t>(value << shift) >> shift;
}

inline uint32_t field(uint32_t insn, unsigned hi, unsigned lo) {
  return (insn >> lo) & ((1u << (hi - lo + 1)) - 1);
}

}  // namespace

// MEMORY
bool Memory::read(uint64_t pa, uint8_t &value) {
  if (!contains(pa)) return false;
  value = bytes[pa - RAM_BASE];
  return true;
}

bool Memory::write(uint64_t pa, uint8_t value) {
  if (!contains(pa)) return false;
  bytes[pa - RAM_BASE] = value;
  return true;
}

bool Memory::read_u64(uint64_t pa, uint64_t &value) {
  if (!contains(pa) || !contains(pa + 7)) return false;
  std::memcpy(&value, &bytes[pa - RAM_BASE], 8);
  return true;
}

uint64_t Memory::walk(uint64_t va, bool store, uint64_t &pa, unsigned &level) {
  const uint64_t fault = store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
  const uint64_t access = store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
  if (static_cast<uint64_t>(sext(va, 39)) != va) return fault;

  uint64_t table = (satp & ((1ull << 44) - 1)) << 12;
  for (int lvl = 2; lvl >= 0; --lvl) {
    const uint64_t index = (va >> (12 + 9 * lvl)) & 0x1ff;
    uint64_t pte;
    if (!read_u64(table + index * 8, pte)) return access;
    if (!(pte & PTE_V) || (!(pte & PTE_R) && (pte & PTE_W))) return fault;
    const uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);
    if (pte & (PTE_R | PTE_X)) {
      if (!(pte & PTE_U)) return fault;
      if (store ? !(pte & PTE_W) : !(pte & PTE_R)) return fault;
      if (!(pte & PTE_A) || (store && !(pte & PTE_D))) return fault;
      const uint64_t low_mask = (1ull << (9 * lvl)) - 1;
      if (ppn & low_mask) return fault;
      const uint64_t offset_mask = (1ull << (12 + 9 * lvl)) - 1;
      pa = ((ppn << 12) & ~offset_mask) | (va & offset_mask);
      level = unsigned(lvl);
      return CAUSE_NONE;
    }
    table = ppn << 12;
  }
  return fault;
}

uint64_t Memory::translate(uint64_t va, bool store, uint64_t &pa) {
  if (!translating) {
    pa = va;
    return CAUSE_NONE;
  }
  unsigned level;
  return walk(va, store, pa, level);
}

// ELF LOADER
bool load_elf(const std::string &path, ElfImage &image, std::string &error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < sizeof(Elf64_Ehdr) || std::memcmp(data.data(), ELFMAG, SELFMAG) != 0 ||
      data[EI_CLASS] != ELFCLASS64) {
    error = path + " is not an ELF64 file";
    return false;
  }
  Elf64_Ehdr header;
  std::memcpy(&header, data.data(), sizeof header);
  image.entry = header.e_entry;

  for (unsigned i = 0; i < header.e_phnum; ++i) {
    Elf64_Phdr program;
    std::memcpy(&program, &data[header.e_phoff + i * header.e_phentsize], sizeof program);
    if (program.p_type != PT_LOAD || program.p_filesz == 0) continue;
    std::vector<uint8_t> bytes(data.begin() + program.p_offset,
                               data.begin() + program.p_offset + program.p_filesz);
    image.segments.emplace_back(program.p_paddr, std::move(bytes));
  }

  for (unsigned i = 0; i < header.e_shnum; ++i) {
    Elf64_Shdr section;
    std::memcpy(&section, &data[header.e_shoff + i * header.e_shentsize], sizeof section);
    if (section.sh_type != SHT_SYMTAB) continue;
    Elf64_Shdr strings;
    std::memcpy(&strings, &data[header.e_shoff + section.sh_link * header.e_shentsize], sizeof strings);
    for (uint64_t s = 0; s < section.sh_size / sizeof(Elf64_Sym); ++s) {
      Elf64_Sym symbol;
      std::memcpy(&symbol, &data[section.sh_offset + s * sizeof symbol], sizeof symbol);
      const char *name = reinterpret_cast<const char *>(&data[strings.sh_offset + symbol.st_name]);
      if (*name) image.symbols[name] = symbol.st_value;
    }
  }
  return true;
}

// HART
Hart::Snapshot Hart::save() const {
  Snapshot s;
  std::memcpy(s.x, x, sizeof x);
  std::memcpy(s.f, f, sizeof f);
  s.pc = pc;
  s.mstatus = mstatus;
  s.mtvec = mtvec;
  s.mepc = mepc;
  s.mcause = mcause;
  s.mtval = mtval;
  s.mscratch = mscratch;
  s.satp = satp;
  s.fcsr = fcsr;
  s.retired = retired;
  return s;
}

void Hart::restore(const Snapshot &s) {
  std::memcpy(x, s.x, sizeof x);
  std::memcpy(f, s.f, sizeof f);
  pc = s.pc;
  mstatus = s.mstatus;
  mtvec = s.mtvec;
  mepc = s.mepc;
  mcause = s.mcause;
  mtval = s.mtval;
  mscratch = s.mscratch;
  satp = s.satp;
  fcsr = s.fcsr;
  retired = s.retired;
  update_translation();
}

void Hart::update_translation() {
  mem.satp = satp;
  mem.translating = (mstatus & MSTATUS_MPRV) && ((mstatus & MSTATUS_MPP) != MSTATUS_MPP) && (satp >> 60) == 8;
}

void Hart::take_trap(uint64_t cause, uint64_t tval) {
  mepc = pc;
  mcause = cause;
  mtval = tval;
  const bool mie = mstatus & MSTATUS_MIE;
  mstatus = (mstatus & ~(MSTATUS_MIE | MSTATUS_MPIE)) | (mie ? MSTATUS_MPIE : 0);
  mstatus |= MSTATUS_MPP;
  pc = mtvec & ~3ull;
  update_translation();
}

Hart::Step Hart::scalar_trap(uint64_t cause, uint64_t tval) {
  if (scalar_trap_ready && !scalar_trap_ready()) return Step::STALLED;
  take_trap(cause, tval);
  return Step::TRAPPED;
}

bool Hart::raise(uint64_t cause, uint64_t tval, bool &stall) {
  if (scalar_trap(cause, tval) == Step::STALLED) stall = true;
  return false;
}

bool Hart::load(uint64_t va, unsigned size, uint64_t &value, bool &stall) {
  uint64_t pa;
  uint64_t cause = mem.translate(va, false, pa);
  if (cause == CAUSE_NONE && ((va & 0xfff) + size > 0x1000)) cause = CAUSE_LD_ACCESS;
  if (cause != CAUSE_NONE) return raise(cause, va, stall);
  if (scalar_access && !scalar_access(pa, false)) {
    stall = true;
    return false;
  }
  value = 0;
  for (unsigned b = 0; b < size; ++b) {
    uint8_t byte;
    if (!mem.read(pa + b, byte)) return raise(CAUSE_LD_ACCESS, va, stall);
    value |= uint64_t(byte) << (8 * b);
  }
  return true;
}

bool Hart::store(uint64_t va, unsigned size, uint64_t value, bool &stall) {
  uint64_t pa;
  uint64_t cause = mem.translate(va, true, pa);
  if (cause == CAUSE_NONE && ((va & 0xfff) + size > 0x1000)) cause = CAUSE_ST_ACCESS;
  if (cause != CAUSE_NONE) return raise(cause, va, stall);
  for (unsigned b = 0; b < size; ++b)
    if (!mem.contains(pa + b)) return raise(CAUSE_ST_ACCESS, va, stall);
  if (scalar_access && !scalar_access(pa, true)) {
    stall = true;
    return false;
  }
  for (unsigned b = 0; b < size; ++b) mem.write(pa + b, uint8_t(value >> (8 * b)));
  if (store_hook) store_hook(pa, size, value);
  if (pa == tohost && value != 0) {
    exited = true;
    exit_code = value >> 1;
  }
  return true;
}

bool Hart::csr(uint32_t insn, bool &stall) {
  const unsigned address = insn >> 20;
  const unsigned f3 = field(insn, 14, 12);
  const unsigned rd = field(insn, 11, 7);
  const unsigned rs1 = field(insn, 19, 15);
  const uint64_t operand = (f3 & 4) ? rs1 : x[rs1];
  const bool do_write = (f3 & 3) == 1 || rs1 != 0;

  uint64_t *target = nullptr;
  uint64_t old_value = 0;
  switch (address) {
    case 0x300: target = &mstatus; break;
    case 0x305: target = &mtvec; break;
    case 0x340: target = &mscratch; break;
    case 0x341: target = &mepc; break;
    case 0x342: target = &mcause; break;
    case 0x343: target = &mtval; break;
    case 0x180: target = &satp; break;
    case 0x003: target = &fcsr; break;
    case 0x001:
    case 0x002:
    case 0x301:
    case 0x304:
    case 0x344:
    case 0xF14: break;
    default:
      raise(CAUSE_ILLEGAL, insn, stall);
      return false;
  }

  switch (address) {
    case 0x001: old_value = fcsr & 0x1f; break;
    case 0x002: old_value = (fcsr >> 5) & 7; break;
    case 0x301: old_value = (2ull << 62) | 0x20112d; break;
    case 0x304:
    case 0x344:
    case 0xF14: old_value = 0; break;
    default: old_value = *target;
  }
  if (do_write) {
    uint64_t value = operand;
    if ((f3 & 3) == 2) value = old_value | operand;
    if ((f3 & 3) == 3) value = old_value & ~operand;
    switch (address) {
      case 0x300: mstatus = (mstatus & ~MSTATUS_WRITABLE) | (value & MSTATUS_WRITABLE); break;
      case 0x180:
        if ((value >> 60) == 0 || (value >> 60) == 8) satp = value & ~(0xffffull << 44);
        break;
      case 0x001: fcsr = (fcsr & ~0x1full) | (value & 0x1f); break;
      case 0x002: fcsr = (fcsr & 0x1f) | ((value & 7) << 5); break;
      case 0x003: fcsr = value & 0xff; break;
      case 0x341: mepc = value & ~3ull; break;
      default:
        if (target) *target = value;
    }
    update_translation();
  }
  if (rd) x[rd] = old_value;
  return true;
}

Hart::Step Hart::step() {
  if (exited) return Step::EXITED;
  if (!mem.contains(pc) || (pc & 3)) return scalar_trap(1, pc);
  uint32_t insn;
  std::memcpy(&insn, &mem.bytes[pc - RAM_BASE], 4);

  const unsigned opcode = insn & 0x7f;
  const unsigned rd = field(insn, 11, 7);
  const unsigned rs1 = field(insn, 19, 15);
  const unsigned rs2 = field(insn, 24, 20);
  const unsigned f3 = field(insn, 14, 12);
  const unsigned f7 = field(insn, 31, 25);
  const uint64_t a = x[rs1];
  const uint64_t b = x[rs2];
  const int64_t imm_i = sext(insn >> 20, 12);
  const int64_t imm_s = sext((field(insn, 31, 25) << 5) | field(insn, 11, 7), 12);
  const int64_t imm_b = sext((field(insn, 31, 31) << 12) | (field(insn, 7, 7) << 11) |
                                 (field(insn, 30, 25) << 5) | (field(insn, 11, 8) << 1),
                             13);
  const int64_t imm_u = sext(insn & 0xfffff000u, 32);
  const int64_t imm_j = sext((field(insn, 31, 31) << 20) | (field(insn, 19, 12) << 12) |
                                 (field(insn, 20, 20) << 11) | (field(insn, 30, 21) << 1),
                             21);

  uint64_t next = pc + 4;
  uint64_t result = 0;
  bool write_rd = false;
  bool stall = false;
  auto illegal = [&]() { return scalar_trap(CAUSE_ILLEGAL, insn); };

  // VECTOR
  if (RefModel::is_vector_insn(insn)) {
    if (!(mstatus & (3ull << 9))) return illegal();
    Operands ops;
    ops.rs1 = RefModel::reads_frs1(insn) ? f[rs1] : a;
    ops.rs2 = b;
    ops.frm = unsigned(fcsr >> 5) & 7;
    if (!vector) return illegal();
    const VectorReply reply = vector(insn, ops);
    if (reply.stall) return Step::STALLED;
    if (reply.trap) {
      take_trap(reply.cause, reply.tval);
      return Step::TRAPPED;
    }
    if (reply.has_scalar) {
      if ((insn & 0x707f) == 0x1057)
        f[rd] = reply.scalar;
      else if (rd)
        x[rd] = reply.scalar;
    }
    fcsr |= reply.fflags & 0x1f;
    mstatus |= 3ull << 9;
    pc = next;
    ++retired;
    return Step::RETIRED;
  }

  switch (opcode) {
    case 0x37: result = uint64_t(imm_u); write_rd = true; break;
    case 0x17: result = pc + uint64_t(imm_u); write_rd = true; break;
    case 0x6f:
      result = next;
      write_rd = true;
      next = pc + uint64_t(imm_j);
      break;
    case 0x67:
      result = next;
      write_rd = true;
      next = (a + uint64_t(imm_i)) & ~1ull;
      break;
    case 0x63: {
      bool taken = false;
      switch (f3) {
        case 0: taken = a == b; break;
        case 1: taken = a != b; break;
        case 4: taken = int64_t(a) < int64_t(b); break;
        case 5: taken = int64_t(a) >= int64_t(b); break;
        case 6: taken = a < b; break;
        case 7: taken = a >= b; break;
        default: return illegal();
      }
      if (taken) next = pc + uint64_t(imm_b);
      break;
    }
    case 0x03:
    case 0x07: {
      static const unsigned sizes[8] = {1, 2, 4, 8, 1, 2, 4, 0};
      if (opcode == 0x07 && f3 != 2 && f3 != 3) return illegal();
      if (sizes[f3] == 0) return illegal();
      uint64_t value;
      if (!load(a + uint64_t(imm_i), sizes[f3], value, stall)) return stall ? Step::STALLED : Step::TRAPPED;
      if (opcode == 0x07) {
        f[rd] = f3 == 2 ? (0xffffffff00000000ull | value) : value;
        break;
      }
      if (f3 < 3) value = uint64_t(sext(value, 8 * sizes[f3]));
      result = value;
      write_rd = true;
      break;
    }
    case 0x23:
    case 0x27: {
      if (opcode == 0x27 && f3 != 2 && f3 != 3) return illegal();
      if (f3 > 3) return illegal();
      const uint64_t value = opcode == 0x27 ? f[rs2] : b;
      if (!store(a + uint64_t(imm_s), 1u << f3, value, stall)) return stall ? Step::STALLED : Step::TRAPPED;
      break;
    }
    case 0x13:
    case 0x1b: {
      const bool word = opcode == 0x1b;
      const unsigned shamt = word ? field(insn, 24, 20) : field(insn, 25, 20);
      const uint64_t src = word ? uint64_t(sext(a, 32)) : a;
      switch (f3) {
        case 0: result = a + uint64_t(imm_i); break;
        case 1: result = word ? uint64_t(uint32_t(a) << shamt) : a << shamt; break;
        case 2: if (word) return illegal(); result = int64_t(a) < imm_i; break;
        case 3: if (word) return illegal(); result = a < uint64_t(imm_i); break;
        case 4: if (word) return illegal(); result = a ^ uint64_t(imm_i); break;
        case 5:
          if (field(insn, 30, 30))
            result = word ? uint64_t(int32_t(a) >> shamt) : uint64_t(int64_t(a) >> shamt);
          else
            result = word ? uint64_t(uint32_t(a) >> shamt) : a >> shamt;
          break;
        case 6: if (word) return illegal(); result = a | uint64_t(imm_i); break;
        case 7: if (word) return illegal(); result = a & uint64_t(imm_i); break;
      }
      (void)src;
      if (word) result = uint64_t(sext(result, 32));
      write_rd = true;
      break;
    }
    case 0x33:
    case 0x3b: {
      const bool word = opcode == 0x3b;
      if (f7 == 1) {
        const int64_t sa = word ? sext(a, 32) : int64_t(a);
        const int64_t sb = word ? sext(b, 32) : int64_t(b);
        const uint64_t ua = word ? uint32_t(a) : a;
        const uint64_t ub = word ? uint32_t(b) : b;
        const int64_t min = word ? INT32_MIN : INT64_MIN;
        switch (f3) {
          case 0: result = uint64_t(sa) * uint64_t(sb); break;
          case 1: if (word) return illegal(); result = uint64_t((__int128(sa) * __int128(sb)) >> 64); break;
          case 2:
            if (word) return illegal();
            result = uint64_t((__int128(sa) * static_cast<__int128>(static_cast<unsigned __int128>(ub))) >> 64);
            break;
          case 3:
            if (word) return illegal();
            result = uint64_t((static_cast<unsigned __int128>(ua) * ub) >> 64);
            break;
          case 4: result = sb == 0 ? ~0ull : (sa == min && sb == -1) ? uint64_t(sa) : uint64_t(sa / sb); break;
          case 5: result = ub == 0 ? ~0ull : ua / ub; break;
          case 6: result = sb == 0 ? uint64_t(sa) : (sa == min && sb == -1) ? 0 : uint64_t(sa % sb); break;
          case 7: result = ub == 0 ? ua : ua % ub; break;
        }
      } else if (f7 == 0 || f7 == 0x20) {
        const unsigned shamt = word ? (b & 31) : (b & 63);
        switch (f3) {
          case 0: result = f7 ? a - b : a + b; break;
          case 1: result = word ? uint64_t(uint32_t(a) << shamt) : a << shamt; break;
          case 2: if (word) return illegal(); result = int64_t(a) < int64_t(b); break;
          case 3: if (word) return illegal(); result = a < b; break;
          case 4: if (word) return illegal(); result = a ^ b; break;
          case 5:
            if (f7)
              result = word ? uint64_t(int32_t(a) >> shamt) : uint64_t(int64_t(a) >> shamt);
            else
              result = word ? uint64_t(uint32_t(a) >> shamt) : a >> shamt;
            break;
          case 6: if (word) return illegal(); result = a | b; break;
          case 7: if (word) return illegal(); result = a & b; break;
        }
        if ((f3 == 2 || f3 == 3 || f3 == 4 || f3 == 6 || f3 == 7) && f7) return illegal();
      } else {
        return illegal();
      }
      if (word) result = uint64_t(sext(result, 32));
      write_rd = true;
      break;
    }
    case 0x0f: break;
    case 0x53:
      // FP register moves only
      if (f7 == 0x78 && rs2 == 0 && f3 == 0) {
        f[rd] = 0xffffffff00000000ull | uint32_t(a);
      } else if (f7 == 0x79 && rs2 == 0 && f3 == 0) {
        f[rd] = a;
      } else if (f7 == 0x70 && rs2 == 0 && f3 == 0) {
        result = uint64_t(sext(f[rs1], 32));
        write_rd = true;
      } else if (f7 == 0x71 && rs2 == 0 && f3 == 0) {
        result = f[rs1];
        write_rd = true;
      } else {
        return illegal();
      }
      break;
    case 0x73:
      if (system && !system(insn)) return Step::STALLED;
      if (f3 == 0) {
        if (insn == 0x30200073) {
          next = mepc;
          const bool mpie = mstatus & MSTATUS_MPIE;
          mstatus = (mstatus & ~(MSTATUS_MIE | MSTATUS_MPP)) | (mpie ? MSTATUS_MIE : 0) | MSTATUS_MPIE;
          update_translation();
        } else if (f7 == 0x09 && rd == 0) {
          if (sfence && !sfence()) return Step::STALLED;
        } else if (insn == 0x10500073) {
        } else if (insn == 0x00000073) {
          return scalar_trap(11, 0);
        } else if (insn == 0x00100073) {
          return scalar_trap(3, pc);
        } else {
          return illegal();
        }
      } else if (f3 != 4) {
        if (!csr(insn, stall)) return stall ? Step::STALLED : Step::TRAPPED;
      } else {
        return illegal();
      }
      break;
    default: return illegal();
  }

  if (write_rd && rd) x[rd] = result;
  pc = next;
  ++retired;
  return exited ? Step::EXITED : Step::RETIRED;
}

}  // namespace pv
