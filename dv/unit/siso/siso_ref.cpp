// -----------------------------------------------------------------------------
// siso_ref.cpp : segment reference model for the SISO testbench
// -----------------------------------------------------------------------------

#include <svdpi.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

namespace {

// =============================================================================
// Fixed-point rules of the Decoding Algorithm section
// =============================================================================

constexpr int kStates      = 8;
constexpr int kModulus     = 1024;
constexpr int kHalfModulus = 512;
constexpr int kWindow      = 32;
constexpr int kTargetWidth = 8;
constexpr int kSmWidth     = 10;
constexpr int kStartOffset = 896;

using Vec = std::array<int, kStates>;

int wrap(int x) { return ((x % kModulus) + kModulus) % kModulus; }

int signed10(int x) {
  const int v = wrap(x);
  return v >= kHalfModulus ? v - kModulus : v;
}

int sat(int x, int bits) {
  const int limit = (1 << (bits - 1)) - 1;
  return std::max(-limit, std::min(limit, x));
}

// x >> n with rounding toward minus infinity, for any sign
int floor_shift(int x, int n) {
  const int step = 1 << n;
  return x >= 0 ? x / step : -((-x + step - 1) / step);
}

// a is not below b when (a - b) mod 1024 is below 512
int maxm(const std::vector<int>& values, int& worst_gap) {
  int best = values[0];
  for (size_t i = 1; i < values.size(); ++i) {
    if (wrap(values[i] - best) < kHalfModulus) best = values[i];
  }
  for (size_t i = 0; i < values.size(); ++i) {
    for (size_t j = i + 1; j < values.size(); ++j) {
      worst_gap = std::max(worst_gap, std::abs(signed10(values[i] - values[j])));
    }
  }
  return best;
}

// =============================================================================
// Trellis
// =============================================================================

struct Step {
  int next;
  int z;
};

// state s = 4 s1 + 2 s2 + s3; a = u ^ s2 ^ s3; z = a ^ s1 ^ s3
Step trellis(int s, int u) {
  const int s1 = (s >> 2) & 1;
  const int s2 = (s >> 1) & 1;
  const int s3 = s & 1;
  const int a  = u ^ s2 ^ s3;
  return {4 * a + 2 * s1 + s2, a ^ s1 ^ s3};
}

int gamma(int u, int z, int v, int p) { return (u == 0 ? v : 0) + (z == 0 ? p : 0); }

struct PairBranch {
  int target;
  int metric;
};

PairBranch pair_branch(int s, int u1, int u2, int v0, int p0, int v1, int p1) {
  const Step first  = trellis(s, u1);
  const Step second = trellis(first.next, u2);
  return {second.next, gamma(u1, first.z, v0, p0) + gamma(u2, second.z, v1, p1)};
}

// =============================================================================
// State-metric compression
// =============================================================================

// The stored word: shift and seven differences, or the raw vector.
struct Word {
  int shift = 0;
  Vec q{};
};

bool g_compress = true;

Word compress(const Vec& m) {
  Word w;
  if (!g_compress) {
    w.q = m;
    return w;
  }
  std::array<int, kStates> d{};
  for (int i = 1; i < kStates; ++i) d[i] = signed10(m[i] - m[0]);
  int bw = 1;
  for (int width = 10; width >= 1; --width) {
    bool fits = true;
    for (int i = 1; i < kStates; ++i) {
      if (d[i] < -(1 << (width - 1)) || d[i] > (1 << (width - 1)) - 1) fits = false;
    }
    if (fits) bw = width;
  }
  w.shift = std::max(0, bw - kTargetWidth);
  for (int i = 1; i < kStates; ++i) w.q[i] = floor_shift(d[i], w.shift);
  return w;
}

Vec restore(const Word& w) {
  if (!g_compress) return w.q;
  Vec m{};
  for (int i = 1; i < kStates; ++i) m[i] = wrap(w.q[i] * (1 << w.shift));
  return m;
}

// Stored-word layout on the links: shift above seven 8-bit differences,
// difference 1 lowest; the raw vector has state 0 lowest.
void pack(const Word& w, svBitVecVal* out) {
  uint64_t lo = 0;
  uint32_t hi = 0;
  if (g_compress) {
    for (int i = 1; i < kStates; ++i) {
      lo |= static_cast<uint64_t>(w.q[i] & 0xff) << (8 * (i - 1));
    }
    lo |= static_cast<uint64_t>(w.shift & 3) << 56;
  } else {
    for (int i = 0; i < kStates; ++i) {
      const int bit = kSmWidth * i;
      const uint64_t v = static_cast<uint64_t>(w.q[i] & 0x3ff);
      if (bit < 64) lo |= v << bit;
      if (bit >= 64) {
        hi |= static_cast<uint32_t>(v << (bit - 64));
      } else if (bit + kSmWidth > 64) {
        hi |= static_cast<uint32_t>(v >> (64 - bit));
      }
    }
  }
  out[0] = static_cast<uint32_t>(lo);
  out[1] = static_cast<uint32_t>(lo >> 32);
  out[2] = hi;
}

void pack_vec(const Vec& m, svBitVecVal* out) {
  const bool saved = g_compress;
  g_compress = false;
  Word w;
  w.q = m;
  pack(w, out);
  g_compress = saved;
}

// =============================================================================
// Test cases
// =============================================================================

enum class Mode { kRandom, kExtreme, kZero, kNoisy };

struct Case {
  const char* name;
  uint32_t seed;
  int l;
  int p_log2;
  int halves;
  int scale;
  Mode mode;
  int reset_half;  // half-iteration cut by a reset, 0 for none
};

// Seeds are named after the case they drive.
constexpr uint32_t SEED_L32_RANDOM     = 0x51500001;
constexpr uint32_t SEED_L40_RANDOM     = 0x51500002;
constexpr uint32_t SEED_L64_EXTREME    = 0x51500003;
constexpr uint32_t SEED_L96_ZERO       = 0x51500004;
constexpr uint32_t SEED_L384_RANDOM    = 0x51500005;
constexpr uint32_t SEED_L384_EXTREME   = 0x51500006;
constexpr uint32_t SEED_L96_NOISY      = 0x51500007;
constexpr uint32_t SEED_L384_NOISY     = 0x51500008;
constexpr uint32_t SEED_L34_RANDOM     = 0x51500009;
constexpr uint32_t SEED_L62_EXTREME    = 0x5150000a;
constexpr uint32_t SEED_P2_L40_RANDOM  = 0x5150000b;
constexpr uint32_t SEED_P2_L96_EXTREME = 0x5150000c;
constexpr uint32_t SEED_P2_L34_NOISY   = 0x5150000d;
constexpr uint32_t SEED_P4_L64_RANDOM  = 0x5150000e;
constexpr uint32_t SEED_P4_L384_EXTREME = 0x5150000f;
constexpr uint32_t SEED_P4_L50_NOISY   = 0x51500010;
constexpr uint32_t SEED_P4_L34_EXTREME = 0x51500011;
constexpr uint32_t SEED_P4_L32_ZERO    = 0x51500012;
constexpr uint32_t SEED_P2_L96_RESET   = 0x51500013;
constexpr uint32_t SEED_L40_RESET      = 0x51500014;

const std::vector<Case> kCases = {
    {"l32_random", SEED_L32_RANDOM, 32, 0, 4, 11, Mode::kRandom, 0},
    {"l40_random", SEED_L40_RANDOM, 40, 0, 6, 16, Mode::kRandom, 0},
    {"l64_extreme", SEED_L64_EXTREME, 64, 0, 4, 1, Mode::kExtreme, 0},
    {"l96_zero", SEED_L96_ZERO, 96, 0, 4, 8, Mode::kZero, 0},
    {"l384_random", SEED_L384_RANDOM, 384, 0, 6, 11, Mode::kRandom, 0},
    {"l384_extreme", SEED_L384_EXTREME, 384, 0, 4, 16, Mode::kExtreme, 0},
    {"l96_noisy", SEED_L96_NOISY, 96, 0, 6, 11, Mode::kNoisy, 0},
    {"l384_noisy", SEED_L384_NOISY, 384, 0, 4, 12, Mode::kNoisy, 0},
    {"l34_random", SEED_L34_RANDOM, 34, 0, 6, 13, Mode::kRandom, 0},
    {"l62_extreme", SEED_L62_EXTREME, 62, 0, 6, 5, Mode::kExtreme, 0},
    {"p2_l40_random", SEED_P2_L40_RANDOM, 40, 1, 6, 11, Mode::kRandom, 0},
    {"p2_l96_extreme", SEED_P2_L96_EXTREME, 96, 1, 4, 16, Mode::kExtreme, 0},
    {"p2_l34_noisy", SEED_P2_L34_NOISY, 34, 1, 6, 11, Mode::kNoisy, 0},
    {"p4_l64_random", SEED_P4_L64_RANDOM, 64, 2, 6, 9, Mode::kRandom, 0},
    {"p4_l384_extreme", SEED_P4_L384_EXTREME, 384, 2, 6, 16, Mode::kExtreme, 0},
    {"p4_l50_noisy", SEED_P4_L50_NOISY, 50, 2, 6, 11, Mode::kNoisy, 0},
    {"p4_l34_extreme", SEED_P4_L34_EXTREME, 34, 2, 6, 3, Mode::kExtreme, 0},
    {"p4_l32_zero", SEED_P4_L32_ZERO, 32, 2, 4, 11, Mode::kZero, 0},
    {"p2_l96_reset", SEED_P2_L96_RESET, 96, 1, 4, 11, Mode::kRandom, 2},
    {"l40_reset", SEED_L40_RESET, 40, 0, 4, 7, Mode::kNoisy, 3},
};

// =============================================================================
// One segment of one half-iteration
// =============================================================================

struct SegmentInput {
  std::vector<int> sys;
  std::vector<int> par;
  std::vector<int> apri;
  Word link_beta_in;   // N from the right neighbour
  Word link_alpha_in;  // Al from the left neighbour
};

struct SegmentOutput {
  std::vector<int> ext;
  std::vector<int> hd;
  Word link_beta;
  Word link_alpha;
  std::vector<Word> window_start;  // B(w), w >= 1
};

struct Stored {
  std::vector<Word> b;  // indexed by window
  Word n;
  Word al;
};

int g_worst_gap = 0;

Vec zero_vec() { return Vec{}; }

Vec start_vec() {
  Vec s{};
  for (int i = 1; i < kStates; ++i) s[i] = kStartOffset;
  return s;
}

Vec backward_step(const Vec& beta, int v0, int p0, int v1, int p1) {
  Vec out{};
  for (int s = 0; s < kStates; ++s) {
    std::vector<int> cand;
    for (int u1 = 0; u1 < 2; ++u1) {
      for (int u2 = 0; u2 < 2; ++u2) {
        const PairBranch br = pair_branch(s, u1, u2, v0, p0, v1, p1);
        cand.push_back(wrap(beta[br.target] + br.metric));
      }
    }
    out[s] = maxm(cand, g_worst_gap);
  }
  return out;
}

Vec forward_step(const Vec& alpha, int v0, int p0, int v1, int p1) {
  std::array<std::vector<int>, kStates> cand;
  for (int s = 0; s < kStates; ++s) {
    for (int u1 = 0; u1 < 2; ++u1) {
      for (int u2 = 0; u2 < 2; ++u2) {
        const PairBranch br = pair_branch(s, u1, u2, v0, p0, v1, p1);
        cand[br.target].push_back(wrap(alpha[s] + br.metric));
      }
    }
  }
  Vec out{};
  for (int s = 0; s < kStates; ++s) out[s] = maxm(cand[s], g_worst_gap);
  return out;
}

SegmentOutput run_segment(int l, int t, int p, int half, int scale, const Vec& tail,
                          const Stored& stored, const SegmentInput& in) {
  const bool natural = (half % 2) == 1;
  const bool iteration1 = half <= 2;
  const int nwin = (l + kWindow - 1) / kWindow;

  std::vector<int> v(l);
  for (int k = 0; k < l; ++k) v[k] = natural ? sat(in.sys[k] + in.apri[k], 7) : in.apri[k];

  SegmentOutput out;
  out.ext.assign(l, 0);
  out.hd.assign(l, 0);
  out.window_start.assign(nwin, Word{});

  // backward windows; wb[k + 2] holds C(beta(k + 2)) for the pair at k
  std::vector<Word> wb(l + 2);
  for (int w = 0; w < nwin; ++w) {
    const int e = std::min(kWindow * w + kWindow, l);
    Vec beta;
    if (w < nwin - 1) {
      beta = iteration1 ? zero_vec() : restore(stored.b[w + 1]);
    } else if (t == p - 1) {
      beta = tail;
    } else {
      beta = iteration1 ? zero_vec() : restore(stored.n);
    }
    for (int k = e - 2; k >= kWindow * w; k -= 2) {
      wb[k + 2] = compress(beta);
      beta = backward_step(beta, v[k], in.par[k], v[k + 1], in.par[k + 1]);
    }
    if (w >= 1) {
      out.window_start[w] = compress(beta);
    } else {
      out.link_beta = compress(beta);
    }
  }

  // forward pass and LLRs
  Vec alpha;
  if (t == 0) {
    alpha = start_vec();
  } else {
    alpha = iteration1 ? zero_vec() : restore(stored.al);
  }
  for (int k = 0; k < l; k += 2) {
    const Vec rb = restore(wb[k + 2]);
    std::array<int, 4> best{};
    std::array<bool, 4> seen{};
    for (int s = 0; s < kStates; ++s) {
      const int a = signed10(alpha[s] - alpha[0]);
      for (int u1 = 0; u1 < 2; ++u1) {
        for (int u2 = 0; u2 < 2; ++u2) {
          const PairBranch br = pair_branch(s, u1, u2, v[k], in.par[k], v[k + 1], in.par[k + 1]);
          const int b = signed10(rb[br.target] - rb[0]);
          const int sum = a + br.metric + b;
          const int h = 2 * u1 + u2;
          if (!seen[h] || sum > best[h]) best[h] = sum;
          seen[h] = true;
        }
      }
    }
    const int lambda0 = std::max(best[0], best[1]) - std::max(best[2], best[3]);
    const int lambda1 = std::max(best[0], best[2]) - std::max(best[1], best[3]);
    const int lambda[2] = {lambda0, lambda1};
    for (int i = 0; i < 2; ++i) {
      const int pos = k + i;
      const int e_val = sat(floor_shift((lambda[i] - v[pos]) * scale + 8, 4), 7);
      out.ext[pos] = natural ? sat(in.sys[pos] + e_val, 7) : e_val;
      out.hd[pos] = lambda[i] < 0 ? 1 : 0;
    }
    alpha = forward_step(alpha, v[k], in.par[k], v[k + 1], in.par[k + 1]);
  }
  out.link_alpha = compress(alpha);
  return out;
}

// =============================================================================
// Case state
// =============================================================================

struct Segment {
  std::vector<int> ls;
  std::vector<int> lp1;
  std::vector<int> lp2;
  std::vector<int> info;
  Stored stored[2];
  SegmentInput in;
  SegmentOutput out;
};

struct CaseState {
  int id = -1;
  int p = 1;
  int half = 0;
  std::mt19937 rng;
  Vec tail[2];
  std::vector<Segment> seg;
  std::vector<Word> garbage;
};

CaseState g_case;

int uniform(int lo, int hi) {
  return std::uniform_int_distribution<int>(lo, hi)(g_case.rng);
}

int sign() { return uniform(0, 1) ? 1 : -1; }

int noisy_llr(int bit, double amplitude, double sigma) {
  std::normal_distribution<double> noise(0.0, sigma);
  const double x = (bit ? -amplitude : amplitude) + noise(g_case.rng);
  return sat(static_cast<int>(x >= 0 ? x + 0.5 : x - 0.5), 6);
}

// Channel LLRs of one segment; noisy mode encodes random bits with the
// constituent encoder so the recursions see a consistent code.
void make_channel(const Case& c, Segment& s) {
  const int l = c.l;
  s.ls.assign(l, 0);
  s.lp1.assign(l, 0);
  s.lp2.assign(l, 0);
  s.info.assign(l, 0);
  int state1 = 0;
  int state2 = 0;
  for (int k = 0; k < l; ++k) {
    switch (c.mode) {
      case Mode::kRandom:
        s.ls[k] = uniform(-31, 31);
        s.lp1[k] = uniform(-31, 31);
        s.lp2[k] = uniform(-31, 31);
        break;
      case Mode::kExtreme:
        s.ls[k] = 31 * sign();
        s.lp1[k] = 31 * sign();
        s.lp2[k] = 31 * sign();
        break;
      case Mode::kZero:
        break;
      case Mode::kNoisy: {
        const int u = uniform(0, 1);
        const int u2 = uniform(0, 1);
        const Step a = trellis(state1, u);
        const Step b = trellis(state2, u2);
        state1 = a.next;
        state2 = b.next;
        s.info[k] = u;
        s.ls[k] = noisy_llr(u, 8.0, 6.0);
        s.lp1[k] = noisy_llr(a.z, 8.0, 6.0);
        s.lp2[k] = noisy_llr(b.z, 8.0, 6.0);
        break;
      }
    }
  }
}

int make_apri(const Case& c, const Segment& s, int k, bool natural, int half) {
  if (natural && half == 1) return 0;
  switch (c.mode) {
    case Mode::kRandom:
      return uniform(-63, 63);
    case Mode::kExtreme:
      // same sign as the systematic LLR in the natural pass, so V sits at the rail
      return natural ? (s.ls[k] >= 0 ? 63 : -63) : 63 * sign();
    case Mode::kZero:
      return 0;
    case Mode::kNoisy: {
      std::normal_distribution<double> noise(0.0, 10.0);
      const double x = (s.info[k] ? -12.0 : 12.0) + noise(g_case.rng);
      return sat(static_cast<int>(x >= 0 ? x + 0.5 : x - 0.5), 7);
    }
  }
  return 0;
}

// T(d)(s): path sum of the three termination steps from state s
Vec make_tail(const int xl[3], const int zl[3]) {
  Vec t{};
  for (int s0 = 0; s0 < kStates; ++s0) {
    int s = s0;
    int sum = 0;
    for (int j = 0; j < 3; ++j) {
      const int u = ((s >> 1) & 1) ^ (s & 1);
      const Step st = trellis(s, u);
      sum += gamma(u, st.z, xl[j], zl[j]);
      s = st.next;
    }
    t[s0] = wrap(sum);
  }
  return t;
}

Word random_word() {
  Vec m{};
  const int base = uniform(0, kModulus - 1);
  for (int i = 0; i < kStates; ++i) m[i] = wrap(base + uniform(-200, 200));
  return compress(m);
}

void start_case(int id) {
  const Case& c = kCases.at(id);
  g_case = CaseState{};
  g_case.id = id;
  g_case.p = 1 << c.p_log2;
  g_case.rng.seed(c.seed);
  g_case.seg.assign(g_case.p, Segment{});
  const int nwin = (c.l + kWindow - 1) / kWindow;
  for (auto& s : g_case.seg) {
    make_channel(c, s);
    for (auto& st : s.stored) st.b.assign(nwin, Word{});
  }
  for (int d = 0; d < 2; ++d) {
    int xl[3];
    int zl[3];
    for (int j = 0; j < 3; ++j) {
      xl[j] = c.mode == Mode::kZero ? 0 : uniform(-31, 31);
      zl[j] = c.mode == Mode::kZero ? 0 : uniform(-31, 31);
    }
    g_case.tail[d] = make_tail(xl, zl);
  }
}

void run_half(int half) {
  const Case& c = kCases.at(g_case.id);
  const bool natural = (half % 2) == 1;
  const int d = natural ? 0 : 1;
  const int p = g_case.p;
  g_case.half = half;

  for (int t = 0; t < p; ++t) {
    Segment& s = g_case.seg[t];
    s.in.sys.assign(c.l, 0);
    s.in.par.assign(c.l, 0);
    s.in.apri.assign(c.l, 0);
    for (int k = 0; k < c.l; ++k) {
      s.in.sys[k] = natural ? s.ls[k] : 0;
      s.in.par[k] = natural ? s.lp1[k] : s.lp2[k];
      s.in.apri[k] = make_apri(c, s, k, natural, half);
    }
  }
  for (int t = 0; t < p; ++t) {
    Segment& s = g_case.seg[t];
    s.out = run_segment(c.l, t, p, half, c.scale, g_case.tail[d], s.stored[d], s.in);
  }

  // Neighbour words seen by each segment; the ends get random words that
  // the SISO must ignore.
  g_case.garbage.clear();
  for (int t = 0; t < p; ++t) {
    Segment& s = g_case.seg[t];
    s.in.link_beta_in = (t + 1 < p) ? g_case.seg[t + 1].out.link_beta : random_word();
    s.in.link_alpha_in = (t > 0) ? g_case.seg[t - 1].out.link_alpha : random_word();
  }

  // stored metrics for the next iteration of this decoder
  for (int t = 0; t < p; ++t) {
    Segment& s = g_case.seg[t];
    for (size_t w = 1; w < s.out.window_start.size(); ++w) s.stored[d].b[w] = s.out.window_start[w];
    s.stored[d].n = s.in.link_beta_in;
    s.stored[d].al = s.in.link_alpha_in;
  }
}

}  // namespace

