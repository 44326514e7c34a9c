// Subsystem transaction-level model

#include "ftd_system_model.h"

#include <algorithm>
#include <cstdio>

namespace ftd {

namespace {

constexpr uint32_t kVersion = 0x0001;
constexpr uint32_t kEntryMask = 0x3fff;
constexpr int kEntriesPerWord = 8;
constexpr int kPiEntries = 1 << 14;
constexpr int kMarkerRegisters = 6;
constexpr int kBudgetEntries = 4;

// Field masks of the shadowed profile registers
const std::map<uint32_t, uint32_t>& shadow_masks() {
  static const std::map<uint32_t, uint32_t> masks = {
      {reg::kProfN, 0x00003fff},          {reg::kProfPolyA, 0x1f1f1f1f},
      {reg::kProfPolyB, 0x1f1f1f1f},      {reg::kProfPunct, 0x7f7f7f7f},
      {reg::kProfPunctCfg, 0x0000ff03},   {reg::kProfMarkerLen, 0x000000ff},
      {reg::kProfMarker0 + 0, 0xffffffff}, {reg::kProfMarker0 + 4, 0xffffffff},
      {reg::kProfMarker0 + 8, 0xffffffff}, {reg::kProfMarker0 + 12, 0xffffffff},
      {reg::kProfMarker0 + 16, 0xffffffff}, {reg::kProfMarker0 + 20, 0xffffffff},
      {reg::kProfDerandTaps, 0x00ffffff}, {reg::kProfDerandSeed, 0x00ffffff},
      {reg::kProfDerandCfg, 0x00001f01},  {reg::kProfDec, 0x3f03ff3f},
      {reg::kProfTheta, 0x00000fff},      {reg::kProfCrcCfg, 0x00000003},
      {reg::kProfCrcPoly, 0xffffffff},    {reg::kProfCrcInit, 0xffffffff},
      {reg::kProfCorr0, 0xffffffff},      {reg::kProfCorr1, 0xffffffff},
      {reg::kProfSync, 0x00000f07},       {reg::kProfAcqThresh, 0x0003ffff},
      {reg::kProfTrackThresh, 0x00007fff}, {reg::kProfGain, 0x000f01ff},
      {reg::kProfGainDefault, 0x0000ffff}, {reg::kProfBudget0 + 0, 0x003f3fff},
      {reg::kProfBudget0 + 4, 0x003f3fff}, {reg::kProfBudget0 + 8, 0x003f3fff},
      {reg::kProfBudget0 + 12, 0x003f3fff}};
  return masks;
}

std::map<uint32_t, uint32_t> shadow_reset() {
  std::map<uint32_t, uint32_t> values;
  for (const auto& entry : shadow_masks()) values[entry.first] = 0;
  values[reg::kProfDec] = 0x08005020;
  values[reg::kProfCorr0] = 0x01020305;
  values[reg::kProfCorr1] = 0x00000101;
  values[reg::kProfSync] = 0x00000301;
  values[reg::kProfGain] = 0x00040080;
  values[reg::kProfGainDefault] = 0x00001000;
  return values;
}

uint32_t field(uint32_t value, int low, int width) {
  return (value >> low) & ((width >= 32) ? 0xffffffffu : ((1u << width) - 1));
}

uint32_t lookup(const std::map<uint32_t, uint32_t>& values, uint32_t address) {
  auto it = values.find(address);
  return it == values.end() ? 0 : it->second;
}

bool is_shadow(uint32_t address) { return shadow_masks().count(address) != 0; }

}  // namespace

BuildConfig build_config(const std::string& name) {
  BuildConfig build;
  build.name = name;
  if (name == "small" || name == "small-r4") {
    build.engines = 1;
    build.lanes = 1;
    build.logmap = false;
  }
  if (name == "large-r4" || name == "small-r4") build.radix = 4;
  return build;
}

bool known_build(const std::string& name) {
  return name == "large" || name == "small" || name == "large-r4" || name == "small-r4";
}

// Profile and registers

std::vector<std::pair<uint32_t, uint32_t>> profile_registers(const Profile& profile) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  auto polys = [](const Polys& polys) {
    return static_cast<uint32_t>(polys.g[0] | (polys.g[1] << 8) | (polys.g[2] << 16) |
                                 (polys.g[3] << 24));
  };
  writes.push_back({reg::kProfN, static_cast<uint32_t>(profile.n)});
  writes.push_back({reg::kProfPolyA, polys(profile.poly[0])});
  writes.push_back({reg::kProfPolyB, polys(profile.poly[1])});
  uint32_t masks = 0;
  for (int p = 0; p < 4; ++p) masks |= static_cast<uint32_t>(profile.punct_mask[p] & 0x7f) << (8 * p);
  writes.push_back({reg::kProfPunct, masks});
  writes.push_back({reg::kProfPunctCfg, static_cast<uint32_t>((profile.punct_period - 1) |
                                                              (profile.tail_mask << 8))});
  writes.push_back({reg::kProfMarkerLen, static_cast<uint32_t>(profile.marker_len)});

