// Test points at the top level
#include <cstdio>
#include <functional>
#include <memory>
#include <string>

#include "tester.h"
#include "tests.h"

namespace uvl {

namespace {

// Groups of the points declared below
constexpr int kControlGroup = 2;
constexpr int kSecondControlGroup = 4;
constexpr int kObserveGroup = 9;

// Chain positions of a net, spread over chains and flops from first_chain on
std::vector<ChainPosition> spread(int count, int first_chain, int length) {
  std::vector<ChainPosition> inputs;
  for (int n = 0; n < count; ++n)
    inputs.push_back({(first_chain + 37 * n) % kNumChains, (5 * n + first_chain) % length});
  return inputs;
}

// A net of `inputs` flops into target, with a control point that forces
// `forced` of them while the data flop holds 1. Returns the net's index.
int add_control(PartitionConfig& part, int group, int inputs, int forced, int first_chain,
                ChainPosition target, ChainPosition data) {
  part.nets.push_back({spread(inputs, first_chain, part.length), target});
  int net = int(part.nets.size()) - 1;
  part.control_points.push_back({group, net, forced, data});
  return net;
}

// A net that reaches no flop, folded into target by an observe point
int add_observe(PartitionConfig& part, int group, int inputs, int first_chain, ChainPosition target) {
  part.nets.push_back({spread(inputs, first_chain, part.length), {-1, 0}});
  int net = int(part.nets.size()) - 1;
  part.observe_points.push_back({group, net, target});
  return net;
}

PartitionConfig without_points(PartitionConfig part) {
  part.control_points.clear();
  part.observe_points.clear();
  return part;
}

void set_words(RunSpec& spec, const std::vector<uint16_t>& words) {
  for (size_t i = 0; i < spec.records.size(); ++i)
    spec.records[i].tp_word = i < words.size() ? words[i] : 0;
}

std::vector<uint64_t> signatures_with(RunSpec spec, const std::vector<uint16_t>& words) {
  set_words(spec, words);
  return good_signatures(spec.cfg, spec.records, spec.part);
}

int setup_error(const std::string& what) {
  std::printf("ERROR test setup: %s\n", what.c_str());
  return 1;
}

std::string hex_word(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%04x", value);
  return text;
}

// Every capture window saw the word the model applied, with tp_mode high and
// both steady over the train
void expect_capture_words(Harness& h, const std::vector<uint16_t>& words) {
  expect_eq(h, "capture windows against the model's captures", h.windows.size(), words.size());
  int reported = 0;
  for (size_t n = 0; n < h.windows.size() && n < words.size(); ++n) {
    const CaptureWindow& window = h.windows[n];
    if (window.tp_word == words[n] && window.tp_mode && window.tp_steady) continue;
    if (reported++ < 8)
      h.error("capture " + std::to_string(n) + ": tp_en " + hex_word(window.tp_word) + " tp_mode " +
              std::to_string(window.tp_mode) + (window.tp_steady ? "" : " (changed within the train)") +
              ", model applies " + hex_word(words[n]) + " with tp_mode 1");
  }
}

void expect_ports_idle(Harness& h) {
  expect_eq(h, "tp_en after the run", h.tp_en(), 0);
  expect_eq(h, "tp_mode after the run", h.tp_mode(), 0);
  expect_eq(h, "TP_APPLIED after the run", h.read(kRegTpApplied), 0);
}

// Every change of tp_en after START as (rising edge, new word), from 0. The
// tester hook runs after every rising edge, and tester_si is ignored in BIST
// mode.
using WordChanges = std::vector<std::pair<uint64_t, uint16_t>>;

void log_word_changes(Harness& h, WordChanges& changes) {
  h.record_shift_windows = true;
  auto last_word = std::make_shared<uint16_t>(0);
  h.tester = [&h, &changes, last_word](uint64_t cycle, uint8_t) {
    if (!h.start_cycle || cycle <= h.start_cycle) return uint8_t(0);
    if (h.tp_en() != *last_word) {
      *last_word = h.tp_en();
      changes.emplace_back(cycle, *last_word);
    }
    return uint8_t(0);
  };
}

// Each new word one edge before the first shift edge of the window that
// brings it, and 0 again at the exit, after the last shift edge and by the
// rise of rh_req
void expect_word_changes(Harness& h, const WordChanges& changes, const std::vector<uint16_t>& window_words) {
  expect_eq(h, "shift windows against the model's windows", h.shift_windows.size(), window_words.size());
  WordChanges expected;
  uint16_t word = 0;
  for (size_t w = 0; w < window_words.size(); ++w) {
    if (window_words[w] == word) continue;
    word = window_words[w];
    expected.emplace_back(w < h.shift_windows.size() ? h.shift_windows[w].first_shift_cycle - 1 : 0, word);
  }
  const size_t commits = expected.size();
  bool same = changes.size() == commits + (word != 0 ? 1 : 0);
  for (size_t n = 0; same && n < commits; ++n) same = changes[n] == expected[n];
  if (same && word != 0)
    same = changes.back().second == 0 && changes.back().first > h.last_shift_cycle &&
           changes.back().first <= h.rh_req_rise_cycle;
  if (same) return;
  std::string text = "tp_en changes (edge:word)";
  for (auto& change : changes) text += " " + std::to_string(change.first) + ":" + hex_word(change.second);
  text += ", expected";
  for (auto& change : expected) text += " " + std::to_string(change.first) + ":" + hex_word(change.second);
  if (word != 0)
    text += " and then 0x0000 after the last shift edge " + std::to_string(h.last_shift_cycle) + " and by rh_req at " +
            std::to_string(h.rh_req_rise_cycle);
  h.error(text);
}

// One BIST run in a fresh harness, checked against the model, with
// TP_ENABLE written before START where the test gives a value (BIST mode
// must ignore it)
RunPrediction run_spec(const TestContext& t, RunSpec& spec, int& errors, uint32_t expected_result,
                       uint32_t tp_enable = 0) {
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  if (groups_always_on(spec.cfg, spec.records))
    h.error("test setup: groups " + hex_word(groups_always_on(spec.cfg, spec.records)) + " on in every interval");
  h.strict_timing = spec.cfg.retry_limit == 0 && !spec.cfg.diag_en;
  WordChanges changes;
  log_word_changes(h, changes);
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  if (tp_enable && !h.write(kRegTpEnable, tp_enable)) h.error("TP_ENABLE write refused");
  start(h);
  h.wait_run_end(2000000);
  h.ticks(16);
  h.tester = nullptr;
  Log log = read_log(h);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
  expect_prediction(h, log, p);
  expect_idle_outputs(h);
  if (!h.handoff_done && h.rh_req_rise_count) h.error("reset handoff did not complete");
  expect_eq(h, "model result", uint64_t(p.result), expected_result);
  expect_capture_words(h, p.capture_words);
  expect_word_changes(h, changes, p.window_words);
  expect_ports_idle(h);
  if (spec.cfg.diag_en) expect_diag_log(h, p);
  errors += h.errors();
  return p;
}

// A stuck-at 0 on the output of a 12-input AND. Random patterns set the AND
// in about one capture of 4,096, and the control point forces 10 of its
// inputs, so it sets the AND in one capture of eight while it acts.
int test_tp_control_fault(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 16;
  const uint16_t word = 1u << kControlGroup;
  RunSpec spec;
  bool found = false;
  for (int attempt = 0; attempt < 32 && !found; ++attempt) {
    spec = basic_spec(length, 2, patterns, t.seed + uint64_t(attempt));
    int net = add_control(spec.part, kControlGroup, 12, 10, int(rng() % 256),
                          {int(rng() % kNumChains), int(rng() % length)},
                          {int(rng() % kNumChains), int(rng() % length)});
    make_records(spec, rng, true, 0);
    spec.faults = {{Fault::STUCK0, 0, 0, 0, 1 << 30, net}};
    RunSpec enabled = spec;
    set_words(enabled, {0, word});
    good_signatures(enabled.cfg, enabled.records, enabled.part);
    RunPrediction hidden = predict(spec.cfg, spec.records, faulty(spec));
    RunPrediction shown = predict(enabled.cfg, enabled.records, faulty(enabled));
    found = hidden.result == kResultPass && shown.result == kResultFail &&
            shown.class_lo == class_register({kResultPass, kResultFail}, 0);
  }
  if (!found) return setup_error("no net placement that passes without the word and fails with it");
  std::printf("net of 12 flops into chain %d flop %d, control point group %d forcing 10, data chain %d flop %d\n",
              spec.part.nets[0].target.chain, spec.part.nets[0].target.flop, kControlGroup,
              spec.part.control_points[0].data.chain, spec.part.control_points[0].data.flop);

  int errors = 0;
  std::printf("--- words 0, %s: interval 1 fails\n", hex_word(word).c_str());
  RunSpec enabled = spec;
  set_words(enabled, {0, word});
  good_signatures(enabled.cfg, enabled.records, enabled.part);
  run_spec(t, enabled, errors, kResultFail);
  std::printf("--- every word zero: the fault is not seen\n");
  run_spec(t, spec, errors, kResultPass);
  return errors;
}

// A stuck-at 1 on an 8-input AND that reaches no flop, seen only through the
// observe point of its group
int test_tp_observe_fault(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 16, patterns = 8;
  RunSpec spec = basic_spec(length, 2, patterns, t.seed);
  int net = add_observe(spec.part, kObserveGroup, 8, 11, {int(rng() % kNumChains), int(rng() % length)});
  add_control(spec.part, kControlGroup, 4, 4, 200, {300, 3}, {-1, 0});
  make_records(spec, rng, true, 0);
  spec.faults = {{Fault::STUCK1, 0, 0, 0, 1 << 30, net}};
  std::printf("net of 8 flops, observed in chain %d flop %d by group %d\n", spec.part.observe_points[0].target.chain,
              spec.part.observe_points[0].target.flop, kObserveGroup);

  struct Case {
    const char* name;
    std::vector<uint16_t> words;
    uint32_t result;
    uint32_t class_lo;
  };
  const uint16_t others = uint16_t(0xFFFF & ~(1u << kObserveGroup));
  const Case cases[] = {
      {"observe group on in interval 0", {uint16_t(1u << kObserveGroup), 0}, kResultFail,
       class_register({kResultFail, kResultPass}, 0)},
      {"every word zero", {0, 0}, kResultPass, class_register({kResultPass, kResultPass}, 0)},
      {"every other group on in interval 0", {others, 0}, kResultPass,
       class_register({kResultPass, kResultPass}, 0)},
  };
  int errors = 0;
  for (const Case& c : cases) {
    RunSpec run = spec;
    set_words(run, c.words);
    good_signatures(run.cfg, run.records, run.part);
    RunPrediction p = predict(run.cfg, run.records, faulty(run));
    if (p.result != int(c.result) || p.class_lo != c.class_lo)
      return errors + setup_error(std::string("model does not predict the case ") + c.name);
    std::printf("--- %s\n", c.name);
    run_spec(t, run, errors, c.result);
  }
  return errors;
}

// Points in three groups, the two control points acting in every pattern
// whose data flop holds 1, and an observe point on a 2-input AND
void add_three_groups(PartitionConfig& part) {
  add_control(part, 1, 6, 6, 17, {40, 3}, {41, 0});
  add_control(part, kSecondControlGroup, 5, 5, 123, {290, 7}, {-1, 0});
  add_observe(part, 7, 2, 77, {470, 5});
}

// Words that differ per interval, one group on in interval 0 and off in 1
int test_tp_words_per_interval(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 4, 5, t.seed);
  add_three_groups(spec.part);
  make_records(spec, rng, true, 2);
  const std::vector<uint16_t> words = {0x0002, 0x0000, 0x0090, 0x0092};
  const std::vector<uint64_t> zero = signatures_with(spec, {});
  set_words(spec, words);
  const std::vector<uint64_t> with = good_signatures(spec.cfg, spec.records, spec.part);
  for (size_t i = 0; i < words.size(); ++i)
    if ((with[i] != zero[i]) != (words[i] != 0))
      return setup_error("interval " + std::to_string(i) + "'s signature does not follow its word");
  for (size_t i = 0; i < words.size(); ++i)
    std::printf("interval %zu word %s signature %016llx\n", i, hex_word(words[i]).c_str(),
                (unsigned long long)with[i]);

