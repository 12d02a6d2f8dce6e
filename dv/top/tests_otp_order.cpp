// OTP reads across runs and the order of reads within a run
#include <algorithm>
#include <cstdio>
#include <deque>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vuvl_top.h"
#include "tests.h"

namespace uvl {

namespace {

// Reads lost across runs

constexpr uint32_t kShortWdogOtp = 100;
constexpr uint32_t kLongWdogOtp = 1024;
constexpr uint64_t kStartSlack = 8;
constexpr uint64_t kExitLimit = 256;
// Cycle watchdog of each run, so that a hang fails at once
constexpr uint64_t kRunCycles = 20000;
constexpr uint32_t kFourthRead = kRecordBase + 2;  // record 0 word 2

RunSpec small_spec(uint64_t seed, std::mt19937_64& rng) {
  RunSpec spec = basic_spec(4, 1, 2, seed);
  spec.wdog_otp = kShortWdogOtp;
  make_records(spec, rng);
  return spec;
}

int read_position(const Harness& h, uint32_t addr) {
  auto found = std::find(h.otp.read_order.begin(), h.otp.read_order.end(), addr);
  return found == h.otp.read_order.end() ? -1 : int(found - h.otp.read_order.begin()) + 1;
}

// First run, whose read of lost is not answered: an OTP timeout WDOG_OTP
// cycles after the request and the exit. Returns the request cycle, 0 when
// the read never came.
uint64_t first_run_times_out(Harness& h, const RunSpec& spec, uint32_t lost) {
  h.otp.latency = 1;
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.cycle_limit = h.cycle() + kRunCycles;
  if (!h.wait_for([&] { return h.otp.reads_of[lost] > 0; }, 2000, "read of the lost word")) return 0;
  const uint64_t request = h.cycle();
  std::printf("first run: read %d (0x%04x) at cycle %llu is not answered\n", read_position(h, lost), lost,
              (unsigned long long)request);
  if (h.wait_for([&] { return h.rh_req(); }, kShortWdogOtp + kExitLimit + 16, "rh_req after the OTP timeout")) {
    const long long cycles = (long long)(h.rh_req_rise_cycle - request);
    std::printf("first run: rh_req %lld cycles after the request\n", cycles);
    if (cycles < kShortWdogOtp) h.error("first run: OTP timeout before WDOG_OTP cycles");
    if (cycles > kShortWdogOtp + kExitLimit) h.error("first run: OTP timeout to rh_req over 256 cycles");
  }
  StopExpect stop{kResultBistFault, kCauseOtpTimeout};
  stop.shifted = false;
  stop.max_cycles = 4000;
  expect_stopped_run(h, stop);
  return request;
}

// LOG_CLEAR, WDOG_OTP back to 1024 and START
void start_second_run(Harness& h, RunSpec& spec) {
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  spec.wdog_otp = kLongWdogOtp;
  configure(h, spec);
  start(h);
  h.cycle_limit = h.cycle() + kRunCycles;
}

// The second run ends as the model predicts, with the harness's checks of
// the handoff
void expect_second_run_passes(Harness& h, const RunSpec& spec) {
  const RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  h.wait_run_end(kRunCycles - 1000);
  h.ticks(16);
  expect_prediction(h, read_log(h), p);
  expect_eq(h, "model result of the second run", p.result, kResultPass);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("second run: reset handoff did not complete");
  if (h.otp.read_order.empty() || h.otp.read_order.front() != 0)
    h.error("second run: the first read is not its own header read");
}

// The lost read is never answered. The second run issues no read and times
// out WDOG_OTP cycles after its START, then leaves through the exit.
int run_lost_read(const TestContext& t, uint32_t lost) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = small_spec(t.seed, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.silent.insert(lost);
  if (!first_run_times_out(h, spec, lost)) return h.errors();

  start_second_run(h, spec);
  const uint64_t start_cycle = h.start_cycle;
  if (h.wait_for([&] { return h.rh_req(); }, kLongWdogOtp + kStartSlack + kExitLimit,
                 "rh_req of the second run's OTP timeout")) {
    const long long cycles = (long long)(h.rh_req_rise_cycle - start_cycle);
    std::printf("second run: rh_req %lld cycles after START\n", cycles);
    if (cycles < kLongWdogOtp) h.error("second run: OTP timeout before WDOG_OTP cycles from START");
  }
  StopExpect stop{kResultBistFault, kCauseOtpTimeout};
  stop.shifted = false;
  stop.max_cycles = 4000;
  expect_stopped_run(h, stop);
  expect_eq(h, "OTP reads of the second run", h.otp.read_order.size(), 0);
  return h.errors();
}

int test_otp_lost_header(const TestContext& t) { return run_lost_read(t, 0); }

int test_otp_lost_record_word(const TestContext& t) { return run_lost_read(t, kFourthRead); }

// The lost read is answered while the second run waits, answer cycles after
// its request but no sooner than soonest cycles after the second START. The
// second run drops that answer, reads its own header and passes.
int run_lost_read_late(const TestContext& t, uint64_t answer_after_request, uint64_t soonest) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = small_spec(t.seed, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.latency_of[kFourthRead] = 1 << 30;  // answered by hand below
  const uint64_t request = first_run_times_out(h, spec, kFourthRead);
  if (!request) return h.errors();

  start_second_run(h, spec);
  h.otp.latency_of.erase(kFourthRead);
  if (!h.otp.busy || h.otp.pending_addr != kFourthRead || !h.otp.read_order.empty()) {
    h.error("the lost read is not the one outstanding at the second START");
    return h.errors();
  }
  const uint64_t answer = std::max(request + answer_after_request, h.start_cycle + soonest);
  h.otp.countdown = int(answer - h.cycle());
  std::printf("lost read answered at cycle %llu, %llu cycles after its request and %llu after START\n",
              (unsigned long long)answer, (unsigned long long)(answer - request),
              (unsigned long long)(answer - h.start_cycle));
  expect_second_run_passes(h, spec);
  return h.errors();
}

int test_otp_lost_read_late(const TestContext& t) { return run_lost_read_late(t, 300, 32); }

// Answered 32 cycles before the second run's own bound, long after the
// first run's bound for that read
int test_otp_lost_read_near_bound(const TestContext& t) { return run_lost_read_late(t, 0, kLongWdogOtp - 32); }

// First run, aborted once clamp_en rises while the read of record 0 word 2 is
// outstanding. The caller makes the OTP slow or silent on that word. Returns
// the request cycle of that read, 0 when the case was not reached.
uint64_t abort_with_read_outstanding(Harness& h, const RunSpec& spec) {
  h.otp.latency = 1;
  begin(h, spec);
  h.cycle_limit = h.cycle() + kRunCycles;
  if (!h.wait_for([&] { return h.otp.reads_of[kFourthRead] > 0; }, 2000, "read of the slow word")) return 0;
  const uint64_t request = h.cycle();
  h.otp.latency_of.erase(kFourthRead);
  if (!h.wait_for([&] { return h.clamp_en(); }, 400, "clamp_en")) return 0;
  if (h.apb(true, kRegCtrl, kCtrlAbort).slverr) h.error("ABORT refused");
  StopExpect stop{kResultAborted, kCauseAbort};
  stop.shifted = false;
  stop.max_cycles = 2000;
  expect_stopped_run(h, stop);
  return request;
}

// An ABORT while a read is outstanding that the OTP answers 600 cycles after
// its request, within WDOG_OTP. The next run starts at once, waits for that
// answer, drops it and passes with no OTP timeout.
int test_otp_abort_read_outstanding(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = small_spec(t.seed, rng);
  spec.wdog_otp = kLongWdogOtp;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.latency_of[kFourthRead] = 600;
  const uint64_t request = abort_with_read_outstanding(h, spec);
  if (!request) return h.errors();

  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  start(h);
  h.cycle_limit = h.cycle() + kRunCycles;
  std::printf("slow read requested at cycle %llu, next START at %llu\n", (unsigned long long)request,
              (unsigned long long)h.start_cycle);
  if (!h.otp.busy || h.otp.pending_addr != kFourthRead)
    h.error("the slow read was answered before the next START, so the case was not reached");
  expect_second_run_passes(h, spec);
  return h.errors();
}

// Read of an aborted run that the OTP drops, with its own WDOG_OTP bound near
// the next START. A run that starts before that read times out must wait its
// own WDOG_OTP from START: cause 5 no sooner than START + WDOG_OTP less the 16
// cycles that the watchdog registers leave to the block's own part of a wait,
// no later than 16 cycles after it, and rh_req within the exit's 256 cycles
// of the cause. START takes effect at the access edge of its APB write, two
// edges after the write begins, and the request is counted at the edge that
// sees otp_req.
constexpr int kSweepReach = 8;
// Leaves room for the first run's exit, its log read and LOG_CLEAR before the
// earliest START of the sweep
constexpr uint32_t kSweepWdogOtp = 200;
constexpr uint64_t kWdogAllowance = 16;
constexpr uint64_t kApbEdges = 2;

struct SweepResult {
  int offset = 0;
  uint64_t start_edge = 0;
  uint64_t idle_error_cycle = 0;  // last rise of the error pair before START
  bool error_before_start = false;  // the pair as START's access edge sees it
  uint64_t error_cycle = 0;       // first rise from the START edge on
  uint64_t rh_req_cycle = 0;
  bool started = false;
  int errors = 0;
};

// A START refused because the lost read timed out with no run active just
// before it. That timeout is a BIST fault outside a run, and the log it fills
// refuses START, so it stands when it comes within the allowance of the
// read's own bound.
SweepResult run_carried_start(const TestContext& t, int offset) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = small_spec(t.seed, rng);
  spec.wdog_otp = kSweepWdogOtp;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.silent.insert(kFourthRead);
  SweepResult result;
  result.offset = offset;
  std::printf("--- offset %+d\n", offset);

