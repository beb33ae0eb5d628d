// -----------------------------------------------------------------------------
// htd_model_test.cpp : self-test of the model, channel and DPI layer
// -----------------------------------------------------------------------------

#include "htd_model.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <string>
#include <vector>

#include "htd_chan.h"
#include "htd_plain.h"
#include "svdpi.h"

using namespace htd;

extern "C" {
int  htd_chan_block(int k, int f1, int f2, int poly, int seed, double ebn0_db, int mode);
int  htd_blk_beats(int id);
void htd_blk_get_beat(int id, int idx, svBitVecVal* data);
void htd_blk_set_beat(int id, int idx, const svBitVecVal* data);
int  htd_blk_info_bit(int id, int pos);
void htd_model_run(int id, int iter_limit, int scale, int es_en, int poly, int abort_after_half,
                   int compress_en, int early_stop_en, int p_max, int l_max);
int  htd_model_halves(int id);
int  htd_model_cause(int id);
int  htd_model_crc_checked(int id);
int  htd_model_crc_pass(int id);
int  htd_model_word(int id, int w);
int  htd_qpp_random(int k, int seed, int* f1, int* f2);
int  htd_qpp_is_perm(int k, int f1, int f2);
void htd_blk_free(int id);
}

namespace {

// -----------------------------------------------------------------------------
// Seeds and fixed values
// -----------------------------------------------------------------------------

constexpr int      kSeedEncoder    = 0x0e1c;
constexpr int      kSeedCrc        = 0x0c2c;
constexpr int      kSeedCompress   = 0x0c0e;
constexpr int      kSeedCrossCheck = 0x0ac5;
constexpr int      kSeedExtreme    = 0x0e27;
constexpr int      kSeedNoiseless  = 0x0a11;
constexpr int      kSeedStop       = 0x05f0;
constexpr int      kSeedDpi        = 0x0d91;
constexpr int      kSeedGaussian   = 0x6a55;
constexpr uint32_t kCrc24A         = 0x864cfb;
constexpr uint32_t kCrc24B         = 0x800063;

// TS 36.212 table 5.1.3-3, a few rows
struct QppRow {
  int k;
  int f1;
  int f2;
};
constexpr QppRow kStandardQpp[] = {{40, 3, 10},    {48, 7, 12},    {104, 7, 26},   {528, 17, 66},
                                   {1008, 55, 84}, {2048, 31, 64}, {4096, 31, 64}, {6144, 263, 480}};

// -----------------------------------------------------------------------------
// Check bookkeeping
// -----------------------------------------------------------------------------

int g_passed = 0;
int g_failed = 0;

bool check(bool ok, const char* format, ...) {
  if (ok) {
    ++g_passed;
    return true;
  }
  ++g_failed;
  char    text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("FAIL %s\n", text);
  return false;
}

int mod_metric(int value) {
  return ((value % kMetricMod) + kMetricMod) % kMetricMod;
}

int standard_f1(int k) {
  for (const QppRow& row : kStandardQpp)
    if (row.k == k) return row.f1;
  return -1;
}

void pick_qpp(int k, int seed, int& f1, int& f2) {
  for (const QppRow& row : kStandardQpp) {
    if (row.k == k) {
      f1 = row.f1;
      f2 = row.f2;
      return;
    }
  }
  if (!qpp_random(k, seed, f1, f2)) f1 = f2 = -1;
}

Job make_job(const Block& block, int iter, int scale, bool es_en, uint32_t poly, int abort_after) {
  Job job;
  job.k                = block.k;
  job.f1               = block.f1;
  job.f2               = block.f2;
  job.iter_limit       = iter;
  job.scale            = scale;
  job.es_en            = es_en;
  job.poly             = poly;
  job.abort_after_half = abort_after;
  return job;
}

Build make_build(bool compress_en, bool early_stop_en) {
  Build build;
  build.compress_en   = compress_en;
  build.early_stop_en = early_stop_en;
  return build;
}

int bit_errors(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  int count = 0;
  for (size_t i = 0; i < a.size() && i < b.size(); ++i) count += a[i] != b[i];
  return count + static_cast<int>(std::max(a.size(), b.size()) - std::min(a.size(), b.size()));
}

// -----------------------------------------------------------------------------
// Encoder
// -----------------------------------------------------------------------------

// Re-runs both constituent codes from the model's trellis table and checks
// every parity bit, the tail bits and the final state.
void test_encoder() {
  const Trellis& t    = trellis();
  const int      ks[] = {40, 48, 104, 272, 528, 1008, 2048, 6144, 1000, 3200};
  int            seed = kSeedEncoder;
  for (int k : ks) {
    int f1;
    int f2;
    pick_qpp(k, seed, f1, f2);
    Rng                        rng(seed_of(seed++, 1));
    const std::vector<uint8_t> info = random_info(k, kCrc24A, rng);
    const Codeword             code = turbo_encode(info, f1, f2);

    int mismatches = 0;
    int ends[2]    = {0, 0};
    for (int d = 0; d < 2; ++d) {
      int s = 0;
      for (int i = 0; i < k; ++i) {
        const int u = d == 0 ? info[i] : info[qpp(k, f1, f2, i)];
        const int z = d == 0 ? code.z[i] : code.z2[i];
        mismatches += t.parity[s][u] != z;
        s = t.next[s][u];
      }
      const uint8_t* xt = d == 0 ? code.x_tail : code.x2_tail;
      const uint8_t* zt = d == 0 ? code.z_tail : code.z2_tail;
      for (int j = 0; j < 3; ++j) {
        mismatches += xt[j] != t.tail_input[s];
        mismatches += zt[j] != t.parity[s][xt[j]];
        s = t.next[s][xt[j]];
      }
      ends[d] = s;
    }
    check(mismatches == 0, "encoder K=%d: %d parity or tail bits differ from the trellis", k, mismatches);
    check(ends[0] == 0 && ends[1] == 0 && code.end_state[0] == 0 && code.end_state[1] == 0,
          "encoder K=%d: termination ends in states %d and %d", k, ends[0], ends[1]);
  }
}

// -----------------------------------------------------------------------------
// Interleaver
// -----------------------------------------------------------------------------

bool sorted_perm(int k, int f1, int f2) {
  std::vector<int> image(k);
  for (int x = 0; x < k; ++x) image[x] = static_cast<int>((int64_t{f1} * x + int64_t{f2} * x * x) % k);
  std::sort(image.begin(), image.end());
  for (int x = 0; x < k; ++x)
    if (image[x] != x) return false;
  return true;
}

void test_qpp() {
  for (const QppRow& row : kStandardQpp) {
    check(qpp_is_perm(row.k, row.f1, row.f2) && sorted_perm(row.k, row.f1, row.f2),
          "standard QPP K=%d f1=%d f2=%d is not a permutation", row.k, row.f1, row.f2);
  }

  // an even f1 maps x and x + K/2 together
  check(!qpp_is_perm(40, 2, 10) && !sorted_perm(40, 2, 10), "QPP K=40 f1=2 f2=10 taken as a permutation");
  check(!qpp_is_perm(6144, 262, 480), "QPP K=6144 f1=262 f2=480 taken as a permutation");
  check(!qpp_is_perm(40, 1, 2), "QPP K=40 f1=1 f2=2 taken as a permutation");

  int bad       = 0;
  int first_bad = 0;
  for (int k = 40; k <= 6144; k += 8) {
    int        f1 = 0;
    int        f2 = 0;
    const bool ok = qpp_random(k, k, f1, f2) && f1 % 2 == 1 && f2 % 2 == 0 && f1 < k && f2 < k && f2 > 0 &&
                    qpp_is_perm(k, f1, f2);
    if (!ok && !bad++) first_bad = k;
  }
  check(bad == 0, "random QPP failed for %d values of K, first K=%d", bad, first_bad);

  int sampled_bad = 0;
  for (int k : {40, 56, 120, 1000, 2024, 6136, 6144}) {
    for (int seed = 0; seed < 4; ++seed) {
      int f1 = 0;
      int f2 = 0;
      if (htd_qpp_random(k, seed, &f1, &f2) != 1 || !sorted_perm(k, f1, f2) ||
          htd_qpp_is_perm(k, f1, f2) != 1)
        ++sampled_bad;
    }
  }
  check(sampled_bad == 0, "DPI random QPP: %d draws not a permutation", sampled_bad);
  int f1 = 0;
  int f2 = 0;
  check(htd_qpp_random(44, 1, &f1, &f2) == 0, "random QPP accepted K=44");
}

// -----------------------------------------------------------------------------
// CRC-24
// -----------------------------------------------------------------------------

void test_crc() {
  int seed = kSeedCrc;
  for (uint32_t poly : {kCrc24A, kCrc24B}) {
    for (int k : {40, 1008, 6144}) {
      Rng                  rng(seed_of(seed++, 1));
      std::vector<uint8_t> bits = random_info(k, poly, rng);
      check(crc_pass(bits, poly), "CRC poly %06x K=%d: generated block fails the test", poly, k);
      const int flip = rng.below(k);
      bits[flip] ^= 1;
      check(!crc_pass(bits, poly), "CRC poly %06x K=%d: one flipped bit at %d still passes", poly, k, flip);
    }
  }

  // single term x^24 + 1 against a hand-made codeword: 1 followed by 23 zeros and 1
  std::vector<uint8_t> hand(40, 0);
  hand[40 - 25] = 1;
  hand[39]      = 1;
  check(crc_pass(hand, 0x000001), "CRC x^24+1 hand codeword rejected");
  hand[39] = 0;
  check(!crc_pass(hand, 0x000001), "CRC x^24+1 accepted a non-codeword");
  check(crc_pass(std::vector<uint8_t>(6144, 0), kCrc24A), "CRC of the all-zero block fails");

  const int            id = htd_chan_block(1024, 31, 64, static_cast<int>(kCrc24B), seed, 0.0, kModeAwgn);
  std::vector<uint8_t> info(1024);
  for (int i = 0; i < 1024; ++i) info[i] = static_cast<uint8_t>(htd_blk_info_bit(id, i));
  check(crc_pass(info, kCrc24B), "CRC-24B of a DPI block fails the test");
  htd_blk_free(id);
}

// -----------------------------------------------------------------------------
// Fixed-point rules
// -----------------------------------------------------------------------------

void test_arithmetic() {
  struct Case {
    int lambda;
    int v;
    int scale;
    int expect;
  };
  const Case cases[] = {{-1, 0, 16, -1}, {-1, 0, 1, 0},      {100, 0, 12, 63},   {-100, 0, 12, -63},
                        {-8, 0, 1, 0},   {-9, 0, 1, -1},     {7, 0, 1, 0},       {8, 0, 1, 1},
                        {40, 8, 12, 24}, {-40, -8, 12, -24}, {-41, -8, 12, -25}, {5, 5, 16, 0}};
  for (const Case& c : cases) {
    const int got = extrinsic(c.lambda, c.v, c.scale);
    check(got == c.expect, "extrinsic(Lambda=%d, V=%d, s=%d) = %d, expected %d", c.lambda, c.v, c.scale, got,
          c.expect);
  }
  check(sat(70, 7) == 63 && sat(-64, 7) == -63 && sat(-63, 7) == -63, "sat7 limits");
  check(signed10(1023) == -1 && signed10(512) == -512 && signed10(511) == 511 && signed10(-1) == -1,
        "signed10 reading");

  // section 6 SISO counts
  struct Seg {
    int k;
    int p;
  };
  const Seg segs[] = {{40, 1},   {48, 1},  {64, 2},    {272, 8}, {528, 8},
                      {1008, 8}, {504, 4}, {6144, 16}, {6136, 4}};
  for (const Seg& s : segs)
    check(siso_count(s.k, kDefaultPMax) == s.p, "SISO count of K=%d is %d, expected %d", s.k,
          siso_count(s.k, kDefaultPMax), s.p);

  // tail vector: only x(K) set, so states with s2 == s3 collect it
  Llrs llrs;
  llrs.tail.fill(0);
  llrs.tail[0]    = 10;
  const Metric t1 = tail_vector(llrs, 0);
  const Metric e1 = {10, 0, 0, 10, 10, 0, 0, 10};
  check(t1 == e1, "tail vector of x(K) alone");

  // z'(K+2) alone: the third tail parity equals s1 of the start state
  llrs.tail.fill(0);
  llrs.tail[11]   = -7;
  const Metric t2 = tail_vector(llrs, 1);
  const Metric e2 = {mod_metric(-7), mod_metric(-7), mod_metric(-7), mod_metric(-7), 0, 0, 0, 0};
  check(t2 == e2, "tail vector of z'(K+2) alone");
}

// -----------------------------------------------------------------------------
// Compression
// -----------------------------------------------------------------------------

void test_compression() {
  struct Hand {
    int d1;
    int shift;
    int q1;
    int back;
  };
  const Hand hand[] = {{127, 0, 127, 127},   {-128, 0, -128, -128}, {128, 1, 64, 128},
                       {-129, 1, -65, -130}, {511, 2, 127, 508},    {-512, 2, -128, -512},
                       {255, 1, 127, 254},   {-257, 2, -65, -260},  {0, 0, 0, 0}};
  for (const Hand& h : hand) {
    Metric m{};
    m[0] = 300;
    m[1] = (300 + h.d1 + 2048) % 1024;
    for (int i = 2; i < kStates; ++i) m[i] = 300;
    const Packed p = compress(m);
    const Metric r = restore(p);
    check(p.shift == h.shift && p.q[0] == h.q1 && signed10(r[1]) == h.back && r[0] == 0,
          "compress d=%d: shift %d q %d restored %d", h.d1, p.shift, p.q[0], signed10(r[1]));
  }

  Rng rng(seed_of(kSeedCompress, 1));
  int bad_exact  = 0;
  int bad_range  = 0;
  int bad_fields = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const int width = 1 + rng.below(10);
    Metric    m{};
    m[0]           = rng.below(kMetricMod);
    int d[kStates] = {};
    for (int i = 1; i < kStates; ++i) {
      d[i] = rng.below(1 << width) - (1 << (width - 1));
      m[i] = (m[0] + d[i] + 4 * kMetricMod) % kMetricMod;
    }
    const Packed p  = compress(m);
    const Metric r  = restore(p);
    const int    bw = diff_width(m);
    if (p.shift != std::max(0, bw - kTargetWidth) || r[0] != 0) ++bad_fields;
    for (int i = 1; i < kStates; ++i) {
      if (p.q[i - 1] < -128 || p.q[i - 1] > 127) ++bad_fields;
      const int back = signed10(r[i]);
      if (bw <= kTargetWidth && back != d[i]) ++bad_exact;
      if (back > d[i] || back < d[i] - (1 << p.shift) + 1) ++bad_range;
    }
  }
  check(bad_fields == 0, "compression: %d words with a wrong shift or field width", bad_fields);
  check(bad_exact == 0, "compression: %d differences not exact within the target width", bad_exact);
  check(bad_range == 0, "compression: %d restored differences out of range", bad_range);
}