  // TP_ENABLE is the manufacturing word, and BIST mode must ignore it
  int errors = 0;
  RunPrediction p = run_spec(t, spec, errors, kResultPass, 0xFFFF);
  if (p.last_signature != with.back()) errors += setup_error("model's last signature is not interval 3's");
  return errors;
}

// An intermittent fault behind the control point in interval 1's first
// attempt only, passing on the retry that applies word 1 again
int test_tp_retry(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 12, patterns = 6;
  const std::vector<uint16_t> words = {0x0001, uint16_t((1u << kControlGroup) | 0x0100), 0x0004};
  RunSpec spec;
  bool found = false;
  for (int attempt = 0; attempt < 32 && !found; ++attempt) {
    spec = basic_spec(length, 3, patterns, t.seed + uint64_t(attempt));
    spec.cfg.retry_limit = 1;
    int net = add_control(spec.part, kControlGroup, 6, 6, int(rng() % 256),
                          {int(rng() % kNumChains), int(rng() % length)},
                          {int(rng() % kNumChains), int(rng() % length)});
    make_records(spec, rng, true, 0);
    const std::vector<uint64_t> zero = signatures_with(spec, {});
    set_words(spec, words);
    const std::vector<uint64_t> with = good_signatures(spec.cfg, spec.records, spec.part);
    spec.faults = {{Fault::STUCK0, 0, 0, patterns, 2 * patterns - 1, net}};
    RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));
    found = with[1] != zero[1] && p.result == kResultIntermittent && p.retries_reg == 0x4;
  }
  if (!found) return setup_error("no net placement whose fault is intermittent in interval 1");

  int errors = 0;
  RunPrediction p = run_spec(t, spec, errors, kResultIntermittent);
  std::printf("model captures %d, retry of interval 1 from capture %d\n", p.captures, 3 * patterns);
  return errors;
}

