// Coverage database writer for the bound tv_coverage_flush module
#include <cstdlib>
#include <string>
#include <unistd.h>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

bool written = false;

void write_coverage(void* data) {
  if (written) return;
  written = true;
  VerilatedContext* context = static_cast<VerilatedContext*>(data);

  // One file per run, since a test may run several binaries. Without a folder
  // the data goes nowhere, which keeps the generated main from writing
  // coverage.dat into the working directory.
  std::string path = "/dev/null";
  const char* folder = std::getenv("TV_COVERAGE_DIR");
  if (folder && *folder) {
    std::string pattern = std::string(folder) + "/run_XXXXXX.dat";
    int fd = mkstemps(&pattern[0], 4);
    if (fd < 0) {
      VL_PRINTF("%%Error: cannot create a coverage file in %s\n", folder);
      std::exit(1);
    }
    close(fd);
    path = pattern;
  }
  context->coverageFilename(path);
  context->coveragep()->write(path);
}

// The C++ testbenches make their own context, so take the one of the calling model
VerilatedContext* caller_context() {
  return static_cast<const VerilatedScope*>(svGetScope())->contextp();
}

}  // namespace

// A failed assertion or $fatal exits through the exit callbacks without
// running final blocks, and the run's coverage is still wanted then
extern "C" void tv_coverage_arm() { Verilated::addExitCb(write_coverage, caller_context()); }

extern "C" void tv_coverage_write() { write_coverage(caller_context()); }
