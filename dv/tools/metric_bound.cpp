// -----------------------------------------------------------------------------
// metric_bound.cpp : exhaustive check of the state-metric bounds
// -----------------------------------------------------------------------------

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <limits>
#include <set>
#include <string>
#include <vector>

namespace {

// =============================================================================
// Figures under test
// =============================================================================

constexpr int kStates       = 8;
constexpr long kVMax        = 63;
constexpr long kParityMax   = 31;
constexpr long kTailLlrMax  = 31;
constexpr long kStartOffset = -128;

constexpr long kSpreadBound     = 282;
constexpr long kCandidateBound  = 470;
constexpr long kStartBound      = 504;
constexpr long kTailSpreadBound = 186;
constexpr long kRestoreLoss     = 3;
constexpr long kHalfModulus     = 512;

// chain lengths in radix-4 steps
constexpr int kLongChain = 4;
constexpr int kMaxChain  = 8;

constexpr uint64_t kSeedAnyStart     = 0x4d42'0001;
constexpr uint64_t kSeedRandomInputs = 0x4d42'0002;
constexpr uint64_t kSeedRestore      = 0x4d42'0003;
constexpr int kAnyStartVectors       = 2000;
constexpr int kRandomChains          = 200000;
constexpr int kRestoreSamples        = 30;
constexpr int kRestoreWidest         = 30;

constexpr long kNone = std::numeric_limits<long>::min() / 4;

using Vec = std::array<long, kStates>;

struct Input {
  long v;
  long parity;
};

enum class Direction { kForward, kBackward };

// =============================================================================
// LTE trellis (feedback 13, feedforward 15)
// =============================================================================

struct Trellis {
  int next[kStates][2];
  int parity[kStates][2];

  Trellis() {
    for (int s = 0; s < kStates; ++s) {
      const int s1 = (s >> 2) & 1;
      const int s2 = (s >> 1) & 1;
      const int s3 = s & 1;
      for (int u = 0; u < 2; ++u) {
        const int a = u ^ s2 ^ s3;
        parity[s][u] = a ^ s1 ^ s3;
        next[s][u] = 4 * a + 2 * s1 + s2;
      }
    }
  }
};

const Trellis kTrellis;

long Gamma(int u, int z, const Input& in) {
  return (u == 0 ? in.v : 0) + (z == 0 ? in.parity : 0);
}

long Spread(const Vec& x) {
  const auto [low, high] = std::minmax_element(x.begin(), x.end());
  return *high - *low;
}

Vec Rotate(const Vec& x) {
  Vec y;
  for (int s = 0; s < kStates; ++s) y[s] = x[s] - x[0];
  return y;
}

// one radix-2 step in either direction
Vec Step(const Vec& x, const Input& in, Direction dir) {
  Vec y;
  y.fill(kNone);
  for (int s = 0; s < kStates; ++s) {
    for (int u = 0; u < 2; ++u) {
      const int n = kTrellis.next[s][u];
      const long g = Gamma(u, kTrellis.parity[s][u], in);
      if (dir == Direction::kForward) {
        y[n] = std::max(y[n], x[s] + g);
      } else {
        y[s] = std::max(y[s], x[n] + g);
      }
    }
  }
  return y;
}

// One radix-4 step. Returns the largest difference between the four
// candidates entering one state. The first input is the one applied first
// in the direction of the recursion.
long Pair(const Vec& x, const Input& first, const Input& second, Direction dir, Vec& out) {
  std::array<std::array<long, 4>, kStates> cand;
  std::array<int, kStates> count{};
  for (int s = 0; s < kStates; ++s) {
    for (int u1 = 0; u1 < 2; ++u1) {
      const int m = kTrellis.next[s][u1];
      for (int u2 = 0; u2 < 2; ++u2) {
        const int e = kTrellis.next[m][u2];
        if (dir == Direction::kForward) {
          const long c = x[s] + Gamma(u1, kTrellis.parity[s][u1], first) +
                         Gamma(u2, kTrellis.parity[m][u2], second);
          cand[e][count[e]++] = c;
        } else {
          const long c = x[e] + Gamma(u1, kTrellis.parity[s][u1], second) +
                         Gamma(u2, kTrellis.parity[m][u2], first);
          cand[s][count[s]++] = c;
        }
      }
    }
  }
  long worst = 0;
  for (int s = 0; s < kStates; ++s) {
    const auto [low, high] = std::minmax_element(cand[s].begin(), cand[s].end());
    out[s] = *high;
    worst = std::max(worst, *high - *low);
  }
  return worst;
}

// =============================================================================
// Chains over every sequence of extreme inputs
// =============================================================================

const std::array<Input, 4> kExtremes = {{
    {-kVMax, -kParityMax},
    {-kVMax, kParityMax},
    {kVMax, -kParityMax},
    {kVMax, kParityMax},
}};

struct Worst {
  std::array<long, kMaxChain> candidate{};
  std::array<long, 2 * kMaxChain + 1> spread{};
  long consistency_errors = 0;

