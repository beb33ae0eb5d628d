// -----------------------------------------------------------------------------
// htd_dpi.cpp : DPI-C layer of the reference model
// -----------------------------------------------------------------------------

#include <cstdio>
#include <map>
#include <mutex>
#include <string>
#include <vector>

#include "htd_chan.h"
#include "htd_model.h"
#include "svdpi.h"

namespace {

struct Entry {
  htd::Block            block;
  htd::Result           result;
  std::vector<uint32_t> words;
  bool                  decoded = false;
};

std::mutex           g_lock;
std::map<int, Entry> g_blocks;
int                  g_next_id = 1;

Entry* find(int id, const char* caller) {
  auto it = g_blocks.find(id);
  if (it == g_blocks.end()) {
    std::fprintf(stderr, "htd_dpi: %s: unknown block handle %d\n", caller, id);
    return nullptr;
  }
  return &it->second;
}

Entry* find_decoded(int id, const char* caller) {
  Entry* entry = find(id, caller);
  if (entry && !entry->decoded) {
    std::fprintf(stderr, "htd_dpi: %s: block %d has no model result\n", caller, id);
    return nullptr;
  }
  return entry;
}

// Refuses an array the RTL cannot be built with. A C caller that declares the
// function without the last two arguments then fails instead of decoding with
// stray values.
bool array_valid(int p_max, int l_max) {
  const bool power_of_two = p_max >= 1 && p_max <= htd::kDefaultPMax && (p_max & (p_max - 1)) == 0;
  return power_of_two && l_max >= htd::kMinSegment && l_max % 2 == 0;
}

}  // namespace

extern "C" {

// -----------------------------------------------------------------------------
// Blocks
// -----------------------------------------------------------------------------

int htd_chan_block(int k, int f1, int f2, int poly, int seed, double ebn0_db, int mode) {
  if (k < 8 || (poly != 0 && k <= htd::kCrcWidth) || f1 < 0 || f2 < 0 || mode < 0 || mode > 3) {
    std::fprintf(stderr, "htd_dpi: htd_chan_block: bad arguments k=%d f1=%d f2=%d mode=%d\n", k, f1, f2,
                 mode);
    return 0;
  }
  Entry entry;
  entry.block = htd::make_block(k, f1, f2, static_cast<uint32_t>(poly) & 0xffffffu, seed, ebn0_db, mode);
  std::lock_guard<std::mutex> guard(g_lock);
  const int                   id = g_next_id++;
  g_blocks.emplace(id, std::move(entry));
  return id;
}

int htd_blk_beats(int id) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find(id, "htd_blk_beats");
  return entry ? static_cast<int>(entry->block.beats.size()) : 0;
}

void htd_blk_get_beat(int id, int idx, svBitVecVal* data) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find(id, "htd_blk_get_beat");
  for (int i = 0; i < 3; ++i) data[i] = 0;
  if (!entry || idx < 0 || idx >= static_cast<int>(entry->block.beats.size())) return;
  for (int i = 0; i < 3; ++i) data[i] = entry->block.beats[idx][i];
}

void htd_blk_set_beat(int id, int idx, const svBitVecVal* data) {
  std::lock_guard<std::mutex> guard(g_lock);
  Entry*                      entry = find(id, "htd_blk_set_beat");
  if (!entry || idx < 0 || idx >= static_cast<int>(entry->block.beats.size())) return;
  for (int i = 0; i < 3; ++i) entry->block.beats[idx][i] = data[i];
  entry->decoded = false;
}

int htd_blk_info_bit(int id, int pos) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find(id, "htd_blk_info_bit");
  if (!entry || pos < 0 || pos >= entry->block.k) return 0;
  return entry->block.info[pos];
}

void htd_blk_free(int id) {
  std::lock_guard<std::mutex> guard(g_lock);
  g_blocks.erase(id);
}

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------

void htd_model_run(int id, int iter_limit, int scale, int es_en, int poly, int abort_after_half,
                   int compress_en, int early_stop_en, int p_max, int l_max) {
  std::lock_guard<std::mutex> guard(g_lock);
  Entry*                      entry = find(id, "htd_model_run");
  if (!entry) return;

  htd::Build build;
  build.compress_en   = compress_en != 0;
  build.early_stop_en = early_stop_en != 0;
  build.p_max         = p_max;
  build.l_max         = l_max;

  htd::Job job;
  job.k                = entry->block.k;
  job.f1               = entry->block.f1;
  job.f2               = entry->block.f2;
  job.iter_limit       = iter_limit;
  job.scale            = scale;
  job.es_en            = es_en != 0;
  job.poly             = static_cast<uint32_t>(poly) & 0xffffffu;
  job.abort_after_half = abort_after_half;

  std::string reason;
  const bool  sized = array_valid(p_max, l_max);
  if (!sized) reason = "no array of P_MAX " + std::to_string(p_max) + " and L_MAX " + std::to_string(l_max);
  if (!sized || !htd::descriptor_valid(build, job, &reason)) {
    std::fprintf(stderr, "htd_dpi: htd_model_run: block %d: invalid descriptor (%s)\n", id, reason.c_str());
    entry->result = htd::Result();
    entry->words.clear();
    entry->decoded = true;
    return;
  }
  const htd::Llrs llrs = htd::llrs_from_beats(job.k, entry->block.beats);
  entry->result        = htd::decode(build, job, llrs);
  entry->words         = htd::output_words(entry->result.hd);
  entry->words.push_back(htd::status_word(entry->result, job.k, 0, false));
  entry->decoded = true;
}

int htd_model_halves(int id) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find_decoded(id, "htd_model_halves");
  return entry ? entry->result.halves : 0;
}

int htd_model_cause(int id) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find_decoded(id, "htd_model_cause");
  return entry && entry->result.valid ? entry->result.cause : -1;
}

int htd_model_crc_checked(int id) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find_decoded(id, "htd_model_crc_checked");
  return entry ? entry->result.crc_checked : 0;
}

int htd_model_crc_pass(int id) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find_decoded(id, "htd_model_crc_pass");
  return entry ? entry->result.crc_pass : 0;
}

// Word ceil(K/32) is the status word with TAG and FRAMING left zero
int htd_model_word(int id, int w) {
  std::lock_guard<std::mutex> guard(g_lock);
  const Entry*                entry = find_decoded(id, "htd_model_word");
  if (!entry || w < 0 || w >= static_cast<int>(entry->words.size())) return 0;
  return static_cast<int>(entry->words[w]);
}

// -----------------------------------------------------------------------------
// Interleaver
// -----------------------------------------------------------------------------

int htd_qpp_random(int k, int seed, int* f1, int* f2) {
  int a = 0;
  int b = 0;
  if (!htd::qpp_random(k, seed, a, b)) return 0;
  *f1 = a;
  *f2 = b;
  return 1;
}

int htd_qpp_is_perm(int k, int f1, int f2) {
  return htd::qpp_is_perm(k, f1, f2) ? 1 : 0;
}

}  // extern "C"
