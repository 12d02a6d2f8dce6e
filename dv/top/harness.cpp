// Top-level harness
#include "harness.h"

#include <cstdio>
#include <cstring>
#include <stdexcept>
#include <string>

#include "Vuvl_top.h"
#include "verilated.h"
#include "verilated_cov.h"
#include "verilated_vpi.h"

namespace uvl {

namespace {

constexpr double kClkHalfPs = 1562.5;
constexpr double kTckHalfPs = 13513.0;  // about 37 MHz, unrelated to clk
constexpr int kFunctionalGapA = 5;       // four clk edges without a pulse
constexpr int kFunctionalGapB = 6;       // two clk_b edges without a pulse

}  // namespace

Harness::Harness(int argc, char** argv, uint64_t seed, const PartitionConfig& part_config)
    : part(part_config), rng(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7FFFFFFF) + 1);
  context_->fatalOnError(false);
  context_->commandArgs(argc, argv);
  for (int n = 1; n < argc; ++n)
    if (!std::strcmp(argv[n], "+trace")) trace = true;
  top_ = std::make_unique<Vuvl_top>(context_.get(), "top");
  // X values differ from the model's on purpose, so an X that reaches the MISR
  // shows up as a signature mismatch
  part.set_x_seed(seed * 31 + 5);
  for (auto& word : si_history_) word = Bits512{};

  // Idle inputs
  top_->clk = 0;
  top_->clk_b = 0;
  top_->tck = 0;
  top_->rst_n = 1;
  top_->rst_b_n = 1;
  top_->trst_n = 1;
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  top_->apb_pwrite = 0;
  top_->apb_paddr = 0;
  top_->apb_pwdata = 0;
  top_->apb_pstrb = 0xF;
  top_->apb_pprot = 1;
  top_->tap_tms = 1;
  top_->tap_tdi = 0;
  top_->tester_si = 0;
  drive_inputs();
  drive_chain_so(Bits512{});
  eval();

  // Verilator needs a falling reset edge before asynchronous resets take effect
  top_->rst_n = 0;
  top_->rst_b_n = 0;
  top_->trst_n = 0;
  eval();
}

Harness::~Harness() {
  top_->final();
#if VM_COVERAGE
  // A test can run several harnesses, and each writes its own file, which
  // make coverage merges
  static int coverage_files = 0;
  context_->coveragep()->write("coverage_" + std::to_string(coverage_files++) + ".dat");
#endif
}

void Harness::eval() {
  top_->eval();
  if (context_->gotError()) {
    context_->gotError(false);
    protocol_error("assertion or $error in the design");
  }
}

// Checks of the partition-side protocol and the design's own assertions. After
// a deliberate upset inside the block they are notes, because the
// specification promises detection and the exit then, not the slot timing.
void Harness::protocol_error(const std::string& message) {
  if (!upset_cycle_) {
    error(message);
    return;
  }
  if (++notes_ <= error_limit_)
    std::printf("note cycle %llu, after the upset: %s\n", (unsigned long long)cycle_,
                message.c_str());
}

void Harness::error(const std::string& message) {
  ++errors_;
  if (uint64_t(errors_) <= error_limit_)
    std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, message.c_str());
}

bool Harness::clamp_en() const { return top_->clamp_en; }
bool Harness::scan_en() const { return top_->scan_en; }
bool Harness::rh_req() const { return top_->rh_req; }
uint8_t Harness::q_reqn() const { return top_->q_reqn; }
bool Harness::safe_err_p() const { return top_->safe_err_p; }
bool Harness::safe_err_n() const { return top_->safe_err_n; }
bool Harness::otp_req() const { return top_->otp_req; }
bool Harness::apb_pready() const { return top_->apb_pready; }
uint16_t Harness::tp_en() const { return top_->tp_en; }
bool Harness::tp_mode() const { return top_->tp_mode; }

// Outputs the specification drives from flops, folded into one word
uint64_t Harness::output_signature() const {
  uint64_t fold = 0;
  auto mix = [&](uint64_t value) { fold = (fold ^ value) * 0x100000001B3ull; };
  mix(top_->scan_en);
  mix(top_->clamp_en);
  mix(top_->rh_req);
  mix(top_->q_reqn);
  mix(top_->otp_req);
  mix(top_->otp_addr);
  mix(top_->apb_prdata);
  mix(top_->apb_pready);
  mix(top_->apb_pslverr);
  mix(top_->tester_so);
  mix(top_->safe_err_p);
  mix(top_->safe_err_n);
  mix(top_->tap_tdo_en);
  for (int n = 0; n < 2 * kChainWords; ++n) mix(top_->chain_si[n]);
  return fold;
}

Bits512 Harness::chain_si_now() const {
  Bits512 bits;
  for (int n = 0; n < kChainWords; ++n)
    bits[n] = uint64_t(top_->chain_si[2 * n]) | (uint64_t(top_->chain_si[2 * n + 1]) << 32);
  return bits;
}

