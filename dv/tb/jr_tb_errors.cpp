// Simulator hooks for the testbench: assertion count and a quiet exit
#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" int jr_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// Ends the run so that the summary line stays the last line of the log
extern "C" void jr_tb_finish(int code) {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
    std::fflush(stdout);
    std::fflush(stderr);
    std::exit(code);
}
