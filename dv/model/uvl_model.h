// Uvarovite-LBIST transaction-level reference model
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <random>
#include <utility>
#include <vector>

#include "../top/partition.h"

namespace uvl {

// Sizes
constexpr int kChainGroups = 8;
constexpr int kMaxShiftLen = 200;
constexpr int kMaxIntervals = 16;
constexpr int kRecordWords = 12;
constexpr int kRecordWordTp = 11;
constexpr int kTpGroups = 16;
constexpr uint32_t kRecordBase = 0x0010;
constexpr uint32_t kRecordStride = 16;
constexpr uint32_t kHeaderMagic = 0x55564C42u;
constexpr uint32_t kHeaderVersion = 0x01u;
constexpr uint32_t kHeaderVersionTopup = 0x02u;
constexpr int kRecordWordsTopup = 13;  // version 0x02 records
constexpr int kRecordWordTopup = 12;
constexpr int kStreamBufferWords = 4;
constexpr int kDiagGroups = 32;
constexpr int kFailFifoDepth = 16;
constexpr int kMfgOverrides = 8;
constexpr int kSyncSlots = 8;
constexpr int kWarmUpSlots = 8;
constexpr int kFirstShiftSlot = kSyncSlots + kWarmUpSlots;
constexpr int kTesterLatencySlots = 2;
constexpr uint32_t kTableBase = 0x0200;  // where place_tables() starts

// Result and class codes, as RESULT[3:0] and each CLASS nibble read them.
// The eight values not listed are never driven and read as a broken log.
enum ResultCode : int {
  kResultNone = 0x0,
  kResultFail = 0x1,
  kResultBistFault = 0x2,
  kResultAborted = 0x4,
  kResultRunning = 0x7,
  kResultComplete = 0xB,
  kResultIntermittent = 0xD,
  kResultPass = 0xE,
};

// RESULT and CLASS fields
constexpr uint32_t kResultCodeMask = 0xF;
constexpr uint32_t kResultError = 1u << 4;
constexpr int kClassSlots = 8;  // intervals per CLASS register
inline uint32_t result_code(uint32_t result) { return result & kResultCodeMask; }
inline bool result_error(uint32_t result) { return (result & kResultError) != 0; }
// Code of interval n (0 to 15) in CLASS_LO or CLASS_HI
inline uint32_t class_code(uint32_t class_register, int interval) {
  return class_register >> (4 * (interval % kClassSlots)) & kResultCodeMask;
}
bool is_result_code(uint32_t code);  // one of the eight codes above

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
  kCauseTestPoint = 1u << 19,
  kCauseRunStatus = 1u << 20,
  kCauseRunRecord = 1u << 21,
  kCauseStreamParity = 1u << 22,
  kCauseStreamLength = 1u << 23,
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

// Table separation. A phase-shifter repeat is a chain whose output equals an
// earlier chain's output distance ring steps before, for every ring state, and
// with streams_free for every injected channel stream as well. A compactor
// cancellation is an error on chain earlier at unload shift t and one on
// chain at shift t + distance that leave the MISR unchanged.
struct ChainRelation {
  int earlier;
  int chain;
  int distance;
};
std::vector<ChainRelation> phase_shifter_repeats(int steps, bool streams_free);
std::vector<ChainRelation> compactor_cancellations(int shifts);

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

// Per-pattern override entry of a BIST record's table, two OTP words. The
// stray bits are ORed into word 0 to build a broken table.
struct OverrideEntry {
  int pattern = 0;    // pattern of the interval
  int group = 0;      // 64-chain group
  uint64_t mask = 0;  // replaces the group's base word
  uint64_t stray = 0;
};
uint64_t override_word0(const OverrideEntry& entry);
struct IntervalRecord;
int override_entries(const IntervalRecord& record);  // COUNT as the block reads it

// Compressed patterns. A care bit names a flop by its chain and its index
// from the scan-in end (0) to the scan-out end (L - 1), so it is loaded by
// shift L - 1 - flop of its window.
struct CareBit {
  int chain = 0;
  int flop = 0;
  bool value = false;
};
struct TestCube {
  std::vector<CareBit> bits;
};

// OTP image. The tables are written by build_image() at override_addr and
// diag_addr. override_count is the COUNT field and the number of entries the
// block reads, -1 for the table's size; entries beyond the vector read as
// zero words.
struct IntervalRecord {
  int index = 0;
  CaptureCfg cap;
  int low_toggle = 0;
  uint64_t seed = 1;
  uint64_t signature = 0;
  Bits512 mask{};
  int override_count = -1;
  uint32_t override_addr = 0;
  uint32_t diag_addr = 0;
  std::vector<OverrideEntry> overrides;
  std::vector<uint64_t> diag_table;  // word p at diag_addr + p
  uint16_t tp_word = 0;              // word 11, in force for every capture of the interval