  // Run 1 aborted with the read lost
  const uint64_t request = abort_with_read_outstanding(h, spec);
  if (!request) {
    result.errors = h.errors();
    return result;
  }
  if (h.otp.read_order.empty() || h.otp.read_order.back() != kFourthRead)
    h.error("first run: a read was issued after the lost one");
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR refused");
  expect_error_pair(h, false);

  // LOG_CLEAR and START back to back, START at the bound plus offset
  const uint64_t bound = request + spec.wdog_otp;
  result.start_edge = uint64_t((long long)bound + offset);
  if (h.cycle() + 2 * kApbEdges > result.start_edge) {
    h.error("test setup: the first run and LOG_CLEAR end at cycle " + std::to_string(h.cycle()) +
            ", too late for a START edge at " + std::to_string(result.start_edge));
    result.errors = h.errors();
    return result;
  }
  bool error_seen = false;
  h.cycle_watch = [&] {
    const bool error = h.safe_err_p() || !h.safe_err_n();
    if (error && !error_seen) {
      if (h.cycle() < result.start_edge) result.idle_error_cycle = h.cycle();
      else if (!result.error_cycle) result.error_cycle = h.cycle();
    }
    if (h.cycle() + 1 == result.start_edge) result.error_before_start = error;
    error_seen = error;
  };
  h.ticks(int(result.start_edge - 2 * kApbEdges - h.cycle()));
  if (!h.write(kRegCtrl, kCtrlLogClear)) h.error("LOG_CLEAR before START refused");
  h.begin_run();
  result.started = h.write(kRegCtrl, kCtrlStart);
  h.cycle_limit = h.cycle() + kRunCycles;
  if (h.cycle() != result.start_edge) h.error("test setup: START edge not at the planned cycle");
  std::printf("lost read at %llu, its bound at %llu, START edge at %llu\n", (unsigned long long)request,
              (unsigned long long)bound, (unsigned long long)result.start_edge);
  if (result.idle_error_cycle)
    std::printf("error pair set with no run active at %llu (bound %+lld), %s at the START edge\n",
                (unsigned long long)result.idle_error_cycle, (long long)result.idle_error_cycle - (long long)bound,
                result.error_before_start ? "still set" : "cleared");
  // The lost read is not timed between runs, so nothing is logged there and
  // the START is taken
  if (result.idle_error_cycle) h.error("OTP timeout logged with no run active");
  if (!result.started) {
    h.error("START refused with the log clear");
    h.cycle_watch = nullptr;
    result.errors = h.errors();
    return result;
  }

