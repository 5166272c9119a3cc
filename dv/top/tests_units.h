#pragma once
#include <string>

namespace sbr {

bool is_unit_test(const std::string &test);
int run_unit_test(const std::string &test, const std::string &name, int argc, char **argv);

}  // namespace sbr
