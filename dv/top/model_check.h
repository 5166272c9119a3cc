#pragma once
#include <array>
#include <deque>
#include <initializer_list>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "cdc.h"
#include "cdg.h"
#include "cpr.h"
#include "dmap.h"
#include "eq.h"
#include "eqa.h"
#include "fe.h"
#include "foe.h"
#include "fs.h"
#include "probe.h"
#include "sbr_model.h"
#include "tr.h"

namespace sbr {

// reads the public wires of sbr_top into the bus types of the model
class BusReader {
 public:
  BusReader(Bench &bench, int p, int ntaps) : bench_(bench), p_(p), w_(p + 1), ntaps_(ntaps) {}
  Probe &probe(const std::string &name);
  std::string missing(std::initializer_list<const char *> names);
  bool flag(const char *name) { return probe(name).value() != 0; }
  int64_t number(const char *name) { return static_cast<int64_t>(probe(name).value()); }
  int64_t signed_number(const char *name) { return probe(name).field(0, probe(name).bits()); }

  std::array<std::vector<int>, 4> lanes(const std::string &prefix, int count, int width);
  sbr_model::SampleWord samples(const std::string &prefix);
  sbr_model::TrBeat tr_beat();
  sbr_model::SymBeat symbols(const std::string &prefix);
  sbr_model::Grid grid();
  sbr_model::CommitBus commit();
  sbr_model::TapSet taps();
  std::vector<int> foe_phase();
  sbr_model::LlrBeat llr_beat();
  static int llr_field(const sbr_model::LlrBeat &beat, int k);

 private:
  Bench &bench_;
  int p_, w_, ntaps_;
  std::map<std::string, Probe> probes_;
};

// runs each unit model on the design's own input bus of that unit and compares its output bus
class ModelCheck {
 public:
  ModelCheck(Bench &bench, int p, int ntaps, bool metro);
  void sample();
  struct Unit {
    std::string name;
    bool active = true;
    std::string failure;
    std::vector<std::string> notes;  // later mismatches
    uint64_t beats = 0;
  };
  const std::vector<Unit> &units() const { return units_; }
  const Unit *unit(const std::string &name) const;
  // the listed units are compared and the others are left out
  void select(std::initializer_list<const char *> names);
  void select(const std::vector<std::string> &names);
  const sbr_model::Tr *tr_model() const { return tr_.get(); }
  int eqa_mode_delay = 0;

 private:
  bool need(Unit &u, std::initializer_list<const char *> names);
  void mismatch(Unit &u, const std::string &what, int64_t expected, int64_t seen, bool stop = true);
  bool compare_lanes(Unit &u, const char *probe_prefix, const char *name_prefix, const char *item, int count,
                     int width, const std::array<std::vector<int>, 4> &expected);
  bool compare_symbols(Unit &u, const char *prefix, const sbr_model::SymBeat &expected);
  void check_fe(Unit &u);
  void check_cdc(Unit &u);
  void check_cdg(Unit &u);
  void check_tr(Unit &u);
  void check_eq(Unit &u);
  void check_eqa(Unit &u);
  void check_foe(Unit &u);
  void check_cpr(Unit &u);
  void check_fs(Unit &u);
  void check_dmap(Unit &u);

  Bench &bench_;
  BusReader bus_;
  int p_, w_, ntaps_;
  bool metro_;
  uint64_t cycle_ = 0;  // cycles since the datapath reset was released
  bool running_ = false;
  bool seen_reset_ = false;
  int tone_reported_ = 0;
  std::deque<int> mode_history_;
  std::vector<Unit> units_;

  // coefficient bins written since reset, and the cycle in which each bank was first complete
  std::array<std::array<bool, 256>, 2> written_{};
  std::array<int64_t, 2> complete_at_{};

  std::unique_ptr<sbr_model::Fe> fe_;
  std::unique_ptr<sbr_model::Cdc> cdc_;
  std::unique_ptr<sbr_model::Cdg> cdg_;
  std::unique_ptr<sbr_model::Tr> tr_;
  std::unique_ptr<sbr_model::Eq> eq_;
  std::unique_ptr<sbr_model::Eqa> eqa_;
  std::unique_ptr<sbr_model::Foe> foe_;
  std::unique_ptr<sbr_model::Cpr> cpr_;
  std::unique_ptr<sbr_model::Fs> fs_;
  std::unique_ptr<sbr_model::Dmap> dmap_;
};

// runs the closed-loop model on the ADC samples and control outputs of the design and compares
// every LLR beat of the output port
class ChainCheck {
 public:
  ChainCheck(Bench &bench, int p, int variant);
  void sample();
  bool failed() const { return !failure_.empty(); }
  const std::string &failure() const { return failure_; }
  uint64_t beats() const { return beats_; }
  uint64_t frames() const { return frames_; }
  const sbr_model::Outputs &model() const { return rx_.out(); }
  const sbr_model::Receiver &receiver() const { return rx_; }
  // datapath cycle in which a unit boundary first differed from the model, -1 if never
  int64_t first_difference(const std::string &boundary) const;

 private:
  void read_controls(sbr_model::Controls &ctl);
  void compare_boundaries(const sbr_model::Outputs &o);
  void note_boundary(int k, bool differs);
  bool same_symbols(const char *prefix, const sbr_model::SymBeat &expected);
  void check_port(const sbr_model::Outputs &o);

  Bench &bench_;
  BusReader bus_;
  int p_, w_, variant_;
  sbr_model::Receiver rx_;
  bool running_ = false;
  bool seen_reset_ = false;
  uint64_t cycle_ = 0;
  uint64_t beats_ = 0;
  uint64_t frames_ = 0;
  std::string failure_;
  std::vector<std::string> boundary_names_;
  std::vector<int64_t> first_diff_;
};

}  // namespace sbr