  void Merge(const Worst& other) {
    for (size_t n = 0; n < candidate.size(); ++n) {
      candidate[n] = std::max(candidate[n], other.candidate[n]);
    }
    for (size_t k = 0; k < spread.size(); ++k) {
      spread[k] = std::max(spread[k], other.spread[k]);
    }
    consistency_errors += other.consistency_errors;
  }

  long CandidateFrom(int first) const {
    return *std::max_element(candidate.begin() + first, candidate.end());
  }

  long SpreadFrom(int first) const {
    return *std::max_element(spread.begin() + first, spread.end());
  }
};

void Walk(const Vec& x, int n, int depth, Direction dir, Worst& worst,
          std::vector<Vec>* keep = nullptr, int keep_at = -1) {
  if (n == 0) worst.spread[0] = std::max(worst.spread[0], Spread(x));
  if (keep != nullptr && n == keep_at) keep->push_back(Rotate(x));
  if (n == depth) return;
  for (const Input& first : kExtremes) {
    const Vec middle = Step(x, first, dir);
    for (const Input& second : kExtremes) {
      Vec out;
      const long c = Pair(x, first, second, dir, out);
      if (out != Step(middle, second, dir)) ++worst.consistency_errors;
      worst.candidate[n] = std::max(worst.candidate[n], c);
      worst.spread[2 * n + 1] = std::max(worst.spread[2 * n + 1], Spread(middle));
      worst.spread[2 * n + 2] = std::max(worst.spread[2 * n + 2], Spread(out));
      Walk(out, n + 1, depth, dir, worst, keep, keep_at);
    }
  }
}

Worst Chains(const std::vector<Vec>& starts, int depth, Direction dir,
             std::vector<Vec>* keep = nullptr, int keep_at = -1) {
  Worst worst;
  for (const Vec& start : starts) Walk(start, 0, depth, dir, worst, keep, keep_at);
  return worst;
}

// =============================================================================
// Start vectors
// =============================================================================

uint64_t NextRandom(uint64_t& state) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

long RandomRange(uint64_t& state, long low, long high) {
  return low + static_cast<long>(NextRandom(state) % static_cast<uint64_t>(high - low + 1));
}

Vec Zero() { return Vec{}; }

Vec SegmentStart() {
  Vec x;
  x.fill(kStartOffset);
  x[0] = 0;
  return x;
}

// every vector with entries 0 and -depth
std::vector<Vec> Corners(long depth) {
  std::vector<Vec> all;
  for (int mask = 0; mask < (1 << kStates); ++mask) {
    Vec x;
    for (int s = 0; s < kStates; ++s) x[s] = ((mask >> s) & 1) ? -depth : 0;
    all.push_back(x);
  }
  return all;
}

// Tail vectors: three termination steps from every state, where u = s2 ^ s3
// clears the feedback, with every sign of the six tail LLRs.
std::vector<Vec> Tails() {
  std::vector<Vec> all;
  for (int signs = 0; signs < 64; ++signs) {
    Vec t;
    for (int s = 0; s < kStates; ++s) {
      int state = s;
      long sum = 0;
      for (int j = 0; j < 3; ++j) {
        const int s2 = (state >> 1) & 1;
        const int s3 = state & 1;
        const int u = s2 ^ s3;
        const Input in = {((signs >> (2 * j)) & 1) ? kTailLlrMax : -kTailLlrMax,
                          ((signs >> (2 * j + 1)) & 1) ? kTailLlrMax : -kTailLlrMax};
        sum += Gamma(u, kTrellis.parity[state][u], in);
        state = kTrellis.next[state][u];
      }
      if (state != 0) std::fprintf(stderr, "termination from state %d ends in %d\n", s, state);
      t[s] = sum;
    }
    all.push_back(t);
  }
  return all;
}

std::vector<Vec> Deduplicate(const std::vector<Vec>& vectors) {
  std::set<Vec> unique(vectors.begin(), vectors.end());
  return {unique.begin(), unique.end()};
}

// =============================================================================
// Report
// =============================================================================

int g_failures = 0;

void Report(const std::string& what, long worst, long bound) {
  const bool ok = worst <= bound;
  if (!ok) ++g_failures;
  std::printf("%-64s worst %6ld  bound %6ld  %s\n", what.c_str(), worst, bound,
              ok ? "ok" : "EXCEEDED");
}

void ReportConsistency(const std::string& what, const Worst& worst) {
  if (worst.consistency_errors != 0) {
    ++g_failures;
    std::printf("%-64s %ld radix-4 results differ from two radix-2 steps\n", what.c_str(),
                worst.consistency_errors);
  }
}

// =============================================================================
// Checks
// =============================================================================

// Every state reaches every state by exactly one path of three steps, so the
// largest path difference bounds the spread from any start vector.
void CheckPaths() {
  long worst = 0;
  long bad_pairs = 0;
  for (int seq = 0; seq < 64; ++seq) {
    for (int s = 0; s < kStates; ++s) {
      std::array<int, kStates> paths{};
      std::array<long, kStates> metric{};
      for (int bits = 0; bits < 8; ++bits) {
        int state = s;
        long sum = 0;
        for (int j = 0; j < 3; ++j) {
          const int u = (bits >> j) & 1;
          sum += Gamma(u, kTrellis.parity[state][u], kExtremes[(seq >> (2 * j)) & 3]);
          state = kTrellis.next[state][u];
        }
        ++paths[state];
        metric[state] = sum;
      }
      for (int e = 0; e < kStates; ++e) {
        if (paths[e] != 1) ++bad_pairs;
      }
      worst = std::max(worst, Spread(metric));
    }
  }
  Report("three-step paths between one pair of states (must be one)",
         bad_pairs == 0 ? 1 : 2, 1);
  Report("three-step path metric difference from one state", worst, kSpreadBound);
}

void CheckAnyStart() {
  std::vector<Vec> starts = {Zero(), SegmentStart()};
  for (long depth : {kSpreadBound, kHalfModulus - 1, 100000L}) {
    const std::vector<Vec> corners = Corners(depth);
    starts.insert(starts.end(), corners.begin(), corners.end());
  }
  uint64_t random = kSeedAnyStart;
  for (int i = 0; i < kAnyStartVectors; ++i) {
    Vec x;
    for (long& m : x) m = RandomRange(random, -1000000, 1000000);
    starts.push_back(x);
  }
  for (Direction dir : {Direction::kForward, Direction::kBackward}) {
    const Worst worst = Chains(starts, 2, dir);
    const std::string name = dir == Direction::kForward ? "alpha" : "beta";
    ReportConsistency(name, worst);
    Report(name + " spread after three or more steps, " + std::to_string(starts.size()) +
               " start vectors",
           worst.SpreadFrom(3), kSpreadBound);
  }
}

void CheckCandidates() {
  std::vector<Vec> starts = Corners(kSpreadBound);
  for (Direction dir : {Direction::kForward, Direction::kBackward}) {
    const std::string name = dir == Direction::kForward ? "alpha" : "beta";
    const Worst first = Chains(starts, 1, dir);
    Report(name + " first radix-4 candidates, start spread up to 282", first.candidate[0],
           kCandidateBound);

    const Worst steady = Chains({Zero(), SegmentStart()}, kLongChain, dir);
    ReportConsistency(name, steady);
    Report(name + " radix-4 candidates from the third step on", steady.CandidateFrom(2),
           kCandidateBound);
    Report(name + " spread at every step", steady.SpreadFrom(0), kHalfModulus - 1);
  }
}

void CheckSegmentStart() {
  const Worst worst = Chains({SegmentStart()}, kLongChain, Direction::kForward);
  Report("segment-0 start: radix-4 candidates, first two steps",
         std::max(worst.candidate[0], worst.candidate[1]), kStartBound);
  Report("segment-0 start: radix-4 candidates, later steps", worst.CandidateFrom(2),
         kCandidateBound);
  Report("segment-0 start: spread at every step", worst.SpreadFrom(0), kHalfModulus - 1);
}

// Returns the vectors two radix-2 steps after the tail, which can be stored
// as boundaries when a segment ends in a short window.
std::vector<Vec> CheckTails(long& tail_worst) {
  const std::vector<Vec> tails = Tails();
  long spread = 0;
  for (const Vec& t : tails) spread = std::max(spread, Spread(t));
  Report("tail vector spread", spread, kTailSpreadBound);

  std::vector<Vec> after_tail;
  const Worst worst = Chains(tails, kLongChain, Direction::kBackward, &after_tail, 1);
  ReportConsistency("tail", worst);
  tail_worst = worst.CandidateFrom(0);
  Report("tail start: radix-4 candidates, first two steps",
         std::max(worst.candidate[0], worst.candidate[1]), kStartBound);
  Report("tail start: radix-4 candidates, later steps", worst.CandidateFrom(2),
         kCandidateBound);
  Report("tail start: spread at every step", worst.SpreadFrom(0), kHalfModulus - 1);
  return Deduplicate(after_tail);
}

// Restoration lowers each difference to state 0 by at most 3. Stored vectors
// are checked at every corner of that loss box.
void CheckRestore(const std::vector<Vec>& after_tail, long unrestored_worst) {
  std::vector<Vec> stored;
  std::vector<Vec> settled;
  Chains({Zero(), SegmentStart()}, 3, Direction::kForward, &settled, 3);
  Chains({Zero()}, 3, Direction::kBackward, &settled, 3);
  settled = Deduplicate(settled);

  // The widest vectors of each pool and a fixed sample of the rest keep the
  // run short.
  uint64_t random = kSeedRestore;
  for (std::vector<Vec> pool : {settled, after_tail}) {
    std::sort(pool.begin(), pool.end(),
              [](const Vec& a, const Vec& b) { return Spread(a) > Spread(b); });
    for (int i = 0; i < kRestoreWidest && i < static_cast<int>(pool.size()); ++i) {
      stored.push_back(pool[i]);
    }
    for (int i = 0; i < kRestoreSamples && !pool.empty(); ++i) {
      stored.push_back(pool[NextRandom(random) % pool.size()]);
    }
  }

  Worst worst;
  for (const Vec& x : stored) {
    for (int mask = 0; mask < (1 << (kStates - 1)); ++mask) {
      Vec restored = x;
      for (int s = 1; s < kStates; ++s) {
        if ((mask >> (s - 1)) & 1) restored[s] -= kRestoreLoss;
      }
      for (Direction dir : {Direction::kForward, Direction::kBackward}) {
        Worst one;
        Walk(restored, 0, 2, dir, one);
        worst.Merge(one);
      }
    }
  }
  ReportConsistency("restored", worst);
  Report("restored start: radix-4 candidates, " + std::to_string(stored.size()) +
             " stored vectors",
         worst.CandidateFrom(0), std::max(unrestored_worst, kCandidateBound) + kRestoreLoss);
  Report("restored start: radix-4 candidates inside half the modulus",
         worst.CandidateFrom(0), kHalfModulus - 1);
  Report("restored start: spread", worst.SpreadFrom(0), kHalfModulus - 1);
}

// Inputs anywhere in range, not only at the extremes.
void CheckRandomInputs() {
  uint64_t random = kSeedRandomInputs;
  const std::vector<Vec> tails = Tails();
  long early = 0;
  long late = 0;
  for (int i = 0; i < kRandomChains; ++i) {
    const int kind = static_cast<int>(NextRandom(random) % 3);
    const Direction dir = kind == 0 ? Direction::kForward : Direction::kBackward;
    Vec x = kind == 0 ? SegmentStart() : kind == 1 ? tails[NextRandom(random) % tails.size()]
                                                   : Zero();
    for (int n = 0; n < kMaxChain; ++n) {
      const Input first = {RandomRange(random, -kVMax, kVMax),
                           RandomRange(random, -kParityMax, kParityMax)};
      const Input second = {RandomRange(random, -kVMax, kVMax),
                            RandomRange(random, -kParityMax, kParityMax)};
      Vec out;
      const long c = Pair(x, first, second, dir, out);
      (n < 2 ? early : late) = std::max(n < 2 ? early : late, c);
      x = out;
    }
  }
  Report("random inputs: radix-4 candidates, first two steps", early, kStartBound);
  Report("random inputs: radix-4 candidates, later steps", late, kCandidateBound);
}

}  // namespace

int main() {
  std::printf("V in [-%ld, %ld], parity in [-%ld, %ld], tail LLRs in [-%ld, %ld]\n", kVMax,
              kVMax, kParityMax, kParityMax, kTailLlrMax, kTailLlrMax);
  std::printf("extreme inputs over every sequence of up to %d radix-4 steps\n\n", kLongChain);

  CheckPaths();
  CheckAnyStart();
  CheckCandidates();
  CheckSegmentStart();
  long tail_worst = 0;
  const std::vector<Vec> after_tail = CheckTails(tail_worst);
  CheckRestore(after_tail, tail_worst);
  CheckRandomInputs();

  if (g_failures != 0) {
    std::printf("\nmetric_bound: %d bounds exceeded\n", g_failures);
    return 1;
  }
  std::printf("\nmetric_bound: every bound holds\n");
  return 0;
}
