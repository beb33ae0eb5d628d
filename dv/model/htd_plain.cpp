// -----------------------------------------------------------------------------
// htd_plain.cpp : plain radix-2 reference with unbounded metrics
// -----------------------------------------------------------------------------

#include "htd_plain.h"

#include <algorithm>
#include <array>

#include "htd_chan.h"

namespace htd {

namespace {

using Wide = std::array<int64_t, kStates>;

constexpr int64_t kNone = INT64_MIN / 4;

// -----------------------------------------------------------------------------
// Step arithmetic
// -----------------------------------------------------------------------------

// One trellis step from state s with input u: shift-register form
void step(int s, int u, int& next, int& z) {
  const int r1 = s >> 2;
  const int r2 = (s >> 1) & 1;
  const int r3 = s & 1;
  const int fb = u ^ r2 ^ r3;
  z            = fb ^ r1 ^ r3;
  next         = (fb << 2) | (r1 << 1) | r2;
}

int64_t gamma(int u, int z, int v, int p) {
  return (u ? 0 : v) + (z ? 0 : p);
}

int64_t floor_div16(int64_t x) {
  int64_t q = x / 16;
  if (x % 16 != 0 && x < 0) --q;
  return q;
}

int clamp(int64_t x, int limit) {
  return static_cast<int>(std::max<int64_t>(-limit, std::min<int64_t>(limit, x)));
}

Wide beta_step(const Wide& after, int v, int p) {
  Wide out;
  for (int s = 0; s < kStates; ++s) {
    out[s] = kNone;
    for (int u = 0; u < 2; ++u) {
      int next;
      int z;
      step(s, u, next, z);
      out[s] = std::max(out[s], gamma(u, z, v, p) + after[next]);
    }
  }
  return out;
}

Wide alpha_step(const Wide& before, int v, int p) {
  Wide out;
  out.fill(kNone);
  for (int s = 0; s < kStates; ++s) {
    for (int u = 0; u < 2; ++u) {
      int next;
      int z;
      step(s, u, next, z);
      out[next] = std::max(out[next], before[s] + gamma(u, z, v, p));
    }
  }
  return out;
}

int bit_lambda(const Wide& alpha, const Wide& beta_after, int v, int p) {
  int64_t best[2] = {kNone, kNone};
  for (int s = 0; s < kStates; ++s) {
    for (int u = 0; u < 2; ++u) {
      int next;
      int z;
      step(s, u, next, z);
      best[u] = std::max(best[u], alpha[s] + gamma(u, z, v, p) + beta_after[next]);
    }
  }
  return static_cast<int>(best[0] - best[1]);
}

int64_t wide_spread(const Wide& m) {
  return *std::max_element(m.begin(), m.end()) - *std::min_element(m.begin(), m.end());
}

// -----------------------------------------------------------------------------
// Decoder
// -----------------------------------------------------------------------------

class Plain {
 public:
  Plain(const Build& build, const Job& job, const Llrs& llrs, PlainOutcome& out)
      : build_(build), job_(job), llrs_(llrs), out_(out) {
    k_ = job.k;
    p_ = 1;
    for (int p : {16, 8, 4, 2}) {
      if (p <= build.p_max && k_ % (2 * p) == 0 && k_ / p >= 32) {
        p_ = p;
        break;
      }
    }
    l_       = k_ / p_;
    windows_ = (l_ + 31) / 32;
    for (int d = 0; d < 2; ++d) {
      window_[d].assign(static_cast<size_t>(p_) * windows_, Wide{});
      next_[d].assign(p_, Wide{});
      alpha_[d].assign(p_, Wide{});
    }

    // termination paths from each state, no modulus
    const int lanes[2][6] = {{0, 4, 8, 1, 5, 9}, {2, 6, 10, 3, 7, 11}};
    for (int d = 0; d < 2; ++d) {
      for (int s0 = 0; s0 < kStates; ++s0) {
        int     s   = s0;
        int64_t sum = 0;
        for (int j = 0; j < 3; ++j) {
          const int r2 = (s >> 1) & 1;
          const int r3 = s & 1;
          int       next;
          int       z;
          step(s, r2 ^ r3, next, z);
          sum += gamma(r2 ^ r3, z, llrs.tail[lanes[d][2 * j]], llrs.tail[lanes[d][2 * j + 1]]);
          s = next;
        }
        tail_[d][s0] = sum;
      }
    }
  }

