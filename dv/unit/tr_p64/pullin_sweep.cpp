// pull-in of the Tr class of the reference model from reset at the DP-QPSK operating point, on the
// source of the unit tests, for every seed of a list and every offset and start phase of tr_p64
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include <sys/wait.h>
#include <unistd.h>

#include "../../model/tr.h"

extern "C" {
void tr_source_init_snr(double ppm, double start, int seed, double esn0_db);
int tr_source_sample(long long n, int comp);
}

namespace {

struct Run {
  double ppm = 0;
  double start = 0;
  int seed = 0;
  long lock = -1;  // symbols from reset to the rise of the lock bit
  int drops = 0;   // cycles without lock after its first rise
  double freq_at_lock = 0;
  double freq_end = 0;
  long drift = 0;  // largest |B - C| from 2^13 symbols after the rise on
};

double ppm_of(int32_t freq) { return -static_cast<double>(freq) * 1.0e6 / 4294967296.0; }

Run pull_in(int p, double ppm, double start, int seed, double esn0, long hold_symbols) {
  Run r;
  r.ppm = ppm;
  r.start = start;
  r.seed = seed;
  tr_source_init_snr(ppm, start, seed, esn0);
  sbr_model::Tr tr(p);
  sbr_model::SampleWord s;
  s.valid = true;
  for (auto &lane : s.lane) lane.assign(2 * p, 0);

  // the testbench holds reset for two cycles while the source runs on
  long long n = 4LL * p;
  const long limit = 2 * 16384 / p;
  long end = -1;
  for (long cycle = 0; end < 0 || cycle < end; cycle++) {
    tr.present();
    if (tr.sts_lock && r.lock < 0) {
      r.lock = cycle * p;
      r.freq_at_lock = ppm_of(tr.sts_freq);
      end = cycle + hold_symbols / p;
    }
    if (!tr.sts_lock && r.lock >= 0) r.drops++;
    if (r.lock >= 0 && cycle * p >= r.lock + 8192) r.drift = std::max(r.drift, std::labs(tr.drift));
    if (r.lock < 0 && cycle > limit) break;
    // the source draws its noise in call order, so the order is that of the testbench
    for (int k = 0; k < 2 * p; k++)
      for (int l = 0; l < 4; l++) s.lane[l][k] = tr_source_sample(n + k, l);
    n += 2 * p;
    sbr_model::TrIn in;
    in.in = &s;
    in.kp = 3;
    in.ki = 9;
    in.enable = true;
    tr.clock(in);
  }
  r.freq_end = ppm_of(tr.sts_freq);
  return r;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s SEED_LIST [P] [ES/N0] [HOLD_SYMBOLS] [JOBS]\n", argv[0]);
    return 2;
  }
  const int p = argc > 2 ? std::atoi(argv[2]) : 64;
  const double esn0 = argc > 3 ? std::atof(argv[3]) : 7.3;
  const long hold = argc > 4 ? std::atol(argv[4]) : 65536;
  const int jobs = std::max(1, argc > 5 ? std::atoi(argv[5]) : 1);
  std::vector<int> seeds;
  FILE *list = std::fopen(argv[1], "r");
  if (!list) {
    std::printf("FAIL tr_pullin_sweep (no seed list %s)\n", argv[1]);
    return 1;
  }
  char line[256];
  while (std::fgets(line, sizeof line, list)) {
    std::string text(line);
    text = text.substr(0, text.find('#'));
    if (text.find_first_not_of(" \t\r\n") == std::string::npos) continue;
    char *end = nullptr;
    const long seed = std::strtol(text.c_str(), &end, 10);
    if (end == text.c_str() || std::string(end).find_first_not_of(" \t\r\n") != std::string::npos) {
      std::printf("FAIL tr_pullin_sweep (unparsed line: %s)\n", line);
      return 1;
    }
    seeds.push_back(static_cast<int>(seed));
  }
  std::fclose(list);
  if (seeds.empty()) {
    std::printf("FAIL tr_pullin_sweep (empty seed list)\n");
    return 1;
  }