  // Pack marker bit i into register i / 32
  uint32_t marker[kMarkerRegisters] = {};
  for (int i = 0; i < profile.marker_len && i < static_cast<int>(profile.marker.size()); ++i)
    if (profile.marker[i] & 1) marker[i / 32] |= 1u << (i % 32);
  for (int r = 0; r < kMarkerRegisters; ++r) writes.push_back({reg::kProfMarker0 + 4 * r, marker[r]});

  writes.push_back({reg::kProfDerandTaps, profile.derand_taps & 0xffffff});
  writes.push_back({reg::kProfDerandSeed, profile.derand_seed & 0xffffff});
  writes.push_back({reg::kProfDerandCfg, static_cast<uint32_t>((profile.derand_en ? 1 : 0) |
                                                               ((profile.derand_len & 0x1f) << 8))});
  writes.push_back({reg::kProfDec, static_cast<uint32_t>(profile.kappa | (profile.acq_len << 8) |
                                                         (profile.stop_mode << 16) |
                                                         (profile.iter_max << 24))});
  writes.push_back({reg::kProfTheta, static_cast<uint32_t>(profile.theta)});
  writes.push_back({reg::kProfCrcCfg, static_cast<uint32_t>((profile.crc_en ? 1 : 0) |
                                                            (profile.crc_wide ? 2 : 0))});
  writes.push_back({reg::kProfCrcPoly, profile.crc_poly});
  writes.push_back({reg::kProfCrcInit, profile.crc_init});
  uint32_t corr[2] = {0, 0};
  for (int i = 0; i < 8; ++i) corr[i / 4] |= static_cast<uint32_t>(profile.corr[i]) << (8 * (i % 4));
  writes.push_back({reg::kProfCorr0, corr[0]});
  writes.push_back({reg::kProfCorr1, corr[1]});
  writes.push_back({reg::kProfSync, static_cast<uint32_t>(profile.conf_count |
                                                          (profile.miss_limit << 8))});
  writes.push_back({reg::kProfAcqThresh, static_cast<uint32_t>(profile.acq_thresh)});
  writes.push_back({reg::kProfTrackThresh, static_cast<uint32_t>(profile.track_thresh)});
  writes.push_back({reg::kProfGain, static_cast<uint32_t>(profile.gain_scale |
                                                          (profile.gain_fixed ? 0x100 : 0) |
                                                          ((profile.gain_avg & 0xf) << 16))});
  writes.push_back({reg::kProfGainDefault, static_cast<uint32_t>(profile.gain_default)});
  for (int i = 0; i < kBudgetEntries; ++i) {
    uint32_t entry = static_cast<uint32_t>(profile.budget[i].fill | (profile.budget[i].cap << 16));
    writes.push_back({reg::kProfBudget0 + 4 * i, entry});
  }
  return writes;
}

