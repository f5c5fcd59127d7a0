// Acquisition search model and its double-precision twin

#include "cg_acq_search.h"

#include <algorithm>
#include <cassert>
#include <cmath>

namespace cg::acq {

namespace {

constexpr int kRotorQuarter = 256;

int64_t saturate(int64_t value, int64_t low, int64_t high) {
  return value > high ? high : (value < low ? low : value);
}

int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    ++length;
    value >>= 1;
  }
  return length;
}

int blocks_per_period(const SearchSettings &settings) {
  return settings.period_ms / settings.coherent;
}

int code_samples_of(const SearchSettings &settings) { return kSamplesPerMs * settings.period_ms; }

// Shifts d of fractional offset f
int lowest_shift() { return -kBinsEachSide / 4; }
int highest_shift(int offset) { return offset == 0 ? kBinsEachSide / 4 : kBinsEachSide / 4 - 1; }

int correction_index(int shift, int window) {
  const int64_t m = (int64_t{kSamplesPerMs} * shift * window) % kFftSize;
  return static_cast<int>(m < 0 ? m + kFftSize : m);
}

int code_phase(int k, int lag, int code_samples) {
  return ((kSamplesPerMs * k - lag) % code_samples + code_samples) % code_samples;
}

int circular_distance(int a, int b, int length) {
  const int x = std::abs(a - b) % length;
  return std::min(x, length - x);
}

// Radix-2 FFT on doubles, natural order in and out
void double_fft(std::vector<std::complex<double>> &x, bool inverse) {
  const int size = static_cast<int>(x.size());
  for (int i = 0; i < size; ++i) {
    const int j = static_cast<int>(bit_reverse(i));
    if (j > i) std::swap(x[i], x[j]);
  }
  const double pi = std::acos(-1.0);
  for (int length = 2; length <= size; length <<= 1) {
    const double angle = (inverse ? 2.0 : -2.0) * pi / length;
    for (int base = 0; base < size; base += length) {
      for (int i = 0; i < length / 2; ++i) {
        const auto turn = std::polar(1.0, angle * i);
        const auto a = x[base + i];
        const auto b = x[base + i + length / 2] * turn;
        x[base + i] = a + b;
        x[base + i + length / 2] = a - b;
      }
    }
  }
}

}  // namespace

int span(const SearchSettings &settings) {
  const int per_period = blocks_per_period(settings);
  const int last = settings.blocks - 1;
  return (last / per_period) * settings.period_ms + (last % per_period) * settings.coherent +
         settings.coherent;
}

BlockPlace block_place(const SearchSettings &settings, int start_window, int block) {
  const int per_period = blocks_per_period(settings);
  const int period = block / per_period;
  const int slot = block % per_period;
  return {start_window + period * settings.period_ms + slot * settings.coherent,
          slot * settings.coherent};
}

int windows_used(const SearchSettings &settings) { return settings.period_ms + span(settings) - 1; }

int code_blocks_used(const SearchSettings &settings) {
  return std::min(settings.blocks, blocks_per_period(settings)) * settings.coherent;
}

uint64_t samples_needed(const SearchSettings &settings) {
  return uint64_t{kSamplesPerMs} * (settings.period_ms + span(settings) - 2) + kFftSize;
}

bool search_fits(const SearchSettings &settings, uint64_t snapshot_length) {
  if (settings.channel < 0 || settings.channel > 39) return false;
  if (settings.period_ms < 1 || settings.period_ms > 10) return false;
  if (settings.coherent < 1 || settings.coherent > settings.period_ms) return false;
  if (settings.blocks < 1) return false;
  if (span(settings) + 1 > kRingBanks) return false;
  return samples_needed(settings) <= snapshot_length;
}

void rotor(int phase, int32_t &cosine, int32_t &sine) {
  static const std::vector<int32_t> table = [] {
    std::vector<int32_t> values(kRotorQuarter + 1);
    const double pi = std::acos(-1.0);
    for (int r = 0; r <= kRotorQuarter; ++r)
      values[r] = static_cast<int32_t>(std::lround(kRotorOne * std::sin(2.0 * pi * r / 1024.0)));
    return values;
  }();
  const int g = (phase >> 8) & 3;
  const int r = phase & 255;
  switch (g) {
    case 0:
      cosine = table[kRotorQuarter - r];
      sine = table[r];
      break;
    case 1:
      cosine = -table[r];
      sine = table[kRotorQuarter - r];
      break;
    case 2:
      cosine = -table[kRotorQuarter - r];
      sine = -table[r];
      break;
    default:
      cosine = table[r];
      sine = -table[kRotorQuarter - r];
      break;
  }
}

