// Signal synthesizer

#pragma once

#include <cstdint>
#include <map>
#include <random>
#include <utility>
#include <vector>

namespace tb {

constexpr double kSampleRate = 40.92e6;
constexpr double kChipRate = 1.023e6;
constexpr double kCarrierL1 = 1575.42e6;
constexpr int kChipsPerMs = 1023;

enum class SignalKind {
  kGalileoE1,  // CBOC('-') pilot E1-C and CBOC('+') data E1-B
  kGpsL1c,     // TMBOC pilot and BOC(1,1) data
};

// One satellite: codes, dynamics and power
struct Satellite {
  SignalKind kind = SignalKind::kGalileoE1;
  int code_ms = 4;
  std::vector<uint8_t> pilot_code;  // one bit per chip, 1 means chip -1
  std::vector<uint8_t> data_code;
  std::vector<uint8_t> overlay;     // one bit per code period
  std::vector<uint8_t> symbols;     // data symbol per code period, cycled
  uint64_t mask = 0;                // 33-bit TMBOC position mask

  double cn0_dbhz = 45.0;
  double doppler_hz = 0.0;
  double code_phase_chips = 0.0;    // chip position at synth sample 0
  double carrier_phase_cycles = 0.0;
  uint32_t first_period = 0;        // code period count at synth sample 0

  // Reflected path
  double echo_delay_chips = 0.0;
  double echo_amplitude = 0.0;      // relative to the direct path
  double echo_phase_cycles = 0.0;

  bool enabled = true;
  bool data_enabled = true;  // false leaves the pilot alone at its share of the power
  // True makes cn0_dbhz the pilot's own C/N0, with the data added at the
  // signal's power split; false makes it that of pilot and data together
  bool cn0_of_pilot = false;

  int code_length() const { return kChipsPerMs * code_ms; }
  // Pilot's share of the whole signal's power
  double pilot_share() const;
  // C/N0 of pilot and data together in dB-Hz
  double signal_cn0() const;
  double code_rate() const { return kChipRate * (1.0 + doppler_hz / kCarrierL1); }

  // Prompt position at a synth sample: whole chips since the start of
  // period first_period, and the chip fraction
  double chips_at(uint64_t k) const;
};

struct Interferer {
  double freq_hz = 0.0;
  double amplitude = 0.0;  // in ADC LSB
  double phase_cycles = 0.0;
};

// DME-like pulse pairs: Gaussian pulses on a carrier offset, one pair per
// period of the pair rate
struct PulsedInterferer {
  double freq_hz = 0.0;
  double peak_amplitude = 0.0;  // in ADC LSB at the pulse peak
  double pair_rate_hz = 2700.0;
  double spacing_s = 12e-6;     // first to second pulse of a pair
  double width_s = 3.5e-6;      // at half amplitude
  double first_peak_s = 10e-6;  // first pulse peak after synth sample 0
  double phase_cycles = 0.0;

  // Envelope in ADC LSB at time t
  double envelope(double t) const;
};

// RF gain driven by the gain word; the unity word leaves the input as it is
struct RfGainModel {
  bool enabled = false;
  double db_per_step = 1.0;
  int unity_word = 32;
};

// Code position in the terms of a handoff command
struct HandoffPosition {
  uint32_t code_frac = 0;
  uint16_t chip_in_ms = 0;
  uint8_t ms_in_code = 0;
  uint32_t period = 0;
  uint16_t overlay_index = 0;
  uint32_t carr_phase = 0;
  int32_t carr_freq = 0;
  uint32_t code_freq = 0;
};

class Synth {
 public:
  explicit Synth(uint64_t seed);

  // Add a satellite with seeded random codes; returns its index
  int add_satellite(SignalKind kind, int code_ms, int overlay_len);
  Satellite &sat(int index) { return sats_[index]; }
  int num_satellites() const { return static_cast<int>(sats_.size()); }

  void add_interferer(const Interferer &cw) { cws_.push_back(cw); }
  std::vector<Interferer> &interferers() { return cws_; }
  void add_pulsed(const PulsedInterferer &pulses) { pulsed_.push_back(pulses); }
  std::vector<PulsedInterferer> &pulsed() { return pulsed_; }

  // Antenna power step in dB, applied to signal, noise and interferers
  void set_input_gain_db(double db) { input_gain_db_ = db; }
  double input_gain_db() const { return input_gain_db_; }

  // RF gain from the agc_gain pins, then the ADC's own offset on each rail
  RfGainModel &rf_gain() { return rf_gain_; }
  void set_gain_word(uint32_t word) { gain_word_ = word; }
  double rf_gain_db() const;
  void set_dc_offset(double i, double q) {
    dc_i_ = i;
    dc_q_ = q;
  }

  // Rails that clipped at the ADC since construction
  uint64_t adc_clips() const { return adc_clips_; }

  // Thermal noise per rail in ADC LSB; it also scales the signal amplitude
  // for the set C/N0, so the noise can be switched off on its own
  void set_noise_sigma(double sigma) { noise_sigma_ = sigma; }
  double noise_sigma() const { return noise_sigma_; }
  void set_noise_enabled(bool on) { noise_on_ = on; }

  // Replace the rails of one synth sample that has not been drawn yet. The
  // noise is still drawn for it, so every later sample stays as it was.
  void set_sample(uint64_t k, int8_t adc_i, int8_t adc_q) { fixed_[k] = {adc_i, adc_q}; }

  // Next ADC sample, 8-bit two's complement on each rail
  void next(int8_t &adc_i, int8_t &adc_q);
  uint64_t index() const { return index_; }

  // Command words that put a channel on a satellite at a given synth sample
  HandoffPosition position_at(int sat_index, uint64_t k) const;

  // Code memory words (bit j of word w is chip 32 w + j)
  static std::vector<uint32_t> pack(const std::vector<uint8_t> &bits);

  std::mt19937_64 &rng() { return rng_; }

 private:
  double composite(const Satellite &sat, double chips) const;

  std::mt19937_64 rng_;
  std::mt19937_64 noise_rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  std::vector<Satellite> sats_;
  std::vector<Interferer> cws_;
  std::vector<PulsedInterferer> pulsed_;
  RfGainModel rf_gain_;
  uint32_t gain_word_ = 32;
  double input_gain_db_ = 0.0;
  double dc_i_ = 0.0;
  double dc_q_ = 0.0;
  uint64_t adc_clips_ = 0;
  std::map<uint64_t, std::pair<int8_t, int8_t>> fixed_;
  double noise_sigma_ = 20.0;
  bool noise_on_ = true;
  uint64_t index_ = 0;
};

// BOC(6,1) chips of the L1C pilot, 0, 4, 6 and 29 of every 33. "MBOC: The
// New Optimized Spreading Modulation Recommended for Galileo L1 OS and GPS
// L1C" (Inside GNSS, May/June 2006), section "TMBOC Implementation", counts
// them from 1 as locations 1, 5, 7 and 30.
constexpr uint64_t kTmbocMask = (1ull << 0) | (1ull << 4) | (1ull << 6) | (1ull << 29);

}  // namespace tb
