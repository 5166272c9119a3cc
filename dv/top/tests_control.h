#pragma once
#include <string>

namespace sbr {

// resets, reconfiguration under traffic, commits and acquisition at the top level
bool is_control_test(const std::string &test);
int run_control_test(const std::string &test, const std::string &name, int argc, char **argv);

}  // namespace sbr