int64_t window_energy(const Snapshot &snapshot, int window) {
  int64_t energy = 0;
  for (int n = 0; n < kFftSize; ++n) {
    const auto &z = snapshot.samples.at(static_cast<size_t>(kSamplesPerMs) * window + n);
    energy += z.i * z.i + z.q * z.q;
  }
  return energy;
}

int window_exponent(int64_t energy) { return (bit_length(static_cast<uint64_t>(energy)) + 2) / 2; }

uint32_t fraction_word(int32_t doppler_word, int offset) {
  return static_cast<uint32_t>(doppler_word) + kFracStep * static_cast<uint32_t>(offset);
}

std::vector<Cplx> mixed_window(const Snapshot &snapshot, int window, uint32_t frequency_word) {
  std::vector<Cplx> out(kFftSize);
  for (int n = 0; n < kFftSize; ++n) {
    const uint32_t j = static_cast<uint32_t>(kSamplesPerMs * window + n);
    const uint32_t phase = j * frequency_word;
    int32_t cosine = 0;
    int32_t sine = 0;
    rotor(static_cast<int>(phase >> 22), cosine, sine);
    const auto &z = snapshot.samples.at(j);
    out[n] = {z.i * cosine + z.q * sine, z.q * cosine - z.i * sine};
  }
  return out;
}

std::vector<Cplx> code_block_input(const std::vector<int8_t> &code, int block) {
  std::vector<Cplx> out(kFftSize);
  for (int n = 0; n < kSamplesPerMs; ++n)
    out[n] = {int64_t{kCodeAmplitude} * code.at(static_cast<size_t>(kSamplesPerMs) * block + n), 0};
  return out;
}

std::vector<Cplx> store_spectrum(const std::vector<Cplx> &fft_out, int exponent) {
  std::vector<Cplx> out(fft_out.size());
  const int64_t half = exponent > 0 ? int64_t{1} << (exponent - 1) : 0;
  for (size_t p = 0; p < fft_out.size(); ++p) {
    out[p] = {saturate((fft_out[p].i + half) >> exponent, -127, 127),
              saturate((fft_out[p].q + half) >> exponent, -127, 127)};
  }
  return out;
}

bool CandidateList::neighbours(const Cell &a, const Cell &b) const {
  return std::abs(a.bin - b.bin) <= kNeighbourBins &&
         circular_distance(a.phase, b.phase, code_samples_) <= kNeighbourLags;
}

void CandidateList::offer(const Cell &cell) {
  if (entries_.size() == kListSize && cell.value <= entries_.back().value) return;
  for (const auto &entry : entries_)
    if (neighbours(entry, cell) && entry.value >= cell.value) return;
  std::erase_if(entries_, [&](const Cell &entry) { return neighbours(entry, cell); });
  auto place = std::find_if(entries_.begin(), entries_.end(),
                            [&](const Cell &entry) { return entry.value < cell.value; });
  entries_.insert(place, cell);
  if (entries_.size() > kListSize) entries_.pop_back();
}