Profile profile_from_registers(const std::map<uint32_t, uint32_t>& shadow) {
  Profile profile;
  profile.name = "registers";
  profile.n = static_cast<int>(lookup(shadow, reg::kProfN));
  for (int c = 0; c < 2; ++c) {
    uint32_t polys = lookup(shadow, c == 0 ? reg::kProfPolyA : reg::kProfPolyB);
    for (int k = 0; k < 4; ++k) profile.poly[c].g[k] = static_cast<uint8_t>(field(polys, 8 * k, 5));
  }
  uint32_t masks = lookup(shadow, reg::kProfPunct);
  for (int p = 0; p < 4; ++p) profile.punct_mask[p] = static_cast<uint8_t>(field(masks, 8 * p, 7));
  uint32_t punct_cfg = lookup(shadow, reg::kProfPunctCfg);
  profile.punct_period = static_cast<int>(field(punct_cfg, 0, 2)) + 1;
  profile.tail_mask = static_cast<uint8_t>(field(punct_cfg, 8, 8));

  profile.marker_len = static_cast<int>(field(lookup(shadow, reg::kProfMarkerLen), 0, 8));
  profile.marker.assign(profile.marker_len, 0);
  for (int i = 0; i < profile.marker_len && i < 32 * kMarkerRegisters; ++i)
    profile.marker[i] = static_cast<uint8_t>(field(lookup(shadow, reg::kProfMarker0 + 4 * (i / 32)), i % 32, 1));

  profile.derand_taps = lookup(shadow, reg::kProfDerandTaps) & 0xffffff;
  profile.derand_seed = lookup(shadow, reg::kProfDerandSeed) & 0xffffff;
  uint32_t derand_cfg = lookup(shadow, reg::kProfDerandCfg);
  profile.derand_en = field(derand_cfg, 0, 1) != 0;
  profile.derand_len = static_cast<int>(field(derand_cfg, 8, 5));

  uint32_t dec = lookup(shadow, reg::kProfDec);
  profile.kappa = static_cast<int>(field(dec, 0, 6));
  profile.acq_len = static_cast<int>(field(dec, 8, 8));
  profile.stop_mode = static_cast<int>(field(dec, 16, 2));
  profile.iter_max = static_cast<int>(field(dec, 24, 6));
  profile.theta = static_cast<int>(field(lookup(shadow, reg::kProfTheta), 0, 12));

  uint32_t crc_cfg = lookup(shadow, reg::kProfCrcCfg);
  profile.crc_en = field(crc_cfg, 0, 1) != 0;
  profile.crc_wide = field(crc_cfg, 1, 1) != 0;
  profile.crc_poly = lookup(shadow, reg::kProfCrcPoly);
  profile.crc_init = lookup(shadow, reg::kProfCrcInit);

  for (int i = 0; i < 8; ++i)
    profile.corr[i] = static_cast<uint8_t>(field(lookup(shadow, i < 4 ? reg::kProfCorr0 : reg::kProfCorr1), 8 * (i % 4), 8));

  uint32_t sync = lookup(shadow, reg::kProfSync);
  profile.conf_count = static_cast<int>(field(sync, 0, 3));
  profile.miss_limit = static_cast<int>(field(sync, 8, 4));
  profile.acq_thresh = static_cast<int>(field(lookup(shadow, reg::kProfAcqThresh), 0, 18));
  profile.track_thresh = static_cast<int>(field(lookup(shadow, reg::kProfTrackThresh), 0, 15));
  uint32_t gain = lookup(shadow, reg::kProfGain);
  profile.gain_scale = static_cast<int>(field(gain, 0, 8));
  profile.gain_fixed = field(gain, 8, 1) != 0;
  profile.gain_avg = static_cast<int>(field(gain, 16, 4));
  profile.gain_default = static_cast<int>(field(lookup(shadow, reg::kProfGainDefault), 0, 16));

  for (int i = 0; i < kBudgetEntries; ++i) {
    uint32_t entry = lookup(shadow, reg::kProfBudget0 + 4 * i);
    profile.budget[i].fill = static_cast<int>(field(entry, 0, 14));
    profile.budget[i].cap = static_cast<int>(field(entry, 16, 6));
  }
  return profile;
}

