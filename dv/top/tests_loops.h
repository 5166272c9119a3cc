#pragma once
#include <string>

namespace sbr {

int loops_test(int argc, char **argv, const std::string &name);

}  // namespace sbr
