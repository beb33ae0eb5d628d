// -----------------------------------------------------------------------------
// htd_plain.h : plain radix-2 reference with unbounded metrics
// -----------------------------------------------------------------------------

#ifndef HTD_PLAIN_H
#define HTD_PLAIN_H

#include <cstdint>
#include <vector>

#include "htd_model.h"

namespace htd {

struct PlainOutcome {
  int                               halves      = 0;
  int                               cause       = kCauseLimit;
  bool                              crc_checked = false;
  bool                              crc_pass    = false;
  std::vector<uint8_t>              hd;
  std::vector<std::vector<int>>     lambda;
  std::vector<std::vector<uint8_t>> hd_trace;
  int64_t                           max_spread      = 0;
  long                              wide_difference = 0;
};

// Same windows, boundaries and stop rules as the radix-4 model, computed one
// trellis step at a time in 64-bit arithmetic without any modulus.
PlainOutcome plain_decode(const Build& build, const Job& job, const Llrs& llrs);

}  // namespace htd

#endif
