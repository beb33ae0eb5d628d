// -----------------------------------------------------------------------------
// htd_chan.h : LTE turbo encoder, AWGN channel and quantiser
// -----------------------------------------------------------------------------

#ifndef HTD_CHAN_H
#define HTD_CHAN_H

#include <cstdint>
#include <random>
#include <vector>

#include "htd_model.h"

namespace htd {

// -----------------------------------------------------------------------------
// Channel settings
// -----------------------------------------------------------------------------

// The quantiser maps LLR = 2y/sigma^2 to round(kQuantScale * LLR), rounding
// half up, and saturates to -32..31. The block itself clips -32 to -31.
constexpr double kQuantScale = 4.0;
constexpr int    kQuantMin   = -32;
constexpr int    kQuantMax   = 31;
constexpr int    kNoiseless  = 31;

constexpr int kModeAwgn      = 0;
constexpr int kModeErasure   = 1;
constexpr int kModeNoiseless = 2;
constexpr int kModeRandom    = 3;

// -----------------------------------------------------------------------------
// Portable generator
// -----------------------------------------------------------------------------

// Normal variates come from this file's own Box-Muller code, so a seed gives
// the same block with every standard library.
class Rng {
 public:
  explicit Rng(uint64_t seed);
  uint64_t bits();
  int      bit();
  double   uniform();
  double   normal();
  int      below(int limit);

 private:
  std::mt19937_64 engine_;
  uint64_t        pool_      = 0;
  int             pool_left_ = 0;
  bool            has_spare_ = false;
  double          spare_     = 0.0;
};

uint64_t seed_of(int seed, uint64_t stream);

// -----------------------------------------------------------------------------
// Code construction
// -----------------------------------------------------------------------------

bool     qpp_is_perm(int k, int f1, int f2);
bool     qpp_random(int k, int seed, int& f1, int& f2);
uint32_t crc24_parity(const std::vector<uint8_t>& bits, int count, uint32_t poly);

// Encoder outputs of TS 36.212 section 5.1.3.2, tails per encoder
struct Codeword {
  std::vector<uint8_t> x;
  std::vector<uint8_t> z;
  std::vector<uint8_t> z2;
  uint8_t              x_tail[3]    = {};
  uint8_t              z_tail[3]    = {};
  uint8_t              x2_tail[3]   = {};
  uint8_t              z2_tail[3]   = {};
  int                  end_state[2] = {};
};

Codeword turbo_encode(const std::vector<uint8_t>& info, int f1, int f2);

// Coded bits in beat order: systematic, parity 1, parity 2, tail lanes 0 to 11
std::vector<uint8_t> stream_bits(const Codeword& code);

// -----------------------------------------------------------------------------
// Test blocks
// -----------------------------------------------------------------------------

struct Block {
  int                  k    = 0;
  int                  f1   = 0;
  int                  f2   = 0;
  uint32_t             poly = 0;
  std::vector<uint8_t> info;
  std::vector<Beat>    beats;
  std::vector<float>   soft;  // unquantised LLRs in beat order, AWGN mode only
};

std::vector<uint8_t> random_info(int k, uint32_t poly, Rng& rng);
Block                make_block(int k, int f1, int f2, uint32_t poly, int seed, double ebn0_db, int mode);
int                  quantise(double llr);

}  // namespace htd

#endif
