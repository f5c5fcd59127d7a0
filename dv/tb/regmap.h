// Register map seen by the testbench

#pragma once

#include <cstdint>

namespace tb::reg {

// Global
constexpr uint32_t kId = 0x00000;
constexpr uint32_t kVersion = 0x00004;
constexpr uint32_t kConfig = 0x00008;
constexpr uint32_t kIrqStatus = 0x00010;
constexpr uint32_t kIrqEnable = 0x00014;

// Timebase and measurements
constexpr uint32_t kSampleLo = 0x00100;
constexpr uint32_t kSampleHi = 0x00104;
constexpr uint32_t kEpochPeriod = 0x00108;
constexpr uint32_t kEpochNextLo = 0x0010C;
constexpr uint32_t kEpochNextHi = 0x00110;
constexpr uint32_t kEpochCtrl = 0x00114;
constexpr uint32_t kMeasStatus = 0x00118;
constexpr uint32_t kMeasRelease = 0x0011C;
constexpr uint32_t kMeasSampleLo = 0x00120;
constexpr uint32_t kMeasSampleHi = 0x00124;
constexpr uint32_t kEpochDrops = 0x00128;

// Front end
constexpr uint32_t kFeCtrl = 0x00200;
constexpr uint32_t kFeStatus = 0x00204;
constexpr uint32_t kFeGain = 0x00208;
constexpr uint32_t kFeStage = 0x0020C;
constexpr uint32_t kFeCommit = 0x00210;
constexpr uint32_t kFeApply = 0x00214;
constexpr uint32_t kFeApplied = 0x00218;
constexpr uint32_t kFeSample = 0x0021C;
constexpr uint32_t kDcCtrl = 0x00220;
constexpr uint32_t kDcI = 0x00224;
constexpr uint32_t kDcQ = 0x00228;
constexpr uint32_t kBlankCtrl = 0x00230;
constexpr uint32_t kBlankAuto = 0x00234;
constexpr uint32_t kBlankCount = 0x00238;
constexpr uint32_t kBlankThresh = 0x0023C;
constexpr uint32_t kBlankWindow = 0x00240;
constexpr uint32_t kAgcCtrl = 0x00250;
constexpr uint32_t kAgcTarget = 0x00254;
constexpr uint32_t kAgcHigh = 0x00258;
constexpr uint32_t kAgcLow = 0x0025C;
constexpr uint32_t kAgcWindows = 0x00260;
constexpr uint32_t kReqClips = 0x00264;
constexpr uint32_t kNotchSep = 0x00270;
constexpr uint32_t notch_base(int n) { return 0x00280 + 0x20 * n; }  // n = 0 or 1
constexpr uint32_t kNotchCtrl = 0x00;
constexpr uint32_t kNotchInit = 0x04;
constexpr uint32_t kNotchDet = 0x08;
constexpr uint32_t kNotchZ = 0x0C;
constexpr uint32_t kNotchPower = 0x10;
constexpr uint32_t kNotchStatus = 0x14;

// Channel block offsets
constexpr uint32_t kSetReplica = 0x00;
constexpr uint32_t kSetMaskLo = 0x04;
constexpr uint32_t kSetMaskHi = 0x08;
constexpr uint32_t kSetTaps = 0x0C;
constexpr uint32_t kSetTaps6 = 0x10;
constexpr uint32_t kSetWeights = 0x14;
constexpr uint32_t kSetTlp = 0x18;
constexpr uint32_t kSetCommit = 0x1C;
constexpr uint32_t kCmdApply = 0x20;
constexpr uint32_t kCmdCarrFreq = 0x24;
constexpr uint32_t kCmdCodeFreq = 0x28;
constexpr uint32_t kCmdCarrPhase = 0x2C;
constexpr uint32_t kCmdCodeFrac = 0x30;
constexpr uint32_t kCmdCodePos = 0x34;
constexpr uint32_t kCmdCodeStep = 0x38;
constexpr uint32_t kCmdOverlay = 0x3C;
constexpr uint32_t kCmdPeriod = 0x40;
constexpr uint32_t kCmdDump = 0x44;
constexpr uint32_t kCmdIssue = 0x48;
constexpr uint32_t kChStatus = 0x50;
constexpr uint32_t kChFlags = 0x54;
constexpr uint32_t kChCarrFreq = 0x58;
constexpr uint32_t kChCodeFreq = 0x5C;
constexpr uint32_t kMeasPeriod = 0x60;
constexpr uint32_t kMeasChip = 0x64;
constexpr uint32_t kMeasCodeFrac = 0x68;
constexpr uint32_t kMeasCycles = 0x6C;
constexpr uint32_t kMeasCarrFrac = 0x70;
constexpr uint32_t kMeasState = 0x74;
constexpr uint32_t kActBase = 0x80;

// Code memory offsets
constexpr uint32_t kCodePilot = 0x000;
constexpr uint32_t kCodeData = 0x800;
constexpr uint32_t kCodeOverlay = 0xE00;

// Command kinds
constexpr uint32_t kCmdHandoff = 1;
constexpr uint32_t kCmdNco = 2;
constexpr uint32_t kCmdStop = 3;

// IRQ_STATUS bits
constexpr uint32_t kIrqSampleGap = 1u << 0;
constexpr uint32_t kIrqFifoOverflow = 1u << 1;
constexpr uint32_t kIrqDumpOverrun = 1u << 2;
constexpr uint32_t kIrqLateUpdate = 1u << 3;
constexpr uint32_t kIrqUpdateOverrun = 1u << 4;
constexpr uint32_t kIrqMeasReady = 1u << 5;
constexpr uint32_t kIrqEpochDrop = 1u << 6;

// PPS and event marks
constexpr uint32_t kPpsCtrl = 0x0012C;
constexpr uint32_t kPpsNextLo = 0x00130;
constexpr uint32_t kPpsNextHi = 0x00134;
constexpr uint32_t kPpsPeriod = 0x00138;
constexpr uint32_t kPpsWidth = 0x0013C;
constexpr uint32_t kEventCtrl = 0x00140;
constexpr uint32_t kEventSampleLo[2] = {0x00144, 0x00150};
constexpr uint32_t kEventSampleHi[2] = {0x00148, 0x00154};
constexpr uint32_t kEventInfo[2] = {0x0014C, 0x00158};
constexpr uint32_t kPpsStatus = 0x0015C;
constexpr uint32_t kPpsInvalidLo = 0x00160;
constexpr uint32_t kPpsInvalidHi = 0x00164;
constexpr uint32_t kPpsStatusInvalid = 1u << 0;
constexpr uint32_t kPpsStatusSkipped = 1u << 1;
constexpr uint32_t kEventInfoValid = 1u << 4;

// Record rings, ring n at kRingBase + kRingStride * n
constexpr uint32_t kRingBase = 0x00300;
constexpr uint32_t kRingStride = 0x40;
constexpr uint32_t kRingBaseLo = 0x00;
constexpr uint32_t kRingBaseHi = 0x04;
constexpr uint32_t kRingSize = 0x08;
constexpr uint32_t kRingWrite = 0x0C;
constexpr uint32_t kRingRead = 0x10;
constexpr uint32_t kRingThreshold = 0x14;
constexpr uint32_t kRingCtrl = 0x18;
constexpr uint32_t kRingStatus = 0x1C;
constexpr uint32_t kRingDrops = 0x20;
constexpr uint32_t kRecCtrl = 0x00380;
constexpr uint32_t kDumpRecLo = 0x00384;
constexpr uint32_t kDumpRecHi = 0x00388;
constexpr uint32_t kSourceDrops = 0x0038C;
constexpr uint32_t kRecStatus = 0x00390;

constexpr uint32_t kRingStatusError = 1u << 0;
constexpr uint32_t kRingStatusBusy = 1u << 1;
constexpr uint32_t kRecCtrlMeas = 1u << 0;
constexpr uint32_t kRecCtrlEvent = 1u << 1;

// IRQ_STATUS bits of the rings and the timebase
constexpr uint32_t kIrqRingWritten[2] = {1u << 9, 1u << 10};
constexpr uint32_t kIrqRingThreshold[2] = {1u << 11, 1u << 12};
constexpr uint32_t kIrqRingError = 1u << 13;
constexpr uint32_t kIrqRecordDrop = 1u << 14;
constexpr uint32_t kIrqEventMark = 1u << 15;

// Acquisition engine
constexpr uint32_t kAcqCtrl = 0x00500;
constexpr uint32_t kAcqStart = 0x00504;
constexpr uint32_t kAcqSearch = 0x00508;
constexpr uint32_t kAcqDoppler = 0x0050C;
constexpr uint32_t kAcqCfar = 0x00510;
constexpr uint32_t kAcqScale = 0x00514;
constexpr uint32_t kAcqLength = 0x00518;
constexpr uint32_t kAcqCaptureLo = 0x0051C;
constexpr uint32_t kAcqCaptureHi = 0x00520;
constexpr uint32_t kAcqStatus = 0x00524;
constexpr uint32_t kAcqSnapLo = 0x00528;
constexpr uint32_t kAcqSnapHi = 0x0052C;
constexpr uint32_t kAcqSnapLength = 0x00530;
constexpr uint32_t kAcqExponent = 0x00534;
constexpr uint32_t kAcqNoiseLo = 0x00538;
constexpr uint32_t kAcqNoiseHi = 0x0053C;
constexpr uint32_t kAcqPeakValue[3] = {0x00540, 0x00550, 0x00560};
constexpr uint32_t kAcqPeakCode[3] = {0x00544, 0x00554, 0x00564};
constexpr uint32_t kAcqPeakBin[3] = {0x00548, 0x00558, 0x00568};

constexpr uint32_t kAcqCtrlCapture = 1u << 0;
constexpr uint32_t kAcqCtrlRecord = 1u << 1;
constexpr uint32_t kAcqStatusBusy = 1u << 0;
constexpr uint32_t kAcqStatusCapturing = 1u << 1;
constexpr uint32_t kAcqStatusDone = 1u << 2;
constexpr uint32_t kAcqStatusHeld = 1u << 3;
constexpr uint32_t kAcqStatusGap = 1u << 11;
constexpr uint32_t kIrqAcqDone = 1u << 18;

inline uint32_t acq_search(int channel, int k, int m, int n) {
  return (static_cast<uint32_t>(channel) & 0x3Fu) | ((static_cast<uint32_t>(k) & 0xFu) << 8) |
         ((static_cast<uint32_t>(m) & 0xFu) << 12) | ((static_cast<uint32_t>(n) & 0x1Fu) << 16);
}

inline uint32_t ring(int n, uint32_t offset) { return kRingBase + kRingStride * static_cast<uint32_t>(n) + offset; }

inline uint32_t channel(int ch) {
  return 0x10000u + 0x1000u * static_cast<uint32_t>(ch / 10) + 0x100u * static_cast<uint32_t>(ch % 10);
}

inline uint32_t code_mem(int ch) {
  return 0x80000u + 0x10000u * static_cast<uint32_t>(ch / 10) + 0x1000u * static_cast<uint32_t>(ch % 10);
}

}  // namespace tb::reg
