#pragma once
#include <string>

namespace sbr {

bool is_accuracy_test(const std::string &test);
int run_accuracy_test(const std::string &test, const std::string &name, int argc, char **argv);

}  // namespace sbr