int apply_check(const std::map<uint32_t, uint32_t>& shadow, bool quiesced, bool table_loaded) {
  if (!quiesced) return 1;
  if (!table_loaded) return 2;
  Profile profile = profile_from_registers(shadow);
  if (profile.n < 256 || profile.n > 8920) return 3;
  if (!(profile.poly[0].g[0] & 1) || !(profile.poly[1].g[0] & 1)) return 4;

  // Count the symbols of one puncture period
  int period_symbols = 0;
  for (int p = 0; p < profile.punct_period; ++p) period_symbols += __builtin_popcount(profile.punct_mask[p]);
  if (period_symbols > 6 * profile.punct_period || period_symbols == 0) return 5;

  if (profile.marker_len < 16 || profile.marker_len > 192) return 6;
  if (profile.kappa == 0 || profile.acq_len > 128 || profile.iter_max < 1 || profile.iter_max > 32) return 7;
  for (int i = 0; i < 8; ++i)
    if (profile.corr[i] > 15) return 8;
  if (profile.conf_count < 1 || profile.conf_count > 4 || profile.miss_limit == 0) return 9;
  if (profile.derand_en && (profile.derand_len < 1 || profile.derand_len > 24)) return 10;
  if (!profile.crc_wide && (profile.crc_poly > 0xffff || profile.crc_init > 0xffff)) return 11;
  if (profile.gain_avg > 7) return 12;
  return 0;
}

// Register file

RegisterModel::RegisterModel(const BuildConfig& build) : build_(build) { reset(); }

void RegisterModel::reset() {
  shadow_ = shadow_reset();
  active_shadow_ = shadow_;
  ctrl_ = reg::kCtrlQuiesce;
  irq_enable_ = 0;
  flush_idle_ = 0;
  apply_error_ = 0;
  profile_valid_ = false;
  table_loaded_ = false;
  applied_table_ = false;
  pi_addr_ = 0;
  pi_inject_ = 0;
  table_.assign(kPiEntries, 0);
  written_.assign(kPiEntries, 0);
  word_errors_.clear();
  active_table_.clear();
  pending_word_ = -1;
}

bool RegisterModel::mapped(uint32_t address) const {
  if (address & 3) return false;
  if (address <= reg::kFlushIdle) return true;
  if (is_shadow(address)) return true;
  if (address >= reg::kPiAddr && address <= reg::kPiInject) return true;
  if (address >= reg::kStatFrames && address <= reg::kStatIterations) return true;
  return false;
}

uint32_t RegisterModel::shadow(uint32_t address) const { return lookup(shadow_, address); }

int RegisterModel::word_errors(int word) const {
  auto it = word_errors_.find(word);
  return it == word_errors_.end() ? 0 : it->second;
}

void RegisterModel::store_word() {
  if (pending_word_ < 0) return;

  // Count the bits the injection inverts in this word
  int errors = 0;
  bool enable_a = field(pi_inject_, 16, 1) != 0;
  bool enable_b = field(pi_inject_, 17, 1) != 0;
  uint32_t bit_a = field(pi_inject_, 0, 7);
  uint32_t bit_b = field(pi_inject_, 8, 7);
  if (enable_a && bit_a < 120) ++errors;
  if (enable_b && bit_b < 120) ++errors;
  if (enable_a && enable_b && bit_a == bit_b) errors = 0;
  word_errors_[pending_word_] = errors;
  pi_inject_ = 0;
  pending_word_ = -1;
}