// -----------------------------------------------------------------------------
// Descriptor rules
// -----------------------------------------------------------------------------

void test_descriptor() {
  Build build;
  Job   base;
  base.k          = 6144;
  base.f1         = 263;
  base.f2         = 480;
  base.iter_limit = 6;
  base.scale      = 12;
  base.es_en      = true;
  base.poly       = kCrc24A;
  check(descriptor_valid(build, base), "standard K=6144 descriptor refused");

  struct Bad {
    const char* what;
    int         k;
    int         f1;
    int         f2;
    int         iter;
    int         scale;
    uint32_t    poly;
  };
  const Bad bad[] = {{"K below 40", 32, 3, 10, 6, 12, kCrc24A},
                     {"K above K_MAX", 6152, 3, 10, 6, 12, kCrc24A},
                     {"K not a multiple of 8", 44, 3, 10, 6, 12, kCrc24A},
                     {"segment over L_MAX", 6136, 3, 10, 6, 12, kCrc24A},
                     {"f1 even", 40, 2, 10, 6, 12, kCrc24A},
                     {"f2 odd", 40, 3, 9, 6, 12, kCrc24A},
                     {"f1 not below K", 40, 41, 10, 6, 12, kCrc24A},
                     {"f2 not below K", 40, 3, 40, 6, 12, kCrc24A},
                     {"ITER 0", 40, 3, 10, 0, 12, kCrc24A},
                     {"ITER 9", 40, 3, 10, 9, 12, kCrc24A},
                     {"SCALE 0", 40, 3, 10, 6, 0, kCrc24A},
                     {"SCALE 17", 40, 3, 10, 6, 17, kCrc24A},
                     {"ESEN with even POLY", 40, 3, 10, 6, 12, 0x864cfa}};
  for (const Bad& b : bad) {
    Job job        = base;
    job.k          = b.k;
    job.f1         = b.f1;
    job.f2         = b.f2;
    job.iter_limit = b.iter;
    job.scale      = b.scale;
    job.poly       = b.poly;
    check(!descriptor_valid(build, job), "descriptor with %s accepted", b.what);
  }
  Job even_poly  = base;
  even_poly.poly = 0x864cfa;
  check(descriptor_valid(make_build(true, false), even_poly),
        "ESEN with even POLY refused without early stop");
}