void Harness::drive_chain_so(const Bits512& value) {
  for (int n = 0; n < kChainWords; ++n) {
    top_->chain_so[2 * n] = uint32_t(value[n]);
    top_->chain_so[2 * n + 1] = uint32_t(value[n] >> 32);
  }
}

void Harness::drive_inputs() {
  uint8_t acceptn = 0, deny = 0;
  for (int port = 0; port < kNumQPorts; ++port) {
    acceptn |= uint8_t(qport[port].acceptn) << port;
    deny |= uint8_t(qport[port].deny) << port;
  }
  top_->q_acceptn = acceptn;
  top_->q_deny = deny;
  top_->q_active = q_active;
  top_->rh_ack = resetctl.ack;
  top_->droop_warn = droop_warn;
}

void Harness::set_rst_n(bool level) {
  if (level == rst_n_) return;
  rst_n_ = level;
  top_->rst_n = level;
  eval();
  if (!level) {
    // The integrator resets the partition with rst_n, and the OTP drops a
    // read in flight because its port carries no tag
    in_test = false;
    run_shifted_ = false;
    capture_open = false;
    part.reset();
    otp.busy = false;
    if (top_->scan_en || top_->clamp_en || top_->rh_req || top_->otp_req ||
        top_->q_reqn != (1u << kNumQPorts) - 1 || top_->apb_pready || top_->safe_err_p ||
        !top_->safe_err_n)
      error("outputs not safe at once when rst_n asserts");
  } else {
    rst_n_release_cycle_ = cycle_;
  }
}

void Harness::set_rst_b_n(bool level) {
  rst_b_n_ = level;
  top_->rst_b_n = level;
  if (level) rst_b_n_release_cycle_ = cycle_;
  eval();
}

void Harness::set_trst_n(bool level) {
  top_->trst_n = level;
  eval();
}

void Harness::power_on_reset() {
  set_rst_n(false);
  set_rst_b_n(false);
  set_trst_n(false);
  ticks(4);
  set_rst_b_n(true);
  set_trst_n(true);
  set_rst_n(true);
  ticks(4);
}

// Signal access through VPI

namespace {

vpiHandle signal_handle(const std::string& path) {
  std::vector<char> name(path.begin(), path.end());
  name.push_back(0);
  return vpi_handle_by_name(name.data(), nullptr);
}

}  // namespace

bool Harness::signal_exists(const std::string& path) { return signal_handle(path) != nullptr; }

int Harness::signal_width(const std::string& path) {
  vpiHandle handle = signal_handle(path);
  return handle ? vpi_get(vpiSize, handle) : 0;
}

bool Harness::read_signal(const std::string& path, std::vector<uint32_t>& words) {
  vpiHandle handle = signal_handle(path);
  if (!handle) return false;
  int width = vpi_get(vpiSize, handle);
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(handle, &value);
  words.assign(size_t((width + 31) / 32), 0);
  for (size_t n = 0; n < words.size(); ++n) words[n] = uint32_t(value.value.vector[n].aval);
  return true;
}

bool Harness::write_signal(const std::string& path, const std::vector<uint32_t>& words) {
  vpiHandle handle = signal_handle(path);
  if (!handle) return false;

  int width = vpi_get(vpiSize, handle);
  std::vector<s_vpi_vecval> vector(size_t((width + 31) / 32));
  for (size_t n = 0; n < vector.size(); ++n) {
    vector[n].aval = n < words.size() ? PLI_INT32(words[n]) : 0;
    vector[n].bval = 0;
  }
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector.data();
  vpi_put_value(handle, &value, nullptr, vpiNoDelay);
  eval();
  return true;
}

bool Harness::flip_bit(const std::string& path, int bit) {
  std::vector<uint32_t> words;
  if (!read_signal(path, words) || bit < 0 || bit >= signal_width(path)) return false;
  words[size_t(bit / 32)] ^= 1u << (bit % 32);
  return write_signal(path, words);
}

void Harness::mark_upset() {
  upset_cycle_ = cycle_;
  std::printf("upset at cycle %llu\n", (unsigned long long)cycle_);
}

bool Harness::hold_bit(const std::string& path, int bit, bool value) {
  if (!signal_exists(path) || bit < 0 || bit >= signal_width(path)) return false;
  held_bits_.push_back(HeldBit{path, bit, value});
  apply_held_bits();
  return true;
}

void Harness::apply_held_bits() {
  for (const HeldBit& held : held_bits_) {
    std::vector<uint32_t> words;
    read_signal(held.path, words);
    uint32_t mask = 1u << (held.bit % 32);
    uint32_t& word = words[size_t(held.bit / 32)];
    if (bool(word & mask) == held.value) continue;
    word = held.value ? word | mask : word & ~mask;
    write_signal(held.path, words);
  }
}