  // Top-up word (word 12) and stream. topup_patterns is D (0 for a
  // pseudo-random interval) and topup_channels is C. stream_len is the
  // STREAM_LEN field, -1 for stream.size(). topup_stray is ORed into word 12
  // to build a bad record.
  int topup_patterns = 0;
  int topup_channels = 1;
  uint32_t stream_addr = 0;
  int stream_len = -1;
  std::vector<uint64_t> stream;  // word n at stream_addr + n
  uint64_t topup_stray = 0;
  bool topup() const { return topup_patterns != 0; }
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

uint64_t header_word(int record_count, uint32_t version = kHeaderVersion);
uint64_t record_word0(const IntervalRecord& record);
IntervalRecord record_from_words(const std::array<uint64_t, kRecordWords>& words);
// Record i of the vector is placed at 0x0010 + 16*i whatever its INDEX field.
// Version 0 picks 0x02 when any record is a top-up one or has topup_stray,
// and 0x01 otherwise. A version 0x01 image has no word 12 and no stream.
OtpImage build_image(const std::vector<IntervalRecord>& records, int record_count, uint32_t version = 0);
uint32_t image_version(const std::vector<IntervalRecord>& records);

// Sets override_count to the table size, and override_addr and diag_addr
// (0 for an empty table) so that the tables follow each other from base.
// Top-up streams follow the tables (stream_addr, stream_len left at -1).
void place_tables(std::vector<IntervalRecord>& records, uint32_t base = kTableBase);

// Top-up intervals
//
// A top-up record has D = topup_patterns deterministic patterns (0 to D-1)
// whose chain loads come from SEED and the stream, then a pseudo-random tail.
// Use from a test:
//   TopupSolution s = solve_topup(cfg, cubes, fill_seed);      // C from 1, 2, 4, 8
//   apply_topup(record, s);                                   // seed, D, C, stream
//   place_tables(records);                                    // stream address
//   good_signatures(cfg, records, part);                      // as for any record
//   topup_misses(cfg, record, cubes) is empty for an encoded set;
//   topup_loads(cfg, record) gives chain_si of every shift of every pattern.
// predict() and good_signatures() follow every top-up record, first attempt,
// retry and re-run alike. A record whose word 12 breaks a rule, or whose
// last stream word has a left-over bit set, stops the run as a bad record
// (cause 9, bad_table_interval) in predict(), and scan_image() gives the cause.
// The solver, loads and misses are in uvl_topup.cpp and need only
// uvl_datapath.cpp besides.
struct RunConfig;
uint64_t record_word12(const IntervalRecord& record);
void record_topup_from_word(IntervalRecord& record, uint64_t word12);
int stream_length(const IntervalRecord& record);                 // STREAM_LEN as written
int stream_words_needed(int patterns, int shift_len, int channels);  // ceil(D*L*C/64)
// Bits of the last word that must be 0, for a stream of the rule's length,
// and those of the record's last word (word STREAM_LEN - 1) that are set
uint64_t stream_leftover_mask(int patterns, int shift_len, int channels);
uint64_t stream_leftover_bits(const IntervalRecord& record, int shift_len);
// Cause 9 when word 12 breaks a rule of the top-up word (with the record's
// LOW_TOGGLE), 0 otherwise
uint32_t topup_word_cause(uint64_t word12, int low_toggle, const RunConfig& cfg);
// Stream bits of deterministic slot s (C bits, channel c in bit c)
uint8_t stream_slot_bits(const IntervalRecord& record, int slot);
// Chain inputs of each shift k of each pattern p of the interval: [p][k]
std::vector<std::vector<Bits512>> topup_loads(const RunConfig& cfg, const IntervalRecord& record);
// Care bits that the interval's SEED and stream do not load, as (pattern,
// index in its cube); cube p is checked against pattern p
std::vector<std::pair<int, int>> topup_misses(const RunConfig& cfg, const IntervalRecord& record,
                                              const std::vector<TestCube>& cubes);

// Solver. Solves over GF(2) for SEED and the D*L*C stream bits together, with
// D the number of cubes (one per pattern, at most P). channels 0 takes the
// smallest C of 1, 2, 4 and 8 that encodes every cube. A cube that does not
// encode at the largest C tried is left out (its pattern loads random fill)
// and reported in left_out. With split, a left-out cube is halved instead:
// its first half stays at its pattern and the second half becomes a new
// pattern after the others, while D stays within P, and the set is solved
// again at the same C. Free variables take random bits from fill_seed, and
// the left-over bits of the last word are 0.
struct TopupSolution {
  uint64_t seed = 0;
  int patterns = 0;  // D
  int channels = 1;  // C
  std::vector<uint64_t> stream;
  std::vector<TestCube> encoded;  // cube of each pattern as encoded, left-out ones empty
  std::vector<int> left_out;      // patterns whose cube is not encoded
  std::vector<int> source;        // index of each pattern's cube in the cubes given
  int equations = 0;
};
TopupSolution solve_topup(const RunConfig& cfg, const std::vector<TestCube>& cubes, uint64_t fill_seed,
                          int channels = 0, bool split = false);
void apply_topup(IntervalRecord& record, const TopupSolution& solution);

// GF(2) elimination shared by the manufacturing and the top-up solver. Returns
// false for inconsistent equations, otherwise sets every variable, the free
// ones from fill.
struct GfEquation {
  std::vector<uint64_t> coefficients;  // bit n of word n / 64 for variable n
  bool value = false;
};
bool solve_gf2(std::vector<GfEquation> equations, int variables, std::mt19937_64& fill, std::vector<bool>& solution);

// OTP rate that keeps a top-up window of C channels from waiting in steady
// state (latency plus one cycle per read), from the shortest window at
// L = 200 and the shortest capture
int stream_words_per_window(int channels, int shift_len = kMaxShiftLen);
int topup_rate_cycles(int channels, bool overrides_and_diag);

// OTP rate for the stream alone and with 16 override words and a diagnostic
// word per window: 257, 128, 64, 32 and 39, 34, 27, 19 cycles for C = 1, 2,
// 4, 8. The window is 4 * (L - 1) cycles plus the shortest capture distance.

// Override tables. bad_override_entry() gives the first entry that breaks a
// rule (sorted by pattern, distinct groups in a pattern, pattern at most
// PATTERN_LAST, no stray bits), or -1 for a good table.
enum class TableFault { kUnsorted, kDuplicateGroup, kPatternBeyondLast, kStrayBits };
int bad_override_entry(const IntervalRecord& record, int pattern_last);
// Breaks a good table in the given way. Needs two entries for kUnsorted and
// kDuplicateGroup, and adds them if the table is too short.
void break_override_table(IntervalRecord& record, TableFault fault, int pattern_last, std::mt19937_64& rng);
// Sorted table of count random entries, one to eight groups per pattern
std::vector<OverrideEntry> random_override_table(int count, int pattern_last, std::mt19937_64& rng);
// Mask in force for the unload of pattern p of a BIST interval
Bits512 unload_mask(const IntervalRecord& record, int pattern);

// Low-toggle shift. toggle_selector() is S_p, the selector after p steps
// from 0x80 | interval, and held_groups() has bit g set for a held group.
uint8_t toggle_selector_step(uint8_t selector);
uint8_t toggle_selector(int interval, int pattern);
uint8_t held_groups(int interval, int pattern, int low_toggle);

// Run prediction
struct RunConfig {
  int mode = 0;
  int interval_last = 0;
  int pattern_last = 0;
  int shift_len = 200;
  int retry_limit = 0;
  bool stop_on_fail = false;
  bool diag_en = false;
  CaptureCfg mfg_capture;
  int scan_en_part_stages = 1;
  uint64_t x_seed = 1;
  // The retry of interval i starts after the capture of the boundary window
  // that unloads i's last pattern (true) or before it (false).
  bool retry_after_boundary_capture = true;
  // TP_ENABLE, the test-point word of every capture of a manufacturing run
  uint16_t tp_enable = 0;
};

// One fail FIFO entry
struct DiagEntry {
  int interval = 0;
  int pattern = 0;
  uint32_t groups = 0;
  bool operator==(const DiagEntry& other) const {
    return interval == other.interval && pattern == other.pattern && groups == other.groups;
  }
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
  std::vector<uint16_t> capture_words;  // test-point word of each of those captures
  std::vector<int> capture_patterns;    // run pattern (interval * P + pattern) each of those captures
  std::vector<uint16_t> window_words;   // word in force in each window, the flush window keeping the last
  // Diagnostic word of each pattern of the run, from its last unload:
  // [31:0] M[31:0] ^ M[63:32] of the pattern alone, [63:32] the parities of
  // the masked response bits of each 16-chain group over the pattern
  std::vector<uint64_t> diag_words;

