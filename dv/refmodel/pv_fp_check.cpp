#include <iostream>
#include <string>

// The arithmetic helpers have internal linkage, so the checker takes them in
// by inclusion.
#include "pv_refmodel_fp.cpp"

using namespace pv;

int main() {
  std::string op;
  unsigned width = 0;
  unsigned mode = 0;
  uint64_t a = 0, b = 0, c = 0;
  while (std::cin >> op >> width >> mode >> std::hex >> a >> b >> c >> std::dec) {
    const Format &f = format_of(width);
    unsigned flags = 0;
    uint64_t result = 0;
    if (op == "add") result = add(f, a, b, mode, flags);
    else if (op == "sub") result = add(f, a, negate(f, b), mode, flags);
    else if (op == "mul") result = multiply(f, a, b, mode, flags);
    else if (op == "div") result = divide(f, a, b, mode, flags);
    else if (op == "sqrt") result = square_root(f, a, mode, flags);
    else if (op == "fma") result = fused(f, a, b, c, mode, flags);
    else if (op == "f2i") result = to_integer(f, a, true, width, mode, flags);
    else if (op == "f2u") result = to_integer(f, a, false, width, mode, flags);
    else if (op == "i2f") result = from_integer(f, a, true, width, mode, flags);
    else if (op == "u2f") result = from_integer(f, a, false, width, mode, flags);
    else if (op == "f2f") result = convert(f, width == 64 ? FP32 : FP64, a, mode, flags);
    else {
      std::cerr << "pv_fp_check: unknown operation " << op << "\n";
      return 2;
    }
    std::cout << std::hex << result << " " << flags << std::dec << "\n";
  }
  return 0;
}
