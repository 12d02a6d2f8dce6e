// Uvarovite-LBIST transaction-level reference model
#include "uvl_model.h"

#include <algorithm>
#include <cstddef>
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

// X taint through the MISR: a tainted bit taints every bit it feeds
uint64_t misr_taint_step(uint64_t taint, uint64_t rows) {
  return (taint << 1) | ((taint >> 63) ? 0x1Bull : 0) | rows;
}

uint64_t column_rows(int chain) {
  uint64_t rows = 0;
  for (int row : compactor_column(chain)) rows |= uint64_t{1} << row;
  return rows;
}

uint32_t fold(uint64_t misr) { return static_cast<uint32_t>(misr) ^ static_cast<uint32_t>(misr >> 32); }

uint32_t groups_with_bits(const Bits512& bits) {
  uint32_t groups = 0;
  for (int group = 0; group < kDiagGroups; group++) {
    if ((bits[group / 4] >> (16 * (group % 4))) & 0xFFFF) groups |= 1u << group;
  }
  return groups;
}

uint32_t group_parities(const Bits512& masked) {
  uint32_t parity = 0;
  for (int group = 0; group < kDiagGroups; group++) {
    const uint64_t bits = (masked[group / 4] >> (16 * (group % 4))) & 0xFFFF;
    parity |= static_cast<uint32_t>(__builtin_parityll(bits)) << group;
  }
  return parity;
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
    prediction_.x_misr_bits.assign(intervals_, 0);
    partition_.reset();
    partition_.set_x_seed(cfg.x_seed);
  }

  RunPrediction run();

 private:
  // Pattern -1 stands for no load (flush) or no unload (unload-invalid)
  void shift_window(int load, int unload);
  void capture(int load);
  void push_fail(int interval, int pattern, uint32_t groups);

  const RunConfig& cfg_;
  const std::vector<IntervalRecord>& records_;
  Partition partition_;
  RunPrediction prediction_;
  int intervals_ = 1;
  int patterns_ = 1;
  int k_ = 2;
  uint64_t ring_ = 0;
  uint64_t misr_ = 0;
  uint64_t misr_taint_ = 0;
  int rerun_interval_ = -1;  // interval of the diagnostic re-run in progress
  bool rerun_failed_ = false;
};

void BistRun::shift_window(int load, int unload) {
  if (load >= 0 && load % patterns_ == 0) ring_ = records_[load / patterns_].seed;
  if (unload >= 0 && unload % patterns_ == 0) {
    misr_ = 0;
    misr_taint_ = 0;
  }

  const int unload_interval = unload >= 0 ? unload / patterns_ : -1;
  const int unload_pattern = unload >= 0 ? unload % patterns_ : -1;
  const Bits512 mask = unload >= 0 ? unload_mask(records_[unload_interval], unload_pattern) : Bits512{};
  const uint8_t held = load >= 0 ? held_groups(load / patterns_, load % patterns_, records_[load / patterns_].low_toggle)
                                 : 0;
  Bits512 first_load{};
  const IntervalRecord& load_record = records_[load >= 0 ? load / patterns_ : 0];
  const bool deterministic = load >= 0 && load % patterns_ < load_record.topup_patterns;
  const uint16_t previous_word = prediction_.window_words.empty() ? 0 : prediction_.window_words.back();
  prediction_.window_words.push_back(load >= 0 ? records_[load / patterns_].tp_word : previous_word);

  uint64_t pattern_misr = 0;
  uint64_t pattern_taint = 0;
  uint32_t group_parity = 0;
  uint32_t group_taint = 0;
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
      uint64_t x_rows = 0;
      if (any_bits(x_unmasked)) {
        prediction_.x_reached_misr = true;
        prediction_.x_reached_per_interval[unload_interval] = true;
        for (int chain = 0; chain < kNumChains; chain++) {
          if (bit_of(x_unmasked, chain)) x_rows |= column_rows(chain);
        }
        group_taint |= groups_with_bits(x_unmasked);
      }
      const uint64_t compacted = compact(masked);
      misr_ = misr_step(misr_, compacted);
      misr_taint_ = misr_taint_step(misr_taint_, x_rows);
      pattern_misr = misr_step(pattern_misr, compacted);
      pattern_taint = misr_taint_step(pattern_taint, x_rows);
      group_parity ^= group_parities(masked);
    }

    // The flush window loads nothing we rely on, so it shifts in zeros.
    // A deterministic slot steps the ring with its injection before the
    // chain inputs are taken.
    if (load >= 0 && deterministic) {
      ring_ = ring_step(ring_) ^ injection_bits(stream_slot_bits(load_record, (load % patterns_) * cfg_.shift_len + shift));
      partition_.shift(phase_shift(ring_));
    } else if (load >= 0) {
      Bits512 si = phase_shift(ring_);
      if (shift == 0) first_load = si;
      for (int group = 0; group < kChainGroups; group++) {
        if ((held >> group) & 1u) si[group] = first_load[group];
      }
      partition_.shift(si);
      ring_ = ring_step(ring_);
    } else {
      partition_.shift(Bits512{});
    }
  }

  if (unload >= 0) {
    prediction_.diag_words[static_cast<size_t>(unload)] = (uint64_t{group_parity} << 32) | fold(pattern_misr);
    prediction_.x_misr_bits[unload_interval] = misr_taint_;

    if (unload_interval == rerun_interval_) {
      const IntervalRecord& record = records_[unload_interval];
      const uint64_t word = static_cast<size_t>(unload_pattern) < record.diag_table.size()
                                ? record.diag_table[static_cast<size_t>(unload_pattern)]
                                : 0;
      if (fold(pattern_taint) != 0 || group_taint != 0) prediction_.x_reached_diag = true;
      const uint32_t groups = group_parity ^ static_cast<uint32_t>(word >> 32);
      if (fold(pattern_misr) != static_cast<uint32_t>(word) || groups != 0) {
        push_fail(unload_interval, unload_pattern, groups);
        rerun_failed_ = true;
      }
    }
  }
  if (deterministic && load % patterns_ == load_record.topup_patterns - 1) {
    prediction_.stream_status = stream_status_register(stream_length(load_record), load / patterns_, false);
  }
  prediction_.windows++;
}

