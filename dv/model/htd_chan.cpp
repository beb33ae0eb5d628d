// -----------------------------------------------------------------------------
// htd_chan.cpp : LTE turbo encoder, AWGN channel and quantiser
// -----------------------------------------------------------------------------

#include "htd_chan.h"

#include <algorithm>
#include <cmath>
#include <numeric>

namespace htd {

namespace {

constexpr uint64_t kStreamInfo  = 1;
constexpr uint64_t kStreamNoise = 2;
constexpr uint64_t kStreamQpp   = 3;
constexpr double   kTwoPi       = 6.283185307179586476925286766559;

}  // namespace

// -----------------------------------------------------------------------------
// Portable generator
// -----------------------------------------------------------------------------

uint64_t seed_of(int seed, uint64_t stream) {
  uint64_t z = (static_cast<uint64_t>(static_cast<uint32_t>(seed)) << 8) ^ stream;
  z += 0x9e3779b97f4a7c15ull;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

Rng::Rng(uint64_t seed) : engine_(seed) {}

uint64_t Rng::bits() {
  return engine_();
}

int Rng::bit() {
  if (pool_left_ == 0) {
    pool_      = engine_();
    pool_left_ = 64;
  }
  const int value = static_cast<int>(pool_ & 1u);
  pool_ >>= 1;
  --pool_left_;
  return value;
}

double Rng::uniform() {
  return static_cast<double>(engine_() >> 11) * 0x1.0p-53;
}

double Rng::normal() {
  if (has_spare_) {
    has_spare_ = false;
    return spare_;
  }
  const double u1     = 1.0 - uniform();
  const double u2     = uniform();
  const double radius = std::sqrt(-2.0 * std::log(u1));
  spare_              = radius * std::sin(kTwoPi * u2);
  has_spare_          = true;
  return radius * std::cos(kTwoPi * u2);
}

int Rng::below(int limit) {
  const uint64_t span     = static_cast<uint64_t>(limit);
  const uint64_t limit_ok = UINT64_MAX - UINT64_MAX % span;
  uint64_t       value;
  do {
    value = engine_();
  } while (value >= limit_ok);
  return static_cast<int>(value % span);
}

// -----------------------------------------------------------------------------
// Interleaver
// -----------------------------------------------------------------------------

bool qpp_is_perm(int k, int f1, int f2) {
  if (k <= 0 || f1 < 0 || f2 < 0) return false;
  std::vector<uint8_t> seen(k, 0);
  for (int x = 0; x < k; ++x) {
    const int y = qpp(k, f1, f2, x);
    if (seen[y]) return false;
    seen[y] = 1;
  }
  return true;
}

// Draws f2 as a multiple of every prime factor of K and f1 coprime to K, the
// sufficient condition for a permutation, then checks the result in full.
bool qpp_random(int k, int seed, int& f1, int& f2) {
  if (k < 8 || k % 8 != 0) return false;
  int radical = 1;
  int rest    = k;
  for (int p = 2; p * p <= rest; ++p) {
    if (rest % p) continue;
    radical *= p;
    while (rest % p == 0) rest /= p;
  }
  if (rest > 1) radical *= rest;

  Rng       rng(seed_of(seed, kStreamQpp));
  const int multiples = k / radical;
  for (int attempt = 0; attempt < 64; ++attempt) {
    const int f2_try = radical * (1 + rng.below(multiples - 1));
    int       f1_try = 1 + 2 * rng.below(k / 2);
    if (std::gcd(f1_try, k) != 1) continue;
    if (!qpp_is_perm(k, f1_try, f2_try)) continue;
    f1 = f1_try;
    f2 = f2_try;
    return true;
  }
  return false;
}

// -----------------------------------------------------------------------------
// CRC and encoder
// -----------------------------------------------------------------------------

uint32_t crc24_parity(const std::vector<uint8_t>& bits, int count, uint32_t poly) {
  constexpr uint32_t kMask = (1u << kCrcWidth) - 1;
  uint32_t           reg   = 0;
  for (int i = 0; i < count; ++i) {
    const uint32_t feedback = ((reg >> (kCrcWidth - 1)) ^ bits[i]) & 1u;
    reg                     = (reg << 1) & kMask;
    if (feedback) reg ^= poly & kMask;
  }
  return reg;
}

namespace {

struct Rsc {
  int s1 = 0;
  int s2 = 0;
  int s3 = 0;

  int step(int c) {
    const int a = c ^ s2 ^ s3;
    const int z = a ^ s1 ^ s3;
    s3          = s2;
    s2          = s1;
    s1          = a;
    return z;
  }

  // Switch in the feedback position: the input cancels the feedback
  void terminate(uint8_t x[3], uint8_t z[3]) {
    for (int j = 0; j < 3; ++j) {
      x[j] = static_cast<uint8_t>(s2 ^ s3);
      z[j] = static_cast<uint8_t>(step(x[j]));
    }
  }

  int state() const { return 4 * s1 + 2 * s2 + s3; }
};

}  // namespace

Codeword turbo_encode(const std::vector<uint8_t>& info, int f1, int f2) {
  const int k = static_cast<int>(info.size());
  Codeword  code;
  code.x = info;
  code.z.resize(k);
  code.z2.resize(k);

  Rsc first;
  Rsc second;
  for (int i = 0; i < k; ++i) {
    code.z[i]  = static_cast<uint8_t>(first.step(info[i]));
    code.z2[i] = static_cast<uint8_t>(second.step(info[qpp(k, f1, f2, i)]));
  }
  first.terminate(code.x_tail, code.z_tail);
  second.terminate(code.x2_tail, code.z2_tail);
  code.end_state[0] = first.state();
  code.end_state[1] = second.state();
  return code;
}

std::vector<uint8_t> stream_bits(const Codeword& code) {
  std::vector<uint8_t> bits;
  bits.reserve(3 * code.x.size() + kTailLanes);
  bits.insert(bits.end(), code.x.begin(), code.x.end());
  bits.insert(bits.end(), code.z.begin(), code.z.end());
  bits.insert(bits.end(), code.z2.begin(), code.z2.end());

  // d(0), d(1), d(2) at K to K+3
  const uint8_t tail[kTailLanes] = {code.x_tail[0], code.z_tail[1], code.x2_tail[0], code.z2_tail[1],
                                    code.z_tail[0], code.x_tail[2], code.z2_tail[0], code.x2_tail[2],
                                    code.x_tail[1], code.z_tail[2], code.x2_tail[1], code.z2_tail[2]};
  bits.insert(bits.end(), tail, tail + kTailLanes);
  return bits;
}

// -----------------------------------------------------------------------------
// Test blocks
// -----------------------------------------------------------------------------

std::vector<uint8_t> random_info(int k, uint32_t poly, Rng& rng) {
  std::vector<uint8_t> info(k);
  const int            payload = poly ? k - kCrcWidth : k;
  for (int i = 0; i < payload; ++i) info[i] = static_cast<uint8_t>(rng.bit());
  if (poly) {
    const uint32_t parity = crc24_parity(info, payload, poly);
    for (int j = 0; j < kCrcWidth; ++j) info[payload + j] = (parity >> (kCrcWidth - 1 - j)) & 1u;
  }
  return info;
}

int quantise(double llr) {
  const double scaled = std::floor(kQuantScale * llr + 0.5);
  return static_cast<int>(std::max<double>(kQuantMin, std::min<double>(kQuantMax, scaled)));
}

Block make_block(int k, int f1, int f2, uint32_t poly, int seed, double ebn0_db, int mode) {
  Block block;
  block.k    = k;
  block.f1   = f1;
  block.f2   = f2;
  block.poly = poly;

  Rng info_rng(seed_of(seed, kStreamInfo));
  block.info                       = random_info(k, poly, info_rng);
  const std::vector<uint8_t> coded = stream_bits(turbo_encode(block.info, f1, f2));

  // Rate counts the tail, so Eb is the energy per information bit sent
  Rng          noise_rng(seed_of(seed, kStreamNoise));
  const double rate   = static_cast<double>(k) / static_cast<double>(coded.size());
  const double ebn0   = std::pow(10.0, ebn0_db / 10.0);
  const double sigma2 = 1.0 / (2.0 * rate * ebn0);
  const double sigma  = std::sqrt(sigma2);

  std::vector<int> values(coded.size());
  if (mode == kModeAwgn) block.soft.resize(coded.size());
  for (size_t i = 0; i < coded.size(); ++i) {
    switch (mode) {
      case kModeAwgn: {
        const double y   = (coded[i] ? -1.0 : 1.0) + sigma * noise_rng.normal();
        const double llr = 2.0 * y / sigma2;
        block.soft[i]    = static_cast<float>(llr);
        values[i]        = quantise(llr);
        break;
      }
      case kModeNoiseless:
        values[i] = coded[i] ? -kNoiseless : kNoiseless;
        break;
      case kModeRandom:
        values[i] = kQuantMin + noise_rng.below(kQuantMax - kQuantMin + 1);
        break;
      default:
        values[i] = 0;
        break;
    }
  }

  // beats: three sections of ceil(K/16), then the tail beat
  const int nb = section_beats(k);
  block.beats.assign(block_beats(k), Beat{0, 0, 0});
  for (int section = 0; section < 3; ++section)
    for (int pos = 0; pos < k; ++pos)
      set_beat_lane(block.beats[section * nb + pos / kLanes], pos % kLanes, values[section * k + pos]);
  for (int lane = 0; lane < kTailLanes; ++lane)
    set_beat_lane(block.beats[3 * nb], lane, values[3 * k + lane]);
  return block;
}

}  // namespace htd
