#include "ber.h"

#include <cmath>
#include <cstdio>

namespace sbr {

static double qfunc(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

double theory_ber(Modulation mod, double esn0_db) {
  const double esn0 = std::pow(10.0, esn0_db / 10.0);
  if (mod == kQpsk) return qfunc(std::sqrt(esn0));
  const double a = std::sqrt(esn0 / 5.0);
  return (3.0 * qfunc(a) + 2.0 * qfunc(3.0 * a) - qfunc(5.0 * a)) / 4.0;
}

double theory_esn0_db(Modulation mod, double ber) {
  double lo = -10.0, hi = 40.0;
  for (int i = 0; i < 100; ++i) {
    const double mid = 0.5 * (lo + hi);
    if (theory_ber(mod, mid) > ber)
      lo = mid;
    else
      hi = mid;
  }
  return 0.5 * (lo + hi);
}

uint64_t BerMeter::count_errors(const RxFrame &rx, const Frame &tx, bool swap) const {
  uint64_t errors = 0;
  for (int pol = 0; pol < 2; ++pol) {
    const auto &llr = rx.llr[swap ? 1 - pol : pol];
    const auto &bits = tx.data_bits[pol];
    if (llr.size() != bits.size()) return UINT64_MAX;
    for (size_t i = 0; i < bits.size(); ++i) errors += static_cast<uint64_t>((llr[i] < 0) != (bits[i] != 0));
  }
  return errors;
}

int BerMeter::search(const RxFrame &rx, uint64_t *errors, bool *swapped) const {
  int best = -1;
  uint64_t best_errors = UINT64_MAX;
  for (size_t i = 0; i < tx_.size(); ++i) {
    for (bool swap : {false, true}) {
      const uint64_t e = count_errors(rx, tx_[i], swap);
      if (e < best_errors) {
        best_errors = e;
        best = static_cast<int>(i);
        *swapped = swap;
      }
    }
  }
  *errors = best_errors;
  return best;
}

void BerMeter::frame(const RxFrame &rx) {
  const uint64_t nbits = rx.llr[0].size() + rx.llr[1].size();
  const uint64_t limit = nbits / 5;
  uint64_t e = UINT64_MAX;
  int index = -1;

  if (aligned_ && next_index_ < static_cast<int>(tx_.size())) {
    e = count_errors(rx, tx_[next_index_], false);
    if (e <= limit) index = next_index_;
  }
  if (index < 0) {
    bool swapped = false;
    uint64_t best = 0;
    const int found = search(rx, &best, &swapped);
    if (found >= 0 && best <= limit && !swapped) {
      if (aligned_) {
        ++breaks_;
        char buf[128];
        std::snprintf(buf, sizeof buf, "frame %u followed by frame %u", tx_[next_index_ - 1].number,
                      tx_[found].number);
        if (note_.empty()) note_ = buf;
      }
      index = found;
      e = best;
    } else {
      ++unmatched_;
      if (note_.empty()) {
        // error rate of each bit position against the best candidate, to tell a map error from noise
        std::string per_bit;
        const int bps = rx.mod ? 4 : 2;
        if (found >= 0 && tx_[found].data_bits[0].size() == rx.llr[0].size()) {
          for (int k = 0; k < bps; ++k) {
            uint64_t e = 0, n = 0;
            for (int pol = 0; pol < 2; ++pol)
              for (size_t i = k; i < rx.llr[pol].size(); i += bps, ++n)
                e += static_cast<uint64_t>((rx.llr[swapped ? 1 - pol : pol][i] < 0) != (tx_[found].data_bits[pol][i] != 0));
            char b[16];
            std::snprintf(b, sizeof b, " b%d %.3f", k, static_cast<double>(e) / static_cast<double>(n));
            per_bit += b;
          }
        }
        char buf[200];
        std::snprintf(buf, sizeof buf, "frame matches no transmitted frame (best BER %.3f%s,%s)",
                      found >= 0 ? static_cast<double>(best) / nbits : 1.0,
                      swapped ? " with polarizations swapped" : "", per_bit.c_str());
        note_ = buf;
      }
      return;
    }
  }

  const Frame &tx = tx_[index];
  if (!aligned_) first_number_ = tx.number;
  aligned_ = true;
  next_index_ = index + 1;
  frame_log.emplace_back(tx.number, rx.mod);
  if (rx.mod != static_cast<int>(tx.mod)) ++mod_errors_;
  if (seen_++ < skip_) return;
  bits_ += nbits;
  errors_ += e;
  ++measured_;
}

}  // namespace sbr
