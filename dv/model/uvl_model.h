// Uvarovite-LBIST transaction-level reference model
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <vector>

#include "../top/partition.h"

namespace uvl {

// Sizes
constexpr int kChainGroups = 8;
constexpr int kMaxShiftLen = 200;
constexpr int kMaxIntervals = 16;
constexpr int kRecordWords = 11;
constexpr uint32_t kRecordBase = 0x0010;
constexpr uint32_t kRecordStride = 16;
constexpr uint32_t kHeaderMagic = 0x55564C42u;
constexpr uint32_t kHeaderVersion = 0x01u;

// Result and class codes, as RESULT reads them
enum ResultCode : int {
  kResultNone = 0,
  kResultPass = 1,
  kResultIntermittent = 2,
  kResultFail = 3,
  kResultBistFault = 4,
  kResultAborted = 5,
  kResultComplete = 6,
  kResultRunning = 7,
};

// CAUSE bits
enum CauseBit : uint32_t {
  kCauseMismatch = 1u << 0,
  kCauseAbort = 1u << 1,
  kCauseDeny = 1u << 2,
  kCauseDroop = 1u << 3,
  kCauseQchTimeout = 1u << 4,
  kCauseOtpTimeout = 1u << 5,
  kCauseResetTimeout = 1u << 6,
  kCauseProgressTimeout = 1u << 7,
  kCauseOtpUncorrectable = 1u << 8,
  kCauseBadHeader = 1u << 9,
  kCauseBadRecordField = 1u << 9,
  kCauseRecordIndex = 1u << 10,
  kCauseOneHot = 1u << 11,
  kCausePrpgParity = 1u << 12,
  kCauseMisrParity = 1u << 13,
  kCauseCountMismatch = 1u << 14,
  kCauseConfigCopy = 1u << 15,
  kCauseRailsDisagree = 1u << 16,
  kCauseClkBLost = 1u << 17,
  kCauseAbortQuiesce = 1u << 18,
};

// SECDED (72,64)
uint8_t secded_encode(uint64_t data);
struct DecodeResult {
  uint64_t data;
  bool corrected;
  bool uncorrectable;
};
DecodeResult secded_decode(uint64_t data, uint8_t check);
// Code position (3, 5, 6, 7, 9, ...) of data bit i
int secded_data_position(int bit);

// Datapath primitives
uint64_t ring_step(uint64_t ring);
bool phase_shifter_bit(uint64_t ring, int chain);
Bits512 phase_shift(uint64_t ring);
std::array<int, 3> phase_shifter_taps(int chain);
std::array<int, 3> compactor_column(int chain);
uint64_t compact(const Bits512& masked_response);
uint8_t tester_outputs(uint64_t compacted);
uint64_t misr_step(uint64_t misr, uint64_t compacted);

// Capture window
struct CaptureCfg {
  int pulses_a = 1, pulses_b = 1;  // pulse counts, 1 to 4 (register field + 1)
  bool b_first = false;
  int stagger = 0;
};

// One clk edge of the capture window, offset in edges after the last shift
struct CapturePulse {
  int offset;
  bool pulse_a;
  bool pulse_b;
};

// k is K = 1 + SCAN_EN_PART_STAGES, mode 0 BIST and 1 manufacturing
std::vector<CapturePulse> capture_schedule(const CaptureCfg& cap, int k);
int capture_distance(const CaptureCfg& cap, int mode, int k);
int capture_overhead(const CaptureCfg& cap, int mode, int k);

// OTP image
struct IntervalRecord {
  int index = 0;
  CaptureCfg cap;
  int low_toggle = 0;
  uint64_t seed = 1;
  uint64_t signature = 0;
  Bits512 mask{};
  int override_count = 0;
  uint32_t override_addr = 0;
  uint32_t diag_addr = 0;
};

struct OtpImage {
  std::map<uint32_t, uint64_t> data;
  std::map<uint32_t, uint8_t> check;
  // A word without its own check bits gets the encoded ones, and an unwritten
  // word reads as 0
  uint64_t word(uint32_t a) const;
  uint8_t check_bits(uint32_t a) const;
  void put(uint32_t a, uint64_t value);
};

uint64_t header_word(int record_count);
uint64_t record_word0(const IntervalRecord& record);
IntervalRecord record_from_words(const std::array<uint64_t, kRecordWords>& words);
// Record i of the vector is placed at 0x0010 + 16*i whatever its INDEX field
OtpImage build_image(const std::vector<IntervalRecord>& records, int record_count);

// Run prediction
struct RunConfig {
  int mode = 0;
  int interval_last = 0;
  int pattern_last = 0;
  int shift_len = 200;
  int retry_limit = 0;
  bool stop_on_fail = false;
  CaptureCfg mfg_capture;
  int scan_en_part_stages = 1;
  uint64_t x_seed = 1;
  // The retry of interval i starts after the capture of the boundary window
  // that unloads i's last pattern (true) or before it (false).
  bool retry_after_boundary_capture = true;
};

struct RunPrediction {
  std::vector<uint64_t> signature;   // per interval, the last compared value
  std::vector<int> interval_class;   // per interval, 0 for not run
  std::vector<int> retries;          // per interval
  int result = kResultNone;
  uint32_t cause = 0;
  bool x_reached_misr = false;
  std::vector<Bits512> x_chains_per_interval;  // unmasked or not, valid unloads

