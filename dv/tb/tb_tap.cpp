// Testbench taps on nets inside the top

#include "tb_tap.h"

#include "svdpi.h"

namespace tb {

TapLog& tap_log() {
  static TapLog log;
  return log;
}

}  // namespace tb

// Called on the core edge that samples the nets, so they belong to the cycle before it
extern "C" void jbf_tb_tap_event(int overflow, int copy_busy) {
  tb::TapLog& log = tb::tap_log();
  int64_t cycle = log.cycle ? int64_t(*log.cycle) : -1;
  for (int lane = 0; lane < 8; lane++)
    if ((overflow >> lane) & 1) log.overflow[lane].push_back(cycle);
  static int busy = 0;
  if (copy_busy != busy) (copy_busy ? log.copy_rise : log.copy_fall).push_back(cycle);
  busy = copy_busy;
}