  // MISR bits that an unmasked X reaches by the interval's last compare
  std::vector<uint64_t> x_misr_bits;

  // Diagnostics. Pushes in order, the FIFO contents after the run with no
  // read in between (oldest first), and the register images.
  std::vector<DiagEntry> diag_pushes;
  std::vector<DiagEntry> fifo;
  uint32_t fifo_dropped = 0;
  uint32_t diag_run = 0;    // DIAG_RUN, RERUN in [15:0] and NO_TABLE in [31:16]
  uint32_t diag_clean = 0;  // DIAG_CLEAN
  bool x_reached_diag = false;  // an X reached a re-run's F or G, so they are not predicted
  std::vector<int> diag_rerun_windows;  // first window of each re-run

  // STREAM_STATUS after a run that ends after the last deterministic slot of
  // its last top-up attempt: every word taken, that interval, not active. 0
  // for a run without top-up intervals.
  uint32_t stream_status = 0;

  // A broken override table or a bad top-up word or stream is a BIST fault
  // (cause 9) when it is read. The run stops there, and the classes are then
  // not predicted.
  int bad_table_interval = -1;
};

uint32_t fifo_head_register(const DiagEntry& entry);  // FIFO_HEAD with VALID set
uint32_t fifo_status_register(const RunPrediction& prediction);

// Signatures hold only while x_reached_misr is false, because the X values are
// the model's own draws. With diag_en a final fail re-runs the interval when
// its record has a diagnostic table address. Manufacturing runs predict
// complete and nothing else here; their outputs come from
// predict_manufacturing().
RunPrediction predict(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                      const PartitionConfig& part);

// Fills each record's signature from the fault-free partition and returns them
std::vector<uint64_t> good_signatures(const RunConfig& cfg, std::vector<IntervalRecord>& records,
                                      const PartitionConfig& part);

// Diagnostic words of every pattern on the fault-free partition
std::vector<uint64_t> good_diag_words(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                                      const PartitionConfig& part);

// Fills every record's diag_table from the fault-free partition, with the
// records' own masks, overrides and low-toggle share. Call place_tables()
// afterwards to give the tables their addresses.
void good_diag_table(const RunConfig& cfg, std::vector<IntervalRecord>& records, const PartitionConfig& part);

// Chains that carry an X during the unload of each interval's patterns on the
// fault-free partition. Masking every chain of entry i in record i's mask base
// keeps every X out of the MISR.
std::vector<Bits512> x_masks(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                             const PartitionConfig& part);
Bits512 x_mask_for_interval(const RunConfig& cfg, const std::vector<IntervalRecord>& records,
                            const PartitionConfig& part, int interval);

// OTP contents as a run reads them: the header, then records 0 to I-1 once
// each with their override tables and streams. Causes of the first faulty
// word or record only, because the block exits there. Corrected words count
// single-bit errors in what was read, each stream word once. A retry, a
// re-run or a flush that drops prefetched words reads those stream words
// again, and each such read counts again in OTP_STATUS.CORRECTED, so the
// figure holds for a run without retries, re-runs or stops.
struct OtpScan {
  uint32_t cause = 0;
  int bad_record = -1;  // record of the first fault, -1 for the header or none
  int corrected_words = 0;
};
OtpScan scan_image(const OtpImage& image, const RunConfig& cfg);

// Manufacturing mode

// MFG_MASK_0 to 15 and the MFG_OVR entries. Entry e applies to the unload of
// run pattern PATTERN (interval * P + pattern) in group GROUP, and of two
// entries naming one pattern and group the higher-numbered wins.
struct MfgOverride {
  int pattern = 0;  // run pattern number, 12 bits
  int group = 0;
  uint64_t mask = 0;
};
struct MfgConfig {
  Bits512 mask{};
  std::vector<MfgOverride> overrides;  // MFG_OVR_COUNT entries, at most 8
};
Bits512 mfg_unload_mask(const MfgConfig& mfg, int run_pattern);
// Register writes (address, data) that program the MFG registers
std::vector<std::pair<uint32_t, uint32_t>> mfg_register_writes(const MfgConfig& mfg);

// Slot frame of a run: 8 sync slots, 8 warm-up slots, then each window's L
// shift slots, each but the last followed by d/4 - 1 capture slots, then the
// two slots that carry the flush window's last responses out.
enum SlotKind : char { kSlotSync = 'Y', kSlotWarmUp = 'W', kSlotShift = 'S', kSlotCapture = 'C', kSlotTail = 'T' };
struct SlotFrame {
  std::vector<char> kind;
  std::vector<int> window;  // -1 outside the windows
  std::vector<int> shift;   // shift k of the window, -1 for other slots
  int capture_slots = 0;    // per capture window
  int shift_slot(int window_index, int shift_index) const;
};
SlotFrame mfg_frame(const RunConfig& cfg);

// Slot n is the slot starting at edge E_n. tester_si holds the channel bits
// sampled in each slot (missing slots are 0, sync and capture slots are
// ignored). tester_so[n] is the value
// driven from E_n + 2 until E_(n+1) + 2, and tester_so_x the bits of it that
// an unmasked X reaches, which carry no prediction.
struct ManufacturingPrediction {
  SlotFrame frame;
  std::vector<char> slot_kind;
  std::vector<uint8_t> tester_so;
  std::vector<uint8_t> tester_so_x;
  int first_shift_slot = kFirstShiftSlot;
  int capture_slots = 0;
  bool x_reached_outputs = false;
  std::vector<int> x_slots;                // slots with an X bit
  std::vector<Bits512> x_chains;           // per run pattern, chains unloading an X, masked or not
};
ManufacturingPrediction predict_manufacturing(const RunConfig& cfg, const MfgConfig& mfg, const PartitionConfig& part,
                                              const std::vector<uint8_t>& tester_si);
uint64_t injection_bits(uint8_t channels);


// Solves the GF(2) equations of the ring, the injection and the phase shifter
// for the 8 channel streams of a run whose pattern w is cubes[w]. The ring is
// shared by every pattern, so we solve pattern by pattern with the ring state
// carried: pattern w is solved over the injections of its own window and of
// the b windows before it (the warm-up slots when they reach window 0), with
// those patterns' equations kept, and window w - b's injections are fixed
// once pattern w is solved. b is 1 from L = 16 up and grows for shorter
// chains so that at least 128 injected bits are free. A cube that cannot be
// encoded is dropped whole and reported. Free injections and the ignored
// sync and capture slots get random bits from fill_seed.
struct MfgSolution {
  std::vector<uint8_t> tester_si;  // per slot of mfg_frame()
  std::vector<int> unencodable;    // patterns whose cube was dropped
  std::vector<TestCube> encoded;   // the cubes as encoded, dropped ones empty
  int equations = 0;
};
MfgSolution solve_compressed(const RunConfig& cfg, const std::vector<TestCube>& cubes, uint64_t fill_seed);

// Care bits that the streams do not load, as (pattern, index in its cube),
// from the ring, injection and phase shifter alone
std::vector<std::pair<int, int>> cube_misses(const RunConfig& cfg, const std::vector<TestCube>& cubes,
                                             const std::vector<uint8_t>& tester_si);
// Chain inputs of every shift of one window, shift k in entry k
std::vector<Bits512> mfg_window_loads(const RunConfig& cfg, const std::vector<uint8_t>& tester_si, int window);

// care_bits distinct random flops with random values
TestCube random_cube(int shift_len, int care_bits, std::mt19937_64& rng);
// Fan-in of a flop in the partition model's next-state function (flop id
// index * 512 + chain) and the gate's operation, as partition.h describes it
struct FlopFanin {
  int chain[3];
  int flop[3];
  int op;
};
FlopFanin partition_fanin(const PartitionConfig& part, int chain, int flop);
bool partition_gate(int op, bool a, bool b, bool c);
// Care bits on the fan-in of a stuck-at fault's flop that make its fault-free
// next state differ from the stuck value. This holds when the fault's domain
// pulses once, first or on the other domain's first edge (CAPTURE 0 for
// domain A). Empty when no assignment exists.
TestCube fault_cube(const PartitionConfig& part, const Fault& fault, std::mt19937_64& rng);

// Groups that the test-point words of intervals 0 to interval_last all
// enable. An image must leave this at 0, so that a point whose enable is
// stuck on shows as a mismatch in an interval that turns it off.
uint16_t groups_always_on(const RunConfig& cfg, const std::vector<IntervalRecord>& records);

// Test-point check when the sequencer leaves out the commit of a window. The
// guard takes the window's word at its own commit edge while tp_en keeps the
// word before (0 ahead of the run's first commit), so the check logs cause 19
// unless the two words are equal. Windows count as in window_words.
uint32_t missed_commit_cause(const RunPrediction& prediction, int window);

// START waits until every port is back in Q_RUN (q_acceptn high, q_deny
// low) before it lowers q_reqn, for at most WDOG_QCH cycles. A port still out
// of Q_RUN at the bound ends the run as a BIST fault with the Q-channel
// timeout, and an ABORT in the wait ends it as aborted with the cause of an
// ABORT that ends without the exit. Neither ending requests, clamps or hands
// the partition to the reset controller. Times count in clk cycles from the
// START access. An event within slack cycles of the bound, or an ABORT within
// slack of the return, leaves the ending undecided.
enum class StartWaitEnd { kRequest, kTimeout, kAbort, kUndecided };

struct StartWaitPrediction {
  StartWaitEnd end = StartWaitEnd::kUndecided;
  int result = kResultRunning;  // RESULT of a run that ends in the wait
  uint32_t cause = 0;
};

// last_return: cycles from START until the last port is back in Q_RUN, 0
// when every port already is. abort_at: cycles from START to the ABORT,
// negative for none.
StartWaitPrediction predict_start_wait(int wdog_qch, int last_return, int abort_at, int slack);

// Log registers that LOG_CLEAR acts on
struct LogImage {
  int result = kResultNone;
  uint32_t cause = 0;
  bool error = false;
  uint32_t diag_run = 0;
  uint32_t diag_clean = 0;
  int fifo_count = 0;
  uint32_t fifo_dropped = 0;
};

// The log after an accepted LOG_CLEAR. A full clear loads CAUSE and the error
// with the causes that a check still holds (held_causes), which log a BIST
// fault again. With diagnostic_only, as in the safe state and from the end of
// a run that left the partition clamped with no rh_req until the self-check
// decides, only the fail FIFO, DROPPED, DIAG_RUN and DIAG_CLEAN are cleared.
LogImage log_clear(const LogImage& log, uint32_t held_causes, bool diagnostic_only);

// Register map
enum RegAddr : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00C,
  kRegMode = 0x010,
  kRegRun = 0x014,
  kRegCapture = 0x018,
  kRegDroop = 0x01C,
  kRegWdogQch = 0x020,
  kRegWdogOtp = 0x024,
  kRegWdogReset = 0x028,
  kRegWdogProgress = 0x02C,
  kRegTpEnable = 0x030,
  kRegResult = 0x040,
  kRegCause = 0x044,
  kRegClassLo = 0x048,
  kRegClassHi = 0x04C,
  kRegRetries = 0x050,
  kRegSigLo = 0x054,
  kRegSigHi = 0x058,
  kRegOtpStatus = 0x05C,
  kRegDiagRun = 0x060,
  kRegDiagClean = 0x064,
  kRegFifoStatus = 0x068,
  kRegFifoHead = 0x06C,
  kRegFifoPop = 0x070,
  kRegTpApplied = 0x074,
  kRegStreamStatus = 0x078,
  kRegMfgMask = 0x100,
  kRegMfgOvrCount = 0x140,
  kRegMfgOvrSel = 0x180,
  kRegMfgOvrLo = 0x184,
  kRegMfgOvrHi = 0x188,
};

enum CtrlBit : uint32_t { kCtrlStart = 1, kCtrlAbort = 2, kCtrlRelease = 4, kCtrlLogClear = 8 };

constexpr uint32_t kIdValue = 0x55564C42u;
constexpr uint32_t kVersionValue = 0x00010005u;

// STATUS fields
constexpr uint32_t kStatusOwnerMask = 3u;
constexpr uint32_t kStatusRunActive = 1u << 2;
constexpr uint32_t kStatusIsolated = 1u << 3;
constexpr uint32_t kStatusError = 1u << 16;
constexpr uint32_t kStatusStartBlocked = 1u << 17;

// Register file: ownership, the run lock, the configuration registers and
// the log's LOG_CLEAR, as the register chapter gives them. A request returns
// whether it is accepted (APB without pslverr, the TAP without ERROR) and
// applies its effect. What the run itself does to the log comes from the
// test through the phase and log setters.
enum RequestSide : int { kSideApb = 1, kSideTap = 2 };

enum class RunPhase {
  kNone,       // no run, or the last one has ended
  kRun,        // from an accepted START until the exit has ended and RESULT has left running
  kSelfCheck,  // the run has ended with the partition clamped and no rh_req, until the self-check decides
  kSafeState,  // the safe state that the self-check forces, until rst_n
};

class RegisterModel {
 public:
  RegisterModel() { reset(); }
  void reset();  // rst_n

