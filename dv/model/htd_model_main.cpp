// -----------------------------------------------------------------------------
// htd_model_main.cpp : command-line driver for the reference model
// -----------------------------------------------------------------------------

#include <atomic>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <thread>
#include <vector>

#include "htd_chan.h"
#include "htd_model.h"

using namespace htd;

namespace {

constexpr int kSeedBerFrames = 0x6144;

const char* const kUsage =
    "usage: htd_model_main decode [options]   decode one block and print its status\n"
    "       htd_model_main ber [options]      frame-error rate of both fixed-point builds\n"
    "       htd_model_main chan [options]     write channel frames for float_ref.py to stdout\n"
    "options (defaults in brackets):\n"
    "  --k 6144 --f1 263 --f2 480 --iter 6 --scale 12 --esen 0 --poly 0 --abort 0\n"
    "  --compress 1 --early-stop 1 --mode 0 --ebn0 1.0 --seed 24900\n"
    "  --from 0.4 --to 1.0 --step 0.1 --frames 200 --threads 0 --out FILE --words 0\n";

struct Options {
  std::map<std::string, std::string> values;

  double number(const char* name, double fallback) const {
    auto it = values.find(name);
    return it == values.end() ? fallback : std::strtod(it->second.c_str(), nullptr);
  }
  int integer(const char* name, int fallback) const {
    auto it = values.find(name);
    return it == values.end() ? fallback : static_cast<int>(std::strtol(it->second.c_str(), nullptr, 0));
  }
  std::string text(const char* name, const char* fallback) const {
    auto it = values.find(name);
    return it == values.end() ? fallback : it->second;
  }
};

bool parse(int argc, char** argv, Options& options) {
  for (int i = 2; i < argc; i += 2) {
    if (std::strncmp(argv[i], "--", 2) != 0 || i + 1 >= argc) return false;
    options.values[argv[i] + 2] = argv[i + 1];
  }
  return true;
}

Job job_from(const Options& o) {
  Job job;
  job.k                = o.integer("k", 6144);
  job.f1               = o.integer("f1", 263);
  job.f2               = o.integer("f2", 480);
  job.iter_limit       = o.integer("iter", 6);
  job.scale            = o.integer("scale", 12);
  job.es_en            = o.integer("esen", 0) != 0;
  job.poly             = static_cast<uint32_t>(o.integer("poly", 0)) & 0xffffffu;
  job.abort_after_half = o.integer("abort", 0);
  return job;
}

std::vector<double> points(const Options& o) {
  const double        from = o.number("from", 0.4);
  const double        to   = o.number("to", 1.0);
  const double        step = o.number("step", 0.1);
  std::vector<double> list;
  for (int i = 0; from + i * step <= to + 1e-9; ++i) list.push_back(from + i * step);
  return list;
}

int thread_count(const Options& o) {
  const int asked = o.integer("threads", 0);
  if (asked > 0) return asked;
  const unsigned found = std::thread::hardware_concurrency();
  return found ? static_cast<int>(found) : 1;
}

// -----------------------------------------------------------------------------
// decode
// -----------------------------------------------------------------------------

int run_decode(const Options& o) {
  Build build;
  build.compress_en   = o.integer("compress", 1) != 0;
  build.early_stop_en = o.integer("early-stop", 1) != 0;
  const Job job       = job_from(o);

  std::string reason;
  if (!descriptor_valid(build, job, &reason)) {
    std::fprintf(stderr, "invalid descriptor: %s\n", reason.c_str());
    return 2;
  }
  const Block  block  = make_block(job.k, job.f1, job.f2, job.poly, o.integer("seed", kSeedBerFrames),
                                   o.number("ebn0", 1.0), o.integer("mode", kModeAwgn));
  const Result result = decode(build, job, llrs_from_beats(job.k, block.beats));
  int          errors = 0;
  for (int i = 0; i < job.k; ++i) errors += result.hd[i] != block.info[i];

  std::printf("K %d f1 %d f2 %d ITER %d SCALE %d ESEN %d POLY %06x abort %d CMP %d ES %d\n", job.k, job.f1,
              job.f2, job.iter_limit, job.scale, job.es_en, job.poly, job.abort_after_half, build.compress_en,
              build.early_stop_en);
  std::printf("HALVES %d CAUSE %d CRC_CHECKED %d CRC_PASS %d bit errors %d status %08x\n", result.halves,
              result.cause, result.crc_checked, result.crc_pass, errors,
              status_word(result, job.k, 0, false));
  if (o.integer("words", 0)) {
    const std::vector<uint32_t> words = output_words(result.hd);
    for (size_t w = 0; w < words.size(); ++w) std::printf("word %zu %08x\n", w, words[w]);
  }
  return 0;
}

// -----------------------------------------------------------------------------
// ber
// -----------------------------------------------------------------------------

struct Tally {
  std::atomic<long> frames_cmp{0};
  std::atomic<long> frames_unc{0};
  std::atomic<long> only_cmp{0};
  std::atomic<long> only_unc{0};
  std::atomic<long> bits_cmp{0};
  std::atomic<long> bits_unc{0};
};

int run_ber(const Options& o) {
  Job job         = job_from(o);
  job.es_en       = false;
  const int seed  = o.integer("seed", kSeedBerFrames);
  const int count = o.integer("frames", 200);
  const int nthr  = thread_count(o);
  Build     cmp;
  Build     unc;
  unc.compress_en = false;
  if (!descriptor_valid(cmp, job)) {
    std::fprintf(stderr, "invalid descriptor\n");
    return 2;
  }

  const std::string out_name = o.text("out", "");
  FILE*             out      = out_name.empty() ? nullptr : std::fopen(out_name.c_str(), "w");
  if (!out_name.empty() && !out) {
    std::fprintf(stderr, "cannot write %s\n", out_name.c_str());
    return 2;
  }
  char head[256];
  std::snprintf(
      head, sizeof head,
      "# htd_model ber K %d f1 %d f2 %d ITER %d SCALE %d quantiser %.1f seed %d frames %d\n"
      "# ebn0 frames fer_errors_cmp fer_errors_unc only_cmp only_unc bit_errors_cmp bit_errors_unc\n",
      job.k, job.f1, job.f2, job.iter_limit, job.scale, kQuantScale, seed, count);
  std::fputs(head, stdout);
  if (out) std::fputs(head, out);

  long violations = 0;
  for (double ebn0 : points(o)) {
    Tally             tally;
    std::atomic<int>  next{0};
    std::atomic<long> bound{0};
    auto              worker = [&] {
      bound_reset();
      for (;;) {
        const int frame = next++;
        if (frame >= count) break;
        const Block  block = make_block(job.k, job.f1, job.f2, 0, seed + frame, ebn0, kModeAwgn);
        const Llrs   llrs  = llrs_from_beats(job.k, block.beats);
        const Result rc    = decode(cmp, job, llrs);
        const Result ru    = decode(unc, job, llrs);
        int          ec    = 0;
        int          eu    = 0;
        for (int i = 0; i < job.k; ++i) {
          ec += rc.hd[i] != block.info[i];
          eu += ru.hd[i] != block.info[i];
        }
        tally.frames_cmp += ec != 0;
        tally.frames_unc += eu != 0;
        tally.only_cmp += ec != 0 && eu == 0;
        tally.only_unc += eu != 0 && ec == 0;
        tally.bits_cmp += ec;
        tally.bits_unc += eu;
      }
      bound += bound_violations();
    };
    std::vector<std::thread> pool;
    for (int t = 0; t < nthr; ++t) pool.emplace_back(worker);
    for (std::thread& t : pool) t.join();
    violations += bound.load();

    char line[256];
    std::snprintf(line, sizeof line, "%.3f %d %ld %ld %ld %ld %ld %ld\n", ebn0, count,
                  tally.frames_cmp.load(), tally.frames_unc.load(), tally.only_cmp.load(),
                  tally.only_unc.load(), tally.bits_cmp.load(), tally.bits_unc.load());
    std::fputs(line, stdout);
    std::fflush(stdout);
    if (out) {
      std::fputs(line, out);
      std::fflush(out);
    }
  }
  if (out) std::fclose(out);
  if (violations) {
    std::fprintf(stderr, "metric bound exceeded %ld times during the sweep\n", violations);
    return 1;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// chan
// -----------------------------------------------------------------------------

// Text header, then per point a text line and per frame K info bytes and
// 3K+12 little-endian float32 LLRs in beat order.
int run_chan(const Options& o) {
  const Job                 job   = job_from(o);
  const int                 seed  = o.integer("seed", kSeedBerFrames);
  const int                 count = o.integer("frames", 200);
  const std::vector<double> list  = points(o);
  std::printf("HTDCHAN %d %d %d %zu %d\n", job.k, job.f1, job.f2, list.size(), count);
  for (double ebn0 : list) {
    std::printf("POINT %.6f\n", ebn0);
    for (int frame = 0; frame < count; ++frame) {
      const Block block = make_block(job.k, job.f1, job.f2, 0, seed + frame, ebn0, kModeAwgn);
      std::fwrite(block.info.data(), 1, block.info.size(), stdout);
      std::fwrite(block.soft.data(), sizeof(float), block.soft.size(), stdout);
    }
  }
  return std::fflush(stdout) == 0 ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  if (argc < 2 || !parse(argc, argv, options)) {
    std::fputs(kUsage, stderr);
    return 2;
  }
  const std::string command = argv[1];
  if (command == "decode") return run_decode(options);
  if (command == "ber") return run_ber(options);
  if (command == "chan") return run_chan(options);
  std::fputs(kUsage, stderr);
  return 2;
}
