// sbr_tr reference model and test signal source
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <vector>

namespace {

typedef int64_t i64;
const i64 sum_start = 262144;
const i64 lock_on = 98304;
const i64 lock_off = 196608;
const int acq_kp_step = 1;  // acquisition gains, shifts below the tracking ones
const int acq_ki_step = 2;

i64 asr(i64 v, int s) { return v >> s; }  // arithmetic on the targets used
i64 sat(i64 v, i64 lo, i64 hi) { return v < lo ? lo : (v > hi ? hi : v); }

struct Beat {
  uint32_t index;
  std::vector<int> samples[4];
};

struct Cordic {
  i64 x, y;
  int z;
};

Cordic cordic(i64 x, i64 y, int iterations) {
  static const int A[8] = {8192, 4836, 2555, 1297, 651, 326, 163, 81};
  int z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  }
  for (int i = 0; i < iterations; i++) {
    i64 xn, yn;
    if (y >= 0) {
      xn = x + asr(y, i);
      yn = y - asr(x, i);
      z += A[i];
    } else {
      xn = x - asr(y, i);
      yn = y + asr(x, i);
      z -= A[i];
    }
    x = xn;
    y = yn;
  }
  Cordic r;
  r.x = x;
  r.y = y;
  r.z = (int)(int16_t)(uint16_t)(z & 0xffff);
  return r;
}

struct Model {
  int P, W, NI, NB;
  int ted_delay;               // cycles from the last nco block to the first step
  i64 t;                       // current cycle
  std::vector<int> x[4];       // sample history
  // nco
  i64 phase;
  std::vector<i64> u_of_cycle;  // u after loop filter activity of each cycle
  // loop filter
  i64 integ, u, ext;
  int lock;
  int below;                      // consecutive first steps with a small error sum
  int kp_used, ki_used;           // gains chosen in the previous cycle
  i64 err_sum;                    // leaky sum of the error magnitude
  std::map<i64, int> pending;     // cycle -> phase error
  std::map<i64, int> pending_pi;  // cycle -> pi step
  // detector
  i64 rblk, qblk, rsub, qsub;
  int last[4];
  int blk_count, sub_count;
  // elastic buffer
  std::deque<std::vector<int> > fifo;  // symbols: 8 values (xi0 xi1 xq0 xq1 ...)
  uint32_t next_index;
  std::map<i64, Beat> beats;
  std::map<i64, int> tones;
  // status as seen in the current cycle
  int sts_lock;
  i64 sts_freq;
  // statistics
  i64 count_hist[3];
  int last_count;

  void reset(int p) {
    P = p;
    W = P + 1;
    NI = 2 * P + 2;
    NB = P >= 64 ? 1 : 64 / P;
    ted_delay = P > 32 ? 16 : 15;
    t = 0;
    for (int l = 0; l < 4; l++) x[l].clear();
    phase = 0;
    u_of_cycle.clear();
    integ = u = ext = 0;
    lock = 0;
    kp_used = ki_used = 0;
    err_sum = sum_start;
    below = 0;
    pending.clear();
    pending_pi.clear();
    rblk = qblk = rsub = qsub = 0;
    for (int l = 0; l < 4; l++) last[l] = 0;
    blk_count = sub_count = 0;
    fifo.clear();
    next_index = 0;
    beats.clear();
    tones.clear();
    sts_lock = 0;
    sts_freq = 0;
    count_hist[0] = count_hist[1] = count_hist[2] = 0;
    last_count = P;
  }

  int sample(int lane, i64 k) const {
    if (k < 0) return 0;
    return x[lane][(size_t)k];
  }

