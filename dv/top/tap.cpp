// JTAG driver and remote_bitbang server
#include "tap.h"

#include <arpa/inet.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <netinet/tcp.h>
#include <poll.h>
#include <sys/socket.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cerrno>
#include <chrono>
#include <cstring>

#include "Vuvl_top.h"

namespace uvl {

namespace {

constexpr double kClkPeriodPs = 3125;

bool shift_state(TapState state) {
  return state == TapState::kShiftDr || state == TapState::kShiftIr;
}

}  // namespace

TapState tap_next(TapState state, bool tms) {
  switch (state) {
    case TapState::kReset: return tms ? TapState::kReset : TapState::kIdle;
    case TapState::kIdle: return tms ? TapState::kSelectDr : TapState::kIdle;
    case TapState::kSelectDr: return tms ? TapState::kSelectIr : TapState::kCaptureDr;
    case TapState::kCaptureDr: return tms ? TapState::kExit1Dr : TapState::kShiftDr;
    case TapState::kShiftDr: return tms ? TapState::kExit1Dr : TapState::kShiftDr;
    case TapState::kExit1Dr: return tms ? TapState::kUpdateDr : TapState::kPauseDr;
    case TapState::kPauseDr: return tms ? TapState::kExit2Dr : TapState::kPauseDr;
    case TapState::kExit2Dr: return tms ? TapState::kUpdateDr : TapState::kShiftDr;
    case TapState::kUpdateDr: return tms ? TapState::kSelectDr : TapState::kIdle;
    case TapState::kSelectIr: return tms ? TapState::kReset : TapState::kCaptureIr;
    case TapState::kCaptureIr: return tms ? TapState::kExit1Ir : TapState::kShiftIr;
    case TapState::kShiftIr: return tms ? TapState::kExit1Ir : TapState::kShiftIr;
    case TapState::kExit1Ir: return tms ? TapState::kUpdateIr : TapState::kPauseIr;
    case TapState::kPauseIr: return tms ? TapState::kExit2Ir : TapState::kPauseIr;
    case TapState::kExit2Ir: return tms ? TapState::kUpdateIr : TapState::kShiftIr;
    case TapState::kUpdateIr: return tms ? TapState::kSelectDr : TapState::kIdle;
  }
  return TapState::kReset;
}

const char* tap_state_name(TapState state) {
  static const char* names[] = {"Test-Logic-Reset", "Run-Test/Idle", "Select-DR", "Capture-DR",
                                "Shift-DR",         "Exit1-DR",      "Pause-DR",  "Exit2-DR",
                                "Update-DR",        "Select-IR",     "Capture-IR", "Shift-IR",
                                "Exit1-IR",         "Pause-IR",      "Exit2-IR",  "Update-IR"};
  return names[int(state)];
}

uint64_t reg_access_command(bool write, uint32_t addr, uint32_t wdata) {
  return uint64_t(wdata) | uint64_t(addr & 0xFFF) << 32 | uint64_t(write) << 44;
}

TapCapture decode_capture(uint64_t bits) {
  TapCapture capture;
  capture.rdata = uint32_t(bits);
  capture.error = (bits >> 32) & 1;
  capture.busy = (bits >> 33) & 1;
  capture.overrun = (bits >> 34) & 1;
  capture.upper = uint32_t(bits >> 35) & 0x3FF;
  return capture;
}

// Driver

Jtag::Jtag(Harness& harness, double tck_hz) : h_(harness) {
  set_rate(tck_hz);
  Vuvl_top& pins = h_.pins();
  pins.tck = 0;
  pins.tap_tms = 1;
  pins.tap_tdi = 0;
  h_.settle();
  last_tdo_ = tdo();
  last_tdo_en_ = tdo_en();
  h_.tap_hook = [this] { on_tick(); };
}

Jtag::~Jtag() { h_.tap_hook = nullptr; }

void Jtag::set_rate(double tck_hz) { half_ps_ = 0.5e12 / tck_hz; }

void Jtag::delay_ps(double delay) {
  if (next_edge_ps_ < now_ps_ + delay) next_edge_ps_ = now_ps_ + delay;
}

bool Jtag::tdo() const { return h_.pins().tap_tdo; }
bool Jtag::tdo_en() const { return h_.pins().tap_tdo_en; }

void Jtag::queue_level(bool tck, bool tms, bool tdi, bool sample) {
  queue_.push_back(Op{tck, tms, tdi, sample});
}

void Jtag::clock(bool tms, bool tdi, bool sample) {
  queue_level(false, tms, tdi);
  queue_level(true, tms, tdi, sample);
  queue_level(false, tms, tdi);
}

std::vector<bool> Jtag::take_samples() {
  std::vector<bool> taken;
  taken.swap(samples_);
  return taken;
}

void Jtag::run(uint64_t max_cycles) {
  for (uint64_t n = 0; !queue_.empty() && n < max_cycles; ++n) h_.tick();
  if (!queue_.empty()) {
    h_.error("JTAG driver: queue not drained within " + std::to_string(max_cycles) + " cycles");
    queue_.clear();
  }
}

void Jtag::check_outputs(const char* where) {
  if (tdo() != last_tdo_ || tdo_en() != last_tdo_en_)
    h_.error(std::string("tap_tdo or tap_tdo_en changed ") + where + " in " +
             tap_state_name(state_));
}

void Jtag::trst(bool asserted) {
  h_.set_trst_n(!asserted);
  if (asserted) {
    // A reset abandons whatever sequence was queued
    queue_.clear();
    state_ = TapState::kReset;
    ir_ = kIrIdcode;
    if (tdo_en() || tdo()) h_.error("tap_tdo or tap_tdo_en high while trst_n is asserted");
  } else {
    check_outputs("when trst_n rose");
  }
  last_tdo_ = tdo();
  last_tdo_en_ = tdo_en();
}

void Jtag::on_tick() {
  now_ps_ += kClkPeriodPs;
  if (!h_.pins().trst_n) {
    state_ = TapState::kReset;
    ir_ = kIrIdcode;
    if (tdo_en() || tdo()) h_.error("tap_tdo or tap_tdo_en high while trst_n is asserted");
    last_tdo_ = tdo();
    last_tdo_en_ = tdo_en();
  }
  check_outputs("without a falling tck edge");
  while (!queue_.empty()) {
    Op op = queue_.front();
    if (op.tck == tck_) {
      queue_.pop_front();
      apply(op);
      continue;
    }
    if (now_ps_ < next_edge_ps_) break;
    if (now_ps_ - next_edge_ps_ < kClkPeriodPs)
      next_edge_ps_ += half_ps_;
    else
      next_edge_ps_ = now_ps_ + half_ps_;
    queue_.pop_front();
    apply(op);
    break;
  }
}

void Jtag::apply(const Op& op) {
  Vuvl_top& pins = h_.pins();
  bool rising = op.tck && !tck_;
  bool falling = !op.tck && tck_;
  if (rising && op.sample) samples_.push_back(tdo());

  // Data pins first, so they are stable before a tck edge
  if (op.tms != tms_ || op.tdi != tdi_) {
    tms_ = op.tms;
    tdi_ = op.tdi;
    pins.tap_tms = tms_;
    pins.tap_tdi = tdi_;
    h_.settle();
    check_outputs("with tap_tms or tap_tdi");
  }
  if (!rising && !falling) return;

  tck_ = op.tck;
  pins.tck = tck_;
  h_.settle();
  if (rising) {
    check_outputs("on a rising tck edge");
    ++rising_edges;
    if (!h_.pins().trst_n) return;
    if (state_ == TapState::kCaptureIr) ir_shift_ = kIrCapture;
    if (state_ == TapState::kShiftIr) ir_shift_ = (ir_shift_ >> 1) | uint32_t(tdi_) << (kIrLength - 1);
    if (state_ == TapState::kCaptureDr) capture_dr_edges.push_back(h_.cycle() + 1);
    state_ = tap_next(state_, tms_);
    if (state_ == TapState::kReset) ir_ = kIrIdcode;
    return;
  }

  // Falling edge: outputs follow the state
  if (state_ == TapState::kUpdateIr) ir_ = ir_shift_ & 0x1F;
  if (state_ == TapState::kUpdateDr) update_dr_edges.push_back(h_.cycle() + 1);
  bool expected_en = shift_state(state_);
  if (tdo_en() != expected_en)
    h_.error(std::string("tap_tdo_en is ") + (tdo_en() ? "1" : "0") + " after the falling edge in " +
             tap_state_name(state_));
  if (!tdo_en() && tdo()) h_.error("tap_tdo high while tap_tdo_en is low");
  last_tdo_ = tdo();
  last_tdo_en_ = tdo_en();
}

void Jtag::reset_tms() {
  for (int n = 0; n < 5; ++n) clock(true, false);
  clock(false, false);
  run();
}

void Jtag::idle(int cycles) {
  for (int n = 0; n < cycles; ++n) clock(false, false);
  run();
}

uint32_t Jtag::scan_ir(uint32_t value) {
  if (state_ != TapState::kIdle) h_.error(std::string("IR scan from ") + tap_state_name(state_));
  take_samples();
  clock(true, false);
  clock(true, false);
  clock(false, false);
  clock(false, false);
  for (int n = 0; n < kIrLength; ++n) clock(n == kIrLength - 1, (value >> n) & 1, true);
  clock(true, false);
  clock(false, false);
  run();
  std::vector<bool> bits = take_samples();
  uint32_t captured = 0;
  for (size_t n = 0; n < bits.size(); ++n) captured |= uint32_t(bits[n]) << n;
  return captured;
}

void Jtag::queue_scan_dr64(uint64_t in, int bits) {
  clock(true, false);
  clock(false, false);
  clock(false, false);
  for (int n = 0; n < bits; ++n) clock(n == bits - 1, (in >> n) & 1, true);
  clock(true, false);
  clock(false, false);
}

std::vector<bool> Jtag::scan_dr(const std::vector<bool>& in) {
  if (state_ != TapState::kIdle) h_.error(std::string("DR scan from ") + tap_state_name(state_));
  take_samples();
  clock(true, false);
  clock(false, false);
  clock(false, false);
  for (size_t n = 0; n < in.size(); ++n) clock(n + 1 == in.size(), in[n], true);
  clock(true, false);
  clock(false, false);
  run();
  return take_samples();
}

uint64_t Jtag::scan_dr64(uint64_t in, int bits) {
  if (state_ != TapState::kIdle) h_.error(std::string("DR scan from ") + tap_state_name(state_));
  take_samples();
  queue_scan_dr64(in, bits);
  run();
  std::vector<bool> out = take_samples();
  uint64_t captured = 0;
  for (size_t n = 0; n < out.size() && n < 64; ++n) captured |= uint64_t(out[n]) << n;
  return captured;
}

void Jtag::select_reg_access() {
  if (ir_ == kIrRegAccess) return;
  uint32_t captured = scan_ir(kIrRegAccess);
  if (captured != kIrCapture)
    h_.error("Capture-IR shifted out " + std::to_string(captured) + ", not 0b00001");
}

TapCapture Jtag::scan_command(uint64_t command) {
  select_reg_access();
  TapCapture capture = decode_capture(scan_dr64(command, kRegAccessLength));
  if (capture.upper) h_.error("REG_ACCESS capture bits [44:35] not 0");
  return capture;
}

TapCapture Jtag::access(bool write, uint32_t addr, uint32_t wdata, int idle_cycles,
                        bool expect_done) {
  scan_command(reg_access_command(write, addr, wdata));
  for (int poll = 0; poll < 200; ++poll) {
    idle(idle_cycles);
    TapCapture capture = scan_command(kNoopCommand);
    if (!capture.busy) return capture;
    ++busy_polls_;
    if (expect_done || strict_turnaround)
      h_.error("REG_ACCESS still BUSY at the Capture-DR after " + std::to_string(idle_cycles) +
               " tck cycles in Run-Test/Idle");
  }
  h_.error("REG_ACCESS BUSY after 200 polls");
  return TapCapture{};
}

uint32_t Jtag::read(uint32_t addr) {
  TapCapture capture = access(false, addr, 0);
  if (capture.error) h_.error("TAP read of " + std::to_string(addr) + " refused");
  return capture.rdata;
}

bool Jtag::write(uint32_t addr, uint32_t data) {
  TapCapture capture = access(true, addr, data);
  if (!capture.error && capture.rdata)
    h_.error("TAP write of " + std::to_string(addr) + " returned RDATA " +
             std::to_string(capture.rdata) + ", not 0");
  return !capture.error;
}

// remote_bitbang server

BitbangServer::BitbangServer(Jtag& jtag) : jtag_(jtag) {
  listen_fd_ = socket(AF_INET, SOCK_STREAM, 0);
  if (listen_fd_ < 0) return;
  int one = 1;
  setsockopt(listen_fd_, SOL_SOCKET, SO_REUSEADDR, &one, sizeof one);
  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  address.sin_port = 0;
  socklen_t length = sizeof address;
  if (bind(listen_fd_, reinterpret_cast<sockaddr*>(&address), sizeof address) < 0 ||
      listen(listen_fd_, 1) < 0 ||
      getsockname(listen_fd_, reinterpret_cast<sockaddr*>(&address), &length) < 0) {
    close(listen_fd_);
    listen_fd_ = -1;
    return;
  }
  port_ = ntohs(address.sin_port);
}

BitbangServer::~BitbangServer() {
  if (fd_ >= 0) close(fd_);
  if (listen_fd_ >= 0) close(listen_fd_);
}

bool BitbangServer::serve(pid_t client, double timeout_s, std::string& why) {
  using Clock = std::chrono::steady_clock;
  auto deadline = Clock::now() + std::chrono::duration_cast<Clock::duration>(
                                     std::chrono::duration<double>(timeout_s));
  Harness& h = jtag_.harness();

  // Connection
  while (fd_ < 0) {
    if (Clock::now() > deadline) {
      why = "openocd did not connect before the time-out";
      return false;
    }
    int status = 0;
    if (waitpid(client, &status, WNOHANG) == client) {
      why = "openocd exited before connecting, status " + std::to_string(status);
      return false;
    }
    pollfd wait{listen_fd_, POLLIN, 0};
    if (poll(&wait, 1, 50) > 0 && (wait.revents & POLLIN)) {
      fd_ = accept(listen_fd_, nullptr, nullptr);
      if (fd_ < 0) {
        why = std::string("accept failed: ") + std::strerror(errno);
        return false;
      }
      int one = 1;
      setsockopt(fd_, IPPROTO_TCP, TCP_NODELAY, &one, sizeof one);
      fcntl(fd_, F_SETFL, fcntl(fd_, F_GETFL) | O_NONBLOCK);
    }
  }

  // Commands
  std::string replies;
  char buffer[4096];
  while (true) {
    if (Clock::now() > deadline) {
      why = "wall-clock time-out while serving openocd";
      return false;
    }
    pollfd wait{fd_, POLLIN, 0};
    int ready = poll(&wait, 1, jtag_.queue_empty() ? 1 : 0);
    ssize_t count = 0;
    if (ready > 0) {
      count = recv(fd_, buffer, sizeof buffer, 0);
      if (count == 0) return true;
      if (count < 0 && errno != EAGAIN && errno != EWOULDBLOCK) {
        why = std::string("socket read failed: ") + std::strerror(errno);
        return false;
      }
    }
    if (count <= 0) {
      // Time runs on while openocd thinks
      if (jtag_.queue_empty())
        h.ticks(16);
      else
        jtag_.run();
      continue;
    }
    for (ssize_t n = 0; n < count; ++n) {
      char command = buffer[n];
      ++commands;
      if (command >= '0' && command <= '7') {
        int value = command - '0';
        jtag_.queue_level(value & 4, value & 2, value & 1);
      } else if (command == 'R') {
        jtag_.run();
        replies += jtag_.tdo() ? '1' : '0';
        ++reads;
      } else if (command >= 'r' && command <= 'u') {
        // trst is the upper bit; srst is not connected
        jtag_.run();
        bool asserted = (command - 'r') & 2;
        jtag_.trst(asserted);
        if (asserted) h.ticks(8);
      } else if (command == 'B' || command == 'b') {
      } else if (command == 'Q') {
        jtag_.run();
        return true;
      } else {
        why = std::string("unknown remote_bitbang command '") + command + "'";
        return false;
      }
    }
    size_t sent = 0;
    while (sent < replies.size()) {
      ssize_t done = send(fd_, replies.data() + sent, replies.size() - sent, MSG_NOSIGNAL);
      if (done < 0 && (errno == EAGAIN || errno == EWOULDBLOCK)) {
        pollfd out{fd_, POLLOUT, 0};
        poll(&out, 1, 10);
        continue;
      }
      if (done < 0) {
        why = std::string("socket write failed: ") + std::strerror(errno);
        return false;
      }
      sent += size_t(done);
    }
    replies.clear();
  }
}

}  // namespace uvl