// -----------------------------------------------------------------------------
// Radix-2 cross-check
// -----------------------------------------------------------------------------

Llrs extreme_llrs(int k, Rng& rng) {
  Llrs llrs;
  auto pick = [&] { return rng.bit() ? 31 : -31; };
  for (int i = 0; i < k; ++i) {
    llrs.sys.push_back(pick());
    llrs.par1.push_back(pick());
    llrs.par2.push_back(pick());
  }
  for (int& v : llrs.tail) v = pick();
  return llrs;
}

bool same_run(const char* label, int seed, const Build& build, const Job& job, const Llrs& llrs) {
  Trace              trace;
  const Result       r = decode(build, job, llrs, &trace);
  const PlainOutcome p = plain_decode(build, job, llrs);

  int lambda_diff = 0;
  int hd_diff     = 0;
  int first       = -1;
  for (size_t h = 0; h < trace.lambda.size() && h < p.lambda.size(); ++h) {
    for (int i = 0; i < job.k; ++i) {
      if (trace.lambda[h][i] != p.lambda[h][i]) {
        if (!lambda_diff++) first = static_cast<int>(h) * job.k + i;
      }
      hd_diff += trace.hd[h][i] != p.hd_trace[h][i];
    }
  }
  const bool ok = r.valid && trace.lambda.size() == p.lambda.size() && lambda_diff == 0 && hd_diff == 0 &&
                  r.halves == p.halves && r.cause == p.cause && r.crc_checked == p.crc_checked &&
                  r.crc_pass == p.crc_pass && r.hd == p.hd && p.wide_difference == 0;
  return check(
      ok,
      "radix-2 vs radix-4 %s seed %d: K=%d f1=%d f2=%d ITER=%d SCALE=%d ESEN=%d poly=%06x abort=%d CMP=%d "
      "ES=%d: halves %d/%d cause %d/%d Lambda diffs %d (first half %d pos %d) HD diffs %d",
      label, seed, job.k, job.f1, job.f2, job.iter_limit, job.scale, job.es_en, job.poly,
      job.abort_after_half, build.compress_en, build.early_stop_en, r.halves, p.halves, r.cause, p.cause,
      lambda_diff, first < 0 ? -1 : first / job.k + 1, first < 0 ? -1 : first % job.k, hd_diff);
}

