#pragma once
#include <cstdlib>
#include <map>
#include <string>

namespace sbr {

// +key=value and +flag arguments of the command line, Verilator's own left out
class PlusArgs {
 public:
  PlusArgs(int argc, char **argv) {
    for (int i = 1; i < argc; ++i) {
      const std::string s = argv[i];
      if (s.empty() || s[0] != '+' || s.rfind("+verilator", 0) == 0) continue;
      const auto eq = s.find('=');
      if (eq == std::string::npos)
        values_[s.substr(1)] = "1";
      else
        values_[s.substr(1, eq - 1)] = s.substr(eq + 1);
    }
  }

  bool has(const std::string &key) const { return values_.count(key) != 0; }

  std::string get(const std::string &key, const std::string &fallback) const {
    auto it = values_.find(key);
    return it == values_.end() ? fallback : it->second;
  }

  double num(const std::string &key, double fallback) const {
    auto it = values_.find(key);
    return it == values_.end() ? fallback : std::atof(it->second.c_str());
  }

 private:
  std::map<std::string, std::string> values_;
};

}  // namespace sbr
