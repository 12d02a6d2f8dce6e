// Replays a unit's recorded inputs into its netlist with one fault at a time
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "Vuvl_selffault_replay.h"
#include "verilated.h"

namespace {

int selected_site = -1;
int selected_value = 0;

using Words = std::vector<uint32_t>;

// Hex digits, most significant first, into 32-bit words, least significant first
Words parse_hex(const std::string& text, size_t words) {
  Words value(words, 0);
  size_t bit = 0;
  for (size_t n = text.size(); n-- > 0 && bit < 32 * words; bit += 4) {
    char digit = text[n];
    uint32_t nibble = digit <= '9' ? uint32_t(digit - '0') : uint32_t((digit | 0x20) - 'a' + 10);
    value[bit / 32] |= nibble << (bit % 32);
  }
  return value;
}

template <typename Port>
void set_port(Port& port, const Words& value) {
  if constexpr (sizeof(Port) <= 8) {
    uint64_t word = value[0];
    if (value.size() > 1) word |= uint64_t(value[1]) << 32;
    port = Port(word);
  } else {
    for (size_t n = 0; n < value.size(); ++n) port[n] = value[n];
  }
}

template <typename Port>
bool port_equals(const Port& port, const Words& value, int width) {
  if constexpr (sizeof(Port) <= 8) {
    uint64_t word = value[0];
    if (value.size() > 1) word |= uint64_t(value[1]) << 32;
    uint64_t mask = width >= 64 ? ~0ull : (1ull << width) - 1;
    return (uint64_t(port) & mask) == (word & mask);
  } else {
    for (size_t n = 0; n < value.size(); ++n) {
      int left = width - int(32 * n);
      uint32_t mask = left >= 32 ? ~0u : (1u << left) - 1;
      if ((port[n] & mask) != (value[n] & mask)) return false;
    }
    return true;
  }
}

}  // namespace

extern "C" int uvl_selffault_site() { return selected_site; }
extern "C" int uvl_selffault_value() { return selected_value; }

// replay TRACE LIST: prints "replay fault-free same EDGES", or "replay refused"
// with the reason and exits with 2, then "replay INDEX same EDGES" or
// "replay INDEX diverges EDGE" per fault
int main(int argc, char** argv) {
  if (argc < 3) {
    std::printf("usage: %s TRACE LIST\n", argv[0]);
    return 1;
  }

  // Widths from a model with no fault
  int state_width = 0, in_width = 0, out_width = 0;
  {
    auto context = std::make_unique<VerilatedContext>();
    Vuvl_selffault_replay probe(context.get());
    state_width = int(sizeof(probe.replay_state) <= 8 ? 64 : 32 * (sizeof(probe.replay_state) / 4));
    in_width = int(sizeof(probe.replay_in) <= 8 ? 64 : 32 * (sizeof(probe.replay_in) / 4));
    out_width = int(sizeof(probe.replay_out) <= 8 ? 64 : 32 * (sizeof(probe.replay_out) / 4));
  }
  size_t state_words = size_t((state_width + 31) / 32);
  std::ifstream trace(argv[1]);
  std::string label, state_text;
  if (!(trace >> label >> state_text) || label != "state") {
    std::printf("replay refused: %s does not begin with the flop state at the first edge\n", argv[1]);
    return 2;
  }
  Words state = parse_hex(state_text, state_words);
  std::vector<Words> inputs, outputs;
  std::string in_text, out_text;
  while (trace >> in_text >> out_text) {
    inputs.push_back(parse_hex(in_text, size_t((in_width + 31) / 32)));
    outputs.push_back(parse_hex(out_text, size_t((out_width + 31) / 32)));
  }
  if (inputs.empty()) {
    std::printf("replay refused: no edge in %s\n", argv[1]);
    return 2;
  }
  int out_bits = int(4 * out_text.size());

  // Replays one fault from the recorded first-edge state and gives the first
  // edge at which the outputs differ from the recording, or -1. The state is
  // loaded after the first evaluation, because Verilator starts the edge
  // detectors from the power-up fill, so a reset input that is low from the
  // start can see a falling edge in the first evaluation. The inputs of the
  // first edge stay, so the replay adds no edge of its own after the load.
  auto replay = [&](int site, int value, int init) {
    long first = -1;
    selected_site = site;
    selected_value = value;
    auto context = std::make_unique<VerilatedContext>();
    context->randReset(init);
    context->fatalOnError(false);
    auto model = std::make_unique<Vuvl_selffault_replay>(context.get());
    set_port(model->replay_state, state);
    set_port(model->replay_in, inputs[0]);
    model->clk = 0;
    model->replay_load = 0;
    model->eval();
    model->replay_load = 1;
    model->eval();
    for (size_t cycle = 0; cycle < inputs.size(); ++cycle) {
      set_port(model->replay_in, inputs[cycle]);
      model->clk = 0;
      model->eval();
      if (!port_equals(model->replay_out, outputs[cycle], out_bits)) {
        first = long(cycle);
        break;
      }
      model->clk = 1;
      model->eval();
    }
    model->final();
    return first;
  };

  // The fault-free netlist must give the recording at every edge, from
  // all-zero and from all-one power-up values, or no fault is screened
  for (int init = 0; init < 2; ++init) {
    long diverged = replay(-1, 0, init);
    if (diverged >= 0) {
      std::printf("replay refused: the fault-free replay differs from its recording at edge %ld\n", diverged);
      return 2;
    }
  }
  std::printf("replay fault-free same %zu\n", inputs.size());
  std::fflush(stdout);

  std::ifstream list(argv[2]);
  std::string line;
  while (std::getline(list, line)) {
    std::istringstream fields(line);
    long index;
    int site, value;
    if (!(fields >> index >> site >> value)) continue;
    long diverged = replay(site, value, 0);
    if (diverged < 0)
      std::printf("replay %ld same %zu\n", index, inputs.size());
    else
      std::printf("replay %ld diverges %ld\n", index, diverged);
    std::fflush(stdout);
  }
  return 0;
}