SearchResult search(const Snapshot &snapshot, const std::vector<int8_t> &code,
                    const SearchSettings &settings, std::vector<uint32_t> *cells) {
  assert(search_fits(settings, snapshot.samples.size()));
  const int period = settings.period_ms;
  const int code_samples = code_samples_of(settings);
  SearchResult result;

  // Window exponents and the search exponent
  const int windows = windows_used(settings);
  std::vector<int> exponent(windows);
  for (int w = 0; w < windows; ++w) {
    exponent[w] = window_exponent(window_energy(snapshot, w));
    result.exponent = std::max(result.exponent, exponent[w]);
  }

  // Code spectra
  std::vector<std::vector<Cplx>> code_spectrum(code_blocks_used(settings));
  for (size_t c = 0; c < code_spectrum.size(); ++c)
    code_spectrum[c] = store_spectrum(fft(code_block_input(code, static_cast<int>(c)), false),
                                      kCodeExponent);

  CandidateList list(code_samples);
  std::vector<Cplx> sum(kFftSize);
  std::vector<uint32_t> row(kSamplesPerMs);
  for (int offset = 0; offset < 4; ++offset) {
    std::vector<std::vector<Cplx>> signal(windows);
    for (int w = 0; w < windows; ++w)
      signal[w] = store_spectrum(
          fft(mixed_window(snapshot, w, fraction_word(settings.doppler_word, offset)), false),
          exponent[w]);

    for (int start = 0; start < period; ++start) {
      const int k = (period - start) % period;
      for (int shift = lowest_shift(); shift <= highest_shift(offset); ++shift) {
        std::fill(row.begin(), row.end(), 0u);
        for (int block = 0; block < settings.blocks; ++block) {
          const BlockPlace place = block_place(settings, start, block);

          // Sum the turned products of the block
          std::fill(sum.begin(), sum.end(), Cplx{});
          for (int m = 0; m < settings.coherent; ++m) {
            const int w = place.window + m;
            const auto &a_spectrum = signal[w];
            const auto &b_spectrum = code_spectrum[place.code_block + m];
            int32_t cosine = 0;
            int32_t sine = 0;
            twiddle(correction_index(shift, w), cosine, sine);
            const int h = result.exponent - exponent[w];
            const int64_t half = int64_t{1} << (13 + h);
            for (int bin = 0; bin < kFftSize; ++bin) {
              const Cplx &a = a_spectrum[bit_reverse((bin + shift + kFftSize) % kFftSize)];
              const Cplx &b = b_spectrum[bit_reverse(bin)];
              const int64_t pi = a.i * b.i + a.q * b.q;
              const int64_t pq = a.q * b.i - a.i * b.q;
              sum[bin].i += (pi * cosine + pq * sine + half) >> (14 + h);
              sum[bin].q += (pq * cosine - pi * sine + half) >> (14 + h);
            }
          }
          for (auto &x : sum) x = {saturate(x.i, -32768, 32767), saturate(x.q, -32768, 32767)};

          // Add the block's powers to the row
          const auto lags = fft(sum, true);
          for (int p = 0; p < kFftSize; ++p) {
            const int lag = static_cast<int>(bit_reverse(p));
            if (lag >= kSamplesPerMs) continue;
            const uint64_t power =
                static_cast<uint64_t>(lags[p].i * lags[p].i + lags[p].q * lags[p].q) >> kPowerShift;
            const uint64_t total = uint64_t{row[lag]} + std::min<uint64_t>(power, UINT32_MAX);
            row[lag] = static_cast<uint32_t>(std::min<uint64_t>(total, UINT32_MAX));
          }
        }

        // Offer the row's cells in output order
        for (int p = 0; p < kFftSize; ++p) {
          const int lag = static_cast<int>(bit_reverse(p));
          if (lag >= kSamplesPerMs) continue;
          const int phase = code_phase(k, lag, code_samples);
          result.noise_sum += row[lag];
          if (cells) cells->push_back(row[lag]);
          list.offer({static_cast<double>(row[lag]), phase, 4 * shift + offset});
        }
      }
    }
  }

  // Report the first three entries
  const unsigned __int128 cell_count = static_cast<unsigned __int128>(kBins) * code_samples;
  for (int p = 0; p < kPeaks && p < static_cast<int>(list.entries().size()); ++p) {
    const Cell &cell = list.entries()[p];
    Peak &peak = result.peaks[p];
    peak.value = static_cast<uint32_t>(cell.value);
    peak.phase = static_cast<uint16_t>(cell.phase);
    peak.bin = static_cast<int8_t>(cell.bin);
    peak.valid = true;
    peak.detected = peak.value > 0 && 16 * cell_count * peak.value >=
                    static_cast<unsigned __int128>(settings.cfar) * result.noise_sum;
  }
  result.mean_cell = static_cast<double>(result.noise_sum) / static_cast<double>(cell_count);
  return result;
}

TwinResult twin_search(const std::vector<std::complex<double>> &snapshot,
                       const std::vector<int8_t> &code, const SearchSettings &settings) {
  const int period = settings.period_ms;
  const int code_samples = code_samples_of(settings);
  const double pi = std::acos(-1.0);
  const int windows = windows_used(settings);

  std::vector<std::vector<std::complex<double>>> code_spectrum(code_blocks_used(settings));
  for (size_t c = 0; c < code_spectrum.size(); ++c) {
    code_spectrum[c].assign(kFftSize, 0.0);
    for (int n = 0; n < kSamplesPerMs; ++n)
      code_spectrum[c][n] = code.at(kSamplesPerMs * c + n);
    double_fft(code_spectrum[c], false);
  }

  CandidateList list(code_samples);
  double total = 0.0;
  std::vector<std::complex<double>> sum(kFftSize);
  std::vector<double> row(kSamplesPerMs);
  for (int offset = 0; offset < 4; ++offset) {
    const double cycles_per_sample =
        static_cast<double>(fraction_word(settings.doppler_word, offset)) / 4294967296.0;
    std::vector<std::vector<std::complex<double>>> signal(windows);
    for (int w = 0; w < windows; ++w) {
      signal[w].resize(kFftSize);
      for (int n = 0; n < kFftSize; ++n) {
        const long j = static_cast<long>(kSamplesPerMs) * w + n;
        const double turns = std::fmod(cycles_per_sample * static_cast<double>(j), 1.0);
        signal[w][n] = snapshot.at(j) * std::polar(1.0, -2.0 * pi * turns);
      }
      double_fft(signal[w], false);
    }

    for (int start = 0; start < period; ++start) {
      const int k = (period - start) % period;
      for (int shift = lowest_shift(); shift <= highest_shift(offset); ++shift) {
        std::fill(row.begin(), row.end(), 0.0);
        for (int block = 0; block < settings.blocks; ++block) {
          const BlockPlace place = block_place(settings, start, block);
          std::fill(sum.begin(), sum.end(), 0.0);
          for (int m = 0; m < settings.coherent; ++m) {
            const int w = place.window + m;
            const auto turn = std::polar(1.0, -2.0 * pi * correction_index(shift, w) / kFftSize);
            for (int bin = 0; bin < kFftSize; ++bin)
              sum[bin] += signal[w][(bin + shift + kFftSize) % kFftSize] *
                          std::conj(code_spectrum[place.code_block + m][bin]) * turn;
          }
          double_fft(sum, true);
          for (int lag = 0; lag < kSamplesPerMs; ++lag) row[lag] += std::norm(sum[lag]);
        }
        for (int p = 0; p < kFftSize; ++p) {
          const int lag = static_cast<int>(bit_reverse(p));
          if (lag >= kSamplesPerMs) continue;
          const int phase = code_phase(k, lag, code_samples);
          total += row[lag];
          list.offer({row[lag], phase, 4 * shift + offset});
        }
      }
    }
  }

  TwinResult result;
  result.mean_cell = total / (static_cast<double>(kBins) * code_samples);
  for (int p = 0; p < kPeaks && p < static_cast<int>(list.entries().size()); ++p) {
    const Cell &cell = list.entries()[p];
    result.peaks[p] = {cell.value, cell.phase, cell.bin};
    result.valid = p + 1;
  }
  return result;
}

