// Uvarovite-LBIST transaction-level reference model
#include "uvl_model.h"

#include <algorithm>
#include <stdexcept>

namespace uvl {

// Run prediction

namespace {

int class_rank(int code) {
  switch (code) {
    case kResultAborted:
      return 5;
    case kResultBistFault:
      return 4;
    case kResultFail:
      return 3;
    case kResultIntermittent:
      return 2;
    case kResultPass:
      return 1;
    default:
      return 0;
  }
}

bool any_bits(const Bits512& bits) {
  return std::any_of(bits.begin(), bits.end(), [](uint64_t word) { return word != 0; });
}

class BistRun {
 public:
  BistRun(const RunConfig& cfg, const std::vector<IntervalRecord>& records, const PartitionConfig& part)
      : cfg_(cfg), records_(records), partition_(part) {
    intervals_ = cfg.interval_last + 1;
    patterns_ = cfg.pattern_last + 1;
    k_ = 1 + cfg.scan_en_part_stages;
    prediction_.signature.assign(intervals_, 0);
    prediction_.interval_class.assign(intervals_, kResultNone);
    prediction_.retries.assign(intervals_, 0);
    prediction_.x_chains_per_interval.assign(intervals_, Bits512{});
    prediction_.attempt_signatures.assign(intervals_, {});
    prediction_.x_reached_per_interval.assign(intervals_, false);
    prediction_.diag_words.assign(static_cast<size_t>(intervals_ * patterns_), 0);
    partition_.reset();
    partition_.set_x_seed(cfg.x_seed);
  }

  RunPrediction run();

 private:
  // Pattern -1 stands for no load (flush) or no unload (unload-invalid)
  void shift_window(int load, int unload);
  void capture(int load);