  // two steps per loop block: unwrap and lock in cycle c_end + ted_delay, PI one cycle later
  void loop_filter(int seq_en, int kp, int ki) {
    int acquire = P <= 32 && !lock;
    std::map<i64, int>::iterator ia = pending.find(t);
    std::map<i64, int>::iterator ib = pending_pi.find(t);
    if (!seq_en) {
      integ = u = ext = 0;
      lock = 0;
      err_sum = sum_start;
      below = 0;
    } else {
      if (ib != pending_pi.end()) {
        i64 g = ext * 256;
        i64 inc = asr(g, ki_used);
        i64 prp = asr(g, kp_used);
        const i64 hi = (1 << 22) - 1, lo = -(1 << 22);
        u = sat(integ + inc + prp, lo, hi);
        integ = sat(integ + inc, lo, hi);
      }
      if (ia != pending.end()) {
        int e = ia->second;
        if (lock) {
          ext = e;
        } else {
          i64 d = (i64)(int16_t)(uint16_t)((e - ext) & 0xffff);
          ext = sat(ext + d, -32768, 32768);
        }
        i64 mag = e >= 0 ? e : -1 - e;
        err_sum = err_sum - err_sum / 16 + mag;
        below = err_sum < lock_on ? (below < 4 ? below + 1 : 4) : 0;
        if (!lock && below >= (P <= 32 ? 1 : 4)) lock = 1;
        else if (lock && err_sum >= lock_off) lock = 0;
        pending_pi[t + 1] = 1;
      }
    }
    if (ia != pending.end()) pending.erase(ia);
    if (ib != pending_pi.end()) pending_pi.erase(ib);
    u_of_cycle.push_back(u);
    kp_used = acquire ? (kp > acq_kp_step ? kp - acq_kp_step : 0) : kp;
    ki_used = acquire ? (ki > acq_ki_step ? ki - acq_ki_step : 0) : ki;
  }

  void nco_block(i64 c) {
    i64 f = asr(u_of_cycle[(size_t)c], 8);
    std::vector<int> y[4];
    for (int l = 0; l < 4; l++) y[l].assign(NI, 0);
    // symbol count and next phase
    i64 c0 = phase - (1LL << 25) + 2LL * (P - 1) * f;
    i64 c1 = phase + 2LL * P * f;
    i64 c2 = phase + (1LL << 25) + 2LL * (P + 1) * f;
    int n;
    i64 next;
    if (c0 >= 0) {
      n = P - 1;
      next = c0;
    } else if (c1 >= 0) {
      n = P;
      next = c1;
    } else {
      n = P + 1;
      next = c2;
    }
    for (int j = 0; j < 2 * n; j++) {
      i64 a = phase + (i64)j * f;
      i64 off = asr(a, 24);
      if (off < -1 || off > 2) {
        fprintf(stderr, "model: offset %lld out of range\n", (long long)off);
      }
      i64 m1 = (a & 0xffffff) >> 14;
      i64 m2 = (m1 * m1) >> 10;
      i64 m3 = (m2 * m1) >> 10;
      i64 base = 2LL * P * c + j + off;
      for (int l = 0; l < 4; l++) {
        i64 sm1 = sample(l, base - 1), s0 = sample(l, base), s1 = sample(l, base + 1),
            s2 = sample(l, base + 2);
        i64 d1 = s1 - sm1;
        i64 d2 = 2 * sm1 - 5 * s0 + 4 * s1 - s2;
        i64 d3 = 3 * s0 - 3 * s1 + s2 - sm1;
        i64 acc = s0 * 2048 + d1 * m1 + d2 * m2 + d3 * m3;
        y[l][j] = (int)sat(asr(acc + 1024, 11), -512, 511);
      }
    }
    phase = next;
    count_hist[n - (P - 1)]++;
    last_count = n;

    // detector
    i64 R = 0, Q = 0;
    for (int l = 0; l < 4; l++) {
      Q -= asr(last[l], 2) * asr(y[l][0], 2);
      last[l] = y[l][2 * n - 1];
    }
    for (int j = 0; j < NI; j++) {
      int sg = (j & 1) ? -1 : 1;
      for (int l = 0; l < 4; l++) {
        i64 v = asr(y[l][j], 2);
        R += sg * v * v;
        if (j < NI - 1) Q += sg * v * asr(y[l][j + 1], 2);
      }
    }
    rblk = (blk_count == 0) ? R : rblk + R;
    qblk = (blk_count == 0) ? Q : qblk + Q;
    blk_count++;
    if (blk_count == NB) {
      blk_count = 0;
      int s = 0;
      while (s < 14 && !(asr(rblk, s) >= -8192 && asr(rblk, s) <= 8191 && asr(qblk, s) >= -8192 &&
                         asr(qblk, s) <= 8191))
        s++;
      Cordic r = cordic(asr(rblk, s), asr(qblk, s), 6);
      pending[c + ted_delay] = r.z;
      rsub = (sub_count == 0) ? rblk : rsub + rblk;
      qsub = (sub_count == 0) ? qblk : qsub + qblk;
      sub_count++;
      if (sub_count == 8) {
        sub_count = 0;
        Cordic m = cordic(sat(asr(rsub, 4), -32767, 32767), sat(asr(qsub, 4), -32767, 32767), 8);
        tones[c + ted_delay + 3] = (int)(m.x > 65535 ? 65535 : m.x);
      }
    }

    // elastic buffer
    if ((int)fifo.size() >= W) {
      Beat b;
      b.index = next_index;
      next_index += W;
      for (int l = 0; l < 4; l++) b.samples[l].assign(2 * W, 0);
      for (int m = 0; m < W; m++) {
        for (int l = 0; l < 4; l++) {
          b.samples[l][2 * m] = fifo.front()[2 * l];
          b.samples[l][2 * m + 1] = fifo.front()[2 * l + 1];
        }
        fifo.pop_front();
      }
      beats[c + 9] = b;
    }
    for (int m = 0; m < n; m++) {
      std::vector<int> sym(8);
      for (int l = 0; l < 4; l++) {
        sym[2 * l] = y[l][2 * m];
        sym[2 * l + 1] = y[l][2 * m + 1];
      }
      fifo.push_back(sym);
    }
  }