void test_cross_check() {
  Rng       rng(seed_of(kSeedCrossCheck, 1));
  const int fixed_k[] = {40, 48, 64, 104, 272, 528, 544, 1008, 1088, 2048, 6144};
  int       seed      = kSeedCrossCheck;
  int       jobs      = 0;

  for (int round = 0; round < 6; ++round) {
    for (int k : fixed_k) {
      if (k >= 2048 && round >= 2) continue;
      int f1;
      int f2;
      if (round % 2 == 0 && standard_f1(k) > 0)
        pick_qpp(k, seed, f1, f2);
      else
        qpp_random(k, seed, f1, f2);

      const int      mode       = round % 3 == 0 ? kModeAwgn : round % 3 == 1 ? kModeRandom : kModeNoiseless;
      const double   ebn0       = -1.0 + 0.5 * rng.below(7);
      const uint32_t poly       = rng.bit() ? kCrc24A : kCrc24B;
      const int      block_seed = seed++;
      const Block    block      = make_block(k, f1, f2, poly, block_seed, ebn0, mode);
      const Llrs     llrs       = llrs_from_beats(k, block.beats);
      const Job      job        = make_job(block, 1 + rng.below(8), 1 + rng.below(16), rng.bit(), poly,
                               rng.below(4) == 0 ? 1 + rng.below(16) : 0);
      for (bool cmp : {false, true}) {
        same_run(mode == kModeAwgn     ? "awgn"
                 : mode == kModeRandom ? "random"
                                       : "noiseless",
                 block_seed, make_build(cmp, rng.below(4) != 0), job, llrs);
        ++jobs;
      }
    }
  }

  // random valid K, half with extreme inconsistent LLRs at full scale
  for (int i = 0; i < 64; ++i) {
    int k;
    do {
      k = 8 * (5 + rng.below(763));
    } while (siso_count(k, kDefaultPMax) == 0 || k / siso_count(k, kDefaultPMax) > kDefaultLMax);
    int f1;
    int f2;
    qpp_random(k, seed++, f1, f2);
    const bool     extreme    = i % 2 == 0;
    const uint32_t poly       = kCrc24A;
    const int      block_seed = seed++;
    const Block    block      = make_block(k, f1, f2, poly, block_seed, 0.25 * rng.below(8), kModeAwgn);
    const Llrs     llrs       = extreme ? extreme_llrs(k, rng) : llrs_from_beats(k, block.beats);
    const Job      job        = make_job(block, extreme ? 8 : 1 + rng.below(8),
                             extreme && rng.bit() ? 16 : 1 + rng.below(16), !extreme && rng.bit(), poly, 0);
    same_run(extreme ? "extreme" : "awgn", block_seed, make_build(i % 4 < 2, true), job, llrs);
    ++jobs;
  }

  // a coefficient pair that is not a permutation still decodes the same way
  {
    const Block block = make_block(40, 1, 2, 0, seed, 1.0, kModeAwgn);
    same_run("non-permutation", seed, make_build(true, true), make_job(block, 3, 12, false, 0, 0),
             llrs_from_beats(40, block.beats));
    ++jobs;
  }
  std::printf("cross-check: %d jobs compared\n", jobs);
}

