#pragma once
#include <cmath>
#include <cstdio>
#include <string>

namespace sbr {

class Checker {
 public:
  explicit Checker(std::string name) : name_(std::move(name)) {}

  void expect(bool ok, const std::string &what) {
    if (!ok && first_failure_.empty()) first_failure_ = what;
    if (!ok) std::fprintf(stderr, "%s: %s\n", name_.c_str(), what.c_str());
  }

  void near(double seen, double expected, double tolerance, const std::string &what) {
    char buf[256];
    std::snprintf(buf, sizeof buf, "%s: expected %.6g, seen %.6g, tolerance %.3g", what.c_str(), expected, seen,
                  tolerance);
    expect(std::fabs(seen - expected) <= tolerance, buf);
  }

  int finish() const {
    if (first_failure_.empty()) {
      std::printf("PASS %s\n", name_.c_str());
      return 0;
    }
    std::printf("FAIL %s (%s)\n", name_.c_str(), first_failure_.c_str());
    return 1;
  }

 private:
  std::string name_;
  std::string first_failure_;
};

}  // namespace sbr
