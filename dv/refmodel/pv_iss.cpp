#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <string>

#include "pv_hart.h"
#include "pv_refmodel.h"

using namespace pv;

namespace {

void usage() {
  std::fprintf(stderr,
               "usage: pv_iss [--build a|e] [--signature FILE] [--trace FILE] "
               "[--max-insns N] [--in-order-sum] program.elf\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char **argv) {
  std::string elf_path;
  std::string signature_path;
  std::string trace_path;
  uint64_t max_insns = 20000000;
  Config config = config_pv_a();
  bool in_order_sum = false;

  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--build" && i + 1 < argc) {
      const std::string build = argv[++i];
      if (build == "a") config = config_pv_a();
      else if (build == "e") config = config_pv_e();
      else usage();
    } else if (arg == "--signature" && i + 1 < argc) {
      signature_path = argv[++i];
    } else if (arg == "--trace" && i + 1 < argc) {
      trace_path = argv[++i];
    } else if (arg == "--in-order-sum") {
      in_order_sum = true;
    } else if (arg == "--max-insns" && i + 1 < argc) {
      max_insns = std::strtoull(argv[++i], nullptr, 0);
    } else if (!arg.empty() && arg[0] != '-' && elf_path.empty()) {
      elf_path = arg;
    } else {
      usage();
    }
  }
  if (elf_path.empty()) usage();

  config.float_sum_in_order = in_order_sum;

  // LOAD
  ElfImage image;
  std::string error;
  if (!load_elf(elf_path, image, error)) {
    std::fprintf(stderr, "pv_iss: %s\n", error.c_str());
    return 2;
  }
  Memory memory;
  for (const auto &segment : image.segments) {
    for (size_t b = 0; b < segment.second.size(); ++b) {
      if (!memory.write(segment.first + b, segment.second[b])) {
        std::fprintf(stderr, "pv_iss: segment outside RAM at %s\n", hex(segment.first + b).c_str());
        return 2;
      }
    }
  }
  for (const char *name : {"tohost", "begin_signature", "end_signature"}) {
    if (!image.symbols.count(name)) {
      std::fprintf(stderr, "pv_iss: symbol %s missing\n", name);
      return 2;
    }
  }

  // RUN
  RefModel model(config, memory);
  Hart hart(memory);
  hart.pc = image.entry;
  hart.tohost = image.symbols["tohost"];
  FILE *trace = trace_path.empty() ? nullptr : std::fopen(trace_path.c_str(), "w");

  hart.vector = [&](uint32_t insn, const Operands &ops) {
    const uint64_t vstart_before = model.vstart;
    const Outcome out = model.execute(insn, ops);
    if (trace)
      std::fprintf(trace, "%s %08x vl %llu vtype %s vstart %llu>%llu%s\n", hex(hart.pc).c_str(), insn,
                   (unsigned long long)model.vl, hex(model.vtype).c_str(), (unsigned long long)vstart_before,
                   (unsigned long long)model.vstart,
                   out.trap ? (" trap " + std::to_string(out.cause) + " " + hex(out.tval)).c_str() : "");
    VectorReply reply;
    reply.trap = out.trap;
    reply.cause = out.cause;
    reply.tval = out.tval;
    reply.has_scalar = out.has_scalar;
    reply.scalar = out.scalar;
    reply.fflags = out.fflags;
    return reply;
  };

  while (!hart.exited && hart.retired < max_insns) hart.step();
  if (trace) std::fclose(trace);

  if (!hart.exited) {
    std::fprintf(stderr, "pv_iss: no exit after %llu instructions, pc %s\n", (unsigned long long)max_insns,
                 hex(hart.pc).c_str());
    return 3;
  }

  // SIGNATURE
  if (!signature_path.empty()) {
    std::ofstream out(signature_path);
    const uint64_t begin = image.symbols["begin_signature"];
    const uint64_t end = image.symbols["end_signature"];
    for (uint64_t address = begin; address < end; address += 8) {
      uint64_t value = 0;
      memory.read_u64(address, value);
      char line[20];
      std::snprintf(line, sizeof line, "%016llx\n", (unsigned long long)value);
      out << line;
    }
  }
  return int(hart.exit_code & 0xff);
}
