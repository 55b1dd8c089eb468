#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"

// give every run its own data file, because a test target may run several
// binaries or seeds from one directory and would overwrite coverage.dat
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    (void)hier;
    VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (const char* const dir = std::getenv("MAR_COVERAGE_DIR")) {
        contextp->coverageFilename(std::string{dir} + "/run" + std::to_string(getpid()) + ".dat");
    }
    contextp->gotFinish(true);
}