// A permanent fault behind the control point, enabled in interval 1 only, and
// the diagnostic re-run of interval 1 with word 1
int test_tp_diag_rerun(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 12, patterns = 8;
  const CaptureCfg single_edge{1, 1, true, 0};
  const uint16_t word = 1u << kControlGroup;
  RunSpec spec;
  RunPrediction model;
  bool found = false;
  for (int attempt = 0; attempt < 32 && !found; ++attempt) {
    spec = basic_spec(length, 2, patterns, t.seed + uint64_t(attempt));
    spec.cfg.diag_en = true;
    int net = add_control(spec.part, kControlGroup, 8, 6, int(rng() % 256),
                          {int(rng() % kNumChains), int(rng() % length)},
                          {int(rng() % kNumChains), int(rng() % length)});
    spec.records.resize(2);
    for (int i = 0; i < 2; ++i) {
      spec.records[size_t(i)].index = i;
      spec.records[size_t(i)].seed = rng() | 1;
      spec.records[size_t(i)].cap = single_edge;
      spec.records[size_t(i)].tp_word = i == 1 ? word : 0;
    }
    make_records(spec, rng, false, 0);
    good_diag_table(spec.cfg, spec.records, spec.part);
    place_tables(spec.records);
    spec.faults = {{Fault::STUCK0, 0, 0, 0, 1 << 30, net}};
    model = predict(spec.cfg, spec.records, faulty(spec));
    found = model.result == kResultFail &&
            model.class_lo == class_register({kResultPass, kResultFail}, 0) &&
            model.diag_run == 0x2 && model.diag_pushes.size() >= 2;
  }
  if (!found) return setup_error("no net placement that fails interval 1 in at least two patterns");

  // The tables must depend on the word, or a re-run with word 0 would pass too
  RunSpec zero = spec;
  set_words(zero, {});
  if (good_diag_words(zero.cfg, zero.records, zero.part) == good_diag_words(spec.cfg, spec.records, spec.part))
    return setup_error("diagnostic words do not depend on the word");
  for (const DiagEntry& entry : model.diag_pushes) std::printf("model push %s\n", entry_text(entry).c_str());

  int errors = 0;
  run_spec(t, spec, errors, kResultFail);
  return errors;
}

