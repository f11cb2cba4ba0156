// ============================================================================
// rbd_tb_process.cpp : stack limit and coverage file of a simulation
// ============================================================================

#include <sys/resource.h>

#include "verilated.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr rlim_t STACK_BYTES = rlim_t{64} << 20;

#if VM_COVERAGE
void write_coverage(void*) { Verilated::threadContextp()->coveragep()->write(); }
#endif

}  // namespace

extern "C" void rbd_tb_process_setup() {
  // Verilator passes the floor model's 4 MB sample array by value and copies
  // it twice on the stack, past the usual 8 MB limit, so the limit is raised
  // here. The main thread's stack grows up to the limit in force when it
  // grows.
  struct rlimit stack;
  if (getrlimit(RLIMIT_STACK, &stack) == 0 && stack.rlim_cur != RLIM_INFINITY &&
      stack.rlim_cur < STACK_BYTES) {
    stack.rlim_cur = stack.rlim_max == RLIM_INFINITY || stack.rlim_max > STACK_BYTES ? STACK_BYTES
                                                                                     : stack.rlim_max;
    setrlimit(RLIMIT_STACK, &stack);
  }

  // A failing check ends the run in $fatal, which leaves main() before it
  // writes the coverage file, so the file is also written on that exit
#if VM_COVERAGE
  Verilated::addExitCb(write_coverage, nullptr);
#endif
}
