#pragma once
#include <string>

namespace sbr {

// monitor registers against the channel's true values
bool is_monitor_test(const std::string &test);
int run_monitor_test(const std::string &test, const std::string &name, int argc, char **argv);

}  // namespace sbr
