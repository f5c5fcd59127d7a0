// Dump buffer testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_rec_dump_buf.h"
#include "verilated.h"

namespace {

constexpr int kDepth = 40;
constexpr int kItemBits = 715;
constexpr int kWords = (kItemBits + 31) / 32;
constexpr int kHeadWait = 3;

using Item = std::array<uint32_t, kWords>;

class Bench {
 public:
  Bench(const std::string &name, uint64_t seed, int argc, char **argv) : name_(name), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    top_ = std::make_unique<Vtb_rec_dump_buf>(context_.get());
    reset();
  }

  ~Bench() { top_->final(); }

  // Hold reset for a few cycles; the reference queue empties with it
  void reset() {
    top_->rst_n = 0;
    top_->push = 0;
    top_->pop = 0;
    for (int n = 0; n < 4; ++n) clock();
    top_->rst_n = 1;
    queue_.clear();
    waiting_ = 0;
    clock();
  }

  // One cycle: push when asked, pop when a head is shown and asked
  void step(bool want_push, bool want_pop) {
    top_->clk = 0;
    top_->push = 0;
    top_->pop = 0;
    top_->eval();

    const bool full = top_->full;
    const bool empty = top_->empty;
    check(full == (queue_.size() == kDepth), "full shows %d with %zu records held", full, queue_.size());
    check(empty || !queue_.empty(), "head shown with no record held");

    // Compare the head with the oldest record before it leaves
    const bool pop = want_pop && !empty;
    if (pop) {
      bool same = true;
      for (int w = 0; w < kWords; ++w) same = same && top_->item_out[w] == queue_.front()[w];
      check(same, "record %llu leaves changed or out of order", static_cast<unsigned long long>(popped_));
      ++popped_;
    }

    // A dump that meets a full buffer is lost
    Item item{};
    if (want_push) {
      for (int w = 0; w < kWords; ++w) item[w] = static_cast<uint32_t>(rng_());
      item[kWords - 1] &= (1u << (kItemBits - 32 * (kWords - 1))) - 1;
      for (int w = 0; w < kWords; ++w) top_->item_in[w] = item[w];
      if (full) ++lost_;
    }

    // The head must show within a few cycles without a push
    if (!queue_.empty() && empty && !want_push) {
      ++waiting_;
      check(waiting_ <= kHeadWait, "no head %d cycles after the last push", waiting_);
    } else {
      waiting_ = 0;
    }

    top_->push = want_push;
    top_->pop = pop;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;

    if (pop) queue_.pop_front();
    if (want_push && !full) {
      queue_.push_back(item);
      ++pushed_;
    }
  }

  void clock() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  template <typename... Args>
  void check(bool ok, const char *format, Args... args) {
    if (ok) return;
    if (++errors_ <= 10) {
      std::printf("[%s] %8llu ERROR ", name_.c_str(), static_cast<unsigned long long>(cycle_));
      std::printf(format, args...);
      std::printf("\n");
    }
  }

  template <typename... Args>
  void progress(const char *format, Args... args) {
    std::printf("[%s] %8llu ", name_.c_str(), static_cast<unsigned long long>(cycle_));
    std::printf(format, args...);
    std::printf("\n");
    std::fflush(stdout);
  }

  size_t held() const { return queue_.size(); }
  uint64_t lost() const { return lost_; }
  uint64_t pushed() const { return pushed_; }
  uint64_t popped() const { return popped_; }
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }

 private:
  std::string name_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_rec_dump_buf> top_;
  std::deque<Item> queue_;
  uint64_t cycle_ = 0;
  uint64_t pushed_ = 0;
  uint64_t popped_ = 0;
  uint64_t lost_ = 0;
  int waiting_ = 0;
  int errors_ = 0;
};

// Drain every record with random gaps, as a slow memory would
void drain(Bench &bench) {
  while (bench.held() > 0) bench.step(false, bench.chance(0.3));
}

