// Coverage data writer for C++ testbenches

#pragma once

#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace ftd {

// Write the points of the context's model, then forget them. Call it before
// the model is deleted, because the context keeps pointers to its counters.
// Every write after the first goes to a numbered file, because a write
// replaces the file. A context made without the arguments takes the file
// name given to Verilated::commandArgs.
inline void write_coverage(VerilatedContext* context) {
#if VM_COVERAGE
  static int written = 0;
  std::string name = context->coverageFilename();
  if (name == "coverage.dat") name = Verilated::defaultContextp()->coverageFilename();
  if (written > 0) {
    const std::string::size_type dot = name.rfind(".dat");
    const std::string number = "." + std::to_string(written + 1);
    name.insert(dot == std::string::npos ? name.size() : dot, number);
  }
  ++written;
  context->coveragep()->write(name);
  context->coveragep()->clear();
#else
  (void)context;
#endif
}

}  // namespace ftd
