#pragma once
#include <cstdint>

// offsets and fields of the register map
namespace reg {

constexpr uint32_t kId = 0x000;
constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kCtrl = 0x008;
constexpr uint32_t kFeSkewInt = 0x010;
constexpr uint32_t kFeSkewFrac = 0x014;
constexpr uint32_t kFeCfg = 0x018;
constexpr uint32_t kLosCfg = 0x01c;
constexpr uint32_t kCdTarget = 0x020;
constexpr uint32_t kCdStep = 0x024;
constexpr uint32_t kScanRange = 0x028;
constexpr uint32_t kScanStep = 0x02c;
constexpr uint32_t kTrCfg = 0x030;
constexpr uint32_t kEqaCfg = 0x034;
constexpr uint32_t kFoeCfg = 0x038;
constexpr uint32_t kCprFsCfg = 0x03c;
constexpr uint32_t kSeqTo0 = 0x040;
constexpr uint32_t kSeqTo1 = 0x044;
constexpr uint32_t kSeqTo2 = 0x048;
constexpr uint32_t kSeqTo3 = 0x04c;
constexpr uint32_t kSeqTo4 = 0x050;
constexpr uint32_t kHealth = 0x054;
constexpr uint32_t kShadow = 0x080;
constexpr uint32_t kCommit = 0x084;
constexpr uint32_t kCmtStatus = 0x088;
constexpr uint32_t kCmtApplied = 0x08c;
constexpr uint32_t kActive = 0x090;
constexpr uint32_t kStatus = 0x100;
constexpr uint32_t kFrame = 0x104;
constexpr uint32_t kSeqInfo = 0x108;
constexpr uint32_t kCntOvrX = 0x120;
constexpr uint32_t kCntOvrY = 0x124;
constexpr uint32_t kCntNodata = 0x128;
constexpr uint32_t kCntEqa = 0x12c;
constexpr uint32_t kCntCprFs = 0x130;
constexpr uint32_t kCntSwap = 0x134;
constexpr uint32_t kMonNvar = 0x140;
constexpr uint32_t kMonSnr = 0x144;
constexpr uint32_t kMonCd = 0x148;
constexpr uint32_t kMonFoe = 0x14c;
constexpr uint32_t kMonTr = 0x150;
constexpr uint32_t kMonEqa = 0x154;
constexpr uint32_t kIrqStatus = 0x180;
constexpr uint32_t kIrqEnable = 0x184;

constexpr uint32_t kIdValue = 0x53420100;

constexpr uint32_t kCtrlSoftRst = 1u << 0;
constexpr uint32_t kCtrlAcqStart = 1u << 1;
constexpr uint32_t kCtrlAcqStop = 1u << 2;
constexpr uint32_t kCtrlCntClear = 1u << 3;
constexpr uint32_t kCtrlIrqEn = 1u << 8;
constexpr uint32_t kCtrlScanEn = 1u << 9;

constexpr uint32_t kCommitImm = 1u << 16;

constexpr uint32_t kStatusStateMask = 0xf;
constexpr uint32_t kStatusGridValid = 1u << 14;
constexpr uint32_t kStatusFsLock = 1u << 12;

constexpr uint32_t kIrqLowSnr = 1u << 14;

// restart causes of SEQ_INFO
constexpr uint32_t kCauseTimeout = 4;
constexpr uint32_t kCauseLowSnr = 8;

constexpr uint32_t kStateIdle = 0;
constexpr uint32_t kStateTrack = 9;

// step sizes after reset: MU_ACQ is 6 + log2(P / 8), MU_TRACK is 10
constexpr int mu_acq_reset(int p) { return p >= 64 ? 9 : p >= 32 ? 8 : p >= 16 ? 7 : 6; }
constexpr int kMuTrackReset = 10;

// sequencer times count 2,048 symbols, 2048 / P cycles
constexpr uint32_t kTimeUnitSymbols = 2048;
constexpr uint32_t time_unit_cycles(int p) { return kTimeUnitSymbols / static_cast<uint32_t>(p); }
constexpr uint32_t track_dwell_reset(int p) { return static_cast<uint32_t>(p / 2); }

// HEALTH: SNR_MIN in 1/16 dB, FRAMES, RESTART_EN
constexpr uint32_t kHealthReset = 8u << 16;
inline uint32_t health(int snr_min, int frames, bool restart) {
  return (static_cast<uint32_t>(snr_min) & 0xffffu) | (static_cast<uint32_t>(frames & 0xff) << 16) |
         (static_cast<uint32_t>(restart) << 24);
}

inline uint32_t shadow(int mod, int ntaps, int mu_acq, int mu_track = kMuTrackReset) {
  return static_cast<uint32_t>(mod & 1) | (static_cast<uint32_t>(ntaps & 0x3f) << 8) |
         (static_cast<uint32_t>(mu_acq & 0xf) << 16) | (static_cast<uint32_t>(mu_track & 0xf) << 20);
}

inline const char *state_name(uint32_t s) {
  static const char *names[] = {"IDLE", "SETTLE", "CD", "TR", "CMA", "FOE", "CPR", "FS", "RDE", "TRACK"};
  return s < 10 ? names[s] : "?";
}

constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;

}  // namespace reg