  // A write over APB counts only with pprot[0] set and every strobe set
  bool write(RequestSide side, uint32_t addr, uint32_t value, bool apb_attributes = true);
  // Configuration registers read their value, the rest of the map is the
  // test's to predict. Reads of unmapped addresses and a FIFO_POP read from
  // the side that may not pop are refused.
  bool read(RequestSide side, uint32_t addr, uint32_t& value) const;

  // The run's own steps. The log is what the run left, and the held causes
  // are the checks that a full LOG_CLEAR logs again.
  void set_phase(RunPhase phase) { phase_ = phase; }
  void set_log(const LogImage& log) { log_ = log; }
  void set_held_causes(uint32_t causes) { held_causes_ = causes; }

  RunPhase phase() const { return phase_; }
  // The run counts as active for the requests of the ownership table
  bool run_lock() const { return phase_ != RunPhase::kNone; }
  // START is refused while RESULT is not 0 or the error is set
  bool start_blocked() const;
  int owner() const { return owner_; }
  const LogImage& log() const { return log_; }
  uint32_t config(uint32_t addr) const;
  // OWNER, RUN_ACTIVE, ERROR and START_BLOCKED of STATUS
  uint32_t status_flags() const;
  static constexpr uint32_t kStatusFlagMask = kStatusOwnerMask | kStatusRunActive | kStatusError | kStatusStartBlocked;

  static bool is_config(uint32_t addr);
  static bool is_mapped(uint32_t addr);
  static uint32_t reset_value(uint32_t addr);
  static uint32_t field_mask(uint32_t addr);
  static bool legal(uint32_t addr, uint32_t value);

 private:
  bool control(RequestSide side, uint32_t command);
  void take(RequestSide side);

  int owner_ = 0;
  RunPhase phase_ = RunPhase::kNone;
  LogImage log_;
  uint32_t held_causes_ = 0;
  std::map<uint32_t, uint32_t> config_;
};

// STREAM_STATUS fields
constexpr uint32_t kStreamStatusWordsMask = 0xFFFFu;
constexpr int kStreamStatusIntervalShift = 16;
constexpr uint32_t kStreamStatusActive = 1u << 24;
inline uint32_t stream_status_register(int words, int interval, bool active) {
  return (static_cast<uint32_t>(words) & kStreamStatusWordsMask) |
         (static_cast<uint32_t>(interval & 0xF) << kStreamStatusIntervalShift) | (active ? kStreamStatusActive : 0);
}

// Register images of a prediction
uint32_t class_register(const std::vector<int>& classes, int first_interval);
uint32_t retries_register(const std::vector<int>& retries);

}  // namespace uvl