  // Run 2 ends with cause 5 through the exit, with no read of its own
  StopExpect stop{kResultBistFault, kCauseOtpTimeout};
  stop.shifted = false;
  stop.max_cycles = 4000;
  expect_stopped_run(h, stop);
  h.cycle_watch = nullptr;
  expect_eq(h, "OTP reads of the second run", h.otp.read_order.size(), 0);
  result.rh_req_cycle = h.rh_req_rise_count ? h.rh_req_rise_cycle : 0;

  const uint64_t earliest = result.start_edge + spec.wdog_otp - kWdogAllowance;
  const uint64_t latest = result.start_edge + spec.wdog_otp + kWdogAllowance;
  const long long from_start = (long long)result.error_cycle - (long long)result.start_edge;
  std::printf("error pair at %llu (START %+lld), rh_req at %llu, expected error pair in [%llu, %llu] and "
              "rh_req by %llu\n",
              (unsigned long long)result.error_cycle, from_start, (unsigned long long)result.rh_req_cycle,
              (unsigned long long)earliest, (unsigned long long)latest, (unsigned long long)(latest + kExitLimit));
  if (result.error_before_start) h.error("second run: START accepted with the error pair set");
  if (!result.error_cycle) {
    h.error("second run: the error pair never showed the OTP timeout");
  } else if (result.error_cycle < earliest) {
    h.error("second run: OTP timeout " + std::to_string(from_start) + " cycles after START, before WDOG_OTP");
  } else if (result.error_cycle > latest) {
    h.error("second run: OTP timeout " + std::to_string(from_start) + " cycles after START, after WDOG_OTP");
  }
  if (result.rh_req_cycle && result.error_cycle && result.rh_req_cycle > result.error_cycle + kExitLimit)
    h.error("second run: rh_req more than 256 cycles after the OTP timeout");
  result.errors = h.errors();
  return result;
}

// Run 2's START edge at every cycle from 8 before to 8 after the lost read's
// own WDOG_OTP bound, one fresh pair of runs per offset
int test_otp_carried_start_sweep(const TestContext& t) {
  std::vector<SweepResult> results;
  for (int offset = -kSweepReach; offset <= kSweepReach; ++offset) {
    try {
      results.push_back(run_carried_start(t, offset));
    } catch (const std::runtime_error& failure) {
      std::printf("offset %+d stopped: %s\n", offset, failure.what());
      SweepResult stopped;
      stopped.offset = offset;
      stopped.errors = 1;
      results.push_back(stopped);
    }
  }

  std::printf("offset, START edge, START, error pair between runs from the bound, error pair and rh_req from "
              "START, errors\n");
  int errors = 0;
  for (const SweepResult& result : results) {
    auto after = [](uint64_t cycle, uint64_t from) {
      return cycle ? std::to_string((long long)cycle - (long long)from) : std::string("none");
    };
    const uint64_t bound = result.start_edge - uint64_t((long long)result.offset);
    std::printf("sweep %+d %llu %s %s %s %s %d\n", result.offset, (unsigned long long)result.start_edge,
                result.started ? "accepted" : "refused", after(result.idle_error_cycle, bound).c_str(),
                after(result.error_cycle, result.start_edge).c_str(),
                after(result.rh_req_cycle, result.start_edge).c_str(), result.errors);
    errors += result.errors;
  }
  return errors;
}

// Order of the reads within a run

enum class WordKind { kHeader, kRecord, kOverride, kDiag, kStream, kOther };

struct WordUse {
  WordKind kind = WordKind::kOther;
  int interval = -1;
  int index = -1;  // record word, override entry, diagnostic pattern or stream word
};

WordUse classify(const RunSpec& spec, uint32_t addr) {
  const int record_words = image_version(spec.records) == kHeaderVersionTopup ? kRecordWordsTopup : kRecordWords;
  const int patterns = spec.cfg.pattern_last + 1;
  if (addr == 0) return WordUse{WordKind::kHeader, -1, 0};
  for (const IntervalRecord& record : spec.records) {
    const int i = record.index;
    const uint32_t base = kRecordBase + kRecordStride * uint32_t(i);
    if (addr >= base && addr < base + uint32_t(record_words)) return WordUse{WordKind::kRecord, i, int(addr - base)};
    const uint32_t entries = uint32_t(override_entries(record));
    if (entries && addr >= record.override_addr && addr < record.override_addr + 2 * entries)
      return WordUse{WordKind::kOverride, i, int(addr - record.override_addr) / 2};
    if (record.diag_addr && addr >= record.diag_addr && addr < record.diag_addr + uint32_t(patterns))
      return WordUse{WordKind::kDiag, i, int(addr - record.diag_addr)};
    const uint32_t stream = uint32_t(stream_length(record));
    if (record.topup() && addr >= record.stream_addr && addr < record.stream_addr + stream)
      return WordUse{WordKind::kStream, i, int(addr - record.stream_addr)};
  }
  return WordUse{};
}

const char* kind_letter(WordKind kind) {
  switch (kind) {
    case WordKind::kHeader: return "H";
    case WordKind::kRecord: return "R";
    case WordKind::kOverride: return "O";
    case WordKind::kDiag: return "D";
    case WordKind::kStream: return "S";
    default: return "?";
  }
}

// Words each window needs, from the model's window sequence. Window x loads
// run pattern capture_patterns[x] and unloads what window x-1 loaded, except
// window 0 and the first window of a re-run, whose unloads are invalid. A
// re-run's unloads need the diagnostic word as well. Each interval's record
// is needed by the window that loads its pattern 0.
struct Demand {
  uint32_t addr;
  int window;
  bool record;
  bool first_pass;  // a record read of the first attempt, wanted from START
  bool met = false;
};

std::vector<Demand> window_demands(const RunSpec& spec, const RunPrediction& p) {
  const int patterns = spec.cfg.pattern_last + 1;
  const int record_words = image_version(spec.records) == kHeaderVersionTopup ? kRecordWordsTopup : kRecordWords;
  std::vector<Demand> demands;
  std::vector<bool> loaded(spec.records.size(), false);
  std::vector<int> reruns = p.diag_rerun_windows;
  const int windows = int(p.capture_patterns.size()) + 1;
  for (int x = 0; x < windows; ++x) {
    if (x < int(p.capture_patterns.size()) && p.capture_patterns[size_t(x)] % patterns == 0) {
      const int interval = p.capture_patterns[size_t(x)] / patterns;
      const uint32_t base = kRecordBase + kRecordStride * uint32_t(interval);
      for (int word = 0; word < record_words; ++word)
        demands.push_back(Demand{base + uint32_t(word), x, true, !loaded[size_t(interval)]});
      loaded[size_t(interval)] = true;
    }
    const bool rerun_start = std::count(reruns.begin(), reruns.end(), x) > 0;
    if (x == 0 || rerun_start) continue;
    const int unload = p.capture_patterns[size_t(x - 1)];
    const int interval = unload / patterns, pattern = unload % patterns;
    const IntervalRecord& record = spec.records[size_t(interval)];
    bool rerun = false;
    for (int first : reruns) rerun = rerun || (x > first && x <= first + patterns);
    for (int e = 0; e < override_entries(record) && e < int(record.overrides.size()); ++e) {
      if (record.overrides[size_t(e)].pattern != pattern) continue;
      demands.push_back(Demand{record.override_addr + 2 * uint32_t(e), x, false, false});
      demands.push_back(Demand{record.override_addr + 2 * uint32_t(e) + 1, x, false, false});
    }
    if (rerun && record.diag_addr) demands.push_back(Demand{record.diag_addr + uint32_t(pattern), x, false, false});
  }
  std::stable_sort(demands.begin(), demands.end(),
                   [](const Demand& a, const Demand& b) { return a.window < b.window; });
  return demands;
}

struct OtpRead {
  uint32_t addr;
  uint64_t request;     // cycle in which otp_req is high
  uint64_t answer = 0;  // cycle in which otp_rvalid is high
  int window;           // window in progress at the request
};

// Reader log and the checks made as the reads come. The reader must keep
// the words of the next window ahead of every record word, and must not rest
// after a response while such a word or a first-attempt record word is unread.
struct ReadWatch {
  Harness& h;
  const RunSpec& spec;
  std::vector<Demand> demands;
  std::vector<OtpRead> reads;
  std::map<uint32_t, std::deque<size_t>> open;  // unmet demands of each address, by window
  bool check_order = true;
  bool check_spacing = false;
  int order_errors = 0;
  int idle_errors = 0;
  int early_records = 0;  // record words read ahead of a table word of an earlier window
  bool due_after_answer = false;
  uint64_t last_answer = 0;