void BistRun::push_fail(int interval, int pattern, uint32_t groups) {
  const DiagEntry entry{interval, pattern, groups};
  prediction_.diag_pushes.push_back(entry);
  if (prediction_.fifo.size() < static_cast<size_t>(kFailFifoDepth)) {
    prediction_.fifo.push_back(entry);
  } else if (prediction_.fifo_dropped < 0xFFFF) {
    prediction_.fifo_dropped++;
  }
}

// The capture of a window uses the word of the interval whose pattern it
// loaded, also in a retry, a re-run and the boundary window before them
void BistRun::capture(int load) {
  const IntervalRecord& record = records_[load / patterns_];
  const CaptureCfg& cap = record.cap;
  partition_.set_test_points(record.tp_word, true);
  prediction_.capture_words.push_back(record.tp_word);
  prediction_.capture_patterns.push_back(load);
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

    if (unload >= 0 && unload % patterns_ == patterns_ - 1) {
      const int interval = unload / patterns_;

      if (interval == rerun_interval_) {
        // End of a diagnostic re-run, the run goes on from the boundary window
        prediction_.diag_run |= 1u << interval;
        if (!rerun_failed_) prediction_.diag_clean |= 1u << interval;
        rerun_interval_ = -1;
        if (cfg_.stop_on_fail) break;
      } else {
        // Compare after the last pattern of an interval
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
          if (cfg_.diag_en && records_[interval].diag_addr == 0) {
            prediction_.diag_run |= 1u << (16 + interval);
          } else if (cfg_.diag_en) {
            // The re-run starts the way a retry does
            if (cfg_.retry_after_boundary_capture && window_load >= 0) capture(window_load);
            rerun_interval_ = interval;
            rerun_failed_ = false;
            prediction_.diag_rerun_windows.push_back(prediction_.windows);
            load = interval * patterns_;
            unload = -1;
            continue;
          }
          if (cfg_.stop_on_fail) break;
        }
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
    if (interval < classes.size()) value |= (static_cast<uint32_t>(classes[interval]) & kResultCodeMask) << (4 * n);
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
    prediction.x_misr_bits.assign(intervals, 0);
    prediction.result = kResultComplete;
    return prediction;
  }
  if (records.size() < static_cast<size_t>(cfg.interval_last + 1)) {
    throw std::invalid_argument("predict: fewer records than intervals");
  }
  const bool topup_image = image_version(records) == kHeaderVersionTopup;
  for (int interval = 0; interval <= cfg.interval_last; interval++) {
    const IntervalRecord& record = records[static_cast<size_t>(interval)];
    bool bad = bad_override_entry(record, cfg.pattern_last) >= 0;
    if (topup_image) bad = bad || topup_word_cause(record_word12(record), record.low_toggle, cfg) != 0 ||
                           (record.topup() && stream_leftover_bits(record, cfg.shift_len) != 0);
    if (!bad) continue;
    RunPrediction prediction;
    const int intervals = cfg.interval_last + 1;
    prediction.signature.assign(intervals, 0);
    prediction.interval_class.assign(intervals, kResultNone);
    prediction.retries.assign(intervals, 0);
    prediction.x_chains_per_interval.assign(intervals, Bits512{});
    prediction.attempt_signatures.assign(intervals, {});
    prediction.x_reached_per_interval.assign(intervals, false);
    prediction.x_misr_bits.assign(intervals, 0);
    prediction.result = kResultBistFault;
    prediction.cause = kCauseBadRecordField;
    prediction.bad_table_interval = interval;
    return prediction;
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
  good_cfg.diag_en = false;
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
  good_cfg.diag_en = false;
  PartitionConfig good_part = part;
  good_part.faults.clear();
  return predict(good_cfg, records, good_part).diag_words;
}

void good_diag_table(const RunConfig& cfg, std::vector<IntervalRecord>& records, const PartitionConfig& part) {
  const std::vector<uint64_t> words = good_diag_words(cfg, records, part);
  const size_t patterns = static_cast<size_t>(cfg.pattern_last + 1);
  for (size_t i = 0; i < records.size() && i <= static_cast<size_t>(cfg.interval_last); i++) {
    records[i].diag_table.assign(words.begin() + static_cast<std::ptrdiff_t>(i * patterns),
                                 words.begin() + static_cast<std::ptrdiff_t>((i + 1) * patterns));
  }
}

uint16_t groups_always_on(const RunConfig& cfg, const std::vector<IntervalRecord>& records) {
  uint16_t groups = 0xFFFF;
  for (int interval = 0; interval <= cfg.interval_last; interval++) {
    groups &= static_cast<size_t>(interval) < records.size() ? records[static_cast<size_t>(interval)].tp_word : 0;
  }
  return groups;
}

uint32_t missed_commit_cause(const RunPrediction& prediction, int window) {
  if (window < 0 || static_cast<size_t>(window) >= prediction.window_words.size()) return 0;
  const uint16_t copy = prediction.window_words[static_cast<size_t>(window)];
  const uint16_t kept = window > 0 ? prediction.window_words[static_cast<size_t>(window - 1)] : 0;
  if (copy == kept) return 0;
  return kCauseTestPoint;
}

LogImage log_clear(const LogImage& log, uint32_t held_causes, bool diagnostic_only) {
  LogImage cleared = log;
  cleared.diag_run = 0;
  cleared.diag_clean = 0;
  cleared.fifo_count = 0;
  cleared.fifo_dropped = 0;
  if (diagnostic_only) return cleared;
  cleared.cause = held_causes;
  cleared.error = held_causes != 0;
  cleared.result = held_causes ? kResultBistFault : kResultNone;
  return cleared;
}

uint32_t fifo_head_register(const DiagEntry& entry) {
  return 1u | (static_cast<uint32_t>(entry.interval & 0xF) << 8) | (static_cast<uint32_t>(entry.pattern & 0xFF) << 16);
}

uint32_t fifo_status_register(const RunPrediction& prediction) {
  return static_cast<uint32_t>(prediction.fifo.size()) | (prediction.fifo_dropped << 16);
}

std::vector<Bits512> x_masks(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                             const PartitionConfig& part) {
  RunConfig good_cfg = cfg;
  good_cfg.mode = 0;
  good_cfg.retry_limit = 0;
  good_cfg.stop_on_fail = false;
  good_cfg.diag_en = false;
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
  const uint32_t version = static_cast<uint32_t>((header >> 24) & 0xFF);
  if ((header >> 32) != kHeaderMagic || (version != kHeaderVersion && version != kHeaderVersionTopup) ||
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
    uint64_t word12 = 0;
    if (version == kHeaderVersionTopup &&
        !read(kRecordBase + kRecordStride * static_cast<uint32_t>(interval) + kRecordWordTopup, word12))
      cause |= kCauseOtpUncorrectable;
    if (cause == 0) {
      const IntervalRecord record = record_from_words(words);
      if (record.index != interval) cause |= kCauseRecordIndex;
      if (record.cap.stagger == 7) cause |= kCauseBadRecordField;
      if (version == kHeaderVersionTopup) cause |= topup_word_cause(word12, record.low_toggle, cfg);
    }
    if (cause == 0) {
      // Override table as the image holds it
      IntervalRecord record = record_from_words(words);
      for (int e = 0; e < override_entries(record) && cause == 0; e++) {
        uint64_t word0 = 0, mask = 0;
        if (!read(record.override_addr + 2 * static_cast<uint32_t>(e), word0) ||
            !read(record.override_addr + 2 * static_cast<uint32_t>(e) + 1, mask)) {
          cause |= kCauseOtpUncorrectable;
          break;
        }
        record.overrides.push_back(OverrideEntry{static_cast<int>(word0 & 0xFF), static_cast<int>((word0 >> 8) & 0x7),
                                                 mask, word0 & ~uint64_t{0x7FF}});
      }
      if (cause == 0 && bad_override_entry(record, cfg.pattern_last) >= 0) cause |= kCauseBadRecordField;

      // Stream, with the left-over bits of its last word
      record_topup_from_word(record, word12);
      for (int n = 0; n < (record.topup() ? record.stream_len : 0) && cause == 0; n++) {
        uint64_t word = 0;
        if (!read(record.stream_addr + static_cast<uint32_t>(n), word)) {
          cause |= kCauseOtpUncorrectable;
        } else if (n == record.stream_len - 1 &&
                   (word & stream_leftover_mask(record.topup_patterns, cfg.shift_len, record.topup_channels)) != 0) {
          cause |= kCauseBadRecordField;
        }
      }
    }
    if (cause != 0) {
      scan.cause = cause;
      scan.bad_record = interval;
      return scan;
    }
  }
  return scan;
}

}  // namespace uvl