// -----------------------------------------------------------------------------
// Decoding outcomes
// -----------------------------------------------------------------------------

void test_noiseless() {
  int seed = kSeedNoiseless;
  for (int k : {40, 272, 1008, 6144}) {
    int f1;
    int f2;
    pick_qpp(k, seed, f1, f2);
    for (bool cmp : {false, true}) {
      const Block  clean = make_block(k, f1, f2, kCrc24A, seed, 0.0, kModeNoiseless);
      const Result r =
          decode(make_build(cmp, true), make_job(clean, 2, 12, false, 0, 0), llrs_from_beats(k, clean.beats));
      check(bit_errors(r.hd, clean.info) == 0 && r.halves == 4 && r.cause == kCauseLimit,
            "noiseless K=%d CMP=%d: %d bit errors, halves %d", k, cmp, bit_errors(r.hd, clean.info),
            r.halves);

      const Block  high = make_block(k, f1, f2, kCrc24A, seed + 1, 3.0, kModeAwgn);
      const Result rh   = decode(make_build(cmp, true), make_job(high, 4, 12, true, kCrc24A, 0),
                                 llrs_from_beats(k, high.beats));
      check(bit_errors(rh.hd, high.info) == 0 && rh.crc_checked && rh.crc_pass && rh.cause == kCauseEarlyStop,
            "Eb/N0 3 dB K=%d CMP=%d: %d bit errors, halves %d cause %d", k, cmp, bit_errors(rh.hd, high.info),
            rh.halves, rh.cause);
    }
    ++seed;
  }
}

