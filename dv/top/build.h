#pragma once

// build parameters, given by dv/top/run_top.sh
#ifndef SBR_P
#define SBR_P 8
#endif
#ifndef SBR_VARIANT
#define SBR_VARIANT 0
#endif

namespace sbr {

constexpr int kP = SBR_P;
constexpr bool kCampus = SBR_VARIANT != 0;
constexpr int kNtaps = kCampus ? 31 : 15;

}  // namespace sbr
