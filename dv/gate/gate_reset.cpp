// Gate-level reset from random state

#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>

#include "Vtb_top.h"
#include "verilated.h"

namespace {

constexpr int kAdcDivide = 10;
constexpr int kResetCycles = 40;
constexpr int kRunCycles = 400;

// FNV-1a over 64-bit words
struct Digest {
  uint64_t value = 0xcbf29ce484222325ull;
  void add(uint64_t word) {
    for (int byte = 0; byte < 8; ++byte) {
      value ^= (word >> (8 * byte)) & 0xff;
      value *= 0x100000001b3ull;
    }
  }
};

template <typename Value>
void add_value(Digest &digest, const Value &value) {
  digest.add(static_cast<uint64_t>(value));
}

template <std::size_t Words>
void add_value(Digest &digest, const VlWide<Words> &value) {
  for (std::size_t word = 0; word < Words; ++word) digest.add(value[word]);
}

uint64_t control_word(const Vtb_top &top) {
  uint64_t word = top.agc_gain;
  int bit = 6;
  for (const uint64_t flag :
       {top.pps_out, top.irq, top.s_awready, top.s_wready, top.s_bvalid, top.s_arready, top.s_rvalid,
        top.m_awvalid, top.m_wvalid, top.m_bready, top.strobe_valid, top.dump_valid, top.dump_ready,
        top.tlp_valid, top.tlp_ready, top.lock_valid, top.lock_ready, top.update_valid, top.update_ready}) {
    word |= (flag & 1) << bit++;
  }
  return word;
}

void add_data(Digest &digest, const Vtb_top &top) {
  add_value(digest, top.strobe_index);
  add_value(digest, top.dump_channel);
  add_value(digest, top.dump_sample);
  add_value(digest, top.dump_carr_freq);
  add_value(digest, top.dump_acc_i);
  add_value(digest, top.dump_acc_q);
  add_value(digest, top.tlp_channel);
  add_value(digest, top.tlp_phase_error);
  add_value(digest, top.lock_channel);
  add_value(digest, top.update_channel);
  add_value(digest, top.update_carr_freq);
  add_value(digest, top.m_wdata);
  add_value(digest, top.m_awaddr);
  add_value(digest, top.s_rdata);
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 2) {
    std::printf("usage: gate_reset SEED\n");
    return 2;
  }
  const int seed = std::atoi(argv[1]);

  // Start every flop and macro word from values drawn from the seed
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(seed);
  context->fatalOnError(false);
  auto top = std::make_unique<Vtb_top>(context.get(), "tb_top");

  // Hold every input low
  top->clk_core = 0;
  top->clk_adc = 0;
  top->rst_core_n = 0;
  top->rst_adc_n = 0;
  top->adc_i = 0;
  top->adc_q = 0;
  top->event_in = 0;
  top->s_awaddr = 0;
  top->s_awprot = 0;
  top->s_awvalid = 0;
  top->s_wdata = 0;
  top->s_wstrb = 0;
  top->s_wvalid = 0;
  top->s_bready = 0;
  top->s_araddr = 0;
  top->s_arprot = 0;
  top->s_arvalid = 0;
  top->s_rready = 0;
  top->m_awready = 0;
  top->m_wready = 0;
  top->m_bid = 0;
  top->m_bresp = 0;
  top->m_bvalid = 0;
  top->acq_preload_valid = 0;
  top->acq_preload_row = 0;
  top->acq_preload_word = 0;
  top->acq_hold_valid = 0;
  top->acq_hold_date = 0;
  top->acq_hold_length = 0;
  top->eval();

  Digest initial;
  add_data(initial, *top);

  // Run one core cycle, the ADC clock at a tenth of its rate
  int cycle = 0;
  auto run_cycle = [&] {
    top->clk_core = 1;
    if (cycle % kAdcDivide == 0) top->clk_adc = 1;
    top->eval();
    top->clk_core = 0;
    if (cycle % kAdcDivide == kAdcDivide / 2) top->clk_adc = 0;
    top->eval();
    ++cycle;
  };

  std::printf("gate_reset: seed %d, resets held for %d core cycles\n", seed, kResetCycles);
  for (int n = 0; n < kResetCycles; ++n) run_cycle();
  top->rst_core_n = 1;
  top->rst_adc_n = 1;
  top->eval();

  // Record the control outputs after every core cycle
  Digest control;
  Digest data;
  uint64_t first = 0;
  uint64_t last = 0;
  for (int n = 0; n < kRunCycles; ++n) {
    run_cycle();
    const uint64_t word = control_word(*top);
    if (n == 0) first = word;
    last = word;
    control.add(word);
    add_data(data, *top);
    if ((n + 1) % 100 == 0) std::printf("gate_reset: %d cycles after release\n", n + 1);
  }

  std::printf("gate_reset: control outputs %#llx after the first cycle and %#llx after the last\n",
              static_cast<unsigned long long>(first), static_cast<unsigned long long>(last));
  std::printf("gate_reset: initial digest %016llx\n", static_cast<unsigned long long>(initial.value));
  std::printf("gate_reset: data digest %016llx\n", static_cast<unsigned long long>(data.value));
  std::printf("gate_reset: control digest %016llx\n", static_cast<unsigned long long>(control.value));
  top->final();
  return 0;
}