uint32_t capture_register(const CaptureCfg& cap) {
  return uint32_t(cap.pulses_a - 1) | uint32_t(cap.pulses_b - 1) << 2 | uint32_t(cap.b_first) << 4 |
         uint32_t(cap.stagger) << 5;
}

// A manufacturing run with TP_ENABLE on two groups, random channel streams and
// the tester checking every slot
int test_tp_mfg(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 1, 12, t.seed);
  spec.cfg.mode = 1;
  spec.cfg.mfg_capture = CaptureCfg{2, 1, false, 1};
  spec.cfg.tp_enable = uint16_t((1u << 1) | (1u << 7));
  add_three_groups(spec.part);
  const SlotFrame frame = mfg_frame(spec.cfg);
  std::vector<uint8_t> tester_si(frame.kind.size());
  for (auto& bits : tester_si) bits = uint8_t(rng());

  ManufacturingPrediction prediction = predict_manufacturing(spec.cfg, MfgConfig{}, spec.part, tester_si);
  RunConfig zero_cfg = spec.cfg;
  zero_cfg.tp_enable = 0;
  if (predict_manufacturing(zero_cfg, MfgConfig{}, spec.part, tester_si).tester_so == prediction.tester_so)
    return setup_error("TP_ENABLE does not change the tester outputs");
  if (prediction.x_reached_outputs) return setup_error("an X reaches tester_so");

  Harness h(t.argc, t.argv, t.seed, spec.part);
  Tester tester(prediction, tester_si);
  WordChanges changes;
  uint16_t last_word = 0;
  h.record_shift_windows = true;
  h.tester = [&](uint64_t cycle, uint8_t so) {
    if (h.start_cycle && cycle > h.start_cycle && h.tp_en() != last_word) {
      last_word = h.tp_en();
      changes.emplace_back(cycle, last_word);
    }
    return tester.edge(cycle, so);
  };
  h.power_on_reset();
  if (!h.write(kRegMode, mode_register(spec.cfg))) h.error("MODE write refused");
  if (!h.write(kRegRun, run_register(spec.cfg))) h.error("RUN write refused");
  if (!h.write(kRegCapture, capture_register(spec.cfg.mfg_capture))) h.error("CAPTURE write refused");
  for (const auto& write : mfg_register_writes(MfgConfig{}))
    if (!h.write(write.first, write.second)) h.error("MFG register write refused");
  if (!h.write(kRegTpEnable, spec.cfg.tp_enable)) h.error("TP_ENABLE write refused");
  expect_eq(h, "TP_ENABLE read back", h.read(kRegTpEnable), spec.cfg.tp_enable);
  expect_eq(h, "TP_APPLIED before the run", h.read(kRegTpApplied), 0);
  start(h);

  // TP_APPLIED and the run lock in the middle of the run
  const int length = spec.cfg.shift_len;
  h.wait_for([&] { return h.windows.size() >= 6; }, 20000, "capture 6");
  expect_eq(h, "TP_APPLIED during the run", h.read(kRegTpApplied), spec.cfg.tp_enable);
  if (h.write(kRegTpEnable, 0)) h.error("TP_ENABLE write accepted during the run");
  expect_eq(h, "TP_ENABLE held by the run lock", h.read(kRegTpEnable), spec.cfg.tp_enable);

  const uint64_t deadline = h.cycle() + 4 * prediction.tester_so.size() + 20000;
  while (h.cycle() < deadline &&
         !(h.rh_req_rise_count && h.handoff_done && (tester.finished() || h.cycle() > h.rh_req_rise_cycle + 2000)))
    h.tick();
  if (h.cycle() >= deadline) h.error("watchdog: manufacturing run did not reach its handoff");
  h.wait_run_end(100000);
  h.ticks(16);
  h.tester = nullptr;
  std::printf("%s\n", tester.report().c_str());
  if (!tester.aligned()) h.error("tester never saw the sync word");
  if (!tester.finished()) h.error("tester strobed only " + std::to_string(tester.strobed()) + " slots");
  if (!tester.mismatches().empty()) h.error("tester_so mismatches, see the tester report");

  Log log = read_log(h);
  expect_eq(h, "RESULT", log.result & (kResultCodeMask | kResultError), kResultComplete);
  expect_eq(h, "CAUSE", log.cause, 0);
  expect_error_pair(h, false);
  expect_eq(h, "shift pulses", h.shifts_this_run, uint64_t(13 * length));
  expect_capture_words(h, std::vector<uint16_t>(12, spec.cfg.tp_enable));
  expect_word_changes(h, changes, std::vector<uint16_t>(13, spec.cfg.tp_enable));
  expect_ports_idle(h);
  expect_eq(h, "TP_ENABLE after the run", h.read(kRegTpEnable), spec.cfg.tp_enable);
  return h.errors();
}

