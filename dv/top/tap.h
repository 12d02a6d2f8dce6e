// JTAG driver on the harness's tck and a remote_bitbang server for OpenOCD
#pragma once

#include <sys/types.h>

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"

namespace uvl {

enum class TapState : uint8_t {
  kReset,
  kIdle,
  kSelectDr,
  kCaptureDr,
  kShiftDr,
  kExit1Dr,
  kPauseDr,
  kExit2Dr,
  kUpdateDr,
  kSelectIr,
  kCaptureIr,
  kShiftIr,
  kExit1Ir,
  kPauseIr,
  kExit2Ir,
  kUpdateIr,
};

TapState tap_next(TapState state, bool tms);
const char* tap_state_name(TapState state);

constexpr uint32_t kIrIdcode = 0x01;
constexpr uint32_t kIrRegAccess = 0x10;
constexpr uint32_t kIrBypass = 0x1F;
constexpr uint32_t kIdcode = 0x15542001;
constexpr uint32_t kIrCapture = 0x01;
constexpr int kIrLength = 5;
constexpr int kRegAccessLength = 45;

// REG_ACCESS shifts {WRITE, ADDR[11:0], WDATA[31:0]}, WDATA bit 0 first
uint64_t reg_access_command(bool write, uint32_t addr, uint32_t wdata);
// A read of ID, harmless, shifted in by every scan that only collects an answer
constexpr uint64_t kNoopCommand = 0;

struct TapCapture {
  uint32_t rdata = 0;
  bool error = false;
  bool busy = false;
  bool overrun = false;
  uint32_t upper = 0;  // bits [44:35]
};
TapCapture decode_capture(uint64_t bits);

class Jtag {
 public:
  Jtag(Harness& harness, double tck_hz = 40e6);
  ~Jtag();
  Jtag(const Jtag&) = delete;
  Jtag& operator=(const Jtag&) = delete;

  // tck rate and the delay before the next edge may come
  void set_rate(double tck_hz);
  void delay_ps(double delay);
  double half_period_ps() const { return half_ps_; }
  Harness& harness() { return h_; }

  // Pin level: one queued change of the three pins, at most one tck edge per
  // clk cycle and never closer than half a tck period
  void queue_level(bool tck, bool tms, bool tdi, bool sample = false);
  // One tck cycle, sampling tdo before the rising edge when asked
  void clock(bool tms, bool tdi, bool sample = false);
  void run(uint64_t max_cycles = 4000000);
  bool queue_empty() const { return queue_.empty(); }
  std::vector<bool> take_samples();
  void trst(bool asserted);

  // Moves, queued and run
  void reset_tms();
  void idle(int cycles);
  uint32_t scan_ir(uint32_t value);
  std::vector<bool> scan_dr(const std::vector<bool>& in);
  uint64_t scan_dr64(uint64_t in, int bits);
  void queue_scan_dr64(uint64_t in, int bits);
  void select_reg_access();

  // REG_ACCESS from Run-Test/Idle back to Run-Test/Idle
  TapCapture scan_command(uint64_t command);
  // An access and its answer, polling BUSY after idle_cycles in Run-Test/Idle
  TapCapture access(bool write, uint32_t addr, uint32_t wdata, int idle_cycles = 2,
                    bool expect_done = false);
  uint32_t read(uint32_t addr);
  bool write(uint32_t addr, uint32_t data);
  int busy_polls() const { return busy_polls_; }
  // At 40 MHz an access has completed after two cycles in Run-Test/Idle
  bool strict_turnaround = false;

  // Observations
  TapState state() const { return state_; }
  uint32_t instruction() const { return ir_; }
  bool tck() const { return tck_; }
  bool tdo() const;
  bool tdo_en() const;
  // clk edge right after the falling tck edge in Update-DR, for each one
  std::vector<uint64_t> update_dr_edges;
  std::vector<uint64_t> capture_dr_edges;
  uint64_t rising_edges = 0;

 private:
  struct Op {
    bool tck, tms, tdi, sample;
  };
  void on_tick();
  void apply(const Op& op);
  void check_outputs(const char* where);

  Harness& h_;
  std::deque<Op> queue_;
  std::vector<bool> samples_;
  double half_ps_ = 12500;
  double now_ps_ = 0;
  double next_edge_ps_ = 0;
  bool tck_ = false, tms_ = true, tdi_ = false;
  TapState state_ = TapState::kReset;
  uint32_t ir_ = kIrIdcode;
  uint32_t ir_shift_ = 0;
  bool last_tdo_ = false, last_tdo_en_ = false;
  int busy_polls_ = 0;
};

// remote_bitbang on a loopback TCP socket
class BitbangServer {
 public:
  explicit BitbangServer(Jtag& jtag);
  ~BitbangServer();
  int port() const { return port_; }
  bool listening() const { return listen_fd_ >= 0; }
  // Waits for the client, then serves it until it quits or closes. Returns
  // false on a wall-clock time-out, a socket error or an early client exit.
  bool serve(pid_t client, double timeout_s, std::string& why);
  uint64_t commands = 0;
  uint64_t reads = 0;

 private:
  Jtag& jtag_;
  int listen_fd_ = -1;
  int fd_ = -1;
  int port_ = 0;
};

}  // namespace uvl
