#pragma once
#include <string>

namespace sbr {

// polarization singularity and cycle slips at the top level
bool is_corner_test(const std::string &test);
int run_corner_test(const std::string &test, const std::string &name, int argc, char **argv);

}  // namespace sbr
