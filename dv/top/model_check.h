#pragma once
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "model/cdc.h"
#include "model/cdg.h"
#include "model/cpr.h"
#include "model/dmap.h"
#include "model/eq.h"
#include "model/eqa.h"
#include "model/fe.h"
#include "model/fs.h"
#include "model/foe.h"
#include "model/tr.h"
#include "probe.h"

namespace sbr {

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
  int eq_latency = 0;     // 0: as the equalizer document states
  int eq_load_lead = 2;   // cycles by which a tap load may precede the beat that uses it
  int cpr_latency = 19;   // foe_* to cpr_*
  int eqa_mode_delay = 0;

 private:
  Probe &probe(const std::string &name);
  bool need(Unit &u, std::initializer_list<const char *> names);
  void mismatch(Unit &u, const std::string &what, int64_t expected, int64_t seen, bool stop = true);
  std::array<std::vector<int>, 4> lanes(const char *prefix, const char *const *suffix, int count, int width);
  bool compare_lanes(Unit &u, const char *probe_prefix, const char *name_prefix, const char *item, int count, int width,
                     const std::array<std::vector<int>, 4> &expected);
  void check_fe(Unit &u);
  void check_tr(Unit &u);
  void check_eq(Unit &u);
  void check_foe(Unit &u);
  void check_cdc(Unit &u);
  void check_cdg(Unit &u);
  void check_cpr(Unit &u);
  void check_fs(Unit &u);
  void check_eqa(Unit &u);
  void check_dmap(Unit &u);
  model::SymbolBeat symbols(const char *prefix);

  Bench &bench_;
  int p_, w_, ntaps_;
  bool metro_;
  uint64_t cycle_ = 0;  // cycles since the datapath reset was released
  bool running_ = false;
  bool seen_reset_ = false;
  int tone_reported_ = 0;
  std::deque<int> mode_history_;
  std::map<std::string, Probe> probes_;
  std::vector<Unit> units_;
  std::unique_ptr<model::FrontEnd> fe_;
  std::unique_ptr<model::TimingRecovery> tr_;
  std::unique_ptr<model::Equalizer> eq_;
  std::unique_ptr<model::FreqOffset> foe_;
  std::unique_ptr<model::DispersionComp> cdc_;
  std::unique_ptr<model::CoefGen> cdg_;
  std::unique_ptr<model::CarrierPhase> cpr_;
  std::unique_ptr<model::FrameSync> fs_;
  std::unique_ptr<model::Adaptation> eqa_;
  std::unique_ptr<model::Demapper> dmap_;
};

}  // namespace sbr
