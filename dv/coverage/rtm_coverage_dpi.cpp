// Coverage data of a failing run

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Write the coverage file before $fatal ends the run, because only a run that
// reaches $finish writes it by itself
extern "C" void rtm_coverage_save() {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
}