// 45 dumps on consecutive cycles with nothing leaving: 40 kept, 5 lost
void test_burst(Bench &bench) {
  bench.progress("45 dumps back to back with the writer stalled");
  for (int n = 0; n < 45; ++n) bench.step(true, false);
  bench.check(bench.held() == kDepth, "%zu records held after the burst", bench.held());
  bench.check(bench.lost() == 5, "%llu dumps lost, expected 5", static_cast<unsigned long long>(bench.lost()));
  bench.progress("%zu held, %llu lost; draining", bench.held(), static_cast<unsigned long long>(bench.lost()));
  drain(bench);

  // Pushes on consecutive cycles keep the port, so the head is read only once the buffer is full
  // and a refused dump leaves the port free
  bench.progress("the same burst with the writer ready to pop");
  for (int n = 0; n < 45; ++n) bench.step(true, true);
  bench.progress("%llu lost in all", static_cast<unsigned long long>(bench.lost()));
  drain(bench);
  bench.check(bench.popped() == bench.pushed(), "%llu records popped of %llu pushed",
              static_cast<unsigned long long>(bench.popped()), static_cast<unsigned long long>(bench.pushed()));
}

// Random arrival and drain rates, from an idle writer to a stalled one
void test_random(Bench &bench) {
  const std::array<std::pair<double, double>, 6> rates = {
      {{0.05, 0.9}, {0.5, 0.5}, {0.9, 0.1}, {0.3, 0.0}, {0.02, 0.05}, {1.0, 0.6}}};
  for (int round = 0; round < 12; ++round) {
    const auto [push, pop] = rates[round % rates.size()];
    for (int n = 0; n < 20000; ++n) bench.step(bench.chance(push), bench.chance(pop));
    bench.progress("round %d (push %.2f, pop %.2f): %llu pushed, %llu popped, %llu lost, %zu held", round, push, pop,
                   static_cast<unsigned long long>(bench.pushed()), static_cast<unsigned long long>(bench.popped()),
                   static_cast<unsigned long long>(bench.lost()), bench.held());
  }
  drain(bench);
  bench.check(bench.lost() > 0, "no dump was lost, so the full buffer was never met");
}

// Reset with records held, then traffic again
void test_reset(Bench &bench) {
  for (int round = 0; round < 5; ++round) {
    for (int n = 0; n < 300; ++n) bench.step(bench.chance(0.6), bench.chance(0.2));
    bench.progress("round %d: reset with %zu records held", round, bench.held());
    bench.reset();
    for (int n = 0; n < 5; ++n) bench.step(false, true);
  }
  for (int n = 0; n < 2000; ++n) bench.step(bench.chance(0.4), bench.chance(0.5));
  drain(bench);
}

struct Test {
  const char *name;
  uint64_t seed;
  void (*body)(Bench &);
};

const Test tests[] = {
    {"burst", 11, test_burst},
    {"random", 22, test_random},
    {"reset", 33, test_reset},
};

}  // namespace

int main(int argc, char **argv) {
  std::vector<std::string> names;
  for (int n = 1; n < argc; ++n) {
    if (std::strcmp(argv[n], "--list") == 0) {
      for (const Test &test : tests) std::printf("%s\n", test.name);
      return 0;
    }
    if (argv[n][0] != '+') names.emplace_back(argv[n]);
  }

  int passed = 0;
  int failed = 0;
  for (const Test &test : tests) {
    if (!names.empty() && std::find(names.begin(), names.end(), test.name) == names.end()) continue;
    Bench bench(test.name, test.seed, argc, argv);
    bench.progress("start, seed %llu", static_cast<unsigned long long>(test.seed));
    test.body(bench);
    const bool ok = bench.errors() == 0;
    bench.progress("%s, %llu records through, %llu lost, %llu cycles", ok ? "PASS" : "FAIL",
                   static_cast<unsigned long long>(bench.popped()), static_cast<unsigned long long>(bench.lost()),
                   static_cast<unsigned long long>(bench.cycle()));
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
