// Coverage data of one simulation context

#pragma once

#include <verilated.h>

#if VM_COVERAGE
#include <verilated_cov.h>

#include <cstdlib>
#include <string>

#include <unistd.h>
#endif

namespace cg_cover {

// Write the counts of one context to a file of its own in CG_COVERAGE_DIR
// A test can build several contexts in turn, and each write replaces the file it names, so
// every context gets the process number and a sequence number in its file name.
inline void write(VerilatedContext &context) {
#if VM_COVERAGE
  static int sequence = 0;
  const char *folder = std::getenv("CG_COVERAGE_DIR");
  const std::string path = std::string(folder && *folder ? folder : ".") + "/coverage_" +
                           std::to_string(getpid()) + "_" + std::to_string(sequence++) + ".dat";
  context.coveragep()->write(path);
#else
  (void)context;
#endif
}

}  // namespace cg_cover
