// -----------------------------------------------------------------------------
// htd_model.cpp : bit-exact transaction-level decoder model
// -----------------------------------------------------------------------------

#include "htd_model.h"

#include <algorithm>
#include <atomic>
#include <cstdio>
#include <cstdlib>

namespace htd {

namespace {

int mod1024(int value) {
  return ((value % kMetricMod) + kMetricMod) % kMetricMod;
}

int shift_down(int value, int shift) {
  if (value >= 0) return value >> shift;
  return -((-value + (1 << shift) - 1) >> shift);
}

bool not_below(int a, int b) {
  return mod1024(a - b) < kMetricHalf;
}

}  // namespace

// -----------------------------------------------------------------------------
// Input beats
// -----------------------------------------------------------------------------

int beat_lane(const Beat& beat, int lane) {
  int raw = 0;
  for (int i = 0; i < kLlrBits; ++i) {
    const int bit = lane * kLlrBits + i;
    raw |= static_cast<int>((beat[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return raw >= 32 ? raw - 64 : raw;
}

void set_beat_lane(Beat& beat, int lane, int value) {
  for (int i = 0; i < kLlrBits; ++i) {
    const int      bit  = lane * kLlrBits + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      beat[bit / 32] |= mask;
    else
      beat[bit / 32] &= ~mask;
  }
}

int section_beats(int k) {
  return (k + kLanes - 1) / kLanes;
}

int block_beats(int k) {
  return 3 * section_beats(k) + 1;
}

Llrs llrs_from_beats(int k, const std::vector<Beat>& beats) {
  const int nb = section_beats(k);
  Llrs      llrs;
  llrs.sys.assign(k, 0);
  llrs.par1.assign(k, 0);
  llrs.par2.assign(k, 0);

  auto lane_at = [&](int beat, int lane) {
    if (beat >= static_cast<int>(beats.size())) return 0;
    const int value = beat_lane(beats[beat], lane);
    return value == -32 ? -31 : value;
  };

  for (int pos = 0; pos < k; ++pos) {
    llrs.sys[pos]  = lane_at(pos / kLanes, pos % kLanes);
    llrs.par1[pos] = lane_at(nb + pos / kLanes, pos % kLanes);
    llrs.par2[pos] = lane_at(2 * nb + pos / kLanes, pos % kLanes);
  }
  for (int lane = 0; lane < kTailLanes; ++lane) llrs.tail[lane] = lane_at(3 * nb, lane);
  return llrs;
}

// -----------------------------------------------------------------------------
// Arithmetic
// -----------------------------------------------------------------------------

int sat(int value, int bits) {
  const int limit = (1 << (bits - 1)) - 1;
  return std::max(-limit, std::min(limit, value));
}

int signed10(int value) {
  const int v = mod1024(value);
  return v >= kMetricHalf ? v - kMetricMod : v;
}

int extrinsic(int lambda, int v, int scale) {
  return sat(shift_down((lambda - v) * scale + 8, 4), 7);
}

bool crc_pass(const std::vector<uint8_t>& bits, uint32_t poly) {
  const uint32_t top  = 1u << kCrcWidth;
  const uint32_t full = top | (poly & (top - 1));
  uint32_t       rem  = 0;
  for (uint8_t bit : bits) {
    rem = (rem << 1) | (bit & 1u);
    if (rem & top) rem ^= full;
  }
  return rem == 0;
}

int qpp(int k, int f1, int f2, int x) {
  const int64_t xx = x;
  return static_cast<int>((static_cast<int64_t>(f1) * xx + static_cast<int64_t>(f2) * xx % k * xx) % k);
}

const Trellis& trellis() {
  static const Trellis table = [] {
    Trellis t{};
    for (int s = 0; s < kStates; ++s) {
      const int s1 = (s >> 2) & 1;
      const int s2 = (s >> 1) & 1;
      const int s3 = s & 1;
      for (int u = 0; u < 2; ++u) {
        const int a    = u ^ s2 ^ s3;
        t.next[s][u]   = 4 * a + 2 * s1 + s2;
        t.parity[s][u] = a ^ s1 ^ s3;
      }
      t.tail_input[s]  = s2 ^ s3;
      t.tail_parity[s] = s1 ^ s3;
      t.tail_next[s]   = 2 * s1 + s2;
    }
    return t;
  }();
  return table;
}

// -----------------------------------------------------------------------------
// State-metric compression
// -----------------------------------------------------------------------------

int diff_width(const Metric& metric) {
  int width = 1;
  for (int i = 1; i < kStates; ++i) {
    const int d = signed10(metric[i] - metric[0]);
    while (d < -(1 << (width - 1)) || d > (1 << (width - 1)) - 1) ++width;
  }
  return width;
}

Packed compress(const Metric& metric) {
  Packed packed;
  packed.shift = std::max(0, diff_width(metric) - kTargetWidth);
  for (int i = 1; i < kStates; ++i)
    packed.q[i - 1] = shift_down(signed10(metric[i] - metric[0]), packed.shift);
  return packed;
}

Metric restore(const Packed& packed) {
  Metric metric{};
  for (int i = 1; i < kStates; ++i) metric[i] = mod1024(packed.q[i - 1] * (1 << packed.shift));
  return metric;
}

// -----------------------------------------------------------------------------
// Metric bound monitor
// -----------------------------------------------------------------------------

namespace {

thread_local BoundStats g_stats;
std::atomic<bool>       g_fatal{true};

int spread(const Metric& m) {
  int lo = 0;
  int hi = 0;
  for (int i = 1; i < kStates; ++i) {
    const int d = signed10(m[i] - m[0]);
    lo          = std::min(lo, d);
    hi          = std::max(hi, d);
  }
  return hi - lo;
}

void report(const char* what, int value, int limit, bool modulus) {
  char text[160];
  std::snprintf(text, sizeof text, "htd_model: %s %d exceeds %d", what, value, limit);
  if (g_stats.first_report.empty()) g_stats.first_report = text;
  if (modulus) {
    ++g_stats.over_modulus;
    if (g_fatal.load()) {
      std::fprintf(stderr, "%s (modulo compare broken)\n", text);
      std::abort();
    }
  }
}

void check_spread(const Metric& m, bool settled) {
  const int value = spread(m);
  ++g_stats.checked_vectors;
  g_stats.max_spread_any = std::max(g_stats.max_spread_any, value);
  if (value >= kMetricHalf) report("metric spread", value, kMetricHalf - 1, true);
  if (!settled) return;
  g_stats.max_spread_settled = std::max(g_stats.max_spread_settled, value);
  if (value > kBoundSpread) {
    ++g_stats.over_spread;
    report("settled metric spread", value, kBoundSpread, false);
  }
}

void check_candidate(int best, int candidate, bool start_pair) {
  const int diff = mod1024(best - candidate);
  if (diff >= kMetricHalf) {
    report("candidate difference", diff, kMetricHalf - 1, true);
    return;
  }
  if (start_pair) {
    g_stats.max_candidate_start = std::max(g_stats.max_candidate_start, diff);
    if (diff > kBoundCandidateStart) {
      ++g_stats.over_candidate;
      report("segment-start candidate difference", diff, kBoundCandidateStart, false);
    }
  } else {
    g_stats.max_candidate = std::max(g_stats.max_candidate, diff);
    if (diff > kBoundCandidate) {
      ++g_stats.over_candidate;
      report("candidate difference", diff, kBoundCandidate, false);
    }
  }
}

void check_lambda(int lambda) {
  g_stats.max_lambda = std::max(g_stats.max_lambda, std::abs(lambda));
  if (lambda > kLambdaMax || lambda < kLambdaMin) {
    ++g_stats.over_lambda;
    report("Lambda magnitude", std::abs(lambda), kLambdaMax, true);
  }
}

}  // namespace

BoundStats& bound_stats() {
  return g_stats;
}

void bound_reset() {
  g_stats = BoundStats();
}

void bound_fatal(bool fatal) {
  g_fatal.store(fatal);
}

long bound_violations() {
  return g_stats.over_candidate + g_stats.over_spread + g_stats.over_tail + g_stats.over_lambda +
         g_stats.over_modulus;
}

void bound_print(const char* label) {
  const BoundStats& s = g_stats;
  std::printf(
      "%s: vectors %ld, candidate max %d (start %d), spread max %d (settled %d), "
      "tail %d, restored %d, |Lambda| max %d, violations %ld\n",
      label, s.checked_vectors, s.max_candidate, s.max_candidate_start, s.max_spread_any,
      s.max_spread_settled, s.max_tail_spread, s.max_restored_spread, s.max_lambda, bound_violations());
  if (!s.first_report.empty()) std::printf("%s: first report: %s\n", label, s.first_report.c_str());
}

// -----------------------------------------------------------------------------
// Descriptor rules
// -----------------------------------------------------------------------------

int siso_count(int k, int p_max) {
  for (int p = kDefaultPMax; p >= 1; p /= 2) {
    if (p > p_max || k % p != 0) continue;
    const int l = k / p;
    if (l % 2 == 0 && l >= kMinSegment) return p;
  }
  return 0;
}

bool descriptor_valid(const Build& build, const Job& job, std::string* reason) {
  auto fail = [&](const char* text) {
    if (reason) *reason = text;
    return false;
  };
  if (job.k < 40 || job.k > build.p_max * build.l_max) return fail("K out of range");
  if (job.k % 8 != 0) return fail("K not a multiple of 8");
  const int p = siso_count(job.k, build.p_max);
  if (p == 0) return fail("no SISO count");
  if (job.k / p > build.l_max) return fail("segment longer than L_MAX");
  if (job.f1 % 2 == 0 || job.f2 % 2 != 0) return fail("f1 even or f2 odd");
  if (job.f1 < 0 || job.f2 < 0 || job.f1 >= job.k || job.f2 >= job.k) return fail("f1 or f2 not below K");
  if (job.iter_limit < 1 || job.iter_limit > kMaxIter) return fail("ITER out of range");
  if (job.scale < 1 || job.scale > kMaxScale) return fail("SCALE out of range");
  if (build.early_stop_en && job.es_en && (job.poly & 1u) == 0) return fail("ESEN with POLY bit 0 clear");
  return true;
}

// -----------------------------------------------------------------------------
// Radix-4 decoder
// -----------------------------------------------------------------------------

namespace {

struct Radix4 {
  int next[kStates][4];
  int z1[kStates][4];
  int z2[kStates][4];
  int pred_state[kStates][4];
  int pred_input[kStates][4];
};

const Radix4& radix4() {
  static const Radix4 table = [] {
    const Trellis& t = trellis();
    Radix4         r{};
    int            fill[kStates] = {};
    for (int s = 0; s < kStates; ++s) {
      for (int u = 0; u < 4; ++u) {
        const int u1               = u >> 1;
        const int u2               = u & 1;
        const int mid              = t.next[s][u1];
        r.next[s][u]               = t.next[mid][u2];
        r.z1[s][u]                 = t.parity[s][u1];
        r.z2[s][u]                 = t.parity[mid][u2];
        const int to               = r.next[s][u];
        r.pred_state[to][fill[to]] = s;
        r.pred_input[to][fill[to]] = u;
        ++fill[to];
      }
    }
    return r;
  }();
  return table;
}

// Branch metrics of one pair, indexed by start state and (u1, u2)
struct PairBranch {
  int g[kStates][4];
};

PairBranch pair_branch(int v0, int p0, int v1, int p1) {
  const Radix4& r = radix4();
  PairBranch    b{};
  for (int s = 0; s < kStates; ++s) {
    for (int u = 0; u < 4; ++u) {
      const int u1 = u >> 1;
      const int u2 = u & 1;
      b.g[s][u] =
          (u1 == 0 ? v0 : 0) + (r.z1[s][u] == 0 ? p0 : 0) + (u2 == 0 ? v1 : 0) + (r.z2[s][u] == 0 ? p1 : 0);
    }
  }
  return b;
}

Metric forward(const Metric& alpha, const PairBranch& b, bool start_pair) {
  const Radix4& r = radix4();
  Metric        out{};
  for (int to = 0; to < kStates; ++to) {
    int cand[4];
    for (int j = 0; j < 4; ++j)
      cand[j] = mod1024(alpha[r.pred_state[to][j]] + b.g[r.pred_state[to][j]][r.pred_input[to][j]]);
    int best = cand[0];
    for (int j = 1; j < 4; ++j)
      if (!not_below(best, cand[j])) best = cand[j];
    for (int j = 0; j < 4; ++j) check_candidate(best, cand[j], start_pair);
    out[to] = best;
  }
  return out;
}

Metric backward(const Metric& beta, const PairBranch& b) {
  const Radix4& r = radix4();
  Metric        out{};
  for (int s = 0; s < kStates; ++s) {
    int cand[4];
    for (int u = 0; u < 4; ++u) cand[u] = mod1024(beta[r.next[s][u]] + b.g[s][u]);
    int best = cand[0];
    for (int u = 1; u < 4; ++u)
      if (!not_below(best, cand[u])) best = cand[u];
    for (int u = 0; u < 4; ++u) check_candidate(best, cand[u], false);
    out[s] = best;
  }
  return out;
}

void pair_lambda(const Metric& alpha, const Metric& beta, const PairBranch& b, int& lambda0, int& lambda1) {
  const Radix4& r = radix4();
  int           a[kStates];
  int           bb[kStates];
  for (int s = 0; s < kStates; ++s) {
    a[s]  = signed10(alpha[s] - alpha[0]);
    bb[s] = signed10(beta[s] - beta[0]);
  }
  int m[4];
  for (int u = 0; u < 4; ++u) {
    m[u] = a[0] + b.g[0][u] + bb[r.next[0][u]];
    for (int s = 1; s < kStates; ++s) m[u] = std::max(m[u], a[s] + b.g[s][u] + bb[r.next[s][u]]);
  }
  lambda0 = std::max(m[0], m[1]) - std::max(m[2], m[3]);
  lambda1 = std::max(m[0], m[2]) - std::max(m[1], m[3]);
  check_lambda(lambda0);
  check_lambda(lambda1);
}

Metric tail_path_sums(const int xl[3], const int zl[3]) {
  const Trellis& t = trellis();
  Metric         out{};
  for (int s0 = 0; s0 < kStates; ++s0) {
    int s   = s0;
    int sum = 0;
    for (int j = 0; j < 3; ++j) {
      sum += (t.tail_input[s] == 0 ? xl[j] : 0) + (t.tail_parity[s] == 0 ? zl[j] : 0);
      s = t.tail_next[s];
    }
    out[s0] = mod1024(sum);
  }
  const int value         = spread(out);
  g_stats.max_tail_spread = std::max(g_stats.max_tail_spread, value);
  if (value > kBoundTailSpread) {
    ++g_stats.over_tail;
    report("tail spread", value, kBoundTailSpread, false);
  }
  return out;
}

// Stored metrics of one decoder, per segment
struct Boundary {
  std::vector<Metric> window;  // segment t, window w at t * windows + w
  std::vector<Metric> next;    // beta at the start of segment t + 1
  std::vector<Metric> alpha;   // alpha at the end of segment t - 1
};

class Decoder {
 public:
  Decoder(const Build& build, const Job& job, const Llrs& llrs) : build_(build), job_(job), llrs_(llrs) {
    k_       = job.k;
    p_       = siso_count(k_, build.p_max);
    l_       = k_ / p_;
    windows_ = (l_ + kWindow - 1) / kWindow;
    interleave_.resize(k_);
    for (int x = 0; x < k_; ++x) interleave_[x] = qpp(k_, job.f1, job.f2, x);
    for (int d = 0; d < 2; ++d) stored_[d] = empty_boundary();

    tail_[0] = tail_vector(llrs, 0);
    tail_[1] = tail_vector(llrs, 1);
  }

  Result run(Trace* trace) {
    Result result;
    result.valid = true;
    std::vector<int>     apriori(k_, 0);
    std::vector<uint8_t> hd(k_, 0);
    std::vector<int>     v(k_);
    std::vector<int>     parity(k_);
    std::vector<int>     lambda(k_);

    for (int h = 1;; ++h) {
      const bool natural = (h % 2) == 1;
      const int  d       = natural ? 0 : 1;

      // branch inputs before any write of this pass
      for (int k = 0; k < k_; ++k) {
        if (natural) {
          v[k]      = sat(llrs_.sys[k] + (h == 1 ? 0 : apriori[k]), 7);
          parity[k] = llrs_.par1[k];
        } else {
          v[k]      = apriori[interleave_[k]];
          parity[k] = llrs_.par2[k];
        }
      }

      Boundary fresh = empty_boundary();
      for (int t = 0; t < p_; ++t) run_segment(d, t, v, parity, lambda, fresh);
      stored_[d] = fresh;

      // write-back
      for (int k = 0; k < k_; ++k) {
        const int e = extrinsic(lambda[k], v[k], job_.scale);
        if (natural) {
          apriori[k] = sat(llrs_.sys[k] + e, 7);
          hd[k]      = lambda[k] < 0;
        } else {
          apriori[interleave_[k]] = e;
          hd[interleave_[k]]      = lambda[k] < 0;
        }
      }
      if (trace) {
        trace->lambda.push_back(lambda);
        trace->hd.push_back(hd);
      }

      // stop rules
      const bool checked = build_.early_stop_en && job_.es_en;
      if (checked && natural && crc_pass(hd, job_.poly)) {
        result.cause = kCauseEarlyStop;
      } else if (job_.abort_after_half >= 1 && h >= job_.abort_after_half) {
        result.cause = kCauseAbort;
      } else if (h >= 2 * job_.iter_limit) {
        result.cause = kCauseLimit;
      } else {
        continue;
      }
      result.halves      = h;
      result.crc_checked = checked;
      result.crc_pass    = checked && crc_pass(hd, job_.poly);
      result.hd          = hd;
      return result;
    }
  }

 private:
  Boundary empty_boundary() const {
    Boundary b;
    b.window.assign(static_cast<size_t>(p_) * windows_, Metric{});
    b.next.assign(p_, Metric{});
    b.alpha.assign(p_, Metric{});
    return b;
  }

  Metric store(const Metric& m) const {
    if (!build_.compress_en) return m;
    const Metric restored       = restore(compress(m));
    const int    before         = spread(m);
    const int    after          = spread(restored);
    g_stats.max_restored_spread = std::max(g_stats.max_restored_spread, after);
    if (after > before + kBoundRestoreSlack) {
      ++g_stats.over_spread;
      report("restored spread growth", after - before, kBoundRestoreSlack, false);
    }
    return restored;
  }

  void run_segment(int d, int t, const std::vector<int>& v, const std::vector<int>& parity,
                   std::vector<int>& lambda, Boundary& fresh) {
    const Boundary& old  = stored_[d];
    const int       base = t * l_;
    Metric          alpha;
    if (t == 0) {
      alpha.fill(kStartOther);
      alpha[0] = 0;
    } else {
      alpha = old.alpha[t];
    }
    int                 alpha_pairs = 0;
    std::vector<Metric> wb(kWindow / 2 + 1);

    for (int w = 0; w < windows_; ++w) {
      const int start = kWindow * w;
      const int end   = std::min(start + kWindow, l_);

      // backward pass
      Metric beta;
      if (w < windows_ - 1)
        beta = old.window[t * windows_ + w + 1];
      else if (t < p_ - 1)
        beta = old.next[t];
      else
        beta = tail_[d];
      wb[(end - start) / 2] = store(beta);
      int beta_pairs        = 0;
      for (int k = end - 2; k >= start; k -= 2) {
        const int pos = base + k;
        beta          = backward(beta, pair_branch(v[pos], parity[pos], v[pos + 1], parity[pos + 1]));
        ++beta_pairs;
        check_spread(beta, beta_pairs >= 2);
        if (k > start) wb[(k - start) / 2] = store(beta);
      }
      if (w >= 1)
        fresh.window[t * windows_ + w] = store(beta);
      else if (t >= 1)
        fresh.next[t - 1] = store(beta);

      // forward pass and LLRs
      for (int k = start; k < end; k += 2) {
        const int        pos = base + k;
        const PairBranch b   = pair_branch(v[pos], parity[pos], v[pos + 1], parity[pos + 1]);
        pair_lambda(alpha, wb[(k - start) / 2 + 1], b, lambda[pos], lambda[pos + 1]);
        alpha = forward(alpha, b, t == 0 && k < 4);
        ++alpha_pairs;
        check_spread(alpha, alpha_pairs >= 2);
      }
    }
    if (t < p_ - 1) fresh.alpha[t + 1] = store(alpha);
  }

  const Build&     build_;
  const Job&       job_;
  const Llrs&      llrs_;
  int              k_       = 0;
  int              p_       = 0;
  int              l_       = 0;
  int              windows_ = 0;
  std::vector<int> interleave_;
  Boundary         stored_[2];
  Metric           tail_[2];
};

}  // namespace

// Tail lanes of x, z at K, K+1, K+2 for each decoder
Metric tail_vector(const Llrs& llrs, int decoder) {
  static const int kLane[2][2][3] = {{{0, 8, 5}, {4, 1, 9}}, {{2, 10, 7}, {6, 3, 11}}};
  int              xl[3];
  int              zl[3];
  for (int j = 0; j < 3; ++j) {
    xl[j] = llrs.tail[kLane[decoder][0][j]];
    zl[j] = llrs.tail[kLane[decoder][1][j]];
  }
  return tail_path_sums(xl, zl);
}

void bound_check_spread(const Metric& metric, bool settled) {
  check_spread(metric, settled);
}

void bound_check_candidate(int best, int candidate, bool start_pair) {
  check_candidate(best, candidate, start_pair);
}

Result decode(const Build& build, const Job& job, const Llrs& llrs, Trace* trace) {
  if (!descriptor_valid(build, job)) return Result();
  Decoder decoder(build, job, llrs);
  return decoder.run(trace);
}

// -----------------------------------------------------------------------------
// Output stream
// -----------------------------------------------------------------------------

std::vector<uint32_t> output_words(const std::vector<uint8_t>& hd) {
  std::vector<uint32_t> words((hd.size() + kWordBits - 1) / kWordBits, 0);
  for (size_t pos = 0; pos < hd.size(); ++pos)
    if (hd[pos]) words[pos / kWordBits] |= 1u << (pos % kWordBits);
  return words;
}

uint32_t status_word(const Result& result, int k, int tag, bool framing) {
  uint32_t word = static_cast<uint32_t>(tag) & 0xffu;
  word |= (static_cast<uint32_t>(result.halves) & 0x1fu) << 8;
  word |= (static_cast<uint32_t>(result.cause) & 0x3u) << 13;
  word |= static_cast<uint32_t>(result.crc_checked) << 15;
  word |= static_cast<uint32_t>(result.crc_pass) << 16;
  word |= static_cast<uint32_t>(framing) << 17;
  word |= (static_cast<uint32_t>(k) & 0x1fffu) << 18;
  return word;
}

}  // namespace htd
