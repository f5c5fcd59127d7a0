// Acquisition search model and its double-precision twin

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "cg_acq_fft.h"
#include "cg_acq_model.h"

namespace cg::acq {

constexpr int kBinsEachSide = 40;
constexpr int kBins = 2 * kBinsEachSide + 1;
constexpr int kRingBanks = 21;
constexpr int kListSize = 8;
constexpr int kPeaks = 3;
constexpr int kNeighbourLags = 4;
constexpr int kNeighbourBins = 2;
constexpr uint32_t kFracStep = 131202;
constexpr int kRotorOne = 2047;
constexpr int kCodeAmplitude = 16384;
constexpr int kCodeExponent = 10;
constexpr int kPowerShift = 12;
constexpr uint16_t kCfarReset = 314;

struct SearchSettings {
  int channel = 0;
  int period_ms = 4;  // K
  int coherent = 4;   // M
  int blocks = 1;     // N
  int32_t doppler_word = 0;
  uint16_t cfar = kCfarReset;
  uint64_t blank = 0;  // ACQ_BLANK, chips of the code left out
};

// Placement of block n for start window s: first window and first code block
struct BlockPlace {
  int window = 0;
  int code_block = 0;
};

int span(const SearchSettings &settings);
BlockPlace block_place(const SearchSettings &settings, int start_window, int block);
int windows_used(const SearchSettings &settings);
int code_blocks_used(const SearchSettings &settings);
uint64_t samples_needed(const SearchSettings &settings);

// Settings check of a start, apart from the lead check and the busy state
bool search_fits(const SearchSettings &settings, uint64_t snapshot_length);

// Rotor (Cr, Sr) of a 10-bit phase
void rotor(int phase, int32_t &cosine, int32_t &sine);

// Steps of the search, each as the RTL sees it
int64_t window_energy(const Snapshot &snapshot, int window);
int window_exponent(int64_t energy);
std::vector<Cplx> mixed_window(const Snapshot &snapshot, int window, uint32_t frequency_word);
std::vector<Cplx> code_block_input(const std::vector<int8_t> &code, int block);
// Saturated 8-bit spectrum kept in the FFT's bit-reversed order
std::vector<Cplx> store_spectrum(const std::vector<Cplx> &fft_out, int exponent);
uint32_t fraction_word(int32_t doppler_word, int offset);

struct Cell {
  double value = 0.0;
  int phase = 0;
  int bin = 0;
};

// Eight-entry candidate list with the neighbour exclusion
class CandidateList {
 public:
  explicit CandidateList(int code_samples) : code_samples_(code_samples) {}
  void offer(const Cell &cell);
  const std::vector<Cell> &entries() const { return entries_; }
  bool neighbours(const Cell &a, const Cell &b) const;

 private:
  int code_samples_;
  std::vector<Cell> entries_;
};

struct Peak {
  uint32_t value = 0;
  uint16_t phase = 0;
  int8_t bin = 0;
  bool valid = false;
  bool detected = false;
};

struct SearchResult {
  std::array<Peak, kPeaks> peaks{};
  uint64_t noise_sum = 0;
  int exponent = 0;
  double mean_cell = 0.0;
};

// Every cell value is appended to cells when it is given, for noise statistics
SearchResult search(const Snapshot &snapshot, const std::vector<int8_t> &code,
                    const SearchSettings &settings, std::vector<uint32_t> *cells = nullptr);

// Start check of an ACQ_START write, true when accepted
struct StartRequest {
  SearchSettings settings;
  bool capture = false;
  uint32_t capture_length = kSnapshotMax;  // ACQ_LENGTH
  uint64_t capture_start = 0;              // S
  int64_t last_strobe = -1;                // m
  bool busy = false;
  bool held = false;
  uint32_t held_length = 0;                // ACQ_SNAP_LENGTH
};
bool start_accepted(const StartRequest &request);

// Register words and the acquisition record of a finished search
struct ResultWords {
  uint32_t status = 0;  // ACQ_STATUS with done and held set, busy clear
  uint32_t exponent = 0;
  uint32_t noise_lo = 0;
  uint32_t noise_hi = 0;
  std::array<uint32_t, kPeaks> value{};
  std::array<uint32_t, kPeaks> code{};
  std::array<uint32_t, kPeaks> bin{};
};
ResultWords result_words(const SearchResult &result, bool gap = false);
std::array<uint8_t, 64> acquisition_record(const SearchResult &result,
                                           const SearchSettings &settings, uint64_t snapshot_date,
                                           uint16_t sequence, bool gap = false);

// Twin on real numbers over the same snapshot samples or any complex input
struct TwinPeak {
  double value = 0.0;
  int phase = 0;
  int bin = 0;
};

struct TwinResult {
  std::array<TwinPeak, kPeaks> peaks{};
  int valid = 0;
  double mean_cell = 0.0;
};

TwinResult twin_search(const std::vector<std::complex<double>> &snapshot,
                       const std::vector<int8_t> &code, const SearchSettings &settings);

}  // namespace cg::acq