std::vector<std::string> Harness::signals_in(const std::string& scope) {
  std::vector<std::string> names;
  vpiHandle module = signal_handle(scope);
  if (!module) return names;
  for (int type : {vpiReg, vpiNet}) {
    vpiHandle iterator = vpi_iterate(type, module);
    if (!iterator) continue;
    while (vpiHandle item = vpi_scan(iterator)) names.push_back(vpi_get_str(vpiName, item));
  }
  return names;
}

void Harness::start_apb(bool write, uint32_t addr, uint32_t wdata, uint32_t pprot,
                        uint32_t pstrb) {
  apb_write_ = write;
  apb_addr_ = addr;
  apb_wdata_ = wdata;
  apb_pprot_ = pprot;
  apb_pstrb_ = pstrb;
  apb_result_ = ApbResult{};
  apb_phase_ = 1;
  top_->apb_psel = 1;
  top_->apb_penable = 0;
  top_->apb_pwrite = write;
  top_->apb_paddr = addr;
  top_->apb_pwdata = wdata;
  top_->apb_pprot = pprot;
  top_->apb_pstrb = pstrb;
  eval();
}

ApbResult Harness::apb(bool write, uint32_t addr, uint32_t wdata, uint32_t pprot,
                       uint32_t pstrb, int max_wait) {
  start_apb(write, addr, wdata, pprot, pstrb);
  int limit = max_wait + 2;
  while (apb_phase_ != 0 && limit-- > 0) tick();
  if (apb_phase_ != 0) {
    error("APB transfer to " + std::to_string(addr) + " never completed");
    apb_phase_ = 0;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    eval();
  }
  return apb_result_;
}

uint32_t Harness::read(uint32_t addr) {
  ApbResult result = apb(false, addr, 0);
  if (result.slverr) error("read of " + std::to_string(addr) + " refused");
  return result.rdata;
}

bool Harness::write(uint32_t addr, uint32_t data) { return !apb(true, addr, data).slverr; }

void Harness::apb_step_pre_edge() {
  if (apb_phase_ != 2) return;
  if (top_->apb_pready) {
    apb_result_.rdata = top_->apb_prdata;
    apb_result_.slverr = top_->apb_pslverr;
    apb_result_.ok = true;
    apb_phase_ = 3;
  } else {
    ++apb_result_.wait_cycles;
    if (rst_n_ && cycle_ > rst_n_release_cycle_ + 3)
      error("apb_pready low in an access phase with the controller out of reset");
  }
}

void Harness::apb_step_post_edge() {
  if (apb_phase_ == 1) {
    apb_phase_ = 2;
    top_->apb_penable = 1;
  } else if (apb_phase_ == 3) {
    apb_phase_ = 0;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
  }
}

void Harness::ticks(int count) {
  for (int n = 0; n < count; ++n) tick();
}

bool Harness::wait_for(const std::function<bool()>& condition, uint64_t max_cycles,
                       const char* what) {
  for (uint64_t n = 0; n < max_cycles; ++n) {
    if (condition()) return true;
    tick();
  }
  if (condition()) return true;
  error(std::string("watchdog: ") + what + " not seen within " + std::to_string(max_cycles) +
        " cycles");
  return false;
}

void Harness::begin_run() {
  part.reset();
  run_shifted_ = false;
  capture_open = false;
  shifts_this_run = 0;
  windows.clear();
  handoff_done = false;
  rh_req_rise_count = 0;
  clamp_rise_count = 0;
  handback_seen_ = false;
  handback_checked_ = false;
  b_reset_seen_ = false;
  droop_cycles = 0;
  start_cycle = cycle_;
  shift_windows.clear();
  otp.read_order.clear();
  cube_windows_checked = 0;
  cube_bits_checked = 0;
  cube_bits_missed = 0;
}

bool Harness::wait_run_end(uint64_t max_cycles) {
  uint64_t deadline = cycle_ + max_cycles;
  while (cycle_ < deadline) {
    ticks(32);
    uint32_t result = result_code(read(kRegResult));
    uint32_t status = read(kRegStatus);
    // The lock also holds while the self-check counts and in its safe
    // state, so only a released partition makes a held lock wrong
    bool released = !clamp_en() && !rh_req() && q_reqn() == (1u << kNumQPorts) - 1;
    if ((status & kStatusRunActive) && result != kResultRunning && released)
      error("RESULT reads " + std::to_string(result) +
            " while STATUS.RUN_ACTIVE is set and the partition is released");
    if (result != kResultRunning && !(status & kStatusRunActive)) return true;
  }
  error("watchdog: run did not end within " + std::to_string(max_cycles) + " cycles");
  return false;
}

