// Subsystem transaction-level model

#include "ftd_system_model.h"

#include <algorithm>
#include <cstdio>

namespace ftd {

namespace {

constexpr uint32_t kVersion = 0x0001;
constexpr uint32_t kEntryMask = 0x3fff;
constexpr int kEntriesPerWord = 8;
constexpr int kPiEntries = kPiWords * kEntriesPerWord;
constexpr int kMarkerRegisters = 6;
constexpr int kBudgetEntries = 4;
constexpr uint32_t kProfSlotMask = reg::kProfSlotBaseMask | reg::kProfSlotEnable;
constexpr uint32_t kPiAddrMask = reg::kPiAddrIndexMask | reg::kPiAddrSlot;

// Per-slot code registers at slot 0's offsets
const uint32_t kCodeRegisters[] = {reg::kProfN,          reg::kProfPolyA,      reg::kProfPolyB,
                                   reg::kProfPunct,      reg::kProfPunctCfg,   reg::kProfDerandTaps,
                                   reg::kProfDerandSeed, reg::kProfDerandCfg,  reg::kProfDec,
                                   reg::kProfTheta,      reg::kProfCrcCfg,     reg::kProfCrcPoly,
                                   reg::kProfCrcInit,    reg::kProfSlot};

// Field masks of the shadowed profile registers, both slots
const std::map<uint32_t, uint32_t>& shadow_masks() {
  static const std::map<uint32_t, uint32_t> masks = [] {
    std::map<uint32_t, uint32_t> values = {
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
      {reg::kProfBudget0 + 12, 0x003f3fff}, {reg::kProfSlot, kProfSlotMask}};
    for (uint32_t address : kCodeRegisters) values[address + reg::kSlotStride] = values.at(address);
    return values;
  }();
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
  values[reg::kProfDec + reg::kSlotStride] = values[reg::kProfDec];
  values[reg::kProfSlot] = reg::kProfSlotEnable;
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

std::vector<std::pair<uint32_t, uint32_t>> profile_registers(const Profile& profile, int slot) {
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (const auto& entry : profile_registers(profile)) {
    if (slot == 0)
      writes.push_back(entry);
    else if (slot_register(entry.first))
      writes.push_back({entry.first + reg::kSlotStride, entry.second});
  }
  return writes;
}

bool slot_register(uint32_t address) {
  for (uint32_t code : kCodeRegisters)
    if (code == address) return true;
  return false;
}

bool Region::overlaps(const Region& other) const {
  if (words == 0 || other.words == 0) return false;
  return base < other.base + other.words && other.base < base + words;
}

Region slot_region(uint32_t prof_slot, uint32_t prof_n) {
  Region region;
  region.base = static_cast<int>(prof_slot & reg::kProfSlotBaseMask);
  region.n = static_cast<int>(prof_n & 0x3fff);
  region.words = (region.n + kEntriesPerWord - 1) / kEntriesPerWord;
  return region;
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

int apply_check(const std::map<uint32_t, uint32_t>& shadow, bool quiesced, bool table_loaded, bool shared,
                const Region* other) {
  if (!quiesced) return 1;
  if (!table_loaded) return 2;
  Profile profile = profile_from_registers(shadow);
  if (profile.n < 256 || profile.n > 8920) return 3;
  if (!(profile.poly[0].g[0] & 1) || !(profile.poly[1].g[0] & 1)) return 4;

  // Count the symbols of one puncture period
  int period_symbols = 0;
  for (int p = 0; p < profile.punct_period; ++p) period_symbols += __builtin_popcount(profile.punct_mask[p]);
  if (period_symbols > 6 * profile.punct_period || period_symbols == 0) return 5;

  if (shared && (profile.marker_len < 16 || profile.marker_len > 192)) return 6;
  if (profile.kappa == 0 || profile.acq_len > 128 || profile.iter_max < 1 || profile.iter_max > 32) return 7;
  for (int i = 0; i < 8 && shared; ++i)
    if (profile.corr[i] > 15) return 8;
  if (shared && (profile.conf_count < 1 || profile.conf_count > 4 || profile.miss_limit == 0)) return 9;
  if (profile.derand_en && (profile.derand_len < 1 || profile.derand_len > 24)) return 10;
  if (!profile.crc_wide && (profile.crc_poly > 0xffff || profile.crc_init > 0xffff)) return 11;
  if (shared && profile.gain_avg > 7) return 12;

  // Region inside the RAM, apart from the other slot's or exactly it
  Region region = slot_region(lookup(shadow, reg::kProfSlot), lookup(shadow, reg::kProfN));
  if (region.base + region.words > kPiWords) return reg::kApplyErrRegion;
  if (other != nullptr && region.overlaps(*other) && !region.same(*other)) return reg::kApplyErrRegion;
  return 0;
}

// Register file

RegisterModel::RegisterModel(const BuildConfig& build) : build_(build) { reset(); }

void RegisterModel::reset() {
  shadow_ = shadow_reset();
  active_shadow_ = shadow_;
  ctrl_ = reg::kCtrlQuiesce;
  slot_ctrl_ = 0;
  irq_enable_ = 0;
  flush_idle_ = 0;
  apply_error_ = 0;
  for (int slot = 0; slot < kSlots; ++slot) {
    valid_[slot] = false;
    ready_[slot] = false;
    table_loaded_[slot] = false;
    active_table_[slot].clear();
  }
  pi_addr_ = 0;
  pi_inject_ = 0;
  table_.assign(kPiEntries, 0);
  word_errors_.clear();
  pending_word_ = -1;
  staged_word_ = 0;
  committed_[0] = false;
  committed_[1] = false;
}

bool RegisterModel::mapped(uint32_t address) const {
  if (address & 3) return false;
  if (address <= reg::kSlotStatus) return true;
  if (is_shadow(address)) return true;
  if (address >= reg::kPiAddr && address <= reg::kPiInject) return true;
  if (address >= reg::kStatFrames && address <= reg::kStatRefused) return true;
  return false;
}

bool RegisterModel::quiesce(int slot) const {
  return quiesce() || ((slot_ctrl_ >> (reg::kSlotCtrlQuiesceShift + slot)) & 1) != 0;
}

uint32_t RegisterModel::shadow(uint32_t address) const { return lookup(shadow_, address); }

std::map<uint32_t, uint32_t> RegisterModel::shadow_profile(int slot) const {
  std::map<uint32_t, uint32_t> values = shadow_;
  for (uint32_t address : kCodeRegisters) values[address] = lookup(shadow_, address + slot * reg::kSlotStride);
  return values;
}

std::map<uint32_t, uint32_t> RegisterModel::active_profile(int slot) const {
  std::map<uint32_t, uint32_t> values = active_shadow_;
  for (uint32_t address : kCodeRegisters) values[address] = lookup(active_shadow_, address + slot * reg::kSlotStride);
  return values;
}

Region RegisterModel::shadow_region(int slot) const {
  uint32_t offset = slot * reg::kSlotStride;
  return slot_region(lookup(shadow_, reg::kProfSlot + offset), lookup(shadow_, reg::kProfN + offset));
}

Region RegisterModel::active_region(int slot) const {
  uint32_t offset = slot * reg::kSlotStride;
  return slot_region(lookup(active_shadow_, reg::kProfSlot + offset), lookup(active_shadow_, reg::kProfN + offset));
}

int RegisterModel::pi_word() const {
  Region region = shadow_region(pi_slot());
  return region.base + static_cast<int>((pi_addr_ & reg::kPiAddrIndexMask) / kEntriesPerWord);
}

int RegisterModel::word_errors(int word) const {
  auto it = word_errors_.find(word);
  return it == word_errors_.end() ? 0 : it->second;
}

bool RegisterModel::live_word(int word, const Quiesced& quiesced, bool past_end) const {
  if (past_end && word >= kPiWords) return true;
  for (int slot = 0; slot < kSlots; ++slot)
    if (valid_[slot] && !quiesced.slot[slot] && active_region(slot).contains(word)) return true;
  return false;
}

void RegisterModel::set_table_loaded(int slot, bool loaded) {
  table_loaded_[slot] = loaded;
  if (shadow_region(1 - slot).same(shadow_region(slot))) table_loaded_[1 - slot] = loaded;
}

void RegisterModel::clear_ready_at(int word) {
  for (int slot = 0; slot < kSlots; ++slot)
    if (active_region(slot).contains(word)) ready_[slot] = false;
}

void RegisterModel::store_word() {
  uint32_t inject = pi_inject_;
  pi_inject_ = 0;
  if (pending_word_ < 0) return;

  // Count the bits the injection inverts in this word
  int errors = 0;
  bool enable_a = field(inject, 16, 1) != 0;
  bool enable_b = field(inject, 17, 1) != 0;
  uint32_t bit_a = field(inject, 0, 7);
  uint32_t bit_b = field(inject, 8, 7);
  if (enable_a && bit_a < 120) ++errors;
  if (enable_b && bit_b < 120) ++errors;
  if (enable_a && enable_b && bit_a == bit_b) errors = 0;
  word_errors_[pending_word_] = errors;
  pending_word_ = -1;
}

void RegisterModel::apply(int slot, bool global, const Quiesced& quiesced, AccessResult& result) {
  result.apply = true;
  result.apply_slot = slot;

  // Under CTRL.QUIESCE the block must be quiesced and the shared registers
  // are taken, otherwise the slot alone must be
  const bool shared = global;
  std::map<uint32_t, uint32_t> shadow = shadow_profile(slot);
  int error = 0;
  if (!(global ? quiesced.all : quiesced.slot[slot])) {
    error = 1;
  } else if ((lookup(shadow, reg::kProfSlot) & reg::kProfSlotEnable) == 0) {
    // Disable the slot and free its region, taking nothing else
    valid_[slot] = false;
    ready_[slot] = false;
    active_table_[slot].clear();
    result.applied = true;
    result.apply_disabled = true;
  } else {
    // Check 2 also passes for exactly the active region of the ready other slot, whose table is in the RAM
    Region other = active_region(1 - slot);
    const bool joins = ready_[1 - slot] && shadow_region(slot).same(other);
    error = apply_check(shadow, true, table_loaded_[slot] || joins, shared, valid_[1 - slot] ? &other : nullptr);
  }
  apply_error_ = error;
  result.apply_error = error;
  if (error != 0) {
    result.resp = reg::kRespSlverr;
    return;
  }
  committed_[slot] = false;
  if (result.apply_disabled) return;

  // Take the slot's code, and the shared registers when both slots are quiesced
  for (uint32_t address : kCodeRegisters) {
    uint32_t own = address + slot * reg::kSlotStride;
    active_shadow_[own] = lookup(shadow_, own);
  }
  if (shared) {
    for (const auto& entry : shadow_masks()) {
      uint32_t address = entry.first;
      bool code = slot_register(address) || slot_register(address - reg::kSlotStride);
      if (!code) active_shadow_[address] = lookup(shadow_, address);
    }
  }
  result.applied = true;
  result.apply_shared = shared;
  valid_[slot] = true;
  ready_[slot] = true;
  Region region = active_region(slot);
  active_table_[slot].assign(table_.begin() + region.base * kEntriesPerWord,
                             table_.begin() + region.base * kEntriesPerWord + region.n);
}

AccessResult RegisterModel::write(uint32_t address, uint32_t data, uint8_t strobes, const Quiesced& quiesced) {
  AccessResult result;
  if (strobes != 0xf || !mapped(address)) {
    result.resp = reg::kRespSlverr;
    return result;
  }

  // A new BASE or N clears the slot's table flag, and a sharer's. A flag
  // whose own slot had a commit since its last apply is kept, so the table
  // can still be loaded before the profile is written.
  if (is_shadow(address)) {
    uint32_t value = data & shadow_masks().at(address);
    uint32_t old = lookup(shadow_, address);
    for (int slot = 0; slot < kSlots; ++slot) {
      uint32_t offset = slot * reg::kSlotStride;
      bool moved = (address == reg::kProfN + offset && old != value) ||
                   (address == reg::kProfSlot + offset && ((old ^ value) & reg::kProfSlotBaseMask) != 0);
      if (!moved) continue;
      bool sharer = shadow_region(1 - slot).same(shadow_region(slot));
      if (!committed_[slot]) table_loaded_[slot] = false;
      if (sharer && !committed_[1 - slot]) table_loaded_[1 - slot] = false;
    }
    shadow_[address] = value;
    return result;
  }

  switch (address) {
    case reg::kCtrl: {
      // Judge the apply with the QUIESCE value from before this write
      const bool global = quiesce();
      ctrl_ = data & reg::kCtrlQuiesce;
      result.flush = (data & reg::kCtrlFlush) != 0;
      if (data & reg::kCtrlApply) apply((data & reg::kCtrlApplySlot) != 0 ? 1 : 0, global, quiesced, result);
      break;
    }
    case reg::kIrqEnable:
      irq_enable_ = data & ((1u << reg::kIrqBits) - 1);
      break;
    case reg::kFlushIdle:
      flush_idle_ = data & reg::kFlushIdleMask;
      break;
    case reg::kSlotCtrl:
      slot_ctrl_ = data & reg::kSlotCtrlMask;
      break;
    case reg::kPiAddr: {
      int slot = (data & reg::kPiAddrSlot) != 0 ? 1 : 0;
      int word = shadow_region(slot).base + static_cast<int>((data & reg::kPiAddrIndexMask) / kEntriesPerWord);
      if (live_word(word, quiesced, false)) {
        result.resp = reg::kRespSlverr;
        break;
      }
      pi_addr_ = data & kPiAddrMask;
      set_table_loaded(slot, false);
      break;
    }
    case reg::kPiData: {
      int word = pi_word();
      if (live_word(word, quiesced, true)) {
        result.resp = reg::kRespSlverr;
        break;
      }
      uint32_t index = pi_addr_ & reg::kPiAddrIndexMask;
      int entry = word * kEntriesPerWord + static_cast<int>(index % kEntriesPerWord);
      table_[entry] = static_cast<uint16_t>(data & kEntryMask);
      pending_word_ = word;
      staged_word_ = word;
      if (index % kEntriesPerWord == kEntriesPerWord - 1) store_word();
      pi_addr_ = (pi_addr_ & reg::kPiAddrSlot) | ((index + 1) & reg::kPiAddrIndexMask);
      set_table_loaded(pi_slot(), false);
      clear_ready_at(word);
      break;
    }
    case reg::kPiCommit:
      if (live_word(staged_word_, quiesced, false)) {
        result.resp = reg::kRespSlverr;
        break;
      }
      store_word();
      set_table_loaded(pi_slot(), true);
      committed_[pi_slot()] = true;
      clear_ready_at(staged_word_);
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

AccessResult RegisterModel::read(uint32_t address, const Quiesced& quiesced) const {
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
      result.data = (quiesced.all ? reg::kStatusQuiesced : 0) |
                    (valid_[0] ? reg::kStatusProfileValid : 0) |
                    (table_loaded_[0] ? reg::kStatusTableLoaded : 0) |
                    (static_cast<uint32_t>(apply_error_) << reg::kStatusApplyErrShift);
      result.mask = 0x000000f7;
      break;
    case reg::kIrqEnable:
      result.data = irq_enable_;
      break;
    case reg::kFlushIdle:
      result.data = flush_idle_;
      break;
    case reg::kSlotCtrl:
      result.data = slot_ctrl_;
      break;
    case reg::kSlotStatus:
      for (int slot = 0; slot < kSlots; ++slot) {
        if (quiesced.slot[slot]) result.data |= 1u << (reg::kSlotStatusQuiescedShift + slot);
        if (valid_[slot]) result.data |= 1u << (reg::kSlotStatusValidShift + slot);
        if (table_loaded_[slot]) result.data |= 1u << (reg::kSlotStatusTableLoadedShift + slot);
        if (ready_[slot]) result.data |= 1u << (reg::kSlotStatusReadyShift + slot);
      }
      if (!quiesced.per_slot) result.mask &= ~(3u << reg::kSlotStatusQuiescedShift);
      break;
    case reg::kPiAddr:
      result.data = pi_addr_;
      break;
    case reg::kPiData: {
      int word = pi_word();
      if (live_word(word, quiesced, true)) {
        result.resp = reg::kRespSlverr;
        result.data = 0;
        break;
      }
      int errors = word_errors(word);
      if (!word_stored(word)) {
        result.mask = 0;
        break;
      }
      int entry = word * kEntriesPerWord + static_cast<int>((pi_addr_ & reg::kPiAddrIndexMask) % kEntriesPerWord);
      result.data = table_[entry];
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
             (static_cast<uint32_t>(reserved & 0x1f) << 3) | (static_cast<uint32_t>(slot & 1) << 2) |
             static_cast<uint32_t>(crc & 3);
  words.insert(words.end(), payload.begin(), payload.end());
  return words;
}

std::string Record::header_text() const {
  char text[256];
  std::snprintf(text, sizeof(text),
                "type %d reason %d flags 0x%02x count %d seq %u time 0x%016llx iter %d bound %d "
                "errors %d snr 0x%04x slip %d slot %d crc %d payload %zu",
                type, reason, flags, count, seq, static_cast<unsigned long long>(time), iterations,
                bound, errors, snr, slip, slot, crc, payload.size());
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
  record.slot = static_cast<int>(field(words[5], 2, 1));
  record.reserved = static_cast<int>(field(words[5], 3, 5));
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
  check("slot", expected.slot, seen.slot);
  check("word 5 bits 7:3", 0, seen.reserved);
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
  for (int slot = 0; slot < kSlots; ++slot) {
    profile_[slot] = Profile();
    engine_[slot] = EngineParams();
    table_uncorrectable_[slot] = false;
    table_corrected_[slot] = false;
  }
  last_apply_ = AccessResult();
  for (int kind = 0; kind < kTableErrorKinds; ++kind) {
    stat_reads_[kind] = TableReads();
    irq_reads_[kind] = TableReads();
    irq_clear_seq_[kind] = 0;
  }
  stat_clear_seq_ = 0;
  by_seq_.clear();
  frames_seen_ = 0;
}

AccessResult SystemModel::write(uint32_t address, uint32_t data, uint8_t strobes, const Quiesced& quiesced) {
  AccessResult result = registers_.write(address, data, strobes, quiesced);
  if (strobes != 0xf) return result;
  if (result.apply) last_apply_ = result;
  update_accept();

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

void SystemModel::update_accept() {
  for (int slot = 0; slot < kSlots; ++slot) sync_.set_accept(slot, registers_.accept(slot));
}

AccessResult SystemModel::read(uint32_t address, const Quiesced& quiesced) {
  AccessResult result = registers_.read(address, quiesced);
  if (address != reg::kPiData || result.resp != reg::kRespOkay) return result;

  // Count the word behind a PI_DATA read. A word never stored holds whatever the RAM held.
  int word = registers_.pi_word();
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
  const SyncFrame* released = frame(seq);
  int slot = released == nullptr ? 0 : released->slot;
  if (table_uncorrectable_[slot]) {
    note_table_read(kTableUncorrectable, seq, true);
    if (table_corrected_[slot]) note_table_read(kTableCorrected, seq, false);
  } else if (table_corrected_[slot]) {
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

void SystemModel::take_slot(int slot) {
  profile_[slot] = profile_from_registers(registers_.active_profile(slot));
  std::vector<uint16_t> pi = registers_.active_table(slot);
  pi.resize(profile_[slot].n);
  engine_[slot] = engine_params(profile_[slot], build_.logmap, pi);

  // Words that hold entries below N decide the outcome of this slot's
  // frames. The table reads already counted stay until reset or a clear.
  table_uncorrectable_[slot] = false;
  table_corrected_[slot] = false;
  Region region = registers_.active_region(slot);
  for (int w = region.base; w < region.base + region.words; ++w) {
    int errors = registers_.word_errors(w);
    if (errors == 1) table_corrected_[slot] = true;
    if (errors >= 2) table_uncorrectable_[slot] = true;
  }
}

void SystemModel::apply_taken() {
  const AccessResult& apply = last_apply_;
  if (!apply.applied) return;
  const int slot = apply.apply_slot;

  // Mark a disabled slot invalid and keep the lock
  if (apply.apply_disabled) {
    SlotLength length = slot_length(profile_[slot]);
    length.valid = false;
    sync_.apply_slot(slot, length);
    update_accept();
    return;
  }

  take_slot(slot);
  if (!apply.apply_shared) {
    sync_.apply_slot(slot, slot_length(profile_[slot]));
    update_accept();
    return;
  }

  // Retake the other slot under the new shared registers
  const int other = 1 - slot;
  if (registers_.profile_valid(other)) take_slot(other);
  // Invalid slots keep their lengths, since B_0 serves when no slot is valid
  SyncParams params = sync_params(profile_[slot]);
  for (int s = 0; s < kSlots; ++s) {
    SlotLength length = slot_length(profile_from_registers(registers_.active_profile(s)));
    length.valid = registers_.profile_valid(s);
    params.set_slot(s, length);
  }
  sync_.apply(params);
  update_accept();
}

void SystemModel::push_beat(const int8_t* symbols, int count, uint64_t time, int tuser) {
  int slot = registers_.stream_slots() ? (tuser & 1) : registers_.selected_slot();
  sync_.push_beat(symbols, count, time, slot);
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

bool SystemModel::slot_in_flight(int slot, uint32_t first_open) const {
  for (size_t seq = first_open; seq < by_seq_.size(); ++seq)
    if (sync_.frames()[by_seq_[seq]].slot == slot) return true;
  return false;
}

Record SystemModel::expected_frame(uint32_t seq, int bound, int budget_stop, EngineResult* result) const {
  const SyncFrame* sync_frame = frame(seq);
  const int slot = sync_frame->slot;
  Record record;
  record.type = kRecordFrame;
  record.flags = sync_frame->flags;
  record.count = profile_[slot].n;
  record.seq = seq;
  record.time = sync_frame->time;
  record.snr = sync_frame->snr;
  record.slip = sync_frame->slip;
  record.slot = slot;

  if (table_uncorrectable_[slot]) {
    record.reason = kReasonTable;
    return record;
  }

  // Decode the copy-bus LLRs with the slot's own code
  std::vector<int> symbols(sync_frame->copy_llrs.begin(), sync_frame->copy_llrs.end());
  EngineOptions options;
  options.bound = bound;
  options.budget_from = budget_stop;
  EngineResult decoded = decode_frame(engine_[slot], symbols, options);
  record.reason = decoded.reason;
  record.iterations = decoded.iterations;
  record.bound = decoded.bound;
  record.errors = decoded.errors;
  record.crc = decoded.crc_result;
  record.payload = pack_decisions(decoded.bits);
  if (result != nullptr) *result = decoded;
  return record;
}

std::vector<int> SystemModel::legal_bounds(int slot) const {
  const Profile& profile = profile_[slot];
  std::vector<int> bounds = {profile.iter_max};
  for (const BudgetEntry& entry : profile.budget)
    if (entry.cap != 0) bounds.push_back(std::min(profile.iter_max, entry.cap));
  return bounds;
}

bool SystemModel::budget_stop_legal(int iteration, int slot) const {
  for (const BudgetEntry& entry : profile_[slot].budget)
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