// TP_APPLIED and the port before, during and after a run, and every change
// of tp_en against the shift edges
int test_tp_applied(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 24, intervals = 3, patterns = 6;
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  add_three_groups(spec.part);
  make_records(spec, rng);
  const std::vector<uint16_t> words = {0x1236, 0x0000, 0xF09F};
  set_words(spec, words);
  good_signatures(spec.cfg, spec.records, spec.part);
  RunPrediction p = predict(spec.cfg, spec.records, faulty(spec));

  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.power_on_reset();
  configure(h, spec);
  expect_eq(h, "TP_APPLIED before the run", h.read(kRegTpApplied), 0);

  WordChanges changes;
  log_word_changes(h, changes);
  start(h);
  h.wait_for([&] { return h.clamp_en(); }, 20000, "clamp_en");
  expect_eq(h, "TP_APPLIED in the entry", h.read(kRegTpApplied), 0);

  // Two reads in each interval, away from its first and last window
  for (int i = 0; i < intervals; ++i) {
    for (int capture : {i * patterns + 2, i * patterns + 4}) {
      h.wait_for([&] { return h.windows.size() >= size_t(capture); }, 50000, "capture");
      const uint16_t port = h.tp_en();
      const uint32_t applied = h.read(kRegTpApplied);
      const std::string where = "interval " + std::to_string(i) + " after capture " + std::to_string(capture);
      expect_eq(h, ("TP_APPLIED in " + where).c_str(), applied, words[size_t(i)]);
      expect_eq(h, ("tp_en in " + where).c_str(), port, words[size_t(i)]);
      expect_eq(h, ("tp_mode in " + where).c_str(), h.tp_mode(), 1);
    }
  }

  // The flush window keeps the last interval's word
  const uint64_t flush_middle = uint64_t(intervals * patterns) * length + length / 2;
  h.wait_for([&] { return h.shifts_this_run >= flush_middle; }, 50000, "the middle of the flush window");
  expect_eq(h, "tp_en in the flush window", h.tp_en(), words.back());
  expect_eq(h, "TP_APPLIED in the flush window", h.read(kRegTpApplied), words.back());

  h.wait_run_end(100000);
  h.ticks(16);
  h.tester = nullptr;
  Log log = read_log(h);
  expect_prediction(h, log, p);
  expect_capture_words(h, p.capture_words);
  expect_ports_idle(h);

  expect_word_changes(h, changes, p.window_words);
  return h.errors();
}