void test_erasure_and_stops() {
  const Block zero = make_block(6144, 263, 480, kCrc24A, kSeedStop, 0.0, kModeErasure);
  const Llrs  zl   = llrs_from_beats(6144, zero.beats);

  for (bool cmp : {false, true}) {
    Trace        trace;
    const Result es = decode(make_build(cmp, true), make_job(zero, 8, 12, true, kCrc24A, 0), zl, &trace);
    check(es.halves == 1 && es.cause == kCauseEarlyStop && es.crc_checked && es.crc_pass &&
              std::count(es.hd.begin(), es.hd.end(), 1) == 0,
          "erasure with ESEN CMP=%d: halves %d cause %d", cmp, es.halves, es.cause);
    int nonzero = 0;
    for (int v : trace.lambda[0]) nonzero += v != 0;
    check(nonzero == 0, "erasure CMP=%d: %d non-zero Lambdas", cmp, nonzero);

    const Result limit = decode(make_build(cmp, true), make_job(zero, 3, 12, false, kCrc24A, 0), zl);
    check(limit.halves == 6 && limit.cause == kCauseLimit && !limit.crc_checked && !limit.crc_pass &&
              std::count(limit.hd.begin(), limit.hd.end(), 1) == 0,
          "erasure without ESEN CMP=%d: halves %d cause %d", cmp, limit.halves, limit.cause);

    const Result no_es = decode(make_build(cmp, false), make_job(zero, 2, 12, true, kCrc24A, 0), zl);
    check(no_es.halves == 4 && no_es.cause == kCauseLimit && !no_es.crc_checked && !no_es.crc_pass,
          "erasure with ESEN in a build without early stop CMP=%d: halves %d cause %d", cmp, no_es.halves,
          no_es.cause);
  }

  // abort rules
  const Build  build = make_build(true, true);
  const Result a1    = decode(build, make_job(zero, 8, 12, false, kCrc24A, 1), zl);
  check(a1.halves == 1 && a1.cause == kCauseAbort, "abort after half 1: halves %d cause %d", a1.halves,
        a1.cause);
  const Result a1e = decode(build, make_job(zero, 8, 12, true, kCrc24A, 1), zl);
  check(a1e.halves == 1 && a1e.cause == kCauseEarlyStop, "early stop over abort: halves %d cause %d",
        a1e.halves, a1e.cause);
  const Result a_last = decode(build, make_job(zero, 3, 12, false, kCrc24A, 6), zl);
  check(a_last.halves == 6 && a_last.cause == kCauseAbort, "abort in the last half: halves %d cause %d",
        a_last.halves, a_last.cause);
  const Result a_late = decode(build, make_job(zero, 3, 12, false, kCrc24A, 9), zl);
  check(a_late.halves == 6 && a_late.cause == kCauseLimit, "abort after the limit: halves %d cause %d",
        a_late.halves, a_late.cause);

  // a noisy block: HD after an interleaved half, CRC of the delivered bits
  const Block  noisy = make_block(6144, 263, 480, kCrc24A, kSeedStop + 1, 1.0, kModeAwgn);
  const Llrs   nl    = llrs_from_beats(6144, noisy.beats);
  Trace        trace;
  const Result full       = decode(build, make_job(noisy, 8, 12, false, kCrc24A, 0), nl, &trace);
  int          first_pass = 0;
  for (size_t h = 0; h < trace.hd.size() && !first_pass; ++h)
    if (h % 2 == 0 && crc_pass(trace.hd[h], kCrc24A)) first_pass = static_cast<int>(h) + 1;
  const Result stop = decode(build, make_job(noisy, 8, 12, true, kCrc24A, 0), nl);
  if (first_pass) {
    check(stop.halves == first_pass && stop.cause == kCauseEarlyStop && stop.hd == trace.hd[first_pass - 1],
          "noisy early stop: halves %d, first odd pass %d", stop.halves, first_pass);
  } else {
    check(stop.halves == 16 && stop.cause == kCauseLimit, "noisy block without a CRC pass: halves %d",
          stop.halves);
  }
  const Result a2 = decode(build, make_job(noisy, 8, 12, true, kCrc24A, 2), nl);
  check(a2.halves == 2 && a2.cause == kCauseAbort && a2.hd == trace.hd[1] &&
            a2.crc_pass == crc_pass(trace.hd[1], kCrc24A),
        "abort after half 2 on a noisy block: halves %d cause %d", a2.halves, a2.cause);
  check(first_pass > 1, "noisy block at 1 dB: first CRC pass at half %d, expected a later odd half",
        first_pass);
}

// -----------------------------------------------------------------------------
// Output stream
// -----------------------------------------------------------------------------

void test_output() {
  Result r;
  r.valid       = true;
  r.halves      = 3;
  r.cause       = kCauseEarlyStop;
  r.crc_checked = true;
  r.crc_pass    = true;
  check(status_word(r, 40, 0xa5, true) == 0xa3a3a5u, "status word %08x", status_word(r, 40, 0xa5, true));
  r.halves      = 16;
  r.cause       = kCauseAbort;
  r.crc_checked = false;
  r.crc_pass    = false;
  check(status_word(r, 6144, 0, false) == (0x1000u | 0x4000u | (6144u << 18)), "status word %08x",
        status_word(r, 6144, 0, false));

  std::vector<uint8_t> hd(72, 0);
  hd[0]                             = 1;
  hd[33]                            = 1;
  hd[71]                            = 1;
  const std::vector<uint32_t> words = output_words(hd);
  check(words.size() == 3 && words[0] == 1u && words[1] == 2u && words[2] == 0x80u, "output words of K=72");
}

// -----------------------------------------------------------------------------
// Channel and DPI layer
// -----------------------------------------------------------------------------