// One clk cycle: rising edge, partition and environment, falling edge
void Harness::tick() {
  // Values seen by the rising edge
  bool scan_en_pre = top_->scan_en;
  Bits512 si_pre = chain_si_now();
  bool otp_req_pre = top_->otp_req;
  uint32_t otp_addr_pre = top_->otp_addr;
  uint8_t q_reqn_pre = top_->q_reqn;
  bool rh_req_pre = top_->rh_req;
  bool clamp_pre = top_->clamp_en;
  tp_en_edge_ = top_->tp_en;
  tp_mode_edge_ = top_->tp_mode;
  apb_step_pre_edge();

  // tck runs in the first half of the cycle when due
  tck_phase_ps_ += kClkHalfPs;
  if (tap_hook) tap_hook();
  if (!tap_hook && tck_phase_ps_ >= kTckHalfPs) {
    tck_phase_ps_ -= kTckHalfPs;
    top_->tck = !top_->tck;
    eval();
  }

  // Rising clk edge, clk_b toggles on every clk rising edge
  ++cycle_;
  if (cycle_ > cycle_limit) {
    error("cycle watchdog expired");
    throw std::runtime_error("cycle watchdog");
  }
  time_ps_ += 3125;
  context_->time(time_ps_);
  clk_b_level_ = !clk_b_level_;
  bool b_edge = clk_b_level_;
  top_->clk = 1;
  top_->clk_b = clk_b_level_;
  eval();
  if (!held_bits_.empty()) apply_held_bits();

  uint64_t outputs_at_edge = output_signature();

  bool pulse_a = top_->part_clk_a && !prev_part_clk_a_;
  bool pulse_b = top_->part_clk_b && !prev_part_clk_b_;
  prev_part_clk_a_ = top_->part_clk_a;
  prev_part_clk_b_ = top_->part_clk_b;
  if (pulse_b && !b_edge) error("part_clk_b rose on an edge that is not a B edge");
  bool b_reset_window = !rst_b_n_ || cycle_ < rst_b_n_release_cycle_ + 8;
  if (b_reset_window) b_reset_seen_ = true;

  // Clock handback at the exit, then functional clocks while the clamp is off
  if ((pulse_a || pulse_b) && run_shifted_ && rh_req_rise_count && resetctl.ack &&
      !handback_checked_) {
    handback_seen_ = true;
    handback_checked_ = true;
    if (pulse_a && cycle_ - last_pulse_a_cycle < kFunctionalGapA)
      error("clock handback gap on part_clk_a shorter than four clk cycles");
    if (pulse_b && cycle_ - last_pulse_b_cycle < kFunctionalGapB)
      error("clock handback gap on part_clk_b shorter than two clk_b cycles");
  }
  if (!clamp_pre) handback_seen_ = false;
  bool functional = (!clamp_pre && !in_test) || handback_seen_;
  if (rst_n_ && functional) {
    if (!pulse_a) error("functional part_clk_a missed a clk edge");
    if (check_b_clock && !b_reset_window && b_edge && !pulse_b)
      error("functional part_clk_b missed a B edge");
  }

  // Partition-side scan-enable stages, then the partition
  bool scan_en_seen = scan_en_stage_[kScanEnPartStages - 1];
  for (int stage = kScanEnPartStages - 1; stage > 0; --stage)
    scan_en_stage_[stage] = scan_en_stage_[stage - 1];
  scan_en_stage_[0] = scan_en_pre;
  Bits512 si_now = chain_si_now();
  si_history_[2] = si_history_[1];
  si_history_[1] = si_pre;
  si_history_[0] = si_now;
  if (si_check_next_ && si_history_[0] != si_history_[1])
    error("chain_si changed on the edge after a shift edge");
  si_check_next_ = false;
  if (so_pending_) {
    drive_chain_so(part.so());
    so_pending_ = false;
  }
  partition_edge(pulse_a, pulse_b, scan_en_seen, si_pre);

  // Recorded after the partition, because an exit may drop scan_en on the
  // edge of a shift that still closes the previous capture window
  if (scan_en_pre && !top_->scan_en) scan_en_fall_cycle_ = cycle_;
  if (!scan_en_pre && top_->scan_en) scan_en_rise_cycle_ = cycle_;
  if (pulse_a || pulse_b) {
    if (!b_edge && pulse_b) error("domain B pulse off a B edge");
    last_pulse_a_cycle = pulse_a ? cycle_ : last_pulse_a_cycle;
    last_pulse_b_cycle = pulse_b ? cycle_ : last_pulse_b_cycle;
  }

  // Q-channel ports. The protocol check compares the QREQn driven after this
  // edge with the port's state before it, because a port that leaves Q_EXIT
  // at the same edge was still outside Q_RUN when the controller decided.
  for (int port = 0; port < kNumQPorts; ++port) {
    QPortModel& q = qport[port];
    bool reqn_before = (q_reqn_pre >> port) & 1;
    bool reqn_after = (top_->q_reqn >> port) & 1;
    if (rst_n_ && reqn_before && !reqn_after && !q.in_run()) {
      ++q.requests_outside_run;
      protocol_error("q_reqn fell on port " + std::to_string(port) + " outside Q_RUN (QACCEPTn " +
                     std::to_string(int(q.acceptn)) + ", QDENY " + std::to_string(int(q.deny)) +
                     ")");
    }

    bool reqn = reqn_before;
    if (reqn != q.seen_reqn) {
      // A request withdrawn while held leaves the return in progress alone
      bool withdrawn = reqn && q.request_held;
      q.seen_reqn = reqn;
      q.accepted = false;
      q.request_held = !reqn && !q.in_run();
      if (!q.request_held && !withdrawn) {
        q.countdown = reqn && q.wake_latency >= 0 ? q.wake_latency : q.latency;
        q.waking = reqn;
      }
    }
    if (q.countdown > 0 && --q.countdown == 0) {
      q.countdown = -1;
      if (!q.waking) {
        if (q.mode == QMode::ACCEPT || q.mode == QMode::NO_WAKE) {
          q.acceptn = false;
          q.accepted = true;
        }
        if (q.mode == QMode::DENY) q.deny = true;
      } else if (q.mode != QMode::NO_WAKE) {
        q.acceptn = true;
        q.deny = false;
      }
    }
    if (q.request_held && q.countdown < 0 && q.in_run()) {
      q.request_held = false;
      q.countdown = q.latency;
      q.waking = false;
    }
  }

  // Reset controller
  if (rh_req_pre != resetctl.seen_req) {
    resetctl.seen_req = rh_req_pre;
    resetctl.countdown = resetctl.latency;
  }
  if (resetctl.countdown > 0 && --resetctl.countdown == 0) {
    resetctl.countdown = -1;
    if (resetctl.seen_req && resetctl.mode != ResetMode::NEVER_ACK) {
      resetctl.ack = true;
      resetctl.partition_reset = true;
      part.reset();
      capture_open = false;
    } else if (!resetctl.seen_req && resetctl.mode != ResetMode::NEVER_RELEASE && resetctl.ack) {
      resetctl.ack = false;
      resetctl.partition_reset = false;
    }
  }

  // OTP: a response is driven for exactly one cycle
  top_->otp_rvalid = 0;
  if (otp_req_pre && rst_n_) {
    uint32_t addr = otp_addr_pre & 0xFFFF;
    if (otp_req_prev_) error("otp_req high for more than one cycle");
    const int record_words =
        ((otp.image.word(0) >> 24) & 0xFF) == kHeaderVersionTopup ? kRecordWordsTopup : kRecordWords;
    bool record_word = addr >= kRecordBase && int(addr & 15) < record_words &&
                       (addr - kRecordBase) / kRecordStride < uint32_t(otp.records);
    if (addr != 0 && !record_word && !otp.image.data.count(addr))
      protocol_error("OTP read of " + std::to_string(addr) + ", which is not in the image");
    if (otp.busy && !otp.silent_all && !otp.silent.count(otp.pending_addr))
      protocol_error("OTP read issued with one outstanding");
    ++otp.reads;
    ++otp.reads_of[addr];
    otp.read_order.push_back(addr);
    otp.busy = true;
    otp.pending_addr = addr;
    auto slow = otp.latency_of.find(addr);
    otp.countdown = slow == otp.latency_of.end() ? otp.latency : slow->second;
  }
  if (otp.busy && otp.countdown == 1 && otp.period &&
      cycle_ < otp.last_answer_cycle + uint64_t(otp.period))
    ++otp.countdown;  // held back by the rate
  if (otp.busy && otp.countdown > 0 && --otp.countdown == 0) {
    uint32_t addr = otp.pending_addr;
    if (!otp.silent_all && !otp.silent.count(addr)) {
      uint64_t data = otp.image.word(addr);
      uint8_t check = otp.image.check_bits(addr);
      auto only = otp.flip_read.find(addr);
      bool flip = only == otp.flip_read.end() || only->second == otp.reads_of[addr];
      bool flipped = flip && (otp.data_flip.count(addr) || otp.check_flip.count(addr));
      if (flip && otp.data_flip.count(addr)) data ^= otp.data_flip[addr];
      if (flip && otp.check_flip.count(addr)) check ^= otp.check_flip[addr];
      top_->otp_rvalid = 1;
      top_->otp_rdata = data;
      top_->otp_rcheck = check;
      top_->otp_rerror = otp.read_error.count(addr) ? 1 : 0;
      otp.last_answer_cycle = cycle_;
      bool injected = flipped || otp.read_error.count(addr);
      if (injected && !otp.bad_response_cycle) otp.bad_response_cycle = cycle_ + 1;
    }
    otp.busy = false;
  }
  if (!top_->otp_rvalid && !otp.busy && !otp_req_pre && !top_->otp_req &&
      otp.stray_at.count(cycle_)) {
    top_->otp_rvalid = 1;
    top_->otp_rdata = otp.stray_data;
    top_->otp_rcheck = otp.stray_check;
    top_->otp_rerror = otp.stray_error;
    ++otp.strays_driven;
  }
  if (!top_->otp_rvalid) {
    top_->otp_rdata = rng();
    top_->otp_rcheck = uint8_t(rng());
    top_->otp_rerror = 0;
  }

  otp_req_prev_ = otp_req_pre && rst_n_;

  // Droop bookkeeping
  if (droop_warn) ++droop_cycles;

  if (tester) top_->tester_si = tester(cycle_, top_->tester_so);
  drive_inputs();
  apb_step_post_edge();
  check_invariants();
  tp_monitor.step(*this);
  if (trace) {
    std::string accept, deny;
    for (int port = 0; port < kNumQPorts; ++port) {
      accept += qport[port].acceptn ? '1' : '0';
      deny += qport[port].deny ? '1' : '0';
    }
    std::printf("%llu: a%d b%d se%d clamp%d rh_req%d rh_ack%d q_reqn%x acc%s deny%s otp_req%d "
                "rvalid%d\n",
                (unsigned long long)cycle_, pulse_a, pulse_b, int(top_->scan_en),
                int(top_->clamp_en), int(top_->rh_req), int(resetctl.ack), unsigned(top_->q_reqn),
                accept.c_str(), deny.c_str(), int(top_->otp_req), int(top_->otp_rvalid));
  }
  prev_rh_req_ = top_->rh_req;
  prev_clamp_ = top_->clamp_en;
  prev_q_reqn_ = top_->q_reqn;

  // Falling clk edge
  eval();
  if (output_signature() != outputs_at_edge)
    error("a flop-driven output changed with the inputs, between clk edges");
  top_->clk = 0;
  eval();
  if (output_signature() != outputs_at_edge)
    error("a flop-driven output changed on the falling clk edge");
  if (top_->part_clk_a && !prev_part_clk_a_) error("part_clk_a rose on a falling clk edge");
  if (top_->part_clk_b && !prev_part_clk_b_) error("part_clk_b rose on a falling clk edge");
  prev_part_clk_a_ = top_->part_clk_a;
  prev_part_clk_b_ = top_->part_clk_b;
  if (cycle_watch) cycle_watch();
}