// Word 11 with errors. Record 1's word enables a control point that changes
// its signature, so a wrong word fails the compare.
RunSpec word_error_spec(const TestContext& t, std::mt19937_64& rng) {
  RunSpec spec = basic_spec(12, 2, 4, t.seed);
  add_three_groups(spec.part);
  make_records(spec, rng);
  set_words(spec, {0x0010, 0x0002});
  good_signatures(spec.cfg, spec.records, spec.part);
  return spec;
}

int test_tp_word_single_bit(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = word_error_spec(t, rng);
  const uint32_t word0 = kRecordBase + kRecordWordTp, word1 = kRecordBase + kRecordStride + kRecordWordTp;
  RunSpec dropped = spec;
  dropped.records[1].tp_word = 0;
  if (good_signatures(dropped.cfg, dropped.records, dropped.part)[1] == spec.records[1].signature)
    return setup_error("record 1's signature does not depend on its word");

  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  h.otp.data_flip[word1] = uint64_t(1) << 1;              // record 1's group 1 bit
  h.otp.check_flip[word0] = uint8_t(1u << (rng() % 8));   // a check bit of record 0's word
  RunPrediction p = run_and_check(h, spec);
  expect_eq(h, "model result", uint64_t(p.result), kResultPass);
  expect_capture_words(h, p.capture_words);
  uint32_t corrected = uint32_t(h.otp.reads_of[word0] + h.otp.reads_of[word1]);
  expect_eq(h, "reads of word 11 of records 0 and 1", corrected, 2);
  expect_eq(h, "OTP_STATUS corrected count", h.read(kRegOtpStatus) & 0xFFFF, corrected);
  expect_ports_idle(h);
  return h.errors();
}

