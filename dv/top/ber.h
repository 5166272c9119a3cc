#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "channel/channel.h"
#include "llr_sink.h"

namespace sbr {

// matches received frames to transmitted frames and counts bit errors
class BerMeter {
 public:
  BerMeter(const std::vector<Frame> &frames, int skip_frames) : tx_(frames), skip_(skip_frames) {}

  void frame(const RxFrame &rx);

  uint64_t bits() const { return bits_; }
  uint64_t errors() const { return errors_; }
  double ber() const { return bits_ ? static_cast<double>(errors_) / static_cast<double>(bits_) : 1.0; }
  bool aligned() const { return aligned_; }
  uint64_t frames_measured() const { return measured_; }
  uint64_t unmatched() const { return unmatched_; }
  uint64_t sequence_breaks() const { return breaks_; }
  uint64_t modulation_errors() const { return mod_errors_; }
  int first_frame_number() const { return first_number_; }
  const std::string &note() const { return note_; }
  std::vector<std::pair<uint16_t, int>> frame_log;  // frame number, modulation seen

 private:
  uint64_t count_errors(const RxFrame &rx, const Frame &tx, bool swap) const;
  int search(const RxFrame &rx, uint64_t *errors, bool *swapped) const;

  const std::vector<Frame> &tx_;
  int skip_;
  bool aligned_ = false;
  int next_index_ = -1;
  int seen_ = 0;
  int first_number_ = -1;
  uint64_t bits_ = 0;
  uint64_t errors_ = 0;
  uint64_t measured_ = 0;
  uint64_t unmatched_ = 0;
  uint64_t breaks_ = 0;
  uint64_t mod_errors_ = 0;
  std::string note_;
};

double theory_ber(Modulation mod, double esn0_db);
double theory_esn0_db(Modulation mod, double ber);

}  // namespace sbr