void Harness::partition_edge(bool pulse_a, bool pulse_b, bool scan_en_seen, const Bits512& si) {
  if (!pulse_a && !pulse_b) return;
  if (!rst_n_ || resetctl.partition_reset) return;

  if (scan_en_seen) {
    if (!(pulse_a && pulse_b)) {
      // A clk_b reset may legally cut domain B pulses before the exit
      if (!b_reset_seen_) protocol_error("shift pulse on one domain only");
      return;
    }
    if (!in_test) {
      if (!clamp_en()) error("shift pulse while clamp_en is low");
      if (cycle_ - last_pulse_a_cycle < kFunctionalGapA && last_pulse_a_cycle)
        protocol_error("clock takeover gap on part_clk_a shorter than four clk cycles");
      if (cycle_ - last_pulse_b_cycle < kFunctionalGapB && last_pulse_b_cycle)
        protocol_error("clock takeover gap on part_clk_b shorter than two clk_b cycles");
      in_test = true;
      handoff_done = false;
      first_shift_cycle = cycle_;
    }
    if (si_history_[1] != si_history_[2] || si_history_[0] != si_history_[1])
      protocol_error("chain_si changed within one edge of a shift edge");
    bool new_window = !run_shifted_ || capture_open || shift_windows.empty() ||
                      shift_windows.back().shifts >= part.length();
    if (record_shift_windows) {
      if (new_window) {
        shift_windows.emplace_back();
        shift_windows.back().first_shift_cycle = cycle_;
      }
      shift_window_record(si);
    }

    if (capture_open) {
      capture_open = false;
      part.end_capture();
      CaptureWindow& window = windows.back();
      window.next_shift_offset = int(cycle_ - window.last_shift_cycle);
      uint64_t last_pulse = window.last_shift_cycle + window.pulses.back().offset;
      if (scan_en_fall_cycle_ != window.last_shift_cycle + 1)
        protocol_error("scan_en fell " +
              std::to_string(int64_t(scan_en_fall_cycle_ - window.last_shift_cycle)) +
              " edges after the last shift edge, not 1");
      if (strict_timing && scan_en_rise_cycle_ != last_pulse + 1)
        protocol_error("scan_en rose " + std::to_string(int64_t(scan_en_rise_cycle_ - last_pulse)) +
              " edges after the last capture pulse, not 1");
      int overhead = window.next_shift_offset - 4;
      if (overhead > max_overhead) max_overhead = overhead;
      if (!allowed_captures.empty()) {
        bool match = false;
        for (const CaptureCfg& cap : allowed_captures) {
          auto expected = capture_schedule(cap, kScanEnK);
          if (expected.size() != window.pulses.size()) continue;
          bool same = true;
          for (size_t n = 0; n < expected.size(); ++n)
            same = same && expected[n].offset == window.pulses[n].offset &&
                   expected[n].pulse_a == window.pulses[n].pulse_a &&
                   expected[n].pulse_b == window.pulses[n].pulse_b;
          if (!same) continue;
          int distance = capture_distance(cap, 0, kScanEnK);
          if (window.next_shift_offset == distance ||
              (!strict_timing && window.next_shift_offset > distance))
            match = true;
        }
        if (!match) {
          std::string text = "capture window pulses";
          for (auto& pulse : window.pulses)
            text += " " + std::to_string(pulse.offset) + (pulse.pulse_a ? "A" : "") +
                    (pulse.pulse_b ? "B" : "");
          text += " next shift " + std::to_string(window.next_shift_offset);
          protocol_error(text + " match no configured schedule");
        }
      }
    } else if (run_shifted_ && strict_timing && droop_cycles == 0 &&
               cycle_ - last_shift_cycle != 4) {
      protocol_error("shift edges " + std::to_string(cycle_ - last_shift_cycle) +
            " edges apart within a window");
    }
    if (run_shifted_ && cycle_ - last_shift_cycle < 4)
      protocol_error("shift edges closer than one slot");

    part.shift(si);
    si_check_next_ = true;
    so_pending_ = true;
    drive_chain_so(Bits512{rng(), rng(), rng(), rng(), rng(), rng(), rng(), rng()});
    run_shifted_ = true;
    ++shifts;
    ++shifts_this_run;
    last_shift_cycle = cycle_;
    return;
  }

  // Capture pulses count only inside the run, before the exit starts
  if (!run_shifted_ || !in_test || rh_req_rise_count) return;
  if (!capture_open) {
    capture_open = true;
    CaptureWindow window;
    window.last_shift_cycle = last_shift_cycle;
    window.tp_word = tp_en_edge_;
    window.tp_mode = tp_mode_edge_;
    windows.push_back(window);
  }
  CaptureWindow& window = windows.back();
  if (window.pulses.empty()) check_cube(windows.size() - 1);
  window.pulses.push_back(CapturePulse{int(cycle_ - last_shift_cycle), pulse_a, pulse_b});
  if (window.tp_word != tp_en_edge_ || window.tp_mode != tp_mode_edge_) window.tp_steady = false;
  part.set_test_points(tp_en_edge_, tp_mode_edge_);
  part.capture_edge(pulse_a, pulse_b);
  so_pending_ = true;
  drive_chain_so(Bits512{rng(), rng(), rng(), rng(), rng(), rng(), rng(), rng()});
}

