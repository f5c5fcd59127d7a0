// Acquisition search bench

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "cg_acq_model.h"

namespace acq_tb {

// Register offsets of the 0x00500 block
enum Reg : uint32_t {
  kAcqCtrl = 0x500,
  kAcqStart = 0x504,
  kAcqSearch = 0x508,
  kAcqDoppler = 0x50C,
  kAcqCfar = 0x510,
  kAcqScale = 0x514,
  kAcqLength = 0x518,
  kAcqCaptureLo = 0x51C,
  kAcqCaptureHi = 0x520,
  kAcqStatus = 0x524,
  kAcqSnapLo = 0x528,
  kAcqSnapHi = 0x52C,
  kAcqSnapLength = 0x530,
  kAcqExponent = 0x534,
  kAcqNoiseLo = 0x538,
  kAcqNoiseHi = 0x53C,
  kAcqPeakValue = 0x540,
  kAcqPeakCode = 0x544,
  kAcqPeakBin = 0x548,
  kAcqBlankLo = 0x570,
  kAcqBlankHi = 0x574,
};

constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusCapturing = 1u << 1;
constexpr uint32_t kStatusDone = 1u << 2;
constexpr uint32_t kStatusHeld = 1u << 3;
constexpr uint32_t kCtrlCapture = 1u << 0;
constexpr uint32_t kCtrlRecord = 1u << 1;
constexpr int kCyclesPerSample = 10;

using Record = std::array<uint8_t, 64>;

// The engine as the tests see it, the RTL or a stand-in built on the model
class Target {
 public:
  virtual ~Target() = default;

  // Register access, false on SLVERR
  virtual bool write(uint32_t address, uint32_t data) = 0;
  virtual uint32_t read(uint32_t address, bool *error = nullptr) = 0;

  // Tap source, strobed every ten cycles from index 0 after construction
  virtual void set_input(const cg::acq::InputStream *input) = 0;
  virtual uint64_t next_index() const = 0;
  // Idle to the cycle after a strobe, so that two accesses see the same last strobe
  virtual void align_to_strobe() = 0;

  // Write the snapshot memory and mark it held, skipping the capture
  virtual void preload(const cg::acq::Snapshot &snapshot) = 0;

  // Pilot words that the code memory returns for a channel
  virtual void set_pilot(int channel, const std::vector<uint32_t> &words) = 0;

  virtual void idle(uint64_t cycles) = 0;
  // Run until the next ACQ_DONE pulse, -1 when the limit passes first
  virtual int64_t wait_done(uint64_t limit) = 0;

  // Hold the core reset, then write in the first cycle after it
  virtual void core_reset() = 0;
  virtual bool write_after_reset(uint32_t address, uint32_t data) = 0;

  // Hold the record output off, or let it run until a record is taken and
  // write in the cycle after
  virtual void hold_records(bool hold) = 0;
  virtual bool write_after_record(uint32_t address, uint32_t data) = 0;

  virtual uint64_t cycles() const = 0;
  virtual uint64_t done_pulses() const = 0;
  virtual std::vector<Record> take_records() = 0;
  virtual int port_errors() const = 0;
  virtual bool measures_time() const = 0;
  virtual const char *name() const = 0;
};

std::unique_ptr<Target> make_target(uint64_t seed, int argc, char **argv);

}  // namespace acq_tb