  const RunConfig& cfg_;
  const std::vector<IntervalRecord>& records_;
  Partition partition_;
  RunPrediction prediction_;
  int intervals_ = 1;
  int patterns_ = 1;
  int k_ = 2;
  uint64_t ring_ = 0;
  uint64_t misr_ = 0;
};

void BistRun::shift_window(int load, int unload) {
  if (load >= 0 && load % patterns_ == 0) ring_ = records_[load / patterns_].seed;
  if (unload >= 0 && unload % patterns_ == 0) misr_ = 0;

  const int unload_interval = unload >= 0 ? unload / patterns_ : -1;
  const Bits512 mask = unload >= 0 ? records_[unload_interval].mask : Bits512{};

  uint64_t pattern_misr = 0;
  uint32_t group_parity = 0;
  for (int shift = 0; shift < cfg_.shift_len; shift++) {
    if (unload >= 0) {
      const Bits512 response = partition_.so();
      const Bits512 response_x = partition_.so_x();
      Bits512 masked{};
      Bits512 x_unmasked{};
      for (int n = 0; n < kChainGroups; n++) {
        masked[n] = response[n] & ~mask[n];
        x_unmasked[n] = response_x[n] & ~mask[n];
        prediction_.x_chains_per_interval[unload_interval][n] |= response_x[n];
      }
      if (any_bits(x_unmasked)) {
        prediction_.x_reached_misr = true;
        prediction_.x_reached_per_interval[unload_interval] = true;
      }
      const uint64_t compacted = compact(masked);
      misr_ = misr_step(misr_, compacted);
      pattern_misr = misr_step(pattern_misr, compacted);
      for (int group = 0; group < 32; group++) {
        const uint64_t bits = (masked[group / 4] >> (16 * (group % 4))) & 0xFFFF;
        group_parity ^= static_cast<uint32_t>(__builtin_parityll(bits)) << group;
      }
    }

    // The flush window loads nothing we rely on, so it shifts in zeros.
    if (load >= 0) {
      partition_.shift(phase_shift(ring_));
      ring_ = ring_step(ring_);
    } else {
      partition_.shift(Bits512{});
    }
  }

  if (unload >= 0) {
    const uint32_t folded = static_cast<uint32_t>(pattern_misr) ^ static_cast<uint32_t>(pattern_misr >> 32);
    prediction_.diag_words[static_cast<size_t>(unload)] = (uint64_t{group_parity} << 32) | folded;
  }
  prediction_.windows++;
}

void BistRun::capture(int load) {
  const CaptureCfg& cap = records_[load / patterns_].cap;
  for (const CapturePulse& pulse : capture_schedule(cap, k_)) partition_.capture_edge(pulse.pulse_a, pulse.pulse_b);
  partition_.end_capture();
  prediction_.captures++;
}

RunPrediction BistRun::run() {
  const int total = intervals_ * patterns_;
  int load = 0;
  int unload = -1;

  while (true) {
    const int window_load = load < total ? load : -1;
    shift_window(window_load, unload);

    // Compare after the last pattern of an interval
    if (unload >= 0 && unload % patterns_ == patterns_ - 1) {
      const int interval = unload / patterns_;
      const bool match = misr_ == records_[interval].signature;
      prediction_.signature[interval] = misr_;
      prediction_.attempt_signatures[interval].push_back(misr_);
      prediction_.last_signature = misr_;

      if (!match) prediction_.cause |= kCauseMismatch;

      const int attempt = prediction_.retries[interval];
      if (match) {
        prediction_.interval_class[interval] = attempt == 0 ? kResultPass : kResultIntermittent;
      } else if (attempt < cfg_.retry_limit) {
        if (cfg_.retry_after_boundary_capture && window_load >= 0) capture(window_load);
        prediction_.retries[interval]++;
        load = interval * patterns_;
        unload = -1;
        continue;
      } else {
        prediction_.interval_class[interval] = kResultFail;
        if (cfg_.stop_on_fail) break;
      }
    }

    if (window_load < 0) break;
    capture(window_load);
    unload = load;
    load++;
  }

  int worst = kResultNone;
  for (int code : prediction_.interval_class) {
    if (class_rank(code) > class_rank(worst)) worst = code;
  }
  prediction_.result = worst;
  prediction_.class_lo = class_register(prediction_.interval_class, 0);
  prediction_.class_hi = class_register(prediction_.interval_class, 8);
  prediction_.retries_reg = retries_register(prediction_.retries);
  return prediction_;
}

}  // namespace

uint32_t class_register(const std::vector<int>& classes, int first_interval) {
  uint32_t value = 0;
  for (int n = 0; n < 8; n++) {
    const size_t interval = static_cast<size_t>(first_interval + n);
    if (interval < classes.size()) value |= static_cast<uint32_t>(classes[interval] & 0x7) << (4 * n);
  }
  return value;
}

uint32_t retries_register(const std::vector<int>& retries) {
  uint32_t value = 0;
  for (size_t n = 0; n < retries.size() && n < 16; n++) value |= static_cast<uint32_t>(retries[n] & 0x3) << (2 * n);
  return value;
}

RunPrediction predict(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                      const PartitionConfig& part) {
  if (cfg.mode != 0) {
    // Manufacturing runs have no signature to predict
    RunPrediction prediction;
    const int intervals = cfg.interval_last + 1;
    prediction.signature.assign(intervals, 0);
    prediction.interval_class.assign(intervals, kResultNone);
    prediction.retries.assign(intervals, 0);
    prediction.x_chains_per_interval.assign(intervals, Bits512{});
    prediction.attempt_signatures.assign(intervals, {});
    prediction.x_reached_per_interval.assign(intervals, false);
    prediction.result = kResultComplete;
    return prediction;
  }
  if (records.size() < static_cast<size_t>(cfg.interval_last + 1)) {
    throw std::invalid_argument("predict: fewer records than intervals");
  }
  BistRun run(cfg, records, part);
  return run.run();
}

std::vector<uint64_t> good_signatures(const RunConfig& cfg, std::vector<IntervalRecord>& records,
                                      const PartitionConfig& part) {
  RunConfig good_cfg = cfg;
  good_cfg.mode = 0;
  good_cfg.retry_limit = 0;
  good_cfg.stop_on_fail = false;
  PartitionConfig good_part = part;
  good_part.faults.clear();

  const RunPrediction prediction = predict(good_cfg, records, good_part);
  for (size_t i = 0; i < prediction.signature.size() && i < records.size(); i++) {
    records[i].signature = prediction.signature[i];
  }
  return prediction.signature;
}

std::vector<uint64_t> good_diag_words(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                                      const PartitionConfig& part) {
  RunConfig good_cfg = cfg;
  good_cfg.mode = 0;
  good_cfg.retry_limit = 0;
  good_cfg.stop_on_fail = false;
  PartitionConfig good_part = part;
  good_part.faults.clear();
  return predict(good_cfg, records, good_part).diag_words;
}

std::vector<Bits512> x_masks(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                             const PartitionConfig& part) {
  RunConfig good_cfg = cfg;
  good_cfg.mode = 0;
  good_cfg.retry_limit = 0;
  good_cfg.stop_on_fail = false;
  PartitionConfig good_part = part;
  good_part.faults.clear();
  return predict(good_cfg, records, good_part).x_chains_per_interval;
}

Bits512 x_mask_for_interval(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                            const PartitionConfig& part, int interval) {
  return x_masks(cfg, records, part).at(static_cast<size_t>(interval));
}

// OTP image as a run reads it

OtpScan scan_image(const OtpImage& image, const RunConfig& cfg) {
  OtpScan scan;
  auto read = [&image, &scan](uint32_t address, uint64_t& value) {
    const DecodeResult decoded = secded_decode(image.word(address), image.check_bits(address));
    value = decoded.data;
    if (decoded.corrected) scan.corrected_words++;
    return !decoded.uncorrectable;
  };

  uint64_t header = 0;
  if (!read(0x0000, header)) {
    scan.cause = kCauseOtpUncorrectable;
    return scan;
  }
  const int record_count = static_cast<int>((header >> 16) & 0x1F);
  if ((header >> 32) != kHeaderMagic || ((header >> 24) & 0xFF) != kHeaderVersion ||
      record_count < cfg.interval_last + 1) {
    scan.cause = kCauseBadHeader;
    return scan;
  }

  for (int interval = 0; interval <= cfg.interval_last; interval++) {
    std::array<uint64_t, kRecordWords> words{};
    uint32_t cause = 0;
    for (int n = 0; n < kRecordWords; n++) {
      if (!read(kRecordBase + kRecordStride * static_cast<uint32_t>(interval) + static_cast<uint32_t>(n), words[n]))
        cause |= kCauseOtpUncorrectable;
    }
    if (cause == 0) {
      const IntervalRecord record = record_from_words(words);
      if (record.index != interval) cause |= kCauseRecordIndex;
      if (record.cap.stagger == 7) cause |= kCauseBadRecordField;
    }
    if (cause != 0) {
      scan.cause = cause;
      scan.bad_record = interval;
      return scan;
    }
  }
  return scan;
}

// Manufacturing mode

uint64_t injection_bits(uint8_t channels) {
  uint64_t bits = 0;
  for (int channel = 0; channel < 8; channel++) {
    if ((channels >> channel) & 1u) bits |= (uint64_t{1} << (8 * channel)) | (uint64_t{1} << (8 * channel + 4));
  }
  return bits;
}

ManufacturingPrediction predict_manufacturing(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                                              const PartitionConfig& part, const std::vector<uint8_t>& tester_si) {
  constexpr int kWarmUpSlots = 8;
  constexpr int kOutputLatency = 2;
  const int patterns = cfg.pattern_last + 1;
  const int total = (cfg.interval_last + 1) * patterns;
  const int k = 1 + cfg.scan_en_part_stages;

  ManufacturingPrediction prediction;
  prediction.first_shift_slot = kWarmUpSlots;
  prediction.capture_slots = capture_distance(cfg.mfg_capture, 1, k) / 4 - 1;

  static const auto output_columns = [] {
    std::array<uint8_t, kNumChains> table{};
    for (int chain = 0; chain < kNumChains; chain++) {
      uint64_t column = 0;
      for (int row : compactor_column(chain)) column |= uint64_t{1} << row;
      table[chain] = tester_outputs(column);
    }
    return table;
  }();

  Partition partition(part);
  partition.reset();
  partition.set_x_seed(cfg.x_seed);
  uint64_t ring = 0;

  auto channels = [&tester_si](size_t slot) -> uint8_t { return slot < tester_si.size() ? tester_si[slot] : 0; };
  auto open_slot = [&prediction](SlotKind kind) {
    prediction.slot_kind.push_back(kind);
    prediction.tester_so.resize(prediction.slot_kind.size() + kOutputLatency, 0);
    prediction.tester_so_x.resize(prediction.slot_kind.size() + kOutputLatency, 0);
    return prediction.slot_kind.size() - 1;
  };

  // Warm-up
  for (int n = 0; n < kWarmUpSlots; n++) {
    const size_t slot = open_slot(kSlotWarmUp);
    prediction.tester_so[slot] = (n % 2 == 0) ? 0xA5 : 0x5A;
    ring = ring_step(ring) ^ injection_bits(channels(slot));
  }

  // Windows, window 0 loads only and the last one only unloads
  for (int window = 0; window <= total; window++) {
    const int unload = window - 1;
    const Bits512 mask = (unload >= 0 && static_cast<size_t>(unload / patterns) < records.size())
                             ? records[unload / patterns].mask
                             : Bits512{};

    for (int shift = 0; shift < cfg.shift_len; shift++) {
      const size_t slot = open_slot(kSlotShift);
      if (unload >= 0) {
        const Bits512 response = partition.so();
        const Bits512 response_x = partition.so_x();
        Bits512 masked{};
        uint8_t x_outputs = 0;
        for (int n = 0; n < kChainGroups; n++) masked[n] = response[n] & ~mask[n];
        for (int chain = 0; chain < kNumChains; chain++) {
          if (bit_of(response_x, chain) && !bit_of(mask, chain)) x_outputs |= output_columns[chain];
        }
        prediction.tester_so[slot + kOutputLatency] = tester_outputs(compact(masked));
        prediction.tester_so_x[slot + kOutputLatency] = x_outputs;
        if (x_outputs != 0) prediction.x_reached_outputs = true;
      }
      partition.shift(phase_shift(ring));
      ring = ring_step(ring) ^ injection_bits(channels(slot));
    }

    if (window == total) break;
    const auto schedule = capture_schedule(cfg.mfg_capture, k);
    for (const CapturePulse& pulse : schedule) partition.capture_edge(pulse.pulse_a, pulse.pulse_b);
    partition.end_capture();
    for (int n = 0; n < prediction.capture_slots; n++) open_slot(kSlotCapture);
  }

  // Tail slots carry the last responses out
  for (int n = 0; n < kOutputLatency; n++) open_slot(kSlotTail);
  prediction.tester_so.resize(prediction.slot_kind.size());
  prediction.tester_so_x.resize(prediction.slot_kind.size());
  return prediction;
}

}  // namespace uvl