AccessResult RegisterModel::write(uint32_t address, uint32_t data, uint8_t strobes, bool quiesced) {
  AccessResult result;
  if (strobes != 0xf || !mapped(address)) {
    result.resp = reg::kRespSlverr;
    return result;
  }

  if (is_shadow(address)) {
    shadow_[address] = data & shadow_masks().at(address);
    return result;
  }

  switch (address) {
    case reg::kCtrl: {
      ctrl_ = data & reg::kCtrlQuiesce;
      result.flush = (data & reg::kCtrlFlush) != 0;
      if (data & reg::kCtrlApply) {
        result.apply = true;
        int error = apply_check(shadow_, quiesced, table_loaded_);
        apply_error_ = error;
        result.apply_error = error;
        if (error == 0) {
          result.applied = true;
          active_shadow_ = shadow_;
          profile_valid_ = true;
          applied_table_ = true;
          active_table_ = table_;
        } else {
          result.resp = reg::kRespSlverr;
        }
      }
      break;
    }
    case reg::kIrqEnable:
      irq_enable_ = data & ((1u << reg::kIrqBits) - 1);
      break;
    case reg::kFlushIdle:
      flush_idle_ = data & reg::kFlushIdleMask;
      break;
    case reg::kPiAddr:
      if (!quiesced) {
        result.resp = reg::kRespSlverr;
        break;
      }
      pi_addr_ = data & kEntryMask;
      table_loaded_ = false;
      applied_table_ = false;
      break;
    case reg::kPiData:
      if (!quiesced) {
        result.resp = reg::kRespSlverr;
        break;
      }
      table_[pi_addr_] = static_cast<uint16_t>(data & kEntryMask);
      written_[pi_addr_] = 1;
      pending_word_ = static_cast<int>(pi_addr_ / kEntriesPerWord);
      if (pi_addr_ % kEntriesPerWord == kEntriesPerWord - 1) store_word();
      pi_addr_ = (pi_addr_ + 1) & kEntryMask;
      table_loaded_ = false;
      applied_table_ = false;
      break;
    case reg::kPiCommit:
      if (!quiesced) {
        result.resp = reg::kRespSlverr;
        break;
      }
      store_word();
      table_loaded_ = true;
      break;
    case reg::kPiInject:
      pi_inject_ = data & 0x00037f7f;
      break;
    default:
      // IRQ_STATUS is write-1-to-clear and the rest are read-only
      break;
  }
  return result;
}

AccessResult RegisterModel::read(uint32_t address, bool quiesced) const {
  AccessResult result;
  result.mask = 0xffffffff;
  if (!mapped(address)) {
    result.resp = reg::kRespSlverr;
    return result;
  }
  if (is_shadow(address)) {
    result.data = lookup(shadow_, address);
    return result;
  }

  switch (address) {
    case reg::kId:
      result.data = reg::kIdValue;
      break;
    case reg::kBuild:
      result.data = static_cast<uint32_t>(build_.engines) | (static_cast<uint32_t>(build_.lanes) << 4) |
                    ((build_.logmap ? 1u : 0u) << 8) | ((build_.radix == 4 ? 1u : 0u) << 9) | (kVersion << 16);
      break;
    case reg::kCtrl:
      result.data = ctrl_;
      break;
    case reg::kStatus:
      // Sync state, polarity and engine state are compared by the harness
      result.data = (quiesced ? reg::kStatusQuiesced : 0) |
                    (profile_valid_ ? reg::kStatusProfileValid : 0) |
                    (table_loaded_ ? reg::kStatusTableLoaded : 0) |
                    (static_cast<uint32_t>(apply_error_) << reg::kStatusApplyErrShift);
      result.mask = 0x000000f7;
      break;
    case reg::kIrqEnable:
      result.data = irq_enable_;
      break;
    case reg::kFlushIdle:
      result.data = flush_idle_;
      break;
    case reg::kPiAddr:
      result.data = pi_addr_;
      break;
    case reg::kPiData: {
      if (!quiesced) {
        result.resp = reg::kRespSlverr;
        result.data = 0;
        break;
      }
      int word = static_cast<int>(pi_addr_ / kEntriesPerWord);
      int errors = word_errors(word);
      bool stored = word_errors_.count(word) != 0;
      if (!stored) {
        result.mask = 0;
        break;
      }
      result.data = table_[pi_addr_];
      if (errors == 1) result.data |= 1u << 30;
      if (errors >= 2) {
        result.data = 1u << 31;
        result.mask = 0xc0000000;
      }
      break;
    }
    case reg::kPiCommit:
      result.data = 0;
      break;
    case reg::kPiInject:
      result.data = pi_inject_;
      break;
    default:
      // Counters, fill, sequence numbers and IRQ status depend on timing
      result.mask = 0;
      break;
  }
  return result;
}

