// Candidate list merges

#include <cstdio>
#include <random>
#include <vector>

#include "bench.h"
#include "cg_acq_search.h"

namespace acq_tb {

namespace {

struct Offer {
  uint32_t value;
  int phase;
  int bin;
};

// Count the listed entries that a cell is a neighbour of
int neighbours_of(const cg::acq::CandidateList &list, const cg::acq::Cell &cell) {
  int count = 0;
  for (const auto &entry : list.entries()) count += list.neighbours(entry, cell);
  return count;
}

bool same_list(Bench &bench, const cg::acq::CandidateList &model) {
  const auto &want = model.entries();
  for (int e = 0; e < 8; ++e) {
    const auto seen = bench.candidate(e);
    const bool expect = e < static_cast<int>(want.size());
    if (seen.valid != expect) return false;
    if (expect && (seen.value != static_cast<uint32_t>(want[e].value) || seen.phase != want[e].phase ||
                   seen.bin != want[e].bin))
      return false;
  }
  return true;
}

}  // namespace

// Offer cells that sit between two or three listed entries and outrank them,
// so that one kept cell removes several entries, and compare with the model
int check_candidate_merges(Bench &bench, std::mt19937_64 &rng) {
  constexpr int kPeriod = 4 * 4092;
  int errors = 0;
  int merges = 0;
  int cells = 0;

  // Run one list of offers against the model
  const auto run = [&](const char *label, const std::vector<Offer> &offers) {
    bench.clear_candidates(kPeriod);
    cg::acq::CandidateList model(kPeriod);
    int mismatched = 0;
    int removed = 0;
    for (const auto &offer : offers) {
      const cg::acq::Cell cell{static_cast<double>(offer.value), offer.phase, offer.bin};
      const size_t before = model.entries().size();
      const int near = neighbours_of(model, cell);
      model.offer(cell);
      if (near >= 2 && model.entries().size() + near == before + 1) ++removed;
      bench.offer(offer.value, offer.phase, offer.bin, 1 + static_cast<int>(rng() % 3));
      ++cells;
      if (!same_list(bench, model) && ++mismatched <= 3)
        std::printf("  %s: list differs after cell %d\n", label, cells);
    }
    std::printf("  %s: %zu cells, %d of them removed two or more entries, list differs after %d\n", label,
                offers.size(), removed, mismatched);
    errors += mismatched;
    merges += removed;
  };

  // Replace two entries four lags either side, then three with one in another bin
  run("two in one bin", {{100, 1000, 0}, {200, 1008, 0}, {300, 1004, 1}});
  run("three in two bins", {{500, 2000, -2}, {400, 2008, -2}, {450, 2004, 2}, {900, 2004, 0}});

  // Replace two entries that face each other across the end of the code period
  run("across the period end", {{50, kPeriod - 2, -3}, {60, 6, -1}, {70, 2, -1}});

  // Merge inside a full list, so that later entries move up two places
  {
    std::vector<Offer> offers;
    for (int e = 0; e < 8; ++e) offers.push_back({1000u - 50u * e, 3000 + 100 * e, 10});
    offers.push_back({975, 3296, 10});
    offers.push_back({980, 3304, 10});
    offers.push_back({2000, 3300, 11});
    offers.push_back({990, 3600, 20});
    run("full list", offers);
  }

  // Dense clusters of rising values, with ties
  {
    std::vector<Offer> offers;
    for (int round = 0; round < 600; ++round) {
      const int centre = (round % 3 == 0) ? 0 : 8000;
      const int phase = ((centre + static_cast<int>(rng() % 17) - 8) % kPeriod + kPeriod) % kPeriod;
      const int bin = static_cast<int>(rng() % 7) - 3;
      uint32_t value = 1000u + static_cast<uint32_t>(round) * 40u + static_cast<uint32_t>(rng() % 200);
      if (rng() % 6 == 0) value &= ~0x3fu;
      offers.push_back({value, phase, bin});
    }
    run("clusters", offers);
  }

  if (merges == 0) {
    std::printf("  no kept cell removed two entries\n");
    ++errors;
  }
  return errors;
}

}  // namespace acq_tb
