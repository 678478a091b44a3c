// $finish of the coverage builds, which names the coverage database of the run before main writes it.
#include <limits.h>
#include <unistd.h>

#include <string>

#include "verilated.h"

namespace {

// A run with +dump=<folder> writes <folder>/coverage.dat. Other runs write coverage_seed<N>.dat
// beside the executable, so the seeds of one testbench keep files of their own.
std::string coverage_file(VerilatedContext* contextp) {
    const std::string dump = contextp->commandArgsPlusMatch("dump=");
    if (!dump.empty()) return dump.substr(std::string("+dump=").size()) + "/coverage.dat";

    const std::string seed_arg = contextp->commandArgsPlusMatch("verilator+seed+");
    const std::string seed
        = seed_arg.empty() ? "0" : seed_arg.substr(std::string("+verilator+seed+").size());
    char exe[PATH_MAX];
    const ssize_t length = readlink("/proc/self/exe", exe, sizeof(exe) - 1);
    std::string folder = length > 0 ? std::string(exe, length) : std::string("./run");
    folder = folder.substr(0, folder.rfind('/'));
    return folder + "/coverage_seed" + seed + ".dat";
}

}  // namespace

// Replaces the library's vl_finish (built with VL_USER_FINISH). A name given by
// +verilator+coverage+file+ is kept.
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    (void)hier;
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (std::string(contextp->commandArgsPlusMatch("verilator+coverage+file+")).empty()) {
        contextp->coverageFilename(coverage_file(contextp));
    }
    VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
    contextp->gotFinish(true);
}