// Records

std::vector<uint32_t> Record::words() const {
  std::vector<uint32_t> words(kHeaderWords);
  words[0] = (static_cast<uint32_t>(type & 0xf) << 28) | (static_cast<uint32_t>(reason & 0xf) << 24) |
             (static_cast<uint32_t>(flags & 0xff) << 16) | static_cast<uint32_t>(count & 0xffff);
  words[1] = seq;
  words[2] = static_cast<uint32_t>(time);
  words[3] = static_cast<uint32_t>(time >> 32);
  words[4] = (static_cast<uint32_t>(iterations & 0xff) << 24) | (static_cast<uint32_t>(bound & 0xff) << 16) |
             static_cast<uint32_t>(errors & 0xffff);
  words[5] = (static_cast<uint32_t>(snr) << 16) | (static_cast<uint32_t>(slip & 0xff) << 8) |
             (static_cast<uint32_t>(reserved & 0x3f) << 2) | static_cast<uint32_t>(crc & 3);
  words.insert(words.end(), payload.begin(), payload.end());
  return words;
}

std::string Record::header_text() const {
  char text[256];
  std::snprintf(text, sizeof(text),
                "type %d reason %d flags 0x%02x count %d seq %u time 0x%016llx iter %d bound %d "
                "errors %d snr 0x%04x slip %d crc %d payload %zu",
                type, reason, flags, count, seq, static_cast<unsigned long long>(time), iterations,
                bound, errors, snr, slip, crc, payload.size());
  return text;
}

bool parse_record(const std::vector<uint32_t>& words, Record& record, std::string& error) {
  if (words.size() < kHeaderWords) {
    error = "record of " + std::to_string(words.size()) + " words is shorter than its header";
    return false;
  }
  record = Record();
  record.type = static_cast<int>(field(words[0], 28, 4));
  record.reason = static_cast<int>(field(words[0], 24, 4));
  record.flags = static_cast<int>(field(words[0], 16, 8));
  record.count = static_cast<int>(field(words[0], 0, 16));
  record.seq = words[1];
  record.time = (static_cast<uint64_t>(words[3]) << 32) | words[2];
  record.iterations = static_cast<int>(field(words[4], 24, 8));
  record.bound = static_cast<int>(field(words[4], 16, 8));
  record.errors = static_cast<int>(field(words[4], 0, 16));
  record.snr = static_cast<uint16_t>(field(words[5], 16, 16));
  record.slip = static_cast<int8_t>(field(words[5], 8, 8));
  record.reserved = static_cast<int>(field(words[5], 2, 6));
  record.crc = static_cast<int>(field(words[5], 0, 2));
  record.payload.assign(words.begin() + kHeaderWords, words.end());
  if (record.type != kRecordFrame && record.type != kRecordDrop) {
    error = "unknown record type " + std::to_string(record.type);
    return false;
  }
  return true;
}

