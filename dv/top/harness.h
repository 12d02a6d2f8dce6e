// Top-level harness: clocks, environment models and partition-side checks
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../model/uvl_model.h"
#include "partition.h"
#include "tp_monitor.h"

class Vuvl_top;
class VerilatedContext;

namespace uvl {

// uvl_top parameters of the build under test. A build with other values
// than the shipped ones must pass the same values here with -D.
#ifndef UVL_NUM_QPORTS
#define UVL_NUM_QPORTS 2
#endif
#ifndef UVL_SCAN_EN_PART_STAGES
#define UVL_SCAN_EN_PART_STAGES 1
#endif
constexpr int kNumQPorts = UVL_NUM_QPORTS;
constexpr int kScanEnPartStages = UVL_SCAN_EN_PART_STAGES;
constexpr int kScanEnK = 1 + kScanEnPartStages;

struct ApbResult {
  uint32_t rdata = 0;
  bool slverr = false;
  bool ok = false;     // completed before the driver gave up
  int wait_cycles = 0;  // access-phase cycles with pready low
};

// OTP with programmable latency, bit errors and a no-answer mode
struct OtpModel {
  OtpImage image;
  int records = 16;  // records in the image, for the address check
  int latency = 2;
  std::map<uint32_t, int> latency_of;  // per word, overrides latency
  std::map<uint32_t, uint64_t> data_flip;
  std::map<uint32_t, uint8_t> check_flip;
  std::set<uint32_t> read_error;
  // With an entry, the flips of that address apply to its n-th read only
  // (1 for the first), so that a retry's or re-run's read is clean
  std::map<uint32_t, int> flip_read;
  std::set<uint32_t> silent;  // never answered
  bool silent_all = false;
  // Rate: an answer comes at least period cycles after the previous one, on
  // top of the latency (0 for none)
  int period = 0;
  uint64_t last_answer_cycle = 0;
  int reads = 0;
  std::map<uint32_t, int> reads_of;
  std::vector<uint32_t> read_order;  // addresses in request order
  uint64_t bad_response_cycle = 0;  // first answer with an injected error

  // Stream word n of a record: a single-bit (bits 1) or double-bit (bits 2)
  // data error, on every read or on read number `read` only
  void corrupt_stream_word(const IntervalRecord& record, int word, int bits, int read = 0);

  bool busy = false;
  uint32_t pending_addr = 0;
  int countdown = 0;

  // Unsolicited answers, driven after the listed clk edges only while no
  // read is in flight or being issued
  std::set<uint64_t> stray_at;
  uint64_t stray_data = 0;
  uint8_t stray_check = 0;
  bool stray_error = false;
  int strays_driven = 0;
};

enum class QMode { ACCEPT, DENY, NO_ANSWER, NO_WAKE };

// A port answers a QREQn fall after latency cycles and returns to Q_RUN
// wake_latency cycles after the rise (latency when negative). A fall that
// finds the port outside Q_RUN is a protocol error of the controller. The
// port then finishes its return first and answers the request after it, so
// an answer from the earlier handshake never stands for the new one.
struct QPortModel {
  QMode mode = QMode::ACCEPT;
  int latency = 3;
  int wake_latency = -1;
  bool acceptn = true;
  bool deny = false;
  bool seen_reqn = true;
  int countdown = -1;
  bool waking = false;         // the countdown ends in the return to Q_RUN
  bool accepted = false;       // QACCEPTn low in answer to the request in force
  bool request_held = false;   // a request that came outside Q_RUN, served after the return
  int requests_outside_run = 0;
  bool in_run() const { return acceptn && !deny; }
};

enum class ResetMode { NORMAL, NEVER_ACK, NEVER_RELEASE };

struct ResetControllerModel {
  ResetMode mode = ResetMode::NORMAL;
  int latency = 6;
  bool ack = false;
  bool partition_reset = false;
  bool seen_req = false;
  int countdown = -1;
};

// chain_si as seen at the shift edges of one window, for low-toggle checks.
// Shift 0 is the first shift of the window.
struct ShiftWindow {
  uint64_t first_shift_cycle = 0;
  uint64_t last_shift_cycle = 0;
  int shifts = 0;
  std::vector<Bits512> inputs;       // chain_si of every shift
  Bits512 first{};                   // chain_si at shift 0
  Bits512 changed_after_first{};     // chains whose input differed from shift 0 later on
  Bits512 previous{};
  std::vector<int> toggles;          // chains that changed since the previous shift, per shift
  std::array<uint64_t, 8> group_toggles{};  // per 64-chain group, over the window
  // Groups whose 64 inputs stayed at their shift-0 value over shifts 1 to L-1
  uint8_t constant_groups() const;
};

// Partition-side record of one capture window
struct CaptureWindow {
  uint64_t last_shift_cycle = 0;
  std::vector<CapturePulse> pulses;  // offsets from the last shift edge
  int next_shift_offset = -1;        // -1 when the window ended without a shift
  // tp_en and tp_mode seen by the first pulse, and whether every later pulse
  // saw the same
  uint16_t tp_word = 0;
  bool tp_mode = false;
  bool tp_steady = true;
};

class Harness {
 public:
  Harness(int argc, char** argv, uint64_t seed, const PartitionConfig& part);
  ~Harness();

