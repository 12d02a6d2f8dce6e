// Register file of the reference model: ownership, run lock and configuration
#include "uvl_model.h"

namespace uvl {

namespace {

constexpr int kMfgMaskWords = 16;
constexpr uint32_t kMfgOvrStride = 16;
constexpr uint32_t kMfgOvrCountMax = 8;
constexpr uint32_t kWdogMinimum = 16;
constexpr uint32_t kWdogProgressMinimum = 64;
constexpr uint32_t kShiftLenMax = 200;
constexpr uint32_t kStaggerRefused = 7;

bool is_mfg_mask(uint32_t addr) {
  return addr >= kRegMfgMask && addr < kRegMfgMask + 4 * kMfgMaskWords && addr % 4 == 0;
}

// MFG_OVR_SEL_e, LO_e and HI_e; 0x18C + 16e is unmapped
bool is_mfg_override(uint32_t addr) {
  if (addr < kRegMfgOvrSel || addr >= kRegMfgOvrSel + kMfgOvrStride * kMfgOverrides || addr % 4) return false;
  return (addr - kRegMfgOvrSel) % kMfgOvrStride < 12;
}

bool is_read_only(uint32_t addr) {
  switch (addr) {
    case kRegId:
    case kRegVersion:
    case kRegStatus:
    case kRegTpApplied:
    case kRegStreamStatus:
      return true;
    default:
      return addr >= kRegResult && addr <= kRegFifoPop && addr % 4 == 0;
  }
}

}  // namespace

bool is_result_code(uint32_t code) {
  switch (code) {
    case kResultNone:
    case kResultFail:
    case kResultBistFault:
    case kResultAborted:
    case kResultRunning:
    case kResultComplete:
    case kResultIntermittent:
    case kResultPass:
      return true;
    default:
      return false;
  }
}

bool RegisterModel::is_config(uint32_t addr) {
  switch (addr) {
    case kRegMode:
    case kRegRun:
    case kRegCapture:
    case kRegDroop:
    case kRegWdogQch:
    case kRegWdogOtp:
    case kRegWdogReset:
    case kRegWdogProgress:
    case kRegTpEnable:
    case kRegMfgOvrCount:
      return true;
    default:
      return is_mfg_mask(addr) || is_mfg_override(addr);
  }
}

bool RegisterModel::is_mapped(uint32_t addr) { return addr == kRegCtrl || is_config(addr) || is_read_only(addr); }

uint32_t RegisterModel::reset_value(uint32_t addr) {
  switch (addr) {
    case kRegRun:
      return 0x00C8FF0Fu;
    case kRegDroop:
      return 0x10000040u;
    case kRegWdogQch:
    case kRegWdogProgress:
      return 4096;
    case kRegWdogOtp:
      return 1024;
    case kRegWdogReset:
      return 65535;
    default:
      return 0;
  }
}

// Reserved bits read 0
uint32_t RegisterModel::field_mask(uint32_t addr) {
  switch (addr) {
    case kRegMode:
      return 0x37u;
    case kRegRun:
      return 0x00FFFF0Fu;
    case kRegCapture:
      return 0xFFu;
    case kRegDroop:
      return 0xFFFF0FFFu;
    case kRegWdogQch:
    case kRegWdogOtp:
    case kRegWdogReset:
    case kRegWdogProgress:
    case kRegTpEnable:
      return 0xFFFFu;
    case kRegMfgOvrCount:
      return 0xFu;
    default:
      if (is_mfg_override(addr) && (addr - kRegMfgOvrSel) % kMfgOvrStride == 0) return 0x7FFFu;
      return is_config(addr) ? 0xFFFFFFFFu : 0;
  }
}

bool RegisterModel::legal(uint32_t addr, uint32_t value) {
  switch (addr) {
    case kRegRun: {
      const uint32_t shift_len = value >> 16 & 0xFF;
      return shift_len >= 1 && shift_len <= kShiftLenMax;
    }
    case kRegCapture:
      return (value >> 5 & 7) != kStaggerRefused;
    case kRegDroop:
      return (value >> 16) != 0;
    case kRegWdogQch:
    case kRegWdogOtp:
    case kRegWdogReset:
      return (value & 0xFFFF) >= kWdogMinimum;
    case kRegWdogProgress:
      return (value & 0xFFFF) >= kWdogProgressMinimum;
    case kRegMfgOvrCount:
      return (value & 0xF) <= kMfgOvrCountMax;
    default:
      return is_config(addr);
  }
}

void RegisterModel::reset() {
  owner_ = 0;
  phase_ = RunPhase::kNone;
  log_ = LogImage{};
  held_causes_ = 0;
  config_.clear();
}

uint32_t RegisterModel::config(uint32_t addr) const {
  const auto found = config_.find(addr);
  return found != config_.end() ? found->second : reset_value(addr);
}

uint32_t RegisterModel::status_flags() const {
  uint32_t status = static_cast<uint32_t>(owner_);
  if (run_lock()) status |= kStatusRunActive;
  if (log_.error) status |= kStatusError;
  if (start_blocked()) status |= kStatusStartBlocked;
  return status;
}

// A stuck result bit can turn a fail into none, so the error counts as well
bool RegisterModel::start_blocked() const { return log_.result != kResultNone || log_.error; }

// A side takes ownership with its first accepted configuration write or
// START, and every configuration register returns to its reset value
void RegisterModel::take(RequestSide side) {
  if (owner_ != 0) return;
  owner_ = side;
  config_.clear();
}

bool RegisterModel::read(RequestSide side, uint32_t addr, uint32_t& value) const {
  value = 0;
  if (!is_mapped(addr)) return false;
  if (addr == kRegFifoPop) return owner_ == 0 || owner_ == side;
  if (is_config(addr)) value = config(addr);
  if (addr == kRegId) value = kIdValue;
  if (addr == kRegVersion) value = kVersionValue;
  return true;
}

bool RegisterModel::write(RequestSide side, uint32_t addr, uint32_t value, bool apb_attributes) {
  if (side == kSideApb && !apb_attributes) return false;
  if (addr == kRegCtrl) return control(side, value);
  if (!is_config(addr)) return false;
  if (owner_ != 0 && owner_ != side) return false;
  if (run_lock() || !legal(addr, value)) return false;
  take(side);
  config_[addr] = value & field_mask(addr);
  return true;
}

bool RegisterModel::control(RequestSide side, uint32_t command) {
  // No command bit, or a single reserved bit, does nothing
  if (command & (command - 1)) return false;
  const bool owner_or_free = owner_ == 0 || owner_ == side;
  switch (command) {
    case kCtrlStart:
      if (!owner_or_free || run_lock() || start_blocked()) return false;
      take(side);
      phase_ = RunPhase::kRun;
      log_.result = kResultRunning;
      return true;
    case kCtrlAbort:
      // The run's answer to an ABORT is the test's to predict. In the
      // self-check's count and in the safe state it does nothing.
      return side == kSideApb || owner_ == side;
    case kCtrlRelease:
      if ((owner_ != side && side != kSideApb) || run_lock()) return false;
      owner_ = 0;
      return true;
    case kCtrlLogClear:
      if (!(owner_or_free || side == kSideApb) || phase_ == RunPhase::kRun) return false;
      log_ = log_clear(log_, held_causes_, phase_ != RunPhase::kNone);
      return true;
    default:
      return true;
  }
}

// Wait of START for the ports

StartWaitPrediction predict_start_wait(int wdog_qch, int last_return, int abort_at, int slack) {
  StartWaitPrediction prediction;
  bool returns_in_time = last_return <= wdog_qch - slack;
  bool returns_late = last_return >= wdog_qch + slack;
  int ends_by = returns_in_time ? last_return : wdog_qch;
  if (abort_at >= 0 && abort_at + slack <= ends_by && (returns_in_time || returns_late)) {
    prediction.end = StartWaitEnd::kAbort;
    prediction.result = kResultAborted;
    prediction.cause = kCauseAbortQuiesce;
  } else if (abort_at >= 0 && abort_at < ends_by + slack) {
    prediction.end = StartWaitEnd::kUndecided;
  } else if (returns_in_time) {
    prediction.end = StartWaitEnd::kRequest;
  } else if (returns_late) {
    prediction.end = StartWaitEnd::kTimeout;
    prediction.result = kResultBistFault;
    prediction.cause = kCauseQchTimeout;
  }
  return prediction;
}

}  // namespace uvl