int lane_of(const svBitVecVal* data, int lane) {
  Beat beat = {data[0], data[1], data[2]};
  return beat_lane(beat, lane);
}

void test_dpi() {
  const Trellis& t = trellis();
  for (int k : {40, 1008, 6144}) {
    int f1;
    int f2;
    pick_qpp(k, kSeedDpi, f1, f2);
    const int id = htd_chan_block(k, f1, f2, static_cast<int>(kCrc24A), kSeedDpi, 0.0, kModeNoiseless);
    const int nb = (k + 15) / 16;
    check(htd_blk_beats(id) == 3 * nb + 1, "K=%d: %d beats", k, htd_blk_beats(id));

    std::vector<uint8_t> info(k);
    for (int i = 0; i < k; ++i) info[i] = static_cast<uint8_t>(htd_blk_info_bit(id, i));

    // systematic and parity lanes against a fresh trellis walk
    int bad = 0;
    int s1  = 0;
    int s2  = 0;
    for (int i = 0; i < 16 * nb; ++i) {
      svBitVecVal sys[3];
      svBitVecVal p1[3];
      svBitVecVal p2[3];
      htd_blk_get_beat(id, i / 16, sys);
      htd_blk_get_beat(id, nb + i / 16, p1);
      htd_blk_get_beat(id, 2 * nb + i / 16, p2);
      const int lane = i % 16;
      if (i >= k) {
        bad += lane_of(sys, lane) != 0 || lane_of(p1, lane) != 0 || lane_of(p2, lane) != 0;
        continue;
      }
      const int u2 = info[qpp(k, f1, f2, i)];
      bad += lane_of(sys, lane) != (info[i] ? -31 : 31);
      bad += lane_of(p1, lane) != (t.parity[s1][info[i]] ? -31 : 31);
      bad += lane_of(p2, lane) != (t.parity[s2][u2] ? -31 : 31);
      s1 = t.next[s1][info[i]];
      s2 = t.next[s2][u2];
    }
    check(bad == 0, "K=%d: %d systematic or parity lanes wrong", k, bad);

    // tail lanes: d(0), d(1), d(2) at K to K+3
    int x[2][3];
    int z[2][3];
    int state[2] = {s1, s2};
    for (int d = 0; d < 2; ++d) {
      for (int j = 0; j < 3; ++j) {
        x[d][j]  = t.tail_input[state[d]];
        z[d][j]  = t.tail_parity[state[d]];
        state[d] = t.tail_next[state[d]];
      }
    }
    const int   expect[16] = {x[0][0], z[0][1], x[1][0], z[1][1], z[0][0], x[0][2], z[1][0], x[1][2],
                              x[0][1], z[0][2], x[1][1], z[1][2], -1,      -1,      -1,      -1};
    svBitVecVal tail[3];
    htd_blk_get_beat(id, 3 * nb, tail);
    int tail_bad = 0;
    for (int lane = 0; lane < 16; ++lane)
      tail_bad += lane_of(tail, lane) != (expect[lane] < 0 ? 0 : expect[lane] ? -31 : 31);
    check(tail_bad == 0, "K=%d: %d tail lanes wrong", k, tail_bad);

    // model through the DPI layer
    htd_model_run(id, 2, 12, 1, static_cast<int>(kCrc24A), 0, 1, 1, kDefaultPMax, kDefaultLMax);
    const int words    = (k + 31) / 32;
    int       word_bad = 0;
    for (int w = 0; w < words; ++w) {
      uint32_t expect_word = 0;
      for (int b = 0; b < 32 && 32 * w + b < k; ++b)
        expect_word |= static_cast<uint32_t>(info[32 * w + b]) << b;
      word_bad += static_cast<uint32_t>(htd_model_word(id, w)) != expect_word;
    }
    check(word_bad == 0, "K=%d: %d output words differ from the info bits", k, word_bad);
    const uint32_t status = static_cast<uint32_t>(htd_model_word(id, words));
    check(htd_model_halves(id) == 1 && htd_model_cause(id) == kCauseEarlyStop &&
              htd_model_crc_checked(id) == 1 && htd_model_crc_pass(id) == 1 &&
              status == ((1u << 8) | (1u << 13) | (3u << 15) | (uint32_t(k) << 18)),
          "K=%d: DPI status halves %d cause %d word %08x", k, htd_model_halves(id), htd_model_cause(id),
          status);
    htd_blk_free(id);
  }

  // -32 clipped on entry, override reaches the model
  {
    const int   id = htd_chan_block(64, 7, 16, 0, kSeedDpi, 1.0, kModeAwgn);
    svBitVecVal all_low[3];
    Beat        low = {0, 0, 0};
    for (int lane = 0; lane < 16; ++lane) set_beat_lane(low, lane, -32);
    for (int i = 0; i < 3; ++i) all_low[i] = low[i];
    htd_blk_set_beat(id, 0, all_low);
    svBitVecVal back[3];
    htd_blk_get_beat(id, 0, back);
    check(back[0] == all_low[0] && back[1] == all_low[1] && back[2] == all_low[2], "beat override read back");

    std::vector<Beat> beats(htd_blk_beats(id));
    for (int i = 0; i < static_cast<int>(beats.size()); ++i) {
      svBitVecVal data[3];
      htd_blk_get_beat(id, i, data);
      beats[i] = {data[0], data[1], data[2]};
    }
    Llrs llrs = llrs_from_beats(64, beats);
    check(llrs.sys[0] == -31 && llrs.sys[15] == -31, "LLR -32 not clipped to -31");
    Block ref;
    ref.k          = 64;
    ref.f1         = 7;
    ref.f2         = 16;
    const Result r = decode(make_build(true, true), make_job(ref, 4, 12, false, 0, 0), llrs);
    htd_model_run(id, 4, 12, 0, 0, 0, 1, 1, kDefaultPMax, kDefaultLMax);
    const std::vector<uint32_t> words = output_words(r.hd);
    check(static_cast<uint32_t>(htd_model_word(id, 0)) == words[0] &&
              static_cast<uint32_t>(htd_model_word(id, 1)) == words[1] && htd_model_halves(id) == 8,
          "DPI model run on overridden beats");
    htd_blk_free(id);
    std::printf("freed-handle probe, one handle warning expected\n");
    std::fflush(stdout);
    check(htd_blk_beats(id) == 0, "freed handle still answers");
  }

  // same seed, same block
  {
    const Block a = make_block(1008, 55, 84, kCrc24A, kSeedDpi, 0.5, kModeAwgn);
    const Block b = make_block(1008, 55, 84, kCrc24A, kSeedDpi, 0.5, kModeAwgn);
    const Block c = make_block(1008, 55, 84, kCrc24A, kSeedDpi + 1, 0.5, kModeAwgn);
    check(a.beats == b.beats && a.info == b.info, "a seed does not repeat its block");
    check(a.beats != c.beats && a.info != c.info, "two seeds give the same block");
    const Block r  = make_block(1008, 55, 84, 0, kSeedDpi, 0.0, kModeRandom);
    int         lo = 0;
    int         hi = 0;
    for (const Beat& beat : r.beats)
      for (int lane = 0; lane < 16; ++lane) {
        lo = std::min(lo, beat_lane(beat, lane));
        hi = std::max(hi, beat_lane(beat, lane));
      }
    check(lo == -32 && hi == 31, "random LLRs span %d to %d", lo, hi);
  }
}

