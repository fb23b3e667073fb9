#pragma once

#include <cstdint>

namespace tb::reg {

constexpr uint16_t kId = 0x000;
constexpr uint16_t kVariant = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kStatus = 0x00C;
constexpr uint16_t kIrqEn = 0x010;
constexpr uint16_t kWindowCount = 0x014;
constexpr uint16_t kLApply = 0x018;
constexpr uint16_t kTbCountLo = 0x020;
constexpr uint16_t kTbCountHi = 0x024;
constexpr uint16_t kSysrefCtrl = 0x028;
constexpr uint16_t kSysrefPeriod = 0x02C;
constexpr uint16_t kReloadLo = 0x030;
constexpr uint16_t kReloadHi = 0x034;
constexpr uint16_t kSysrefCaptLo = 0x038;
constexpr uint16_t kSysrefCaptHi = 0x03C;
constexpr uint16_t kMarkerShift = 0x040;
constexpr uint16_t kCommitNLo = 0x050;
constexpr uint16_t kCommitNHi = 0x054;
constexpr uint16_t kCommitCtrl = 0x058;
constexpr uint16_t kDirtyOfs = 0x060;
constexpr uint16_t kDirtyGain = 0x064;
constexpr uint16_t kDirtySkew = 0x068;
constexpr uint16_t kDirtyDtc = 0x06C;
constexpr uint16_t kDirtyCfg = 0x070;
constexpr uint16_t kGuardCount = 0x074;
constexpr uint16_t kSolverStatus = 0x078;

// Shadowed configuration
constexpr uint16_t kCalCtrl = 0x080;
constexpr uint16_t kOfsStep = 0x084;
constexpr uint16_t kOfsGear = 0x088;
constexpr uint16_t kGainStep = 0x08C;
constexpr uint16_t kGainGear = 0x090;
constexpr uint16_t kSkewStep = 0x094;
constexpr uint16_t kSkewGear = 0x098;
constexpr uint16_t kPwrFloor = 0x09C;
constexpr uint16_t kQualShift = 0x0A0;
constexpr uint16_t kMeanSpread = 0x0A4;
constexpr uint16_t kOfsDelta = 0x0A8;
constexpr uint16_t kTrimWin = 0x0AC;
constexpr uint16_t kTrimQ = 0x0B0;
constexpr uint16_t kTrimHold = 0x0B4;
constexpr uint16_t kSolverCfg = 0x0B8;
constexpr int kConfigRegs = 15;


constexpr uint16_t kCounterBase = 0x0C0;
constexpr int kCounters = 10;
constexpr int kCntFrzOvr = 0;
constexpr int kCntFrzSat = 1;
constexpr int kCntFrzPower = 2;
constexpr int kCntFrzSens = 3;
constexpr int kCntFrzMeanSpread = 4;
constexpr int kCntFrzPwrSpread = 5;
constexpr int kCntFrzOfsDelta = 6;
constexpr int kCntUpdateDropped = 7;
constexpr int kCntRealign = 8;
constexpr int kCntCommitCancelled = 9;

// Snapshot buffer
constexpr uint16_t kSnapCtrl = 0x0E8;
constexpr uint16_t kSnapStatus = 0x0EC;
constexpr uint16_t kSnapNLo = 0x0F0;
constexpr uint16_t kSnapNHi = 0x0F4;
constexpr uint16_t kSnapFirstLo = 0x0F8;
constexpr uint16_t kSnapFirstHi = 0x0FC;
constexpr int kSnapBeats = 1024;
constexpr uint16_t snap_data(int beat, int pair) {
  return static_cast<uint16_t>(0x8000 + 32 * beat + 4 * pair);
}

// Per-lane blocks
constexpr uint16_t shadow_ofs(int lane) { return static_cast<uint16_t>(0x100 + 16 * lane); }
constexpr uint16_t shadow_gain(int lane) { return static_cast<uint16_t>(0x104 + 16 * lane); }
constexpr uint16_t shadow_skew(int lane) { return static_cast<uint16_t>(0x108 + 16 * lane); }
constexpr uint16_t shadow_dtc(int lane) { return static_cast<uint16_t>(0x10C + 16 * lane); }
constexpr uint16_t active_ofs(int lane) { return static_cast<uint16_t>(0x200 + 16 * lane); }
constexpr uint16_t active_gain(int lane) { return static_cast<uint16_t>(0x204 + 16 * lane); }
constexpr uint16_t active_skew(int lane) { return static_cast<uint16_t>(0x208 + 16 * lane); }
constexpr uint16_t active_trim(int lane) { return static_cast<uint16_t>(0x20C + 16 * lane); }
constexpr uint16_t stat(int lane, int field) {
  return static_cast<uint16_t>(0x400 + 64 * lane + 8 * field);
}
constexpr uint16_t stat_ovr(int lane) { return static_cast<uint16_t>(0x430 + 64 * lane); }
constexpr uint16_t stat_sat(int lane) { return static_cast<uint16_t>(0x434 + 64 * lane); }

constexpr int kStatSum = 0;
constexpr int kStatPower = 1;
constexpr int kStatMsd = 2;
constexpr int kStatSens = 3;
constexpr int kStatOobB = 4;  // solver B_k
constexpr int kStatOobC = 5;  // solver C_k
constexpr uint32_t kSatSolver = 1u << 4;  // any B or C, every lane
constexpr uint32_t kSatMoment = 1u << 5;  // any moment sum, every lane

// CAL_CTRL fields
constexpr uint32_t kOfsEn = 1u << 0;
constexpr uint32_t kGainEn = 1u << 1;
constexpr uint32_t kSkewEn = 1u << 2;
constexpr uint32_t kTrimEn = 1u << 3;
constexpr uint32_t kDcRemove = 1u << 4;
constexpr uint32_t kModeMask = 3u << 5;
constexpr uint32_t kModeStatistics = 0u << 5;
constexpr uint32_t kModeHybrid = 1u << 5;
constexpr uint32_t kModeOutOfBand = 2u << 5;
constexpr uint32_t kModeAlias = 3u << 5;  // acts as hybrid
constexpr uint32_t mode(int m) { return static_cast<uint32_t>(m) << 5; }
constexpr uint32_t win_log2(int w) { return static_cast<uint32_t>(w) << 8; }
constexpr uint32_t kCalCtrlReset = 0x0C2F;

// SOLVER_CFG and SOLVER_STATUS fields
constexpr uint32_t kSolverCfgReset = 0x08660A0F;
constexpr uint32_t solver_cfg(int det_shift, int p2_shift, int moment_leak, int gear_slack, int warm_up) {
  return static_cast<uint32_t>(det_shift) | static_cast<uint32_t>(p2_shift) << 8 |
         static_cast<uint32_t>(moment_leak) << 16 | static_cast<uint32_t>(gear_slack) << 20 |
         static_cast<uint32_t>(warm_up) << 24;
}
constexpr uint32_t kFallbackAll = 0x1FE;  // pattern m in bit m
constexpr uint32_t kFallbackMask = kFallbackAll;
constexpr int kHeldShift = 16;  // lane k in bit 16 + k
constexpr uint32_t fallback_of(uint32_t status) { return status & kFallbackAll; }
constexpr uint32_t held_of(uint32_t status) { return status >> kHeldShift; }

// COMMIT_CTRL
constexpr uint32_t kArm = 1u << 0;
constexpr uint32_t kNow = 1u << 1;
constexpr uint32_t kCancel = 1u << 2;
constexpr uint32_t kArmed = 1u << 0;
constexpr uint32_t kFired = 1u << 1;
constexpr uint32_t kStopped = 1u << 2;

// SNAP_CTRL and SNAP_STATUS
constexpr uint32_t kSnapRaw = 1u << 0;
constexpr int kSnapImmediate = 0;
constexpr int kSnapIndex = 1;
constexpr int kSnapMarker = 2;
constexpr uint32_t snap_trigger(int trigger) { return static_cast<uint32_t>(trigger) << 1; }
constexpr uint32_t kSnapArm = 1u << 8;
constexpr uint32_t kSnapCancel = 1u << 9;
constexpr uint32_t kSnapArmed = 1u << 0;
constexpr uint32_t kSnapCapturing = 1u << 1;
constexpr uint32_t kSnapDone = 1u << 2;

// SYSREF_CTRL
constexpr uint32_t kSysrefOff = 0;
constexpr uint32_t kSysrefOneShot = 1;
constexpr uint32_t kSysrefContinuous = 2;
constexpr uint32_t kSysrefArm = 1u << 4;

// STATUS bits
constexpr int kStAccSat = 0;
constexpr int kStIntLimit = 1;
constexpr int kStTrimLimit = 2;
constexpr int kStFrzOvr = 3;
constexpr int kStFrzSat = 4;
constexpr int kStFrzPower = 5;
constexpr int kStFrzSens = 6;
constexpr int kStFrzMeanSpread = 7;
constexpr int kStFrzPwrSpread = 8;
constexpr int kStFrzOfsDelta = 9;
constexpr int kStRealign = 10;
constexpr int kStCommitCancelled = 11;
constexpr int kStCommitRefused = 12;
constexpr int kStCommitLanded = 13;
constexpr int kStWindowDone = 14;
constexpr int kStUpdateDropped = 15;
constexpr int kStSnapReadErr = 16;
constexpr int kStApbErr = 17;
constexpr int kStRestartRefused = 18;
constexpr int kStSnapDone = 19;
constexpr int kStSnapCancelled = 20;
constexpr int kStFrzGuard = 21;

// TUSER
constexpr int kTuserMarker = 16;
constexpr int kTuserRealign = 17;
constexpr int kTuserUpdate = 18;
constexpr int kTuserCommit = 19;
constexpr int kTuserWinStart = 20;

constexpr int kFirstWindow = 1024;
constexpr int kMinimumLead = 1024;
constexpr int kCommitPrep = 8;

}  // namespace tb::reg