  // Time
  void tick();
  void ticks(int count);
  bool wait_for(const std::function<bool()>& condition, uint64_t max_cycles, const char* what);
  uint64_t cycle() const { return cycle_; }

  // APB
  ApbResult apb(bool write, uint32_t addr, uint32_t wdata, uint32_t pprot = 1, uint32_t pstrb = 0xF,
                int max_wait = 64);
  uint32_t read(uint32_t addr);
  bool write(uint32_t addr, uint32_t data);  // true when accepted
  void start_apb(bool write, uint32_t addr, uint32_t wdata, uint32_t pprot = 1,
                 uint32_t pstrb = 0xF);
  bool apb_done() const { return apb_phase_ == 0; }
  ApbResult apb_last() const { return apb_result_; }

  // Resets
  void set_rst_n(bool level);
  void set_rst_b_n(bool level);
  void set_trst_n(bool level);
  void power_on_reset();

  // Testbench access to signals inside the design by hierarchical name
  // (TOP.uvl_top.u_unit.name), for self-check injection only. The build makes
  // the design's variables public; nothing in the product is switched.
  bool signal_exists(const std::string& path);
  int signal_width(const std::string& path);
  bool read_signal(const std::string& path, std::vector<uint32_t>& words);
  bool write_signal(const std::string& path, const std::vector<uint32_t>& words);
  bool flip_bit(const std::string& path, int bit);  // a single-event upset, now
  // A stuck flop: the bit is written back after every rising edge until released
  bool hold_bit(const std::string& path, int bit, bool value);
  void release_bits() { held_bits_.clear(); }
  // From here on, partition-side protocol checks and design assertions are
  // notes, and the safety invariants stay errors
  void mark_upset();
  // Back to strict checks, for a run after rst_n has cleared the upset
  void clear_upset() { upset_cycle_ = 0; }
  std::vector<std::string> signals_in(const std::string& scope);

  // Run helpers
  void begin_run();                         // partition bookkeeping at START
  bool wait_run_end(uint64_t max_cycles);   // RESULT no longer 7 and the block idle

  // Environment
  Partition part;
  OtpModel otp;
  QPortModel qport[kNumQPorts];
  ResetControllerModel resetctl;
  bool droop_warn = false;
  uint8_t q_active = 0;
  // Tester model, called after every clk rising edge with tester_so; returns tester_si for the next edges
  std::function<uint8_t(uint64_t, uint8_t)> tester;

  // Checks
  void error(const std::string& message);
  void protocol_error(const std::string& message);
  int errors() const { return errors_; }
  bool strict_timing = true;  // exact slot spacing, no stalls expected
  std::vector<CaptureCfg> allowed_captures;
  bool check_b_clock = true;
  // A Q-channel timeout clamps the partition even with a port that denied
  bool clamp_on_timeout_with_deny = false;
  uint64_t reset_release_limit = 0;  // WDOG_RESET when a test holds rh_ack high
  bool qch_timeout_clamp = false;  // a test whose ports may answer after WDOG_QCH
  // A test that holds a rail B flop expects the equal error pair, the sign of
  // a broken block, so its cycles are counted instead of reported
  bool equal_error_pair_expected = false;
  uint64_t equal_error_pair_cycles = 0;
  uint64_t cycle_limit = 6000000;
  bool trace = false;

  // Observed outputs
  bool clamp_en() const;
  bool scan_en() const;
  bool rh_req() const;
  uint8_t q_reqn() const;
  bool safe_err_p() const;
  bool safe_err_n() const;
  bool otp_req() const;
  bool apb_pready() const;
  uint16_t tp_en() const;
  bool tp_mode() const;