  ReadWatch(Harness& harness, const RunSpec& run_spec, const RunPrediction& p)
      : h(harness), spec(run_spec), demands(window_demands(run_spec, p)) {
    for (size_t n = 0; n < demands.size(); ++n) open[demands[n].addr].push_back(n);
  }

  // Captures seen so far, less one while a capture train runs: the window in
  // progress, or the last one during a wait before the next
  int window_now() const { return int(h.windows.size()) - (h.capture_open ? 1 : 0); }

  // The first unmet table word (override or diagnostic) of a window up to last
  const Demand* table_word_unread(int last) const {
    for (const Demand& demand : demands) {
      if (demand.window > last) break;
      if (!demand.record && !demand.met) return &demand;
    }
    return nullptr;
  }

  bool first_pass_record_unread() const {
    for (const Demand& demand : demands)
      if (demand.record && demand.first_pass && !demand.met) return true;
    return false;
  }

  // Words the reader has to fetch now
  bool work_pending() const {
    return first_pass_record_unread() || table_word_unread(std::max(window_now(), 0) + 1) != nullptr;
  }

  void on_request(uint32_t addr, uint64_t cycle) {
    const int window = window_now();

    // Which demand the read meets, and the order rule for record words
    int need = 1 << 30;
    auto queue = open.find(addr);
    if (queue != open.end() && !queue->second.empty()) {
      Demand& demand = demands[queue->second.front()];
      queue->second.pop_front();
      demand.met = true;
      need = demand.window;
    }
    // Reading a record word while a table word of an earlier window is
    // unread is allowed once the next window's table words are in, because
    // the table staging may be full. Such reads are only counted.
    if (classify(spec, addr).kind == WordKind::kRecord && need < (1 << 30) && table_word_unread(need - 1))
      ++early_records;
    if (check_order && classify(spec, addr).kind == WordKind::kRecord) {
      const Demand* unread = table_word_unread(std::min(std::max(window, 0) + 1, need));
      if (unread && ++order_errors <= 8) {
        const WordUse record = classify(spec, addr), table = classify(spec, unread->addr);
        h.error("record " + std::to_string(record.interval) + " word " + std::to_string(record.index) +
                " read in window " + std::to_string(window) + " while " +
                (table.kind == WordKind::kDiag ? "diagnostic word " : "override entry ") +
                std::to_string(table.index) + " of interval " + std::to_string(table.interval) +
                ", needed by window " + std::to_string(unread->window) + ", is unread");
      }
    }
    reads.push_back(OtpRead{addr, cycle, 0, window});
  }

