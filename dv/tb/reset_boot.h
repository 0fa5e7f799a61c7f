#pragma once

#include <cstdint>
#include <functional>

#include "cal_env.h"

// a boot at the reset settings, 16,384 samples, with SETTLE up to 255
const uint64_t kResetCalBoot = 2700000;
const uint64_t kToneCheckCycles = 300000;

// edges counted from the release of a reset
struct FirstBoot {
  uint64_t write = 0;   // the BOOT write completed
  uint64_t tone = 0;    // first STATUS poll in TONE, 0 if none
  uint64_t left = 0;    // first STATUS poll past TONE, 0 if none
  uint32_t count = 0;   // TONE_SHORT read right after that poll
};

// Powers on, writes CTRL.BOOT once the tone shows and runs the given
// cycles into TONE. Returns false, with the error given, when the boot
// shows no TONE or has left it by then.
bool boot_into_tone(CalEnv &env, const char *when, uint64_t cycles);

// Polls STATUS back to back after a BOOT write until the boot has left
// TONE, and reads TONE_SHORT once it has. The count must lie within
// count_slack of the ideal. released is the clk cycle count at the release.
void watch_tone(CalEnv &env, const char *when, uint64_t released,
                double count_slack, FirstBoot &times);

// Writes CTRL.BOOT with its setup phase ending one edge before the given
// edge after the release, so that it must complete at that edge with no
// wait state. The sweep results of the probe are cleared before it.
void write_boot_at(CalEnv &env, const char *when, uint64_t released,
                   uint64_t edge);

// Releases a reset through release(), then writes CTRL.BOOT with its setup
// phase ending at edge 3, so that it completes at edge 4 with no wait state.
// SETTLE is written in the next access when settle is not 0. The boot is
// then followed through TONE as watch_tone does, with a count slack of 2.
FirstBoot boot_at_release(CalEnv &env, const char *when,
                          const std::function<void()> &release,
                          uint32_t settle);

// Waits for DONE and checks the boot against the calibration reference and
// the verdicts that the ideal short count gives under env.ref. False when
// DONE was not reached.
bool check_reset_boot(CalEnv &env, const char *when, const FirstBoot &times);