  // each seed runs the twelve offsets and quarter-symbol starts of tr_p64, with its noise seeds, so
  // that seeds 0 to 8 repeat make test-tr-p64-long
  const double offsets[3] = {200.0, -200.0, 0.0};
  const size_t total = seeds.size() * 12;
  std::vector<Run> runs(total);

  // the source is one object per process, so the runs are shared among worker processes
  std::vector<FILE *> results;
  for (int worker = 0; worker < jobs; worker++) {
    int fds[2];
    if (pipe(fds) != 0) {
      std::printf("FAIL tr_pullin_sweep (no pipe)\n");
      return 1;
    }
    const pid_t pid = fork();
    if (pid < 0) {
      std::printf("FAIL tr_pullin_sweep (no worker process)\n");
      return 1;
    }
    if (pid == 0) {
      close(fds[0]);
      FILE *out = fdopen(fds[1], "w");
      for (size_t i = static_cast<size_t>(worker); i < total; i += static_cast<size_t>(jobs)) {
        const int seed = seeds[i / 12], o = static_cast<int>(i % 12) / 4, quarter = static_cast<int>(i % 4);
        const Run r = pull_in(p, offsets[o], 0.25 * quarter, 40 + 12 * seed + 4 * o + quarter, esn0, hold);
        std::fprintf(out, "%zu %ld %d %.1f %.1f %ld\n", i, r.lock, r.drops, r.freq_at_lock, r.freq_end, r.drift);
      }
      std::fclose(out);
      _exit(0);
    }
    close(fds[1]);
    results.push_back(fdopen(fds[0], "r"));
  }
  size_t received = 0;
  for (FILE *in : results) {
    size_t i;
    Run r;
    while (std::fscanf(in, "%zu %ld %d %lf %lf %ld", &i, &r.lock, &r.drops, &r.freq_at_lock, &r.freq_end, &r.drift) == 6 &&
           i < total) {
      r.seed = seeds[i / 12];
      r.ppm = offsets[(i % 12) / 4];
      r.start = 0.25 * static_cast<double>(i % 4);
      runs[i] = r;
      received++;
    }
    std::fclose(in);
  }
  int status = 0;
  while (wait(&status) > 0) {
  }
  if (received != total) {
    std::printf("FAIL tr_pullin_sweep (%zu of %zu runs reported)\n", received, total);
    return 1;
  }
  for (const Run &r : runs)
    std::printf("seed %d %+.0f ppm start %.2f: lock %ld symbols, %d cycles unlocked after it, %.1f ppm at lock, "
                "%.1f ppm at end\n",
                r.seed, r.ppm, r.start, r.lock, r.drops, r.freq_at_lock, r.freq_end);

  std::vector<long> locks;
  int late = 0, dropped = 0, missing = 0;
  long drift = 0;
  for (const Run &r : runs) {
    drift = std::max(drift, r.drift);
    if (r.lock < 0) {
      missing++;
      continue;
    }
    locks.push_back(r.lock);
    if (r.lock > 16384) late++;
    if (r.drops) dropped++;
  }
  std::sort(locks.begin(), locks.end());
  auto pct = [&](double q) { return locks.empty() ? -1L : locks[static_cast<size_t>(q * (locks.size() - 1) + 0.5)]; };
  std::printf("P %d, %.1f dB, %zu seeds, %zu runs: median %ld, 90th percentile %ld, 99th %ld, slowest %ld symbols, "
              "%d over 2^14, %d without lock in 2^15, %d lost lock within %ld symbols after it\n",
              p, esn0, seeds.size(), runs.size(), pct(0.5), pct(0.9), pct(0.99), locks.empty() ? -1L : locks.back(),
              late, missing, dropped, hold);
  std::printf("largest |B - C| of the lock indicator from 2^13 symbols after the rise: %ld (limit 98304)\n", drift);
  // a run over 2^14 symbols misses the pull-in budget and is counted, a loss of lock is a fault
  if (missing || dropped) {
    std::printf("FAIL tr_pullin_sweep\n");
    return 1;
  }
  std::printf("PASS tr_pullin_sweep\n");
  return 0;
}
