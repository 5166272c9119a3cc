#pragma once
#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

#include "verilated.h"
#include "verilated_syms.h"

namespace sbr {

// read access to a public wire of sbr_top (the unit-boundary buses)
class Probe {
 public:
  Probe() = default;
  // the wires of sbr_top and of its generate blocks (the metro dispersion units sit in one)
  Probe(VerilatedContext *context, const std::string &name) : name_(name) {
    const VerilatedScope *top = context->scopeFind("TOP.sbr_top");
    if (top) var_ = top->varFind(name.c_str());
    const VerilatedScopeNameMap *scopes = context->scopeNameMap();
    if (var_ || !scopes) return;
    for (const auto &entry : *scopes) {
      const std::string scope_name = entry.first;
      if (scope_name.rfind("TOP.sbr_top.", 0) != 0) continue;
      if (scope_name.find('.', 12) != std::string::npos) continue;
      var_ = entry.second->varFind(name.c_str());
      if (var_) return;
    }
  }
  bool ok() const { return var_ != nullptr; }
  const std::string &name() const { return name_; }
  int bits() const { return var_ ? static_cast<int>(var_->entBits()) : 0; }

  uint64_t value() const {
    if (!var_) return 0;
    uint64_t v = 0;
    std::memcpy(&v, var_->datap(), std::min<size_t>(8, var_->entSize()));
    const int b = bits();
    return b >= 64 ? v : (v & ((uint64_t{1} << b) - 1));
  }

  // field k of width w, sign-extended when signed_field is set
  int64_t field(int k, int w, bool signed_field = true) const {
    if (!var_) return 0;
    const auto *bytes = static_cast<const uint8_t *>(var_->datap());
    const int lsb = k * w;
    uint64_t v = 0;
    for (int i = 0; i < w; ++i) {
      const int bit = lsb + i;
      if (bytes[bit / 8] >> (bit % 8) & 1) v |= uint64_t{1} << i;
    }
    if (signed_field && w < 64 && (v >> (w - 1) & 1)) return static_cast<int64_t>(v | (~uint64_t{0} << w));
    return static_cast<int64_t>(v);
  }

 private:
  std::string name_;
  const VerilatedVar *var_ = nullptr;
};

}  // namespace sbr