  // TAP driver hook: when set it runs once per clk cycle, before the rising
  // edge, in place of the free-running tck, and may drive the TAP pins
  std::function<void()> tap_hook;
  // Test watcher, run once per clk cycle after the falling edge
  std::function<void()> cycle_watch;
  Vuvl_top& pins() { return *top_; }
  void settle() { eval(); }

  // Care bits. With cubes set, every capture window of the run whose loaded
  // pattern (capture_patterns, from the model's prediction, by capture
  // order) has a cube is checked at its first capture pulse against the
  // partition's flops. The map key is the run pattern interval * P + pattern.
  std::map<int, TestCube> cubes;
  std::vector<int> capture_patterns;
  int cube_windows_checked = 0;
  long long cube_bits_checked = 0;
  int cube_bits_missed = 0;

  // Partition-side record
  uint64_t shifts = 0;
  uint64_t shifts_this_run = 0;
  uint64_t first_shift_cycle = 0;
  uint64_t last_shift_cycle = 0;
  uint64_t rh_req_rise_cycle = 0;
  uint64_t rh_req_rise_count = 0;
  uint64_t clamp_rise_count = 0;
  uint64_t last_pulse_a_cycle = 0;
  uint64_t last_pulse_b_cycle = 0;
  std::vector<CaptureWindow> windows;
  std::vector<ShiftWindow> shift_windows;  // every window of the run, flush included
  bool record_shift_windows = false;
  int max_overhead = -1;
  bool in_test = false;  // from the first shift until the handoff completes
  bool handoff_done = false;
  bool capture_open = false;
  uint64_t droop_cycles = 0;
  uint64_t start_cycle = 0;
  uint64_t wake_cycle = 0;
  uint64_t quiesce_count = 0;

  TpMonitor tp_monitor;
  std::mt19937_64 rng;

 private:
  void edge_checks_pre();
  void partition_edge(bool pulse_a, bool pulse_b, bool scan_en_seen, const Bits512& si);
  void environment_step();
  void drive_inputs();
  void apb_step_pre_edge();
  void apb_step_post_edge();
  void check_invariants();
  Bits512 chain_si_now() const;
  uint64_t output_signature() const;
  void drive_chain_so(const Bits512& value);
  void eval();
  void shift_window_record(const Bits512& si);
  void check_cube(size_t capture);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vuvl_top> top_;
  uint64_t cycle_ = 0;
  uint64_t time_ps_ = 0;
  double tck_phase_ps_ = 0;
  bool clk_b_level_ = false;
  int errors_ = 0;

  // Test-point enables before the current rising edge, as the partition's
  // capture sees them
  uint16_t tp_en_edge_ = 0;
  bool tp_mode_edge_ = false;

  // Partition-side scan-enable stages, [0] nearest the block
  std::array<bool, kScanEnPartStages> scan_en_stage_{};
  bool prev_part_clk_a_ = false;
  bool prev_part_clk_b_ = false;
  Bits512 si_history_[3];
  bool so_pending_ = false;
  bool si_check_next_ = false;

  // APB driver
  int apb_phase_ = 0;  // 0 idle, 1 setup, 2 access
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_pprot_ = 1, apb_pstrb_ = 0xF;
  ApbResult apb_result_;

  // Bookkeeping for checks
  bool prev_rh_req_ = false;
  bool otp_req_prev_ = false;
  uint64_t scan_en_fall_cycle_ = 0;
  uint64_t scan_en_rise_cycle_ = 0;
  uint64_t rh_req_fall_cycle_ = 0;
  bool prev_clamp_ = false;
  uint8_t prev_q_reqn_ = 0xFF;
  bool rst_n_ = false;
  uint64_t rst_n_release_cycle_ = 0;
  bool rst_b_n_ = false;
  uint64_t rst_b_n_release_cycle_ = 0;
  bool ack_fell_after_req_fell_ = false;
  bool otp_outstanding_ = false;
  bool run_shifted_ = false;
  bool handback_seen_ = false;
  bool handback_checked_ = false;
  bool b_reset_seen_ = false;
  uint64_t error_limit_ = 20;

  struct HeldBit {
    std::string path;
    int bit;
    bool value;
  };
  std::vector<HeldBit> held_bits_;
  uint64_t upset_cycle_ = 0;
  uint64_t notes_ = 0;
  void apply_held_bits();
};

}  // namespace uvl