  void on_answer(uint64_t cycle) {
    if (!reads.empty()) reads.back().answer = cycle;
    last_answer = cycle;
    due_after_answer = work_pending();
  }

  // Called once a cycle, after the falling edge, with the outputs and the
  // response that the next rising edge sees
  void step() {
    const uint64_t cycle = h.cycle();
    const bool request = h.pins().otp_req;
    if (due_after_answer && cycle == last_answer + 1) {
      if (!request && check_spacing && ++idle_errors <= 8)
        h.error("no OTP read in the cycle after the response of cycle " + std::to_string(last_answer) +
                " while words were due");
      due_after_answer = false;
    }
    if (request) on_request(uint32_t(h.pins().otp_addr) & 0xFFFF, cycle);
    if (h.pins().otp_rvalid) on_answer(cycle);
  }

  // Every read with its cycles, then the spacing of the requests
  void report() const {
    std::printf("OTP reads: request, answer, address, word, window in progress\n");
    std::map<uint64_t, int> spacing;
    for (size_t n = 0; n < reads.size(); ++n) {
      const OtpRead& read = reads[n];
      const WordUse use = classify(spec, read.addr);
      std::printf("read %zu: %llu %llu 0x%04x %s%d.%d %d\n", n, (unsigned long long)read.request,
                  (unsigned long long)read.answer, read.addr, kind_letter(use.kind), std::max(use.interval, 0),
                  use.index, read.window);
      if (n) ++spacing[read.request - reads[n - 1].request];
    }
    std::string text;
    for (const auto& [cycles, count] : spacing) text += " " + std::to_string(cycles) + ":" + std::to_string(count);
    std::printf("%zu reads, %d order errors, %d idle errors, request spacing (cycles:reads)%s\n", reads.size(),
                order_errors, idle_errors, text.c_str());
    std::printf("record words read ahead of a table word of an earlier window: %d\n", early_records);
    int unmet = 0;
    for (const Demand& demand : demands) unmet += demand.met ? 0 : 1;
    if (unmet) h.error(std::to_string(unmet) + " needed words were never read");
  }
};

// Capture x ends window x, which loads p.capture_patterns[x], and the next
// shift starts window x+1. Windows 2 to P-1 of the first attempt of every
// interval must neither wait before their first shift nor inside. A re-run's
// windows may wait. The shifts of a window cut by a re-run order fall
// between two captures, so the harness's own window split is not used here.
void expect_steady_windows(Harness& h, const RunSpec& spec, const RunPrediction& p) {
  const int patterns = spec.cfg.pattern_last + 1, length = spec.cfg.shift_len;
  expect_eq(h, "capture windows", h.windows.size(), p.capture_patterns.size());
  if (h.windows.size() != p.capture_patterns.size()) return;
  auto distance_after = [&](size_t x) {
    return capture_distance(spec.records[size_t(p.capture_patterns[x] / patterns)].cap, 0, kScanEnK);
  };
  std::string waits;
  for (size_t x = 0; x < h.windows.size(); ++x)
    waits += " " + std::to_string(h.windows[x].next_shift_offset - distance_after(x));
  std::printf("wait before each window from window 1:%s\n", waits.c_str());

  std::map<int, size_t> first_window;  // run pattern, first window that loads it
  for (size_t x = 0; x < p.capture_patterns.size(); ++x) first_window.emplace(p.capture_patterns[x], x);
  for (int interval = 0; interval <= spec.cfg.interval_last; ++interval) {
    for (int pattern = 2; pattern < patterns; ++pattern) {
      const size_t x = first_window[interval * patterns + pattern];
      const CaptureWindow& before = h.windows[x - 1];
      const long long wait = before.next_shift_offset - distance_after(x - 1);
      const long long span = (long long)(h.windows[x].last_shift_cycle - before.last_shift_cycle) -
                             before.next_shift_offset;
      const std::string name = "window " + std::to_string(pattern) + " of interval " + std::to_string(interval) +
                               " (run window " + std::to_string(x) + ")";
      if (wait != 0) h.error(name + " waited " + std::to_string(wait) + " cycles before its first shift");
      if (span != 4 * (length - 1))
        h.error(name + " waited " + std::to_string(span - 4 * (length - 1)) + " cycles inside");
    }
  }
}

// A fault that makes interval 0 fail and leaves interval 1 passing
bool pick_interval0_fault(RunSpec& spec, std::mt19937_64& rng) {
  const int patterns = spec.cfg.pattern_last + 1;
  for (int attempt = 0; attempt < 256; ++attempt) {
    spec.faults = {Fault{Fault::Kind(rng() % 2), int(rng() % kNumChains), int(rng() % spec.cfg.shift_len), 0,
                         patterns - 1}};
    const RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    if (p.interval_class[0] == kResultFail && p.interval_class[1] == kResultPass && !p.x_reached_misr) return true;
  }
  spec.faults.clear();
  return false;
}

// BIST at L = 200, two intervals of eight patterns, eight override entries
// for every pattern and an OTP answering 46 cycles after each request. With
// diagnostics, interval 0 fails and is re-run with its diagnostic table.
int run_read_order(const TestContext& t, bool diagnostics) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 8, intervals = 2, length = 200;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  spec.cfg.diag_en = diagnostics;
  make_records(spec, rng, true, 0);
  for (IntervalRecord& record : spec.records) {
    record.cap = CaptureCfg{};
    record.overrides = random_override_table(kChainGroups * patterns, spec.cfg.pattern_last, rng);
  }
  if (diagnostics) good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  const bool fault_found = !diagnostics || pick_interval0_fault(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!fault_found) {
    h.error("no fault found that fails interval 0 alone");
    return h.errors();
  }
  h.strict_timing = false;
  h.otp.latency = 46;
  h.cycle_limit = 200000;

