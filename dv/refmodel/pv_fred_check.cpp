#include <cstdio>
#include <iostream>
#include <string>

#include "pv_refmodel.h"

using namespace pv;

namespace {

class NoMemory : public MemPort {
 public:
  uint64_t translate(uint64_t, bool, uint64_t &) override { return CAUSE_LD_ACCESS; }
  bool read(uint64_t, uint8_t &) override { return false; }
  bool write(uint64_t, uint8_t) override { return false; }
};

constexpr unsigned VD = 2, VS1 = 4, VS2 = 8;

}  // namespace

// One reduction per input line: build, funct6, SEW, LMUL code, vl, vm, frm,
// old vd[0], vs1[0], the mask bits as one hex number, then vl elements.
int main() {
  NoMemory memory;
  std::string build;
  unsigned funct6 = 0, sew = 0, lmul = 0, vm = 0, frm = 0;
  uint64_t vl = 0, old = 0, start = 0;
  std::string mask;
  while (std::cin >> build >> std::hex >> funct6 >> std::dec >> sew >> lmul >> vl >> vm >> frm >> std::hex >> old >>
         start >> mask) {
    RefModel model(build == "e" ? config_pv_e() : config_pv_a(), memory);
    const bool widening = funct6 == 0x31 || funct6 == 0x33;
    const unsigned result_width = widening ? 2 * sew : sew;
    model.vtype = ((__builtin_ctz(sew) - 3) << 3) | lmul;
    model.vl = vl;
    for (uint64_t i = 0; i < vl; ++i) {
      uint64_t value = 0;
      std::cin >> value;
      model.set_element(VS2, i, sew, value);
    }
    std::cin >> std::dec;
    for (size_t digit = 0; digit < mask.size(); ++digit) {
      const unsigned nibble = std::stoul(mask.substr(mask.size() - 1 - digit, 1), nullptr, 16);
      for (unsigned bit = 0; bit < 4; ++bit) model.set_mask_bit(0, 4 * digit + bit, (nibble >> bit) & 1);
    }
    model.set_element(VD, 0, result_width, old);
    model.set_element(VS1, 0, result_width, start);

    const uint32_t insn = (funct6 << 26) | (vm << 25) | (VS2 << 20) | (VS1 << 15) | (1u << 12) | (VD << 7) | 0x57;
    Operands ops;
    ops.frm = frm;
    const Outcome out = model.execute(insn, ops);
    if (out.trap) std::printf("trap %llu\n", (unsigned long long)out.cause);
    else std::printf("%llx %x\n", (unsigned long long)model.element(VD, 0, result_width), out.fflags);
  }
  return 0;
}