std::vector<std::string> compare_records(const Record& expected, const Record& seen) {
  std::vector<std::string> differences;
  auto check = [&](const char* name, long long want, long long got) {
    if (want != got) {
      char line[160];
      std::snprintf(line, sizeof(line), "%s: expected %lld, seen %lld", name, want, got);
      differences.push_back(line);
    }
  };
  check("type", expected.type, seen.type);
  check("stop reason", expected.reason, seen.reason);
  check("flags", expected.flags, seen.flags);
  check("count", expected.count, seen.count);
  check("sequence", expected.seq, seen.seq);
  check("time", static_cast<long long>(expected.time), static_cast<long long>(seen.time));

  // A table-error record leaves iterations, bound, errors and CRC unspecified
  bool table = expected.type == kRecordFrame && expected.reason == kReasonTable;
  if (!table) {
    check("iterations", expected.iterations, seen.iterations);
    check("bound", expected.bound, seen.bound);
    check("channel errors", expected.errors, seen.errors);
    check("crc", expected.crc, seen.crc);
  }
  check("snr", expected.snr, seen.snr);
  check("slip", expected.slip, seen.slip);
  check("word 5 bits 7:2", 0, seen.reserved);
  check("payload words", static_cast<long long>(expected.payload.size()),
        static_cast<long long>(seen.payload.size()));

  // Count payload bits in error
  size_t words = std::min(expected.payload.size(), seen.payload.size());
  long bit_errors = 0;
  long first_word = -1;
  for (size_t j = 0; j < words; ++j) {
    uint32_t diff = expected.payload[j] ^ seen.payload[j];
    if (diff != 0 && first_word < 0) first_word = static_cast<long>(j);
    bit_errors += __builtin_popcount(diff);
  }
  if (bit_errors != 0) {
    char line[160];
    std::snprintf(line, sizeof(line), "payload: %ld bits differ, first in word %ld (expected 0x%08x, seen 0x%08x)",
                  bit_errors, first_word, expected.payload[first_word], seen.payload[first_word]);
    differences.push_back(line);
  }
  return differences;
}

// Subsystem

SystemModel::SystemModel(const BuildConfig& build, const SyncOptions& options)
    : build_(build), options_(options), registers_(build), sync_(options) {
  reset();
}

void SystemModel::reset() {
  registers_.reset();
  sync_.reset();
  profile_ = Profile();
  engine_ = EngineParams();
  table_uncorrectable_ = false;
  table_corrected_ = false;
  for (int kind = 0; kind < kTableErrorKinds; ++kind) {
    stat_reads_[kind] = TableReads();
    irq_reads_[kind] = TableReads();
    irq_clear_seq_[kind] = 0;
  }
  stat_clear_seq_ = 0;
  by_seq_.clear();
  frames_seen_ = 0;
}

AccessResult SystemModel::write(uint32_t address, uint32_t data, uint8_t strobes, bool quiesced) {
  AccessResult result = registers_.write(address, data, strobes, quiesced);
  if (strobes != 0xf) return result;

  // Clear the table reads behind the counters or the interrupt bits
  if (address == reg::kCtrl && (data & reg::kCtrlStatsClear)) {
    for (TableReads& reads : stat_reads_) reads = TableReads();
    stat_clear_seq_ = by_seq_.size();
  }
  if (address == reg::kIrqStatus) {
    const int bits[kTableErrorKinds] = {reg::kIrqEccCorr, reg::kIrqEccUncorr};
    for (int kind = 0; kind < kTableErrorKinds; ++kind) {
      if (((data >> bits[kind]) & 1) == 0) continue;
      irq_reads_[kind] = TableReads();
      irq_clear_seq_[kind] = by_seq_.size();
    }
  }
  return result;
}

AccessResult SystemModel::read(uint32_t address, bool quiesced) {
  AccessResult result = registers_.read(address, quiesced);
  if (address != reg::kPiData || result.resp != reg::kRespOkay) return result;

  // Count the word behind a PI_DATA read. A word never stored holds whatever the RAM held.
  int word = static_cast<int>(registers_.pi_addr() / kEntriesPerWord);
  if (!registers_.word_stored(word)) {
    note_table_read(kTableCorrected, by_seq_.size(), false);
    note_table_read(kTableUncorrectable, by_seq_.size(), false);
    return result;
  }
  int errors = registers_.word_errors(word);
  if (errors == 1) note_table_read(kTableCorrected, by_seq_.size(), true);
  if (errors >= 2) note_table_read(kTableUncorrectable, by_seq_.size(), true);
  return result;
}

void SystemModel::frame_released(uint32_t seq) {
  // Engines read the words below N in order and stop at an uncorrectable one,
  // so a corrected word in the same table may go unread.
  if (table_uncorrectable_) {
    note_table_read(kTableUncorrectable, seq, true);
    if (table_corrected_) note_table_read(kTableCorrected, seq, false);
  } else if (table_corrected_) {
    note_table_read(kTableCorrected, seq, true);
  }
}

