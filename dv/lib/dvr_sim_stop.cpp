// $stop and $fatal with the coverage data written first
#include "verilated.h"
#include "verilated_cov.h"

// Built with -DVL_USER_STOP, this replaces the runtime's own vl_stop. A failing
// case then still leaves the coverage it gathered up to its stop, and the exit
// code stays 1 as before.
void vl_stop(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    VerilatedContext* const context = Verilated::threadContextp();
    if (context->gotFinish() && !context->executingFinal()) return;
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    vl_fatal(filename, linenum, hier, "Verilog $stop");
}