  void step(int valid, const int* block[4], int seq_en, int kp, int ki) {
    for (int l = 0; l < 4; l++)
      for (int k = 0; k < 2 * P; k++) x[l].push_back(valid ? block[l][k] : 0);
    loop_filter(seq_en, kp, ki);
    if (t >= 1) nco_block(t - 1);
    sts_lock = lock;
    sts_freq = integ;
    beats.erase(t);
    tones.erase(t);
    t++;
  }
};

Model model;
std::vector<int> in_block[4];

// signal source
struct Source {
  double eps, t0, amp, noise;
  bool adc8;
  uint64_t seed;
  std::vector<double> pulse;  // rrc on a fine grid
  int os, span;
  uint64_t noise_state;

  static uint64_t mix(uint64_t z) {
    z += 0x9e3779b97f4a7c15ULL;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    return z ^ (z >> 31);
  }

  double rrc(double tt) const {
    const double b = 0.2;
    if (std::fabs(tt) < 1e-9) return 1 - b + 4 * b / M_PI;
    if (std::fabs(std::fabs(4 * b * tt) - 1) < 1e-9)
      return b / std::sqrt(2.0) *
             ((1 + 2 / M_PI) * std::sin(M_PI / (4 * b)) + (1 - 2 / M_PI) * std::cos(M_PI / (4 * b)));
    return (std::sin(M_PI * tt * (1 - b)) + 4 * b * tt * std::cos(M_PI * tt * (1 + b))) /
           (M_PI * tt * (1 - 16 * b * b * tt * tt));
  }

  void init(double ppm, double start, int sd, double a, double nz) {
    eps = ppm * 1e-6;
    t0 = start;
    seed = (uint64_t)sd;
    amp = a;
    noise = nz;
    adc8 = false;
    os = 256;
    span = 12;
    pulse.resize((size_t)(2 * span * os + 2));
    for (size_t i = 0; i < pulse.size(); i++) pulse[i] = rrc((double)i / os - span);
    noise_state = seed * 7919;
  }

  int symbol(i64 k, int comp) const {
    return (mix(seed * 1000003ULL + (uint64_t)k * 4 + (uint64_t)comp) >> 40) & 1 ? 1 : -1;
  }

  double gauss() {
    double u1 = ((mix(noise_state++) >> 11) + 1.0) / 9007199254740993.0;
    double u2 = (mix(noise_state++) >> 11) / 9007199254740992.0;
    return std::sqrt(-2 * std::log(u1)) * std::cos(2 * M_PI * u2);
  }

  // sample n of lane comp (0 xi, 1 xq, 2 yi, 3 yq)
  int value(i64 n, int comp) {
    double tt = t0 + n * 0.5 * (1 + eps);
    i64 k0 = (i64)std::floor(tt);
    double acc = 0;
    for (i64 k = k0 - span + 1; k <= k0 + span; k++) {
      double d = (tt - k + span) * os;
      int i = (int)d;
      double fr = d - i;
      if (i < 0 || i + 1 >= (int)pulse.size()) continue;
      double g = pulse[(size_t)i] * (1 - fr) + pulse[(size_t)i + 1] * fr;
      acc += symbol(k, comp) * g;
    }
    double v = acc * amp + noise * gauss();
    if (adc8) {
      // 8-bit codes, read as four times the code
      long code = std::lround(v / 4);
      code = code > 127 ? 127 : (code < -128 ? -128 : code);
      return (int)(4 * code);
    }
    long r = std::lround(v);
    if (r > 511) r = 511;
    if (r < -512) r = -512;
    return (int)r;
  }
};

Source source;

}  // namespace