bool start_accepted(const StartRequest &request) {
  if (request.busy) return false;
  const uint64_t length = request.capture ? request.capture_length : request.held_length;
  if (!search_fits(request.settings, length)) return false;
  if (!request.capture) return request.held;
  if (request.capture_length == 0) return false;
  const int64_t lead =
      static_cast<int64_t>(request.capture_start - static_cast<uint64_t>(request.last_strobe));
  return lead >= 64 && lead <= (int64_t{1} << 31) - 1;
}

ResultWords result_words(const SearchResult &result, bool gap) {
  ResultWords words;
  words.status = (1u << 2) | (1u << 3) | (gap ? 1u << 11 : 0u);
  for (int p = 0; p < kPeaks; ++p) {
    const Peak &peak = result.peaks[p];
    if (peak.valid) words.status |= 1u << (4 + p);
    if (peak.detected) words.status |= 1u << (8 + p);
    words.value[p] = peak.value;
    words.code[p] = peak.phase | (static_cast<uint32_t>(peak.phase >> 2) << 16);
    words.bin[p] = static_cast<uint8_t>(peak.bin) | (peak.valid ? 1u << 8 : 0u) |
                   (peak.detected ? 1u << 9 : 0u);
  }
  words.exponent = static_cast<uint32_t>(result.exponent);
  words.noise_lo = static_cast<uint32_t>(result.noise_sum);
  words.noise_hi = static_cast<uint32_t>(result.noise_sum >> 32);
  return words;
}

std::array<uint8_t, 64> acquisition_record(const SearchResult &result,
                                           const SearchSettings &settings, uint64_t snapshot_date,
                                           uint16_t sequence, bool gap) {
  std::array<uint8_t, 64> bytes{};
  auto put = [&](int at, uint64_t value, int count) {
    for (int b = 0; b < count; ++b) bytes[at + b] = static_cast<uint8_t>(value >> (8 * b));
  };
  put(0, 4, 1);
  put(1, 1, 1);
  put(2, sequence, 2);
  put(4, static_cast<uint64_t>(settings.channel), 1);
  put(5, static_cast<uint64_t>(settings.period_ms), 1);
  put(6, static_cast<uint64_t>(settings.coherent), 1);
  put(7, static_cast<uint64_t>(settings.blocks), 1);
  put(8, snapshot_date, 8);
  put(16, result.noise_sum, 8);
  put(24, static_cast<uint32_t>(settings.doppler_word), 4);
  put(28, settings.cfar, 2);
  put(30, static_cast<uint64_t>(result.exponent), 1);
  uint8_t flags = gap ? 0x80 : 0;
  for (int p = 0; p < kPeaks; ++p) {
    const Peak &peak = result.peaks[p];
    if (peak.valid) flags |= static_cast<uint8_t>(1u << p);
    if (peak.detected) flags |= static_cast<uint8_t>(1u << (4 + p));
    put(32 + 8 * p, peak.value, 4);
    put(36 + 8 * p, peak.phase, 2);
    put(38 + 8 * p, static_cast<uint8_t>(peak.bin), 1);
  }
  bytes[31] = flags;
  return bytes;
}

}  // namespace cg::acq
