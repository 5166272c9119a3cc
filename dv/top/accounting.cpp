#include "accounting.h"

#include <cstdio>

#include "regs.h"

namespace sbr {

namespace {

// symbols whose hard decision differs from the transmitted bits
std::vector<int> symbol_errors(const RxFrame &rx, const Frame &tx, int pol, int shift) {
  const int bps = rx.mod ? 4 : 2;
  const auto &llr = rx.llr[pol];
  const auto &bits = tx.data_bits[pol];
  std::vector<int> wrong;
  const int symbols = static_cast<int>(llr.size()) / bps;
  for (int s = 0; s < symbols; ++s) {
    const int t = s + shift;
    if (t < 0 || t >= static_cast<int>(bits.size()) / bps) continue;
    bool bad = false;
    for (int k = 0; k < bps; ++k) bad = bad || ((llr[s * bps + k] < 0) != (bits[t * bps + k] != 0));
    if (bad) wrong.push_back(s);
  }
  return wrong;
}

uint64_t count_bit_errors(const RxFrame &rx, const Frame &tx) {
  uint64_t errors = 0;
  for (int pol = 0; pol < 2; ++pol) {
    const auto &llr = rx.llr[pol];
    const auto &bits = tx.data_bits[pol];
    if (llr.size() != bits.size()) return UINT64_MAX;
    for (size_t i = 0; i < bits.size(); ++i) errors += static_cast<uint64_t>((llr[i] < 0) != (bits[i] != 0));
  }
  return errors;
}

}  // namespace

void SymbolAccount::fail(const std::string &what) {
  if (error_.empty()) error_ = what;
}

int SymbolAccount::search(const RxFrame &rx) const {
  const uint64_t limit = (rx.llr[0].size() + rx.llr[1].size()) / 5;
  int best = -1;
  uint64_t best_errors = UINT64_MAX;
  for (size_t i = last_index_ + 1; i < tx_.size(); ++i) {
    const uint64_t e = count_bit_errors(rx, tx_[i]);
    if (e < best_errors) {
      best_errors = e;
      best = static_cast<int>(i);
    }
  }
  return best_errors <= limit ? best : -1;
}

// where the hard decisions first part from the transmitter, and whether a shift explains the rest
std::string SymbolAccount::describe(const RxFrame &rx, const Frame &tx, int *shift_found) const {
  char buf[256];
  if (shift_found) *shift_found = 0;
  for (int pol = 0; pol < 2; ++pol) {
    const auto wrong = symbol_errors(rx, tx, pol, 0);
    if (wrong.empty()) continue;
    const int first = wrong.front();
    int best_shift = 0;
    size_t best_count = wrong.size();
    for (int shift = -3; shift <= 3; ++shift) {
      if (shift == 0) continue;
      size_t count = 0;
      for (int s : symbol_errors(rx, tx, pol, shift))
        if (s >= first + 3) ++count;
      if (count * 4 < best_count) {
        best_count = count;
        best_shift = shift;
      }
    }
    std::snprintf(buf, sizeof buf, "pol %c: %zu symbol errors from data symbol %d", pol ? 'Y' : 'X', wrong.size(),
                  first);
    std::string text = buf;
    if (best_shift) text += ", the rest matches with a shift of " + std::to_string(best_shift) + " symbols";
    if (shift_found) *shift_found = best_shift;
    return text;
  }
  return "no symbol errors";
}

void SymbolAccount::frame(const RxFrame &rx) {
  if (failed()) return;
  if (paused_) {
    ++dropped_;
    return;
  }
  char buf[400];
  int index = -1;
  bool after_gap = false;

  if (last_index_ >= 0 && !gap_allowed_) {
    index = last_index_ + 1;
    if (index >= static_cast<int>(tx_.size())) {
      fail("frame after the end of the transmitted record");
      return;
    }
    const uint64_t limit = (rx.llr[0].size() + rx.llr[1].size()) / 5;
    if (rx.mod == static_cast<int>(tx_[index].mod) && count_bit_errors(rx, tx_[index]) > limit) {
      const int found = search(rx);
      if (found >= 0) {
        std::snprintf(buf, sizeof buf, "frame %u followed by frame %u (%d frames lost)", tx_[last_index_].number,
                      tx_[found].number, found - last_index_ - 1);
        fail(buf);
        return;
      }
    }
  } else {
    index = search(rx);
    if (index < 0) {
      std::snprintf(buf, sizeof buf, "frame %llu (%s, %zu LLRs) matches no transmitted frame after frame %d",
                    static_cast<unsigned long long>(frames_), rx.mod ? "16QAM" : "QPSK", rx.llr[0].size(),
                    last_number());
      fail(buf);
      return;
    }
    after_gap = true;
    if (last_index_ >= 0 && index != last_index_ + 1) ++gaps_;
    gap_allowed_ = false;
  }

  const Frame &tx = tx_[index];
  if (rx.mod != static_cast<int>(tx.mod)) {
    std::snprintf(buf, sizeof buf, "frame %u received as %s, transmitted as %s", tx.number, rx.mod ? "16QAM" : "QPSK",
                  tx.mod ? "16QAM" : "QPSK");
    fail(buf);
    return;
  }
  const uint64_t errors = count_bit_errors(rx, tx);
  if (!after_gap && errors) {
    int shift = 0;
    const std::string where = describe(rx, tx, &shift);
    if (shift || errors > static_cast<uint64_t>(max_frame_errors)) {
      std::snprintf(buf, sizeof buf, "frame %u (%s): %llu bit errors, %s", tx.number, tx.mod ? "16QAM" : "QPSK",
                    static_cast<unsigned long long>(errors), where.c_str());
      fail(buf);
    }
  }
  const int window = window_of && !after_gap ? window_of(tx.number) : -1;
  if (window >= 0) {
    window_bits[window][tx.mod] += rx.llr[0].size() + rx.llr[1].size();
    window_errors[window][tx.mod] += errors;
  }
  last_index_ = index;
  numbers.push_back(tx.number);
  ++frames_;
  ++mod_frames_[rx.mod & 1];
  if (!after_gap) {
    bits_ += rx.llr[0].size() + rx.llr[1].size();
    bit_errors_ += errors;
  }
}

uint32_t read_slips(Bench &b) { return b.read(reg::kCntCprFs) & 0xffff; }

}  // namespace sbr
