// Composite replicas and their correlation losses

#include "cg_composite.h"

#include <cmath>
#include <stdexcept>

namespace cg {

namespace {

// TMBOC chip classes: BOC(6,1) on 4 of every 33 chips
constexpr double kMaskChips = 4.0;
constexpr double kMaskPeriod = 33.0;

// Carrier table of the slot arithmetic
constexpr int kCos[16] = {3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1, 1, 2, 2, 3};
constexpr int kSin[16] = {1, 2, 2, 3, 3, 2, 2, 1, -1, -2, -2, -3, -3, -2, -2, -1};

// Subcarrier amplitudes of a pilot on one chip class
struct ChipAmplitudes {
  double x;
  double y;
};

}  // namespace

LocalWaveform pilot_tap_waveform(uint8_t pilot_sel) {
  switch (pilot_sel & 3) {
    case 0:
      return {1.0, 0.0, false, false};
    case 1:
      return {0.0, 1.0, false, false};
    case 2:
      return {1.0, 0.0, true, false};
    default:
      return {0.0, 1.0, false, true};
  }
}

LocalWaveform boc61_tap_waveform(bool blank) { return {0.0, 1.0, false, blank}; }

LocalWaveform matched_waveform(PilotKind pilot) {
  if (pilot == PilotKind::kCboc) return {std::sqrt(10.0 / 11.0), std::sqrt(1.0 / 11.0), false, false};
  return {1.0, 1.0, true, true};
}

// The degradation is the squared normalized cross-correlation at zero
// delay, from "1-Bit Processing of Composite BOC (CBOC) Signals and
// Extension to Time-Multiplexed BOC (TMBOC) Signals" (ION NTM 2007). Pure
// BOC(1,1) and BOC(6,1) on CBOC follow section "Method 1: 1-Bit Processing
// of MBOC Using One Correlator", deg = (P + alpha (Q - P))^2 at alpha 0 and
// 1, with P the BOC(1,1) weight sqrt(10/11) that p = 1/11 of section "The
// Current Main Candidate for Galileo E1" gives. Pure and blanked replicas on
// TMBOC follow section "Extension to TMBOC Tracking", equations (13) and
// (14), and weighted pairs section "Method 2: 1-Bit Processing of MBOC Using
// Two Correlators", equations (17) and (18). The paper has no blanked
// replica against CBOC. The sum over the two chip classes of equation (18),
// with R_x(0) = R_y(0) = 1 and R_x/y(0) = 0, covers that case too.
double snr_degradation(PilotKind pilot, const LocalWaveform &local) {
  // Weight the two chip classes by their share of the code
  const double share[2] = {(kMaskPeriod - kMaskChips) / kMaskPeriod, kMaskChips / kMaskPeriod};

  // Pilot amplitudes per class. CBOC carries 1/11 of its power on
  // BOC(6,1) on every chip, with the sign the replica inversion matches.
  ChipAmplitudes signal[2];
  if (pilot == PilotKind::kCboc) {
    signal[0] = signal[1] = {std::sqrt(10.0 / 11.0), std::sqrt(1.0 / 11.0)};
  } else {
    signal[0] = {1.0, 0.0};
    signal[1] = {0.0, 1.0};
  }

  // Local amplitudes per class after blanking
  const ChipAmplitudes replica[2] = {{local.rho, local.blank_y ? 0.0 : local.beta},
                                     {local.blank_x ? 0.0 : local.rho, local.beta}};

  // Sum over chip classes; R_x(0) = R_y(0) = 1 and R_x/y(0) = 0
  double cross = 0.0;
  double local_power = 0.0;
  double signal_power = 0.0;
  for (int c = 0; c < 2; ++c) {
    cross += share[c] * (replica[c].x * signal[c].x + replica[c].y * signal[c].y);
    local_power += share[c] * (replica[c].x * replica[c].x + replica[c].y * replica[c].y);
    signal_power += share[c] * (signal[c].x * signal[c].x + signal[c].y * signal[c].y);
  }
  if (local_power <= 0.0) return 0.0;
  return cross * cross / (local_power * signal_power);
}

double snr_degradation_db(PilotKind pilot, const LocalWaveform &local) {
  return 10.0 * std::log10(snr_degradation(pilot, local));
}

CompositeCorrelator::CompositeCorrelator(const PilotCode &code, const OpenLoopStart &start,
                                         const LocalWaveform &local, const std::vector<int8_t> &offsets)
    : code_(code), start_(start), local_(local), offsets_(offsets) {
  if (code_.chips.size() != 1023u * code_.code_ms || code_.overlay.empty()) {
    throw std::invalid_argument("composite correlator: code does not match its length");
  }
  current_.i.assign(offsets_.size(), 0.0);
  current_.q.assign(offsets_.size(), 0.0);
  current_.energy.assign(offsets_.size(), 0.0);
}

double CompositeCorrelator::replica(int8_t offset) const {
  // Tap position from the prompt position
  const int32_t length = 1023 * code_.code_ms;
  const int32_t t = static_cast<int32_t>(code_frac_ >> 26) + offset;
  const int32_t dc = t >> 6;
  const uint32_t tap_frac = (static_cast<uint32_t>(t & 63) << 26) | (code_frac_ & 0x3FFFFFFu);
  int32_t tap_chip = static_cast<int32_t>(chip_) + dc;
  int epoch = 0;
  if (tap_chip < 0) {
    tap_chip += length;
    epoch = -1;
  } else if (tap_chip >= length) {
    tap_chip -= length;
    epoch = 1;
  }
  const int32_t tap_mod = ((static_cast<int32_t>(mod33_) + dc) % 33 + 33) % 33;

  // Code, overlay and subcarrier signs
  double sign = code_.chips[tap_chip] ? -1.0 : 1.0;
  if (start_.overlay_wipe) {
    const int32_t length_ovl = static_cast<int32_t>(code_.overlay.size());
    const int32_t index = ((static_cast<int32_t>(overlay_index_) + epoch) % length_ovl + length_ovl) % length_ovl;
    if (code_.overlay[index]) sign = -sign;
  }
  const double x = (tap_frac >> 31) ? -1.0 : 1.0;
  const uint32_t v = (12u * (tap_frac >> 16)) >> 16;
  const double y = ((v & 1u) != 0) != start_.b6_invert ? -1.0 : 1.0;
  const bool on_mask = (code_.mask >> tap_mod) & 1u;

  // Weight and blank the two subcarriers
  const double x_part = local_.blank_x && on_mask ? 0.0 : local_.rho * x;
  const double y_part = local_.blank_y && !on_mask ? 0.0 : local_.beta * y;
  return sign * (x_part + y_part);
}

bool CompositeCorrelator::advance() {
  carr_phase_ += static_cast<uint32_t>(start_.carr_freq);
  const uint64_t sum = static_cast<uint64_t>(code_frac_) + start_.code_freq;
  code_frac_ = static_cast<uint32_t>(sum);
  if ((sum >> 32) == 0) return false;
  ++chip_;
  mod33_ = (mod33_ + 1) % 33;
  if (++chip_in_ms_ < 1023) return false;
  chip_in_ms_ = 0;
  mod33_ = 0;
  if (++ms_in_code_ == code_.code_ms) {
    ms_in_code_ = 0;
    chip_ = 0;
    overlay_index_ = (overlay_index_ + 1) % code_.overlay.size();
  }
  return true;
}

void CompositeCorrelator::sample(uint64_t n, int8_t i, int8_t q) {
  if (n < start_.apply) return;

  // Load the handoff on its apply sample
  if (!running_) {
    if (n != start_.apply) throw std::logic_error("composite correlator: apply sample missed");
    running_ = true;
    carr_phase_ = start_.carr_phase;
    code_frac_ = start_.code_frac;
    chip_in_ms_ = start_.chip_in_ms;
    ms_in_code_ = start_.ms_in_code;
    chip_ = 1023u * ms_in_code_ + chip_in_ms_;
    mod33_ = chip_in_ms_ % 33;
    overlay_index_ = start_.overlay_index;
  }

  // Wipe off the carrier with the slot's table
  const int k = static_cast<int>(carr_phase_ >> 28);
  const double wi = i * kCos[k] + q * kSin[k];
  const double wq = q * kCos[k] - i * kSin[k];
  const double gain = kCos[k] * kCos[k] + kSin[k] * kSin[k];

  // Correlate every tap
  for (size_t t = 0; t < offsets_.size(); ++t) {
    const double r = replica(offsets_[t]);
    current_.i[t] += r * wi;
    current_.q[t] += r * wq;
    current_.energy[t] += r * r * gain;
  }

  // Close the millisecond when the prompt crosses its boundary
  if (advance()) {
    current_.sample = n + 1;
    sums_.push_back(current_);
    current_.i.assign(offsets_.size(), 0.0);
    current_.q.assign(offsets_.size(), 0.0);
    current_.energy.assign(offsets_.size(), 0.0);
  }
}

}  // namespace cg