int test_tp_word_double_bit(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = word_error_spec(t, rng);
  const uint32_t word1 = kRecordBase + kRecordStride + kRecordWordTp;
  Harness h(t.argc, t.argv, t.seed, faulty(spec));
  load_image(h, spec);
  h.otp.data_flip[word1] = (uint64_t(1) << 1) | (uint64_t(1) << 40);
  h.power_on_reset();
  configure(h, spec);
  start(h);
  h.wait_for([&] { return h.rh_req(); }, 50000, "rh_req after the uncorrectable word");
  long long cycles = (long long)(h.rh_req_rise_cycle - h.otp.bad_response_cycle);
  std::printf("uncorrectable word 11 to rh_req %lld cycles\n", cycles);
  if (!h.otp.bad_response_cycle || cycles > 256) h.error("BIST fault to rh_req over 256 cycles");
  expect_stopped_run(h, StopExpect{kResultBistFault, kCauseOtpUncorrectable});

  // No capture ran with a word other than record 0's
  for (size_t n = 0; n < h.windows.size(); ++n)
    if (h.windows[n].tp_word != spec.records[0].tp_word)
      h.error("capture " + std::to_string(n) + " ran with tp_en " + hex_word(h.windows[n].tp_word));
  expect_ports_idle(h);
  return h.errors();
}

// Every word zero: the expected signatures of the partition without points
// hold with the points declared, and both runs end with one signature
int test_tp_zero_words(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  RunSpec spec = basic_spec(16, 3, 5, t.seed);
  spec.part.xs = {{100, 3, 2, 6}};
  add_three_groups(spec.part);
  add_control(spec.part, 12, 10, 10, 301, {60, 9}, {61, 2});
  add_observe(spec.part, 15, 1, 402, {250, 0});

  RunSpec bare = spec;
  bare.part = without_points(spec.part);
  make_records(bare, rng);
  spec.records = bare.records;
  if (signatures_with(spec, {0xFFFF, 0xFFFF, 0xFFFF}) == signatures_with(bare, {}))
    return setup_error("the points change no signature");

  int errors = 0;
  std::printf("--- points declared, every word zero, signatures of the partition without points\n");
  RunPrediction with = run_spec(t, spec, errors, kResultPass);
  std::printf("--- no points declared\n");
  RunPrediction without = run_spec(t, bare, errors, kResultPass);
  if (with.signature != without.signature) errors += setup_error("model signatures differ");
  return errors;
}

// Random sizes, points and words, every group off in at least one interval
int test_tp_random(const TestContext& t) {
  std::mt19937_64 rng(t.seed);
  const int length = 1 + int(rng() % 40);
  const int intervals = 1 + int(rng() % 4);
  const int patterns = 1 + int(rng() % 6);
  RunSpec spec = basic_spec(length, intervals, patterns, t.seed);
  auto position = [&] { return ChainPosition{int(rng() % kNumChains), int(rng() % uint64_t(length))}; };
  const int controls = 1 + int(rng() % 4), observes = int(rng() % 3);
  for (int n = 0; n < controls; ++n) {
    const int inputs = 1 + int(rng() % 8);
    ChainPosition data = rng() & 1 ? position() : ChainPosition{-1, 0};
    add_control(spec.part, int(rng() % 16), inputs, int(rng() % uint64_t(inputs + 1)), int(rng() % kNumChains),
                position(), data);
  }
  for (int n = 0; n < observes; ++n)
    add_observe(spec.part, int(rng() % 16), 1 + int(rng() % 3), int(rng() % kNumChains), position());
  make_records(spec, rng);

  std::vector<uint16_t> words;
  for (int i = 0; i < intervals; ++i) words.push_back(uint16_t(rng()));
  set_words(spec, words);
  const uint16_t always = groups_always_on(spec.cfg, spec.records);
  words[size_t(rng() % uint64_t(intervals))] &= uint16_t(~always);
  set_words(spec, words);
  good_signatures(spec.cfg, spec.records, spec.part);

  std::printf("L %d I %d P %d, %d control and %d observe points, words", length, intervals, patterns, controls,
              observes);
  for (uint16_t word : words) std::printf(" %s", hex_word(word).c_str());
  std::printf("\n");
  int errors = 0;
  run_spec(t, spec, errors, kResultPass);
  return errors;
}

const bool registered = register_tests({
    {"tp_control_fault", test_tp_control_fault},
    {"tp_observe_fault", test_tp_observe_fault},
    {"tp_words_per_interval", test_tp_words_per_interval},
    {"tp_retry", test_tp_retry},
    {"tp_diag_rerun", test_tp_diag_rerun},
    {"tp_mfg", test_tp_mfg},
    {"tp_applied", test_tp_applied},
    {"tp_word_single_bit", test_tp_word_single_bit},
    {"tp_word_double_bit", test_tp_word_double_bit},
    {"tp_zero_words", test_tp_zero_words},
    {"tp_random", test_tp_random},
});

}  // namespace

}  // namespace uvl
