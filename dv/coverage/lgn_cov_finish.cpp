// Coverage database written at $finish.
#include "verilated.h"
#include "verilated_cov.h"

// Verilator 5.052 deletes every hierarchical block's model in the final processes, and
// the generated main writes the coverage database after them, from freed counters. The
// database is written here instead, while the slice models still exist, and main's own
// write then goes to /dev/null.
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    (void)hier;
    VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (!contextp->gotFinish()) {
        contextp->coveragep()->write();
        contextp->coveragep()->clear();
        contextp->coverageFilename("/dev/null");
    }
    contextp->gotFinish(true);
}