  const RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_eq(h, "model result", p.result, diagnostics ? kResultFail : kResultPass);
  if (diagnostics) expect_eq(h, "re-runs in the model", p.diag_rerun_windows.size(), 1);
  for (int window : p.diag_rerun_windows) std::printf("re-run of interval 0 from window %d\n", window);
  ReadWatch watch(h, spec, p);
  h.cycle_watch = [&] { watch.step(); };
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(100000);
  h.ticks(16);
  h.cycle_watch = nullptr;
  const Log log = read_log(h);
  expect_prediction(h, log, p);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("reset handoff did not complete");
  if (diagnostics) expect_diag_log(h, p);
  watch.report();
  expect_steady_windows(h, spec, p);
  return h.errors();
}

int test_otp_order_overrides(const TestContext& t) { return run_read_order(t, false); }

int test_otp_order_diag(const TestContext& t) { return run_read_order(t, true); }

// Short windows keep the reader behind from START to the last table word, so
// every read but the first must follow the previous response by one cycle:
// record, override and diagnostic words, through a re-run of interval 0.
int test_otp_read_spacing(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int patterns = 4, intervals = 2, length = 8;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  spec.cfg.diag_en = true;
  make_records(spec, rng, true, 0);
  for (IntervalRecord& record : spec.records)
    record.overrides = random_override_table(4 * patterns, spec.cfg.pattern_last, rng);
  good_diag_table(spec.cfg, spec.records, spec.part);
  place_tables(spec.records);
  good_signatures(spec.cfg, spec.records, spec.part);
  const bool fault_found = pick_interval0_fault(spec, rng);
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (!fault_found) {
    h.error("no fault found that fails interval 0 alone");
    return h.errors();
  }
  h.strict_timing = false;
  h.otp.latency = 46;
  h.cycle_limit = 100000;

  const RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_eq(h, "re-runs in the model", p.diag_rerun_windows.size(), 1);
  ReadWatch watch(h, spec, p);
  watch.check_order = false;
  watch.check_spacing = true;
  h.cycle_watch = [&] { watch.step(); };
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_run_end(60000);
  h.ticks(16);
  h.cycle_watch = nullptr;
  expect_prediction(h, read_log(h), p);
  expect_idle_outputs(h);
  expect_diag_log(h, p);
  watch.report();
  return h.errors();
}

const bool registered = register_tests({
    {"otp_lost_header", test_otp_lost_header},
    {"otp_lost_record_word", test_otp_lost_record_word},
    {"otp_lost_read_late", test_otp_lost_read_late},
    {"otp_lost_read_near_bound", test_otp_lost_read_near_bound},
    {"otp_abort_read_outstanding", test_otp_abort_read_outstanding},
    {"otp_carried_start_sweep", test_otp_carried_start_sweep},
    {"otp_order_overrides", test_otp_order_overrides},
    {"otp_order_diag", test_otp_order_diag},
    {"otp_read_spacing", test_otp_read_spacing},
});

}  // namespace

}  // namespace uvl