void Harness::check_cube(size_t capture) {
  if (cubes.empty() || capture >= capture_patterns.size()) return;
  const int pattern = capture_patterns[capture];
  auto found = cubes.find(pattern);
  if (found == cubes.end()) return;
  ++cube_windows_checked;
  for (const CareBit& bit : found->second.bits) {
    ++cube_bits_checked;
    if (part.flop(bit.chain, bit.flop) == bit.value) continue;
    if (++cube_bits_missed <= 8)
      error("capture " + std::to_string(capture) + " (run pattern " + std::to_string(pattern) +
            "): care bit on chain " + std::to_string(bit.chain) + " flop " + std::to_string(bit.flop) +
            " loaded " + std::to_string(!bit.value) + ", not " + std::to_string(bit.value));
  }
}

void OtpModel::corrupt_stream_word(const IntervalRecord& record, int word, int bits, int read) {
  const uint32_t addr = record.stream_addr + uint32_t(word);
  data_flip[addr] = bits >= 2 ? 0x0000000100000001ull : 0x0000000000010000ull;
  if (read)
    flip_read[addr] = read;
  else
    flip_read.erase(addr);
}

uint8_t ShiftWindow::constant_groups() const {
  uint8_t groups = 0;
  for (int group = 0; group < kChainGroups; ++group)
    if (!changed_after_first[group]) groups |= uint8_t(1u << group);
  return groups;
}