  // Extensions
  std::vector<std::vector<uint64_t>> attempt_signatures;  // per interval
  std::vector<bool> x_reached_per_interval;
  uint64_t last_signature = 0;  // SIG_HI:SIG_LO after the run
  uint32_t class_lo = 0, class_hi = 0, retries_reg = 0;
  int windows = 0;   // windows run, retries included
  int captures = 0;  // capture windows run, retries included
  // Diagnostic word of each pattern of the run, from its last unload:
  // [31:0] M[31:0] ^ M[63:32] of the pattern alone, [63:32] the parities of
  // the masked response bits of each 16-chain group over the pattern
  std::vector<uint64_t> diag_words;
};

// Signatures hold only while x_reached_misr is false, because the X values are
// the model's own draws. Manufacturing runs predict complete and nothing else.
RunPrediction predict(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                      const PartitionConfig& part);

// Fills each record's signature from the fault-free partition and returns them
std::vector<uint64_t> good_signatures(const RunConfig& cfg, std::vector<IntervalRecord>& records,
                                      const PartitionConfig& part);

// Diagnostic words of every pattern on the fault-free partition
std::vector<uint64_t> good_diag_words(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                                      const PartitionConfig& part);

// Chains that carry an X during the unload of each interval's patterns on the
// fault-free partition. Masking every chain of entry i in record i's mask base
// keeps every X out of the MISR.
std::vector<Bits512> x_masks(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                             const PartitionConfig& part);
Bits512 x_mask_for_interval(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                            const PartitionConfig& part, int interval);

// OTP contents as a run reads them: the header, then records 0 to I-1 once
// each. Causes of the first faulty word or record only, because the block
// exits there. Corrected words count single-bit errors in what was read.
struct OtpScan {
  uint32_t cause = 0;
  int bad_record = -1;  // record of the first fault, -1 for the header or none
  int corrected_words = 0;
};
OtpScan scan_image(const OtpImage& image, const RunConfig& cfg);

// Manufacturing mode, slot by slot. Slot n starts at its shift edge E_n.
// tester_si holds the channel bits sampled in each slot (missing slots are 0),
// and tester_so the value driven from E_n + 2 until E_(n+1) + 2.
enum SlotKind : char { kSlotWarmUp = 'W', kSlotShift = 'S', kSlotCapture = 'C', kSlotTail = 'T' };
struct ManufacturingPrediction {
  std::vector<char> slot_kind;
  std::vector<uint8_t> tester_so;
  std::vector<uint8_t> tester_so_x;  // outputs that an unmasked X reaches
  int first_shift_slot = 8;
  int capture_slots = 0;  // per capture window
  bool x_reached_outputs = false;
};
ManufacturingPrediction predict_manufacturing(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                                              const PartitionConfig& part, const std::vector<uint8_t>& tester_si);
uint64_t injection_bits(uint8_t channels);

// Register images of a prediction
uint32_t class_register(const std::vector<int>& classes, int first_interval);
uint32_t retries_register(const std::vector<int>& retries);

}  // namespace uvl
