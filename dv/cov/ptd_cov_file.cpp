// =============================================================================
// ptd_cov_file.cpp : unique coverage data file for each run
// =============================================================================

#include "verilated.h"

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <unistd.h>
#include <vector>

// Every run of a coverage build names its own data file in PTD_COV_DIR, so
// runs of one binary in one directory never overwrite each other. The file is
// created empty here and filled when the run ends, so an empty file marks a
// run that did not finish. The command line goes beside it for the report.
extern "C" void ptd_cov_file_open() {
    static bool named = false;
    if (named) return;
    named = true;

    const char* dir = std::getenv("PTD_COV_DIR");
    if (!dir || !*dir) return;

    std::string pattern = std::string(dir) + "/run_XXXXXX.dat";
    std::vector<char> name(pattern.begin(), pattern.end());
    name.push_back('\0');
    const int fd = mkstemps(name.data(), 4);
    if (fd < 0) {
        std::fprintf(stderr, "%%Error: cannot create a coverage file in %s\n", dir);
        std::exit(1);
    }
    close(fd);
    const std::string data_name(name.data());
    Verilated::threadContextp()->coverageFilename(data_name);

    // Command line, arguments separated by spaces
    std::ifstream cmdline("/proc/self/cmdline", std::ios::binary);
    std::string args((std::istreambuf_iterator<char>(cmdline)), std::istreambuf_iterator<char>());
    for (char& c : args) {
        if (c == '\0') c = ' ';
    }
    std::ofstream side(data_name.substr(0, data_name.size() - 4) + ".cmd");
    side << args << '\n';
}