void Harness::shift_window_record(const Bits512& si) {
  ShiftWindow& window = shift_windows.back();
  window.inputs.push_back(si);
  window.last_shift_cycle = cycle_;
  if (window.shifts == 0) {
    window.first = si;
    window.previous = si;
    window.toggles.push_back(0);
  } else {
    int toggled = 0;
    for (int group = 0; group < kChainGroups; ++group) {
      uint64_t since_previous = si[group] ^ window.previous[group];
      window.changed_after_first[group] |= si[group] ^ window.first[group];
      window.group_toggles[group] += uint64_t(__builtin_popcountll(since_previous));
      toggled += __builtin_popcountll(since_previous);
    }
    window.toggles.push_back(toggled);
    window.previous = si;
  }
  ++window.shifts;
}

void Harness::check_invariants() {
  const uint8_t all_ones = (1u << kNumQPorts) - 1;
  uint8_t reqn = top_->q_reqn;
  if (top_->tap_tdo_en && !tap_hook) error("tap_tdo_en high");
  if (rst_n_ && top_->safe_err_p == top_->safe_err_n) {
    if (equal_error_pair_expected)
      ++equal_error_pair_cycles;
    else
      error("safe_err_p equals safe_err_n");
  }
  if (!rst_n_ && top_->apb_pready) error("apb_pready high in reset");
  if (reqn != 0 && reqn != all_ones) error("q_reqn ports differ");
  if (top_->scan_en && !top_->clamp_en) error("scan_en high without clamp_en");
  if (top_->rh_req && !top_->clamp_en) error("rh_req high without clamp_en");
  if (top_->rh_req && reqn != 0) error("rh_req high with a port awake");

  // Entry order
  if (top_->clamp_en && !prev_clamp_) {
    ++clamp_rise_count;
    // A Q-channel timeout clamps every port, also one that has denied
    bool silent_port = qch_timeout_clamp;
    for (const QPortModel& q : qport) silent_port = silent_port || q.mode == QMode::NO_ANSWER;
    for (int port = 0; port < kNumQPorts; ++port) {
      bool timeout_case = qport[port].mode == QMode::NO_ANSWER || qch_timeout_clamp ||
                          (silent_port && qport[port].deny) ||
                          (clamp_on_timeout_with_deny && qport[port].mode == QMode::DENY);
      if (!timeout_case && !qport[port].accepted)
        error("clamp_en rose before port " + std::to_string(port) + " accepted the request");
    }
    if (reqn != 0) error("clamp_en rose with q_reqn high");
  }

  // Q-channel requests are withdrawn only after an answer
  if (reqn == all_ones && prev_q_reqn_ == 0) wake_cycle = cycle_;
  if (reqn == 0 && prev_q_reqn_ == all_ones) ++quiesce_count;
  if (reqn == all_ones && prev_q_reqn_ == 0) {
    for (int port = 0; port < kNumQPorts; ++port) {
      bool answered = !qport[port].acceptn || qport[port].deny;
      if (!answered && !resetctl.partition_reset && rh_req_rise_count == 0 && rst_n_)
        error("q_reqn rose on port " + std::to_string(port) + " before it answered");
    }
  }

  // Exit order
  if (top_->rh_req && !prev_rh_req_) {
    ++rh_req_rise_count;
    rh_req_rise_cycle = cycle_;
    if (top_->scan_en) error("rh_req rose with scan_en high");
    if (capture_open && !windows.empty() && !allowed_captures.empty()) {
      // A cut train must be a prefix of a configured one
      bool match = false;
      for (const CaptureCfg& cap : allowed_captures) {
        auto expected = capture_schedule(cap, kScanEnK);
        auto& seen = windows.back().pulses;
        if (seen.size() > expected.size()) continue;
        bool same = true;
        for (size_t n = 0; n < seen.size(); ++n)
          same = same && expected[n].offset == seen[n].offset &&
                 expected[n].pulse_a == seen[n].pulse_a && expected[n].pulse_b == seen[n].pulse_b;
        match = match || same;
      }
      if (!match) protocol_error("capture train cut at exit is not a prefix of a configured train");
    }
  }
  if (in_test) {
    if (!top_->clamp_en) error("clamp_en low between the first shift and the handoff");
    if (reqn != 0) error("q_reqn high between the first shift and the handoff");
  }
  if (in_test && rh_req_rise_count && !top_->rh_req && !resetctl.ack && !resetctl.seen_req) {
    in_test = false;
    handoff_done = true;
  }
  if (prev_rh_req_ && !top_->rh_req) rh_req_fall_cycle_ = cycle_;
  if (in_test && reset_release_limit && rh_req_rise_count && !top_->rh_req &&
      cycle_ > rh_req_fall_cycle_ + reset_release_limit)
    in_test = false;

  // Pulses between the exit request and the reset acknowledge
  if (run_shifted_ && rh_req_rise_count && top_->rh_req && !resetctl.ack &&
      (last_pulse_a_cycle == cycle_ || last_pulse_b_cycle == cycle_) &&
      cycle_ > rh_req_rise_cycle)
    error("partition clock pulse after rh_req rose and before rh_ack");
}

}  // namespace uvl
