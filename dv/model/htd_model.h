// -----------------------------------------------------------------------------
// htd_model.h : bit-exact transaction-level decoder model
// -----------------------------------------------------------------------------

#ifndef HTD_MODEL_H
#define HTD_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace htd {

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

constexpr int kLanes       = 16;
constexpr int kLlrBits     = 6;
constexpr int kTailLanes   = 12;
constexpr int kWordBits    = 32;
constexpr int kStates      = 8;
constexpr int kMetricMod   = 1024;
constexpr int kMetricHalf  = 512;
constexpr int kWindow      = 32;
constexpr int kMinSegment  = 32;
constexpr int kDefaultPMax = 16;
constexpr int kDefaultLMax = 384;
constexpr int kMaxIter     = 8;
constexpr int kMaxScale    = 16;
constexpr int kTargetWidth = 8;
constexpr int kStartOther  = 896;
constexpr int kCrcWidth    = 24;
constexpr int kLambdaMax   = 2047;
constexpr int kLambdaMin   = -2048;

constexpr int kCauseLimit     = 0;
constexpr int kCauseEarlyStop = 1;
constexpr int kCauseAbort     = 2;

// Metric bound
constexpr int kBoundCandidate      = 470;
constexpr int kBoundCandidateStart = 504;
constexpr int kBoundSpread         = 282;
constexpr int kBoundTailSpread     = 186;
constexpr int kBoundRestoreSlack   = 3;

// -----------------------------------------------------------------------------
// Input beats
// -----------------------------------------------------------------------------

using Beat   = std::array<uint32_t, 3>;
using Metric = std::array<int, kStates>;

int  beat_lane(const Beat& beat, int lane);
void set_beat_lane(Beat& beat, int lane, int value);
int  section_beats(int k);
int  block_beats(int k);

// Clipped channel LLRs of one block, tail in lane order of the tail beat
struct Llrs {
  std::vector<int>            sys;
  std::vector<int>            par1;
  std::vector<int>            par2;
  std::array<int, kTailLanes> tail{};
};

Llrs llrs_from_beats(int k, const std::vector<Beat>& beats);

// -----------------------------------------------------------------------------
// Jobs and builds
// -----------------------------------------------------------------------------

struct Build {
  bool compress_en   = true;
  bool early_stop_en = true;
  int  p_max         = kDefaultPMax;
  int  l_max         = kDefaultLMax;
};

struct Job {
  int      k                = 0;
  int      f1               = 0;
  int      f2               = 0;
  int      iter_limit       = 1;
  int      scale            = 16;
  bool     es_en            = false;
  uint32_t poly             = 0;
  int      abort_after_half = 0;
};

struct Result {
  bool                 valid       = false;
  int                  halves      = 0;
  int                  cause       = kCauseLimit;
  bool                 crc_checked = false;
  bool                 crc_pass    = false;
  std::vector<uint8_t> hd;
};

// Per half-iteration record, Lambda in pass order
struct Trace {
  std::vector<std::vector<int>>     lambda;
  std::vector<std::vector<uint8_t>> hd;
};

int  siso_count(int k, int p_max);
bool descriptor_valid(const Build& build, const Job& job, std::string* reason = nullptr);

Result decode(const Build& build, const Job& job, const Llrs& llrs, Trace* trace = nullptr);

std::vector<uint32_t> output_words(const std::vector<uint8_t>& hd);
uint32_t              status_word(const Result& result, int k, int tag, bool framing);

// -----------------------------------------------------------------------------
// Arithmetic shared with the plain reference
// -----------------------------------------------------------------------------

int  sat(int value, int bits);
int  signed10(int value);
int  extrinsic(int lambda, int v, int scale);
bool crc_pass(const std::vector<uint8_t>& bits, uint32_t poly);
int  qpp(int k, int f1, int f2, int x);

struct Trellis {
  int next[kStates][2];
  int parity[kStates][2];
  int tail_next[kStates];
  int tail_input[kStates];
  int tail_parity[kStates];
};

const Trellis& trellis();

// Backward metric at K of decoder 0 (natural) or 1 (interleaved)
Metric tail_vector(const Llrs& llrs, int decoder);

// -----------------------------------------------------------------------------
// State-metric compression
// -----------------------------------------------------------------------------

struct Packed {
  int shift = 0;
  int q[kStates - 1]{};
};

Packed compress(const Metric& metric);
Metric restore(const Packed& packed);
int    diff_width(const Metric& metric);

// -----------------------------------------------------------------------------
// Metric bound monitor
// -----------------------------------------------------------------------------

// Keeps the largest values seen, per thread. A vector counts as settled from
// the second pair after its start vector. Values past the metric bound are
// counted. A spread or candidate difference of half the modulus or more breaks
// the modulo compare, so it aborts unless bound_fatal(false) was called.
struct BoundStats {
  long        checked_vectors     = 0;
  int         max_candidate       = 0;
  int         max_candidate_start = 0;
  int         max_spread_settled  = 0;
  int         max_spread_any      = 0;
  int         max_tail_spread     = 0;
  int         max_restored_spread = 0;
  int         max_lambda          = 0;
  long        over_candidate      = 0;
  long        over_spread         = 0;
  long        over_tail           = 0;
  long        over_lambda         = 0;
  long        over_modulus        = 0;
  std::string first_report;
};

BoundStats& bound_stats();
void        bound_reset();
void        bound_fatal(bool fatal);
long        bound_violations();
void        bound_print(const char* label);
void        bound_check_spread(const Metric& metric, bool settled);
void        bound_check_candidate(int best, int candidate, bool start_pair);

}  // namespace htd

#endif