// Mean, variance and tail mass of the normal generator
void test_gaussian() {
  Rng       rng(seed_of(kSeedGaussian, 9));
  double    sum     = 0.0;
  double    squares = 0.0;
  int       outside = 0;
  const int n       = 200000;
  for (int i = 0; i < n; ++i) {
    const double x = rng.normal();
    sum += x;
    squares += x * x;
    outside += std::fabs(x) > 1.959964;
  }
  const double mean = sum / n;
  const double var  = squares / n - mean * mean;
  check(std::fabs(mean) < 0.01 && std::fabs(var - 1.0) < 0.02 && std::abs(outside - n / 20) < 400,
        "normal generator: mean %.4f variance %.4f beyond 1.96: %d of %d", mean, var, outside, n);

  // quantiser: round half up, saturate, scale 4
  check(quantise(0.125) == 1 && quantise(-0.125) == 0 && quantise(-0.13) == -1 && quantise(100.0) == 31 &&
            quantise(-100.0) == -32 && quantise(1.0) == 4,
        "quantiser rounding or saturation");
}

// -----------------------------------------------------------------------------
// Metric bound
// -----------------------------------------------------------------------------

void test_bound_monitor(const BoundStats& seen) {
  check(seen.over_candidate == 0 && seen.over_spread == 0 && seen.over_tail == 0 && seen.over_lambda == 0 &&
            seen.over_modulus == 0,
        "metric bound exceeded during the self-test: %s", seen.first_report.c_str());
  check(seen.checked_vectors > 1000000, "metric bound monitor saw only %ld vectors", seen.checked_vectors);

  // the monitor itself must fire
  bound_reset();
  Metric wide{};
  wide[1] = 300;
  bound_check_spread(wide, true);
  bound_check_candidate(480, 0, false);
  bound_check_candidate(480, 0, true);
  bound_check_candidate(0, 100, false);
  const BoundStats& s = bound_stats();
  check(s.over_spread == 1 && s.over_candidate == 1 && s.over_modulus == 1,
        "bound monitor: spread %ld candidate %ld modulus %ld", s.over_spread, s.over_candidate,
        s.over_modulus);
  bound_reset();
}

}  // namespace

int main() {
  bound_fatal(false);
  bound_reset();

  test_encoder();
  test_qpp();
  test_crc();
  test_arithmetic();
  test_compression();
  test_descriptor();
  test_output();
  test_gaussian();
  test_cross_check();
  test_noiseless();
  test_erasure_and_stops();
  test_dpi();

  const BoundStats seen = bound_stats();
  bound_print("metric bound");
  test_bound_monitor(seen);

  std::printf("%d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