void SystemModel::note_table_read(TableErrorKind kind, size_t seq, bool certain) {
  // A frame accepted before a clear may have read the table before it
  stat_reads_[kind].possible = true;
  if (certain && seq >= stat_clear_seq_) stat_reads_[kind].certain = true;
  irq_reads_[kind].possible = true;
  if (certain && seq >= irq_clear_seq_[kind]) irq_reads_[kind].certain = true;
}

void SystemModel::apply_taken() {
  profile_ = profile_from_registers(registers_.active_shadows());
  std::vector<uint16_t> pi = registers_.active_table();
  pi.resize(profile_.n);
  engine_ = engine_params(profile_, build_.logmap, pi);

  // Words that hold entries below N decide the outcome of this profile's
  // frames. The table reads already counted stay until reset or a clear.
  table_uncorrectable_ = false;
  table_corrected_ = false;
  int words = (profile_.n + kEntriesPerWord - 1) / kEntriesPerWord;
  for (int w = 0; w < words; ++w) {
    int errors = registers_.word_errors(w);
    if (errors == 1) table_corrected_ = true;
    if (errors >= 2) table_uncorrectable_ = true;
  }

  sync_.apply(sync_params(profile_));
  sync_.set_accept(registers_.accept());
}

void SystemModel::push_beat(const int8_t* symbols, int count, uint64_t time) {
  sync_.push_beat(symbols, count, time);
  collect_frames();
}

bool SystemModel::flush() {
  bool started = sync_.flush();
  collect_frames();
  return started;
}

void SystemModel::collect_frames() {
  const std::vector<SyncFrame>& frames = sync_.frames();
  for (; frames_seen_ < frames.size(); ++frames_seen_)
    if (frames[frames_seen_].accepted) by_seq_.push_back(frames_seen_);
}

const SyncFrame* SystemModel::frame(uint32_t seq) const {
  if (seq >= by_seq_.size()) return nullptr;
  return &sync_.frames()[by_seq_[seq]];
}

Record SystemModel::expected_frame(uint32_t seq, int bound, int budget_stop, EngineResult* result) const {
  const SyncFrame* sync_frame = frame(seq);
  Record record;
  record.type = kRecordFrame;
  record.flags = sync_frame->flags;
  record.count = profile_.n;
  record.seq = seq;
  record.time = sync_frame->time;
  record.snr = sync_frame->snr;
  record.slip = sync_frame->slip;

  if (table_uncorrectable_) {
    record.reason = kReasonTable;
    return record;
  }

  // Decode the copy-bus LLRs
  std::vector<int> symbols(sync_frame->copy_llrs.begin(), sync_frame->copy_llrs.end());
  EngineOptions options;
  options.bound = bound;
  options.budget_from = budget_stop;
  EngineResult decoded = decode_frame(engine_, symbols, options);
  record.reason = decoded.reason;
  record.iterations = decoded.iterations;
  record.bound = decoded.bound;
  record.errors = decoded.errors;
  record.crc = decoded.crc_result;
  record.payload = pack_decisions(decoded.bits);
  if (result != nullptr) *result = decoded;
  return record;
}

std::vector<int> SystemModel::legal_bounds() const {
  std::vector<int> bounds = {profile_.iter_max};
  for (const BudgetEntry& entry : profile_.budget)
    if (entry.cap != 0) bounds.push_back(std::min(profile_.iter_max, entry.cap));
  return bounds;
}

bool SystemModel::budget_stop_legal(int iteration) const {
  for (const BudgetEntry& entry : profile_.budget)
    if (entry.cap != 0 && entry.cap <= iteration) return true;
  return false;
}

bool SystemModel::drop_allowed(uint32_t seq, uint64_t symbols_now, uint32_t next_seq_now) const {
  const SyncFrame* sync_frame = frame(seq);
  if (sync_frame == nullptr) return false;
  if (symbols_now >= sync_frame->start + kRingGuardLimit) return true;
  return static_cast<uint64_t>(next_seq_now) >= static_cast<uint64_t>(seq) + kQueueDepth + 1;
}

}  // namespace ftd