// =============================================================================
// DPI
// =============================================================================

extern "C" {

int ref_case_count() { return static_cast<int>(kCases.size()); }

const char* ref_case_name(int id) { return kCases.at(id).name; }

void ref_case_info(int id, int* l, int* p_log2, int* halves, int* scale, int* reset_half) {
  const Case& c = kCases.at(id);
  *l = c.l;
  *p_log2 = c.p_log2;
  *halves = c.halves;
  *scale = c.scale;
  *reset_half = c.reset_half;
}

void ref_set_compress(int enable) { g_compress = enable != 0; }

void ref_case_start(int id) { start_case(id); }

void ref_half(int half) { run_half(half); }

int ref_worst_gap() { return g_worst_gap; }

void ref_slot_input(int seg, int k, int* sys0, int* sys1, int* par0, int* par1, int* apri0,
                    int* apri1) {
  const SegmentInput& in = g_case.seg.at(seg).in;
  *sys0 = in.sys.at(k);
  *sys1 = in.sys.at(k + 1);
  *par0 = in.par.at(k);
  *par1 = in.par.at(k + 1);
  *apri0 = in.apri.at(k);
  *apri1 = in.apri.at(k + 1);
}

void ref_tail(int half, svBitVecVal* vec) { pack_vec(g_case.tail[(half % 2) == 1 ? 0 : 1], vec); }

void ref_link_in(int seg, int alpha, svBitVecVal* word) {
  const SegmentInput& in = g_case.seg.at(seg).in;
  pack(alpha ? in.link_alpha_in : in.link_beta_in, word);
}

void ref_link_out(int seg, int alpha, svBitVecVal* word) {
  const SegmentOutput& out = g_case.seg.at(seg).out;
  pack(alpha ? out.link_alpha : out.link_beta, word);
}

void ref_expect(int seg, int k, int* ext0, int* ext1, int* hd0, int* hd1) {
  const SegmentOutput& out = g_case.seg.at(seg).out;
  *ext0 = out.ext.at(k);
  *ext1 = out.ext.at(k + 1);
  *hd0 = out.hd.at(k);
  *hd1 = out.hd.at(k + 1);
}

}  // extern "C"