  void run() {
    std::vector<int>     apriori(k_, 0);
    std::vector<uint8_t> hd(k_, 0);
    std::vector<int>     pi(k_);
    for (int x = 0; x < k_; ++x)
      pi[x] =
          static_cast<int>((static_cast<int64_t>(job_.f1) * x + static_cast<int64_t>(job_.f2) * x * x) % k_);

    for (int h = 1; h <= 2 * kMaxIter; ++h) {
      const int        d = (h - 1) % 2;
      std::vector<int> v(k_);
      std::vector<int> par(k_);
      for (int k = 0; k < k_; ++k) {
        v[k]   = d == 0 ? clamp(llrs_.sys[k] + (h == 1 ? 0 : apriori[k]), 63) : apriori[pi[k]];
        par[k] = d == 0 ? llrs_.par1[k] : llrs_.par2[k];
      }

      std::vector<int>  lambda(k_);
      std::vector<Wide> new_window(window_[d].size());
      std::vector<Wide> new_next(p_);
      std::vector<Wide> new_alpha(p_);
      for (int t = 0; t < p_; ++t) {
        const int base = t * l_;
        Wide      alpha;
        if (t == 0) {
          alpha.fill(-128);
          alpha[0] = 0;
        } else {
          alpha = alpha_[d][t];
        }
        for (int w = 0; w < windows_; ++w) {
          const int         lo = 32 * w;
          const int         hi = std::min(lo + 32, l_);
          std::vector<Wide> beta(hi - lo + 1);
          std::vector<Wide> beta_llr(hi - lo + 1);
          beta[hi - lo] = w + 1 < windows_ ? window_[d][t * windows_ + w + 1]
                          : t + 1 < p_     ? next_[d][t]
                                           : tail_[d];
          for (int k = hi - 1; k >= lo; --k) {
            beta[k - lo]    = beta_step(beta[k - lo + 1], v[base + k], par[base + k]);
            out_.max_spread = std::max(out_.max_spread, wide_spread(beta[k - lo]));
          }

          // LLRs read the window memory image at even offsets
          for (int k = hi; k > lo; --k) {
            if ((k - lo) % 2 == 0)
              beta_llr[k - lo] = squeeze(beta[k - lo]);
            else
              beta_llr[k - lo] = beta_step(beta_llr[k - lo + 1], v[base + k], par[base + k]);
          }
          if (w > 0) new_window[t * windows_ + w] = squeeze(beta[0]);
          if (w == 0 && t > 0) new_next[t - 1] = squeeze(beta[0]);

          for (int k = lo; k < hi; ++k) {
            lambda[base + k] = bit_lambda(alpha, beta_llr[k - lo + 1], v[base + k], par[base + k]);
            alpha            = alpha_step(alpha, v[base + k], par[base + k]);
            out_.max_spread  = std::max(out_.max_spread, wide_spread(alpha));
          }
        }
        if (t + 1 < p_) new_alpha[t + 1] = squeeze(alpha);
      }
      window_[d] = new_window;
      next_[d]   = new_next;
      alpha_[d]  = new_alpha;

      for (int k = 0; k < k_; ++k) {
        const int64_t scaled = floor_div16(static_cast<int64_t>(lambda[k] - v[k]) * job_.scale + 8);
        const int     e      = clamp(scaled, 63);
        const int     pos    = d == 0 ? k : pi[k];
        apriori[pos]         = d == 0 ? clamp(llrs_.sys[k] + e, 63) : e;
        hd[pos]              = lambda[k] < 0 ? 1 : 0;
      }
      out_.lambda.push_back(lambda);
      out_.hd_trace.push_back(hd);

      const bool checked = build_.early_stop_en && job_.es_en;
      const bool pass    = checked && crc_ok(hd);
      int        cause   = -1;
      if (pass && d == 0)
        cause = kCauseEarlyStop;
      else if (job_.abort_after_half > 0 && h == job_.abort_after_half)
        cause = kCauseAbort;
      else if (h == 2 * job_.iter_limit)
        cause = kCauseLimit;
      if (cause < 0) continue;
      out_.halves      = h;
      out_.cause       = cause;
      out_.crc_checked = checked;
      out_.crc_pass    = pass;
      out_.hd          = hd;
      return;
    }
  }

 private:
  // Compressed storage seen through its restorer, with exact differences
  Wide squeeze(const Wide& m) {
    if (!build_.compress_en) return m;
    int64_t low  = 0;
    int64_t high = 0;
    for (int i = 1; i < kStates; ++i) {
      low  = std::min(low, m[i] - m[0]);
      high = std::max(high, m[i] - m[0]);
    }
    if (low < -512 || high > 511) ++out_.wide_difference;
    int width = 1;
    while (low < -(int64_t{1} << (width - 1)) || high > (int64_t{1} << (width - 1)) - 1) ++width;
    const int shift = std::max(0, width - kTargetWidth);
    Wide      out{};
    for (int i = 1; i < kStates; ++i) {
      const int64_t d    = m[i] - m[0];
      const int64_t step = int64_t{1} << shift;
      const int64_t q    = d >= 0 ? d / step : -((-d + step - 1) / step);
      out[i]             = q * step;
    }
    return out;
  }

  bool crc_ok(const std::vector<uint8_t>& bits) const {
    if (k_ <= kCrcWidth) return false;
    const uint32_t expect = crc24_parity(bits, k_ - kCrcWidth, job_.poly);
    for (int j = 0; j < kCrcWidth; ++j)
      if (bits[k_ - kCrcWidth + j] != ((expect >> (kCrcWidth - 1 - j)) & 1u)) return false;
    return true;
  }

  const Build&      build_;
  const Job&        job_;
  const Llrs&       llrs_;
  PlainOutcome&     out_;
  int               k_       = 0;
  int               p_       = 1;
  int               l_       = 0;
  int               windows_ = 0;
  std::vector<Wide> window_[2];
  std::vector<Wide> next_[2];
  std::vector<Wide> alpha_[2];
  Wide              tail_[2];
};

}  // namespace

PlainOutcome plain_decode(const Build& build, const Job& job, const Llrs& llrs) {
  PlainOutcome out;
  Plain        plain(build, job, llrs, out);
  plain.run();
  return out;
}

}  // namespace htd
