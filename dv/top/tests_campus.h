#pragma once
#include <string>

namespace sbr {

// each prints one PASS or FAIL line under name and returns the exit code
int dispersion_test(int argc, char **argv, const std::string &name);
int latency_test(int argc, char **argv, const std::string &name);
int campus_registers_test(int argc, char **argv, const std::string &name);

}  // namespace sbr