extern "C" {

void tr_model_reset(int p) {
  model.reset(p);
  for (int l = 0; l < 4; l++) in_block[l].assign((size_t)(2 * p), 0);
}

void tr_model_set_input(int lane, int k, int value) { in_block[lane][(size_t)k] = value; }

void tr_model_step(int valid, int seq_en, int kp, int ki) {
  const int* blk[4];
  for (int l = 0; l < 4; l++) blk[l] = in_block[l].data();
  model.step(valid, blk, seq_en, kp, ki);
}

int tr_model_beat_valid() { return model.beats.count(model.t) ? 1 : 0; }
int tr_model_beat_index() { return model.beats.count(model.t) ? (int)model.beats[model.t].index : 0; }
int tr_model_beat_sample(int lane, int k) {
  return model.beats.count(model.t) ? model.beats[model.t].samples[lane][(size_t)k] : 0;
}
int tr_model_tone_valid() { return model.tones.count(model.t) ? 1 : 0; }
int tr_model_tone_mag() { return model.tones.count(model.t) ? model.tones[model.t] : 0; }
int tr_model_lock() { return model.sts_lock; }
int tr_model_freq() { return (int)model.sts_freq; }
int tr_model_phase() { return (int)model.phase; }
int tr_model_count_hist(int i) { return (int)model.count_hist[i]; }
int tr_model_last_count() { return model.last_count; }

void tr_source_init(double ppm, double start, int seed, double amp, double noise) {
  source.init(ppm, start, seed, amp, noise);
}

// es/n0 per polarization, lane rms of 32 adc codes, 8-bit quantization
void tr_source_init_snr(double ppm, double start, int seed, double esn0_db) {
  double r = std::pow(10.0, esn0_db / 10.0);
  double amp = 128.0 / std::sqrt(1.0 + 2.0 / r);
  source.init(ppm, start, seed, amp, amp * std::sqrt(2.0 / r));
  source.adc8 = true;
}

int tr_source_sample(long long n, int comp) { return source.value(n, comp); }

}  // extern "C"

#ifdef TR_MODEL_MAIN
// pull-in and jitter study: P ppm start seed esn0 cycles [kp ki]
// the jitter is the rms of the on-time position about its mean over the second half of the run
int main(int argc, char** argv) {
  if (argc < 7) {
    fprintf(stderr, "usage: %s P ppm start seed esn0_db cycles [kp ki]\n", argv[0]);
    return 2;
  }
  int p = atoi(argv[1]);
  double ppm = atof(argv[2]);
  double start = atof(argv[3]);
  int seed = atoi(argv[4]);
  double esn0 = atof(argv[5]);
  int cycles = atoi(argv[6]);
  int kp = argc > 7 ? atoi(argv[7]) : 3;
  int ki = argc > 8 ? atoi(argv[8]) : 9;
  tr_model_reset(p);
  tr_source_init_snr(ppm, start, seed, esn0);
  long long n = 0;
  int first_lock = -1, drops = 0, prev = 0;
  std::vector<double> offset;
  for (int c = 0; c < cycles; c++) {
    for (int k = 0; k < 2 * p; k++, n++)
      for (int l = 0; l < 4; l++) tr_model_set_input(l, k, tr_source_sample(n, l));
    tr_model_step(1, 1, kp, ki);
    int lk = tr_model_lock();
    if (lk && first_lock < 0) first_lock = c;
    if (prev && !lk) drops++;
    prev = lk;
    // on-time position of the next block in symbols of the source, modulo one symbol
    double pos = 2.0 * p * (double)model.t + (double)model.phase / 16777216.0;
    double tt = start + pos * 0.5 * (1 + ppm * 1e-6);
    offset.push_back(tt - std::floor(tt));
  }
  size_t half = offset.size() / 2;
  double cs = 0, sn = 0;
  for (size_t i = half; i < offset.size(); i++) {
    cs += std::cos(2 * M_PI * offset[i]);
    sn += std::sin(2 * M_PI * offset[i]);
  }
  double mean = std::atan2(sn, cs) / (2 * M_PI);
  double power = 0;
  for (size_t i = half; i < offset.size(); i++) {
    double d = offset[i] - mean;
    d -= std::floor(d + 0.5);
    power += d * d;
  }
  printf("P=%d ppm=%g start=%g seed=%d esn0=%g kp=%d ki=%d lock %d symbols drops %d freq %.1f ppm jitter %.5f symbol\n",
         p, ppm, start, seed, esn0, kp, ki, first_lock < 0 ? -1 : first_lock * p, drops,
         -tr_model_freq() * 1e6 / 4294967296.0, std::sqrt(power / (double)(offset.size() - half)));
  return 0;
}
#endif
