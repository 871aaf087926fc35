// Scan sequencer unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <iterator>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_seq.h"
#include "verilated.h"

#include "../../../sw/jbf_regs.h"
#include "../common/unit_bench.h"

namespace {

constexpr uint64_t kWatchdogCycles = 3000000;
constexpr uint64_t kNever = ~0ull;

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vtb_seq> dut;
uint64_t cycle_count = 0;
std::string test_name;
std::mt19937 rng;

[[noreturn]] void fail(const std::string& reason) {
  std::printf("FAIL %s: %s (cycle %llu)\n", test_name.c_str(), reason.c_str(),
              static_cast<unsigned long long>(cycle_count));
  dut->final();
  std::exit(1);
}

void check(bool condition, const std::string& what) {
  if (!condition) {
    fail(what);
  }
}

uint32_t random_range(uint32_t low, uint32_t high) { return low + rng() % (high - low + 1); }

// One firing list as software writes it
struct List {
  uint32_t count = 1;
  std::vector<uint32_t> firing = std::vector<uint32_t>(JBF_FIRING_ENTRIES, 0);
  uint64_t scan[JBF_SCAN_ENTRIES] = {};
  uint32_t decim_log2 = 0;
  int id = 0;
};

uint64_t scan_of(const List& list, uint32_t firing_word) {
  return list.scan[JBF_FIELD_GET(JBF_FIRING_SCAN_INDEX, firing_word)];
}

uint32_t pri_of(uint64_t scan) { return static_cast<uint32_t>(scan >> 32) & 0xFFFF; }
uint32_t depth_of(uint64_t scan) { return JBF_FIELD_GET(JBF_SCAN_DEPTH, static_cast<uint32_t>(scan)); }
uint32_t beams_of(uint64_t scan) {
  return JBF_FIELD_GET(JBF_SCAN_BEAMS_M1, static_cast<uint32_t>(scan)) + 1;
}

// Decoded line descriptor
struct Line {
  uint32_t frame;
  uint32_t index;
  uint32_t first_beam;
  uint32_t fire_round;
  uint32_t firing;
  uint64_t scan;
};

template <typename Wide>
Line decode_line(const Wide& wide) {
  const uint32_t* words = wide.data();
  Line line;
  line.scan = unit_bench::get_bits(words, 0, 64);
  line.firing = static_cast<uint32_t>(unit_bench::get_bits(words, 64, 32));
  line.fire_round = static_cast<uint32_t>(unit_bench::get_bits(words, 96, 16));
  line.first_beam = static_cast<uint32_t>(unit_bench::get_bits(words, 112, 12));
  line.index = static_cast<uint32_t>(unit_bench::get_bits(words, 124, 10));
  line.frame = static_cast<uint32_t>(unit_bench::get_bits(words, 134, 16));
  return line;
}

// Environment knobs set by each test. The output closes a line less than a
// round after the delay unit, as the datapath does, so that no more than two
// fired lines wait for it.
struct Knobs {
  uint32_t prep_min = 20;
  uint32_t prep_max = 300;
  uint32_t out_min = 5;
  uint32_t out_max = 60;
  uint64_t hold_out_until = 0;
};

Knobs knobs;

// Inputs the sequencer sees in one cycle
struct Inputs {
  bool run;
  uint32_t cycle;
  uint32_t round;
  bool trig;
  bool tx_ready;
  bool delay_done;
  bool out_done;
  bool ctrl_run;
  bool ctrl_freeze;
  bool ctrl_trig_ext;
  bool single_pulse;
  bool abort_pulse;
  bool swap_pending;
  bool copy_busy;
};

// Waits that an abort can end before a single frame's first fire, with RUN clear
enum SingleAbort {
  kAbortFetch,
  kAbortPrep,
  kAbortCopy,
  kAbortPri,
  kAbortTrigger,
  kAbortFreeze,
  kAbortCadence,
  kAbortWithSingle,
  kAbortOther,
  kSingleAbortKinds
};

const char* kSingleAborts[kSingleAbortKinds] = {"fetching entry 0",
                                                 "preparing entry 0",
                                                 "in the copy-back of a swap",
                                                 "waiting for the PRI",
                                                 "waiting for a trigger",
                                                 "frozen",
                                                 "on a loss of the cadence",
                                                 "written with SINGLE",
                                                 "waiting for a boundary or a line"};

// Reference model of the scan rules, written from the control specification
struct Model {
  List shadow;
  List active;
  uint32_t frame = 0;
  uint32_t next = 0;
  uint32_t first_beam = 0;
  bool single_pending = false;
  bool stopped = false;
  bool in_flight = false;
  uint32_t outstanding = 0;
  uint64_t boundaries_since = kNever;
  bool trig_armed = false;
  bool trig_prev = false;
  bool run_prev = false;

  // Transmit model
  bool prep_valid = false;
  Line prep_line{};
  uint64_t prep_seen = 0;
  uint64_t ready_at = kNever;

  // Delay and output models
  uint64_t line_end = kNever;
  std::deque<uint64_t> out_done_at;
  int frame_list = -1;
  std::vector<int> frame_lists;
  uint64_t swap_requested_at = kNever;
  uint64_t last_apply = kNever;
  // A swap opened this frame, and no line has fired, no abort or invalid
  // entry has ended it and the scan has not gone idle since
  bool frame_fresh = false;

  // Counts
  uint64_t fires = 0;
  uint64_t aborts = 0;
  uint64_t applies = 0;
  uint64_t early_triggers = 0;
  uint64_t stretches = 0;
  uint64_t config_errors = 0;
  uint64_t abort_phase[4] = {};
  uint64_t single_aborts[kSingleAbortKinds] = {};
  Line last_fired{};
};

const char* kAbortPhases[4] = {"waiting", "preparing", "line in flight", "draining"};

Model model;
Inputs previous{};
bool expect_fire_previous = false;
bool expect_abort_previous = false;
bool expect_early_previous = false;
bool previous_valid = false;
bool sched_run = false;
uint32_t sched_cycle = 0;
uint32_t sched_round = 0;
bool trig_level = false;
uint32_t delay_done_pending = 0;

bool entry_valid(const List& list, uint32_t index, bool frame_start) {
  uint32_t word = list.firing[index];
  uint64_t scan = scan_of(list, word);
  if (JBF_FIELD_GET(JBF_FIRING_MODE, word) == 3 || depth_of(scan) == 0) {
    return false;
  }

  // The line with its post-filter tail must fit the 12-bit sample count
  uint32_t decimation = 1u << list.decim_log2;
  if (depth_of(scan) + 15 * (decimation - 1) > 4095) {
    return false;
  }
  if (frame_start && (list.count == 0 || list.count > JBF_FIRING_ENTRIES)) {
    return false;
  }
  return true;
}

Line expected_line() {
  Line line;
  line.frame = model.frame & 0xFFFF;
  line.index = model.next;
  line.first_beam = model.first_beam & 0xFFF;
  line.firing = model.active.firing[model.next];
  line.scan = scan_of(model.active, line.firing);
  line.fire_round = 0;
  return line;
}

bool same_line(const Line& a, const Line& b) {
  return a.frame == b.frame && a.index == b.index && a.first_beam == b.first_beam &&
         a.firing == b.firing && a.scan == b.scan;
}

std::string describe(const Line& line) {
  char text[160];
  std::snprintf(text, sizeof text, "frame %u firing %u first_beam %u entry 0x%08x scan 0x%016llx",
                line.frame, line.index, line.first_beam, line.firing,
                static_cast<unsigned long long>(line.scan));
  return text;
}

bool tx_ready_for_next(uint64_t at) {
  return model.prep_valid && model.ready_at <= at && same_line(model.prep_line, expected_line());
}

// The spec firing rule at a round boundary
bool expected_fire(const Inputs& in, uint64_t at) {
  bool boundary = in.run && in.cycle == 0;
  bool abort = in.abort_pulse || (model.in_flight && !in.run);
  bool frame_start = model.next == 0;
  bool wanted = !model.stopped && (!frame_start || in.ctrl_run || model.single_pending);
  uint32_t pri = std::max<uint32_t>(1, pri_of(expected_line().scan));
  bool timing = in.ctrl_trig_ext
                    ? model.trig_armed
                    : (model.boundaries_since == kNever || model.boundaries_since + 1 >= pri);
  // A line closed on this boundary no longer holds back the next one
  bool open = model.in_flight && !in.delay_done;
  return boundary && !abort && tx_ready_for_next(at - 1) && !open && timing &&
         !in.ctrl_freeze && wanted && !(frame_start && in.swap_pending && !(model.frame_fresh && wanted));
}

// Name the wait that an abort ends, taken before the abort updates the model
SingleAbort single_abort_kind(const Inputs& in, uint64_t at) {
  if (in.single_pulse) {
    return kAbortWithSingle;
  }
  if (!in.abort_pulse) {
    return kAbortCadence;
  }
  if (model.frame_fresh && in.copy_busy) {
    return kAbortCopy;
  }
  if (!model.prep_valid) {
    return kAbortFetch;
  }
  if (model.ready_at > at) {
    return kAbortPrep;
  }
  if (in.ctrl_freeze) {
    return kAbortFreeze;
  }
  if (in.ctrl_trig_ext) {
    return model.trig_armed ? kAbortOther : kAbortTrigger;
  }
  uint32_t pri = std::max<uint32_t>(1, pri_of(expected_line().scan));
  bool elapsed = model.boundaries_since == kNever || model.boundaries_since + 1 >= pri;
  return elapsed ? kAbortOther : kAbortPri;
}

// Apply what the design decided in the previous cycle, and check it
void update_model(const Inputs& in, uint64_t at) {
  bool fire = dut->seq_all_fire_q;
  bool abort = dut->seq_all_abort_q;
  bool apply = dut->seq_regs_swap_apply_q;
  bool prep = dut->seq_tx_prep_valid_q;
  uint32_t events = dut->seq_regs_event_q;

  check(abort == expect_abort_previous, abort ? "unexpected abort" : "missing abort");
  if (fire != expect_fire_previous) {
    Line want = expected_line();
    fail(std::string(fire ? "unexpected fire" : "missing fire") + ", next expected " +
         describe(want));
  }
  check(!((events >> 1) & 1) == !expect_early_previous, "TRIGGER_EARLY event mismatch");
  check(!(fire && abort), "fire and abort together");

  bool in_flight_before = model.in_flight;
  bool frame_start_before = model.next == 0;

  // Idle as the Swap while idle rule defines it, taken before this step. The
  // copy-back starts in the cycle after the apply, which is not idle either.
  bool frame_in_progress = model.next != 0 || in.ctrl_run || model.single_pending;
  bool idle_before = !frame_in_progress && !model.in_flight && model.outstanding == 0 &&
                     !in.copy_busy && model.last_apply + 1 != at;

  if (fire) {
    Line line = decode_line(dut->seq_all_line_q);
    Line want = expected_line();
    check(same_line(line, want), "fired " + describe(line) + ", expected " + describe(want));
    check(line.fire_round == previous.round, "fire_round is not the round of the boundary");
    if (frame_start_before) {
      model.frame_list = model.active.id;
      model.frame_lists.push_back(model.active.id);
      // Every frame that starts after a swap request uses the new list, except
      // the frame that an earlier swap opened, which runs its own list first
      check(model.swap_requested_at == kNever || model.swap_requested_at > at || model.frame_fresh,
            "frame started after a swap request without the swap");
    }
    check(model.frame_list == model.active.id, "frame mixes two lists");
    model.fires++;
    model.last_fired = line;
    model.frame_fresh = false;
    model.in_flight = true;
    model.outstanding++;
    model.boundaries_since = 0;
    model.trig_armed = false;
    model.line_end = at + 64ull * depth_of(line.scan);
    if (frame_start_before) {
      model.single_pending = false;
    }
    if (model.next + 1 >= model.active.count) {
      model.next = 0;
      model.frame++;
      model.first_beam = 0;
    } else {
      model.next++;
      model.first_beam += beams_of(line.scan);
    }
    model.prep_valid = false;
    model.ready_at = kNever;
  } else if (abort) {
    // Count the aborts of a single frame that has not fired, and those that
    // meet a SINGLE in the same cycle
    if (!in.ctrl_run && (in.single_pulse || (model.single_pending && model.next == 0))) {
      model.single_aborts[single_abort_kind(in, at)]++;
    }
    model.aborts++;
    model.frame_fresh = false;
    int phase = 0;
    if (model.in_flight) {
      phase = 2;
    } else if (model.outstanding > 0) {
      phase = 3;
    } else if (model.prep_valid && model.ready_at > at) {
      phase = 1;
    }
    model.abort_phase[phase]++;
    if (model.in_flight) {
      uint64_t when = at + random_range(knobs.out_min, knobs.out_max);
      if (!model.out_done_at.empty()) {
        when = std::max(when, model.out_done_at.back() + 1);
      }
      model.out_done_at.push_back(when);
    }
    model.in_flight = false;
    model.line_end = kNever;
    delay_done_pending = 2;
    if (model.next != 0) {
      model.frame++;
    }
    model.next = 0;
    model.first_beam = 0;
    // The abort ends a single frame that has not fired yet
    model.single_pending = false;
    model.prep_valid = false;
    model.ready_at = kNever;
  } else if (in.delay_done) {
    model.in_flight = false;
  }

  if (in.out_done && model.outstanding > 0) {
    model.outstanding--;
  }
  if (in.run && in.cycle == 0 && !fire && model.boundaries_since != kNever) {
    model.boundaries_since++;
  }

  // Trigger arming
  bool rise = in.trig && !model.trig_prev;
  model.trig_prev = in.trig;
  if (fire || !in.ctrl_trig_ext) {
    model.trig_armed = false;
  } else if (rise && !in_flight_before) {
    model.trig_armed = true;
  }

  // Start requests
  if (in.single_pulse) {
    model.single_pending = true;
  }
  if (in.single_pulse || (in.ctrl_run && !model.run_prev)) {
    model.stopped = false;
  }
  model.run_prev = in.ctrl_run;

  // Swap
  if (apply) {
    check(in_flight_before == false && model.outstanding == 0,
          "swap before every fired line left the output");
    check(model.next == 0, "swap inside a frame");
    check(!in.copy_busy, "swap during the copy-back");
    model.active = model.shadow;
    model.applies++;
    model.swap_requested_at = kNever;
    model.frame_fresh = true;
    model.stopped = false;
    model.prep_valid = false;
    model.ready_at = kNever;
    model.last_apply = at;
  } else if (idle_before) {
    // An idle scan ends the frame that a swap opened
    model.frame_fresh = false;
  }

  // First cycle a swap is seen pending
  if (in.swap_pending && !apply && model.last_apply + 1 != at &&
      model.swap_requested_at == kNever) {
    model.swap_requested_at = at;
  }

  // Transmit preparation
  if (prep) {
    Line line = decode_line(dut->seq_tx_prep_line_q);
    Line want = expected_line();
    check(same_line(line, want), "prepared " + describe(line) + ", expected " + describe(want));
    check(entry_valid(model.active, model.next, model.next == 0), "invalid entry prepared");
    model.prep_valid = true;
    model.prep_line = line;
    model.prep_seen = at;
    model.ready_at = at + random_range(knobs.prep_min, knobs.prep_max);
  }

  // Events
  if (events & 4) {
    model.stretches++;
  }
  if (events & 2) {
    model.early_triggers++;
  }
  if (events & 1) {
    check(!entry_valid(model.active, model.next, model.next == 0),
          "CONFIG_INVALID for a valid entry");
    model.config_errors++;
    model.frame_fresh = false;
    model.stopped = true;
    model.single_pending = false;
    if (model.next != 0) {
      model.frame++;
    }
    model.next = 0;
    model.first_beam = 0;
  }
}

// One clock cycle of environment, checks and design
void cycle() {
  uint64_t at = cycle_count;

  // Drive the round schedule, the trigger and the models
  Inputs in{};
  in.run = sched_run;
  in.cycle = sched_cycle;
  in.round = sched_round;
  in.trig = trig_level;
  in.tx_ready = model.prep_valid && model.ready_at <= at;
  in.delay_done = false;
  if (model.line_end == at) {
    in.delay_done = true;
    model.line_end = kNever;
    uint64_t when = at + random_range(knobs.out_min, knobs.out_max);
    when = std::max(when, knobs.hold_out_until);
    if (!model.out_done_at.empty()) {
      when = std::max(when, model.out_done_at.back() + 1);
    }
    model.out_done_at.push_back(when);
  }
  if (delay_done_pending > 0 && --delay_done_pending == 0) {
    in.delay_done = true;
  }
  in.out_done = !model.out_done_at.empty() && model.out_done_at.front() <= at;
  if (in.out_done) {
    model.out_done_at.pop_front();
  }
  dut->sched_run = in.run;
  dut->sched_cycle = in.cycle;
  dut->sched_round = in.round;
  dut->trig_sync = in.trig;
  dut->tx_seq_ready_q = in.tx_ready;
  dut->delay_seq_line_done_q = in.delay_done;
  dut->out_seq_line_done_q = in.out_done;
  dut->clk = 0;
  dut->eval();

  // Sequencer inputs coming from the register file
  uint32_t ctrl = dut->regs_all_ctrl_q;
  in.ctrl_run = (ctrl >> 13) & 1;
  in.ctrl_freeze = (ctrl >> 12) & 1;
  in.ctrl_trig_ext = (ctrl >> 11) & 1;
  in.single_pulse = (ctrl >> 2) & 1;
  in.abort_pulse = (ctrl >> 1) & 1;
  in.swap_pending = dut->regs_seq_swap_pending_q;
  in.copy_busy = dut->regs_seq_copy_busy_q;

  if (previous_valid) {
    update_model(previous, at - 1);
  }
  check(dut->seq_afe_idle_q == !model.in_flight, "seq_afe_idle_q disagrees with the line state");

  expect_fire_previous = expected_fire(in, at);
  expect_abort_previous = in.abort_pulse || (model.in_flight && !in.run);
  expect_early_previous = in.ctrl_trig_ext && in.trig && !model.trig_prev && model.in_flight;
  previous = in;
  previous_valid = true;

  dut->clk = 1;
  dut->eval();
  context->timeInc(2);

  // Advance the schedule
  if (sched_run) {
    sched_cycle = (sched_cycle + 1) % 64;
    if (sched_cycle == 0) {
      sched_round = (sched_round + 1) & 0xFFFF;
    }
  }
  if (++cycle_count > kWatchdogCycles) {
    fail("watchdog expired");
  }
}

void run_cycles(uint64_t count) {
  for (uint64_t i = 0; i < count; i++) {
    cycle();
  }
}

void run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  for (uint64_t i = 0; i < limit; i++) {
    if (done()) {
      return;
    }
    cycle();
  }
  fail("timed out waiting for " + what);
}

// APB master running the environment every cycle
uint32_t apb_access(bool write, uint32_t address, uint32_t data) {
  dut->apb_psel = 1;
  dut->apb_penable = 0;
  dut->apb_pwrite = write;
  dut->apb_paddr = address;
  dut->apb_pwdata = data;
  dut->apb_pstrb = 0xF;
  cycle();
  dut->apb_penable = 1;
  for (int waits = 0;; waits++) {
    dut->clk = 0;
    dut->eval();
    if (dut->apb_pready) {
      break;
    }
    check(waits < 2000, "APB transfer never completed");
    cycle();
  }
  uint32_t result = dut->apb_prdata;
  check(!dut->apb_pslverr, "APB error");
  cycle();
  dut->apb_psel = 0;
  dut->apb_penable = 0;
  return result;
}

void write_reg(uint32_t address, uint32_t data) { apb_access(true, address, data); }
uint32_t read_reg(uint32_t address) { return apb_access(false, address, 0); }

void command(uint32_t bits) { write_reg(JBF_CMD, bits); }

uint32_t ctrl_value = 0;
void set_ctrl(uint32_t value) {
  ctrl_value = value;
  write_reg(JBF_CTRL, value);
}

// Entries with one field replaced
uint64_t with_depth(uint64_t scan, uint32_t depth) {
  return (scan & ~static_cast<uint64_t>(JBF_SCAN_DEPTH_MASK)) | JBF_FIELD(JBF_SCAN_DEPTH, depth);
}

uint64_t with_pri(uint64_t scan, uint32_t pri) {
  return (scan & ~(static_cast<uint64_t>(JBF_SCAN_PRI_MASK) << 32)) |
         (static_cast<uint64_t>(JBF_FIELD(JBF_SCAN_PRI, pri)) << 32);
}

uint32_t with_scan_index(uint32_t firing, uint32_t index) {
  return (firing & ~JBF_FIRING_SCAN_INDEX_MASK) | JBF_FIELD(JBF_FIRING_SCAN_INDEX, index);
}

// Random list with valid entries
List make_list(int id, uint32_t count, uint32_t max_depth, uint32_t max_pri) {
  List list;
  list.id = id;
  list.count = count;
  for (uint32_t s = 0; s < JBF_SCAN_ENTRIES; s++) {
    uint32_t word0 = JBF_FIELD(JBF_SCAN_BEAMS_M1, rng() % 4) |
                     JBF_FIELD(JBF_SCAN_MLA_SPACING, rng() & 0xFF) |
                     JBF_FIELD(JBF_SCAN_DEPTH, random_range(1, max_depth)) |
                     JBF_FIELD(JBF_SCAN_PATTERN, rng() % 4);
    uint32_t word1 = JBF_FIELD(JBF_SCAN_PRI, random_range(0, max_pri)) |
                     JBF_FIELD(JBF_SCAN_TX_ANGLE, rng() & 0x1FF);
    list.scan[s] = word0 | (static_cast<uint64_t>(word1) << 32);
  }
  for (uint32_t f = 0; f < count; f++) {
    list.firing[f] = JBF_FIELD(JBF_FIRING_MODE, rng() % 3) |
                     JBF_FIELD(JBF_FIRING_SCAN_INDEX, rng() % 16) |
                     JBF_FIELD(JBF_FIRING_ORIGIN, rng() & 0x3FF) |
                     JBF_FIELD(JBF_FIRING_ANGLE, rng() & 0x1FF) |
                     JBF_FIELD(JBF_FIRING_FOCUS, rng() & 0x7F);
  }
  return list;
}

// Write the count and scan registers of a list
void write_scan_registers(const List& list) {
  write_reg(JBF_FIRING_COUNT, list.count);
  write_reg(JBF_POST, JBF_FIELD(JBF_POST_DECIM, list.decim_log2) | JBF_FIELD(JBF_POST_GAIN, 0x0100));
  for (uint32_t s = 0; s < JBF_SCAN_ENTRIES; s++) {
    write_reg(JBF_SCAN_WORD0(s), static_cast<uint32_t>(list.scan[s]));
    write_reg(JBF_SCAN_WORD1(s), static_cast<uint32_t>(list.scan[s] >> 32));
  }
}

// Write a list into the shadow copy
void load_shadow(const List& list) {
  write_scan_registers(list);
  for (uint32_t f = 0; f < list.count; f++) {
    write_reg(JBF_FIRING(f), list.firing[f]);
  }
  model.shadow = list;
}

// Write a list whose firing entries are already in the shadow table
void load_shadow_scan(const List& list) {
  write_scan_registers(list);
  model.shadow = list;
}

void reset() {
  dut->rst_n = 0;
  dut->apb_psel = 0;
  dut->apb_penable = 0;
  dut->apb_pwrite = 0;
  dut->apb_paddr = 0;
  dut->apb_pwdata = 0;
  dut->apb_pstrb = 0;
  for (int i = 0; i < 4; i++) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }
  dut->rst_n = 1;
  model = Model();
  previous_valid = false;
  sched_run = true;
  sched_cycle = 0;
  sched_round = 0;
  // Patterns valid so that every entry passes the check
  for (uint32_t p = 0; p < JBF_PATTERN_COUNT; p++) {
    write_reg(JBF_PATTERN_TIME(p), JBF_FIELD(JBF_PATTERN_TIME_LENGTH, 1 + p) |
                                       JBF_FIELD(JBF_PATTERN_TIME_HALF_CYCLE, 4));
  }
}

// Start-up: list A active, run
void start_list(const List& list) {
  load_shadow(list);
  command(JBF_CMD_SWAP_MASK);
  run_until([] { return model.applies > 0 && !dut->regs_seq_copy_busy_q; }, 5000,
            "the idle swap");
}

void wait_fires(uint64_t count, uint64_t limit = 400000) {
  uint64_t target = model.fires + count;
  run_until([&] { return model.fires >= target; }, limit, "fires");
}

// Id of the list that is not active
int other_list_id() { return model.active.id == 1 ? 2 : 1; }

// Wait for the scan to stop at a frame boundary with every fired line out
void wait_idle(uint64_t limit) {
  run_until([] { return model.next == 0 && !model.in_flight && model.outstanding == 0; }, limit,
            "idle");
}

// Request a swap and wait until it is applied
void swap_and_wait(uint64_t limit, const std::string& what) {
  uint64_t applies = model.applies;
  command(JBF_CMD_SWAP_MASK);
  run_until([&] { return model.applies > applies; }, limit, what);
}

void report(const char* what) {
  std::printf("%s: %llu fires, frame %u, %llu swaps, %llu aborts\n", what,
              static_cast<unsigned long long>(model.fires), model.frame,
              static_cast<unsigned long long>(model.applies),
              static_cast<unsigned long long>(model.aborts));
}

void test_basic() {
  List a = make_list(1, 5, 4, 8);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  for (int i = 0; i < 6; i++) {
    wait_fires(5);
    report("running");
  }
  check(model.frame >= 5, "frames did not advance");
  uint32_t position = read_reg(JBF_POSITION);
  check((position & 0xFFFF) <= model.frame, "POSITION frame index");
  set_ctrl(0);
  run_until([] { return model.next == 0 && !model.in_flight; }, 100000, "stop at frame end");
  uint64_t fires = model.fires;
  run_cycles(3000);
  check(model.fires == fires, "fired after RUN was cleared at the frame boundary");
}

// Swap requests at every phase of a frame
void test_swap() {
  List lists[2] = {make_list(1, 4, 3, 4), make_list(2, 3, 3, 4)};
  start_list(lists[0]);
  set_ctrl(JBF_CTRL_RUN_MASK);
  for (int round = 0; round < 24; round++) {
    List next = make_list(other_list_id(), random_range(1, 6), 3, 4);
    load_shadow(next);
    // Wait a random number of cycles to hit a random phase
    run_cycles(rng() % 900);
    command(JBF_CMD_SWAP_MASK);
    if (round % 3 == 0) {
      run_cycles(rng() % 200);
      command(JBF_CMD_SWAP_MASK);
    }
    uint64_t applies = model.applies;
    run_until([&] { return model.applies > applies; }, 200000, "the swap");
    check(model.applies == applies + 1, "two requests made two swaps");
    wait_fires(random_range(1, 8));
    if (round % 6 == 0) {
      report("swapping");
    }
  }
  // Swap while idle applies at once
  set_ctrl(0);
  wait_idle(200000);
  load_shadow(make_list(other_list_id(), 2, 2, 2));
  uint64_t applies = model.applies;
  command(JBF_CMD_SWAP_MASK);
  run_cycles(10);
  check(model.applies == applies + 1, "idle swap did not apply at once");
}

// Prefetched entry 0 is discarded by a swap
void test_swap_freeze() {
  List a = make_list(1, 3, 2, 2);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  for (int round = 0; round < 10; round++) {
    // Stop on the last line of a frame, entry 0 prefetched
    run_until([] { return model.next == 0 && model.in_flight; }, 200000, "the last line");
    set_ctrl(JBF_CTRL_RUN_MASK | JBF_CTRL_FREEZE_MASK);
    run_until([] { return model.prep_valid && model.ready_at < cycle_count && !model.in_flight &&
                          model.outstanding == 0; },
              200000, "entry 0 prefetched");
    load_shadow(make_list(other_list_id(), random_range(1, 4), 2, 2));
    swap_and_wait(20000, "the swap while frozen");
    run_cycles(rng() % 500);
    set_ctrl(JBF_CTRL_RUN_MASK);
    wait_fires(1);
    check(model.frame_list == model.active.id, "entry 0 of the old list fired after the swap");
  }
  report("swap while frozen");
}

// The last line dropped whole by the output stage delays the swap
void test_swap_drop() {
  List a = make_list(1, 3, 2, 2);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  for (int round = 0; round < 8; round++) {
    run_until([] { return model.next == model.active.count - 1 && !model.in_flight; }, 200000,
              "the last entry");
    knobs.hold_out_until = cycle_count + 3000;
    load_shadow(make_list(other_list_id(), random_range(2, 4), 2, 2));
    swap_and_wait(50000, "the swap after the drop");
    check(cycle_count >= knobs.hold_out_until, "swap before the output consumed the last line");
    knobs.hold_out_until = 0;
    wait_fires(2);
  }
  report("swap after drop");
}

// PRI shorter and longer than the line
void test_stretch() {
  List a = make_list(1, 4, 1, 1);
  for (auto& scan : a.scan) scan = with_pri(with_depth(scan, 6), 2);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  wait_fires(12);
  check(model.stretches > 0, "no PRI_STRETCH with a PRI shorter than the line");
  check(read_reg(JBF_ERR) & JBF_ERR_PRI_STRETCH_MASK, "ERR.PRI_STRETCH not set");
  set_ctrl(0);
  wait_idle(100000);
  List b = make_list(2, 4, 2, 1);
  for (auto& scan : b.scan) scan = with_pri(with_depth(scan, 2), 9);
  knobs.prep_max = 100;
  load_shadow(b);
  command(JBF_CMD_SWAP_MASK);
  run_cycles(20);
  write_reg(JBF_ERR, JBF_ERR_ALL_MASK);
  uint64_t stretches = model.stretches;
  set_ctrl(JBF_CTRL_RUN_MASK);
  wait_fires(12);
  check(model.stretches == stretches, "PRI_STRETCH with a PRI longer than the line");
  report("stretch");
}

// External trigger, early edges ignored
void test_trigger() {
  List a = make_list(1, 4, 3, 1);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK | JBF_CTRL_TRIG_EXT_MASK);
  uint64_t edges = 0;
  for (int i = 0; i < 120; i++) {
    run_cycles(random_range(20, 400));
    trig_level = true;
    run_cycles(random_range(1, 30));
    trig_level = false;
    edges++;
  }
  run_cycles(2000);
  check(model.fires > 20, "too few triggered fires");
  check(model.early_triggers > 5, "no early triggers in the run");
  check(model.fires + model.early_triggers <= edges, "more fires than trigger edges");
  check(read_reg(JBF_ERR) & JBF_ERR_TRIGGER_EARLY_MASK, "ERR.TRIGGER_EARLY not set");
  std::printf("trigger: %llu edges, %llu fires, %llu early\n",
              static_cast<unsigned long long>(edges), static_cast<unsigned long long>(model.fires),
              static_cast<unsigned long long>(model.early_triggers));
}

// Freeze at random points
void test_freeze() {
  List a = make_list(1, 6, 3, 3);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  for (int i = 0; i < 40; i++) {
    run_cycles(random_range(50, 1500));
    set_ctrl(JBF_CTRL_RUN_MASK | JBF_CTRL_FREEZE_MASK);
    run_cycles(random_range(50, 1500));
    if (!model.in_flight) {
      check(read_reg(JBF_STATUS) & JBF_STATUS_FROZEN_MASK, "STATUS.FROZEN clear while frozen");
    }
    set_ctrl(JBF_CTRL_RUN_MASK);
  }
  report("freeze");
}

// Abort at every phase, with and without a pending swap
void test_abort() {
  List a = make_list(1, 5, 4, 3);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  for (int i = 0; i < 60; i++) {
    run_cycles(random_range(1, 1200));
    if (i % 4 == 1) {
      load_shadow(make_list(other_list_id(), random_range(1, 5), 4, 3));
      command(JBF_CMD_SWAP_MASK);
      run_cycles(rng() % 300);
    }
    if (i % 15 == 7) {
      // Abort with the scan stopped at a frame boundary
      set_ctrl(0);
      wait_idle(200000);
      run_cycles(rng() % 100);
      command(JBF_CMD_ABORT_MASK);
      run_cycles(rng() % 100);
      set_ctrl(JBF_CTRL_RUN_MASK);
      continue;
    }
    command(JBF_CMD_ABORT_MASK);
    if (i % 10 == 0) {
      report("abort");
    }
  }
  wait_fires(5);
  check(model.aborts >= 60, "aborts not seen");
  check(model.fires > 60, "too few fires between the aborts");
  for (int phase = 0; phase < 4; phase++) {
    std::printf("aborts while %s: %llu\n", kAbortPhases[phase],
                static_cast<unsigned long long>(model.abort_phase[phase]));
    check(model.abort_phase[phase] > 0, std::string("no abort while ") + kAbortPhases[phase]);
  }
}

// One frame on SINGLE
void test_single() {
  List a = make_list(1, 4, 2, 2);
  start_list(a);
  for (int i = 0; i < 5; i++) {
    uint64_t fires = model.fires;
    command(JBF_CMD_SINGLE_MASK);
    run_until([&] { return model.fires == fires + 4; }, 100000, "the single frame");
    run_cycles(4000);
    check(model.fires == fires + 4, "SINGLE fired more than one frame");
  }
  report("single");
}

// Wait until the copy-back of the last swap has ended
void wait_copy_done(uint64_t limit) {
  run_until([] { return !dut->regs_seq_copy_busy_q; }, limit, "the end of the copy-back");
}

// Swap with the scan idle, then one write of SINGLE and SWAP together. After
// the copy-back the idle scan has ended the frame that the first swap opened,
// so the second swap is applied at once and the single frame runs on its list.
// During the copy-back that frame is still open and keeps the second request
// waiting until the single frame has run on the first list. A request alone
// during the copy-back of an idle scan is applied as soon as the copy-back ends.
enum SecondRequest { kAfterCopy, kWithSingleDuringCopy, kAloneDuringCopy };

const char* kSecondRequests[3] = {"SINGLE and SWAP after the copy-back",
                                  "SINGLE and SWAP during the copy-back",
                                  "SWAP alone during the copy-back"};

void test_swap_idle_single() {
  start_list(make_list(1, 3, 2, 2));
  for (int round = 0; round < 9; round++) {
    SecondRequest mode = static_cast<SecondRequest>(round % 3);
    List first = make_list(other_list_id(), random_range(1, 4), 2, 2);
    load_shadow(first);
    swap_and_wait(50, "the idle swap");
    check(model.active.id == first.id, "idle swap did not take the shadow list");
    List second = make_list(other_list_id(), random_range(1, 4), 2, 2);
    if (mode == kAfterCopy) {
      wait_copy_done(400);
      run_cycles(rng() % 300);
      load_shadow(second);
    } else {
      // Firing-table writes wait for the copy-back, so change only the scan
      // registers, which keep the first list's entries valid
      second.count = random_range(1, first.count);
      second.firing = first.firing;
      load_shadow_scan(second);
    }
    uint64_t fires = model.fires;
    uint64_t applies = model.applies;
    const List& single_list = mode == kWithSingleDuringCopy ? first : second;

    if (mode == kAfterCopy) {
      // The idle rule: applied in cycle 3 after the write, before any fire
      command(JBF_CMD_SINGLE_MASK | JBF_CMD_SWAP_MASK);
      uint64_t written = cycle_count;
      run_until([&] { return model.applies > applies; }, 10, "the swap written with SINGLE");
      check(model.last_apply + 1 == written + 2, "swap not applied in cycle 3 after the write");
      check(model.fires == fires, "fired before the swap");
      uint32_t status = read_reg(JBF_STATUS);
      check(!(status & JBF_STATUS_SWAP_PENDING_MASK), "SWAP_PENDING still set after the swap");
      check(status & JBF_STATUS_COPY_BUSY_MASK, "COPY_BUSY clear after the swap");
    } else if (mode == kWithSingleDuringCopy) {
      // Held for the single frame on the first list, applied after it
      command(JBF_CMD_SINGLE_MASK | JBF_CMD_SWAP_MASK);
      check(dut->regs_seq_copy_busy_q, "the request missed the copy-back");
      run_until([&] { return model.fires == fires + first.count; }, 100000, "the single frame");
      check(model.applies == applies, "swap applied inside the frame that a swap opened");
      check(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK,
            "SWAP_PENDING clear before the held swap");
      run_until([&] { return model.applies > applies; }, 20000, "the held swap");
    } else {
      // Applied by the sequencer in the cycle after COPY_BUSY falls
      command(JBF_CMD_SWAP_MASK);
      check(dut->regs_seq_copy_busy_q, "the request missed the copy-back");
      uint64_t copy_end = 0;
      run_until(
          [&] {
            if (copy_end == 0 && !dut->regs_seq_copy_busy_q) {
              copy_end = cycle_count;
            }
            return model.applies > applies;
          },
          400, "the swap after the copy-back");
      check(copy_end != 0 && model.last_apply == copy_end,
            "swap not applied in the cycle after the copy-back ended");
      wait_copy_done(400);
      command(JBF_CMD_SINGLE_MASK);
    }
    check(model.active.id == second.id, "swap did not take the shadow list");
    run_until([&] { return model.fires == fires + single_list.count; }, 100000,
              "the single frame");
    check(model.frame_lists.back() == single_list.id, "single frame on the wrong list");
    check(model.frame_list == model.frame_lists.back(), "frame mixes two lists");
    check(model.applies == applies + 1, "extra swap during the single frame");
    run_cycles(3000);
    check(model.fires == fires + single_list.count, "SINGLE fired more than one frame");
    check(!(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK), "SWAP_PENDING left set");
    std::printf("round %d, %s: single frame on list %d, %llu fires\n", round,
                kSecondRequests[mode], model.frame_lists.back(),
                static_cast<unsigned long long>(model.fires));
  }
  report("swap with SINGLE");
}

// An invalid entry 0 ends the frame that a swap opened, so a swap written with
// SINGLE during the copy-back is not held and the single frame runs on its list
void test_swap_invalid() {
  start_list(make_list(1, 3, 2, 2));
  for (int round = 0; round < 4; round++) {
    List first = make_list(other_list_id(), random_range(1, 4), 2, 2);
    for (auto& scan : first.scan) scan = with_depth(scan, 0);
    load_shadow(first);
    uint64_t errors = model.config_errors;
    swap_and_wait(50, "the idle swap");
    command(JBF_CMD_SINGLE_MASK);
    run_until([&] { return model.config_errors > errors; }, 200, "CONFIG_INVALID for entry 0");
    check(dut->regs_seq_copy_busy_q, "entry 0 checked after the copy-back");

    // Scan registers only, because firing-table writes wait for the copy-back
    List second = make_list(other_list_id(), random_range(1, first.count), 2, 2);
    second.firing = first.firing;
    load_shadow_scan(second);
    uint64_t fires = model.fires;
    uint64_t applies = model.applies;
    command(JBF_CMD_SINGLE_MASK | JBF_CMD_SWAP_MASK);
    check(dut->regs_seq_copy_busy_q, "the request missed the copy-back");
    run_until([&] { return model.applies > applies; }, 400, "the swap after the copy-back");
    check(model.fires == fires, "fired before the swap");
    run_until([&] { return model.fires == fires + second.count; }, 100000, "the single frame");
    check(model.frame_lists.back() == second.id, "single frame not on the newly swapped list");
    run_cycles(3000);
    check(model.fires == fires + second.count, "SINGLE fired more than one frame");
    check(!(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK), "SWAP_PENDING left set");
    std::printf("round %d: CONFIG_INVALID on entry 0, single frame on list %d, %llu fires\n", round,
                model.frame_lists.back(), static_cast<unsigned long long>(model.fires));
  }
  report("swap after an invalid entry");
}

// Swap with the scan idle, then RUN and a swap. The idle scan has ended the
// frame that the first swap opened, so the first frame runs on the second list.
void test_swap_idle_run() {
  start_list(make_list(1, 3, 2, 2));
  for (int round = 0; round < 6; round++) {
    List first = make_list(other_list_id(), random_range(1, 4), 2, 2);
    load_shadow(first);
    swap_and_wait(50, "the idle swap");
    wait_copy_done(400);
    run_cycles(rng() % 300);
    List second = make_list(other_list_id(), random_range(1, 4), 2, 2);
    load_shadow(second);
    uint64_t fires = model.fires;
    uint64_t applies = model.applies;
    set_ctrl(JBF_CTRL_RUN_MASK);
    command(JBF_CMD_SWAP_MASK);
    wait_fires(1);
    check(model.applies == applies + 1, "swap not applied before the first fire");
    check(model.frame_lists.back() == second.id, "first frame not on the newly swapped list");
    check(!(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK), "SWAP_PENDING left set");
    wait_fires(2 * second.count);
    set_ctrl(0);
    wait_idle(200000);
    std::printf("round %d: %llu fires from list %d after RUN and SWAP\n", round,
                static_cast<unsigned long long>(model.fires - fires), second.id);
  }
  report("swap with RUN");
}

// Invalid entries stop the scan
void test_config() {
  List a = make_list(1, 5, 2, 2);
  a.firing[3] = (a.firing[3] & ~JBF_FIRING_MODE_MASK) | 3u;
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  run_until([] { return model.config_errors > 0; }, 100000, "CONFIG_INVALID");
  check(model.fires == 3, "entries before the invalid one not fired exactly once");
  run_cycles(5000);
  check(model.fires == 3, "the scan did not stop");
  check(read_reg(JBF_ERR) & JBF_ERR_CONFIG_INVALID_MASK, "ERR.CONFIG_INVALID not set");

  // A zero list length is invalid at the frame start
  List b = make_list(2, 3, 2, 2);
  b.count = 0;
  load_shadow(b);
  command(JBF_CMD_SWAP_MASK);
  run_cycles(20);
  set_ctrl(0);
  set_ctrl(JBF_CTRL_RUN_MASK);
  uint64_t errors = model.config_errors;
  run_until([&] { return model.config_errors > errors; }, 100000, "CONFIG_INVALID for count 0");

  // A valid list restarts on SINGLE
  List c = make_list(3, 2, 2, 2);
  load_shadow(c);
  command(JBF_CMD_SWAP_MASK);
  set_ctrl(0);
  command(JBF_CMD_SINGLE_MASK);
  wait_fires(2);
  report("config");
}

// Entries deeper than the sample count allows at their decimation are invalid
void test_depth_limit() {
  const uint32_t limits[4] = {4095, 4080, 4050, 3990};
  for (uint32_t decim_log2 = 1; decim_log2 < 4; decim_log2++) {
    // Fire the deepest valid line, then stop on the next one
    List list = make_list(static_cast<int>(decim_log2), 3, 2, 2);
    list.decim_log2 = decim_log2;
    list.firing[0] = with_scan_index(list.firing[0], 0);
    list.firing[1] = with_scan_index(list.firing[1], 1);
    list.scan[0] = with_depth(list.scan[0], limits[decim_log2]);
    list.scan[1] = with_depth(list.scan[1], limits[decim_log2] + 1);
    uint64_t fires = model.fires;
    uint64_t errors = model.config_errors;
    start_list(list);
    set_ctrl(JBF_CTRL_RUN_MASK);
    run_until([&] { return model.config_errors > errors; }, 100000, "CONFIG_INVALID for depth");
    check(model.fires == fires + 1, "the line at the depth limit did not fire exactly once");
    set_ctrl(0);
    command(JBF_CMD_ABORT_MASK);
    run_cycles(200);
    report("depth limit");
  }
}

// Loss of the cadence during a line aborts it
void test_reacquire() {
  List a = make_list(1, 4, 5, 2);
  start_list(a);
  set_ctrl(JBF_CTRL_RUN_MASK);
  for (int i = 0; i < 12; i++) {
    run_until([] { return model.in_flight; }, 100000, "a line");
    run_cycles(rng() % 60);
    uint64_t aborts = model.aborts;
    bool in_flight = model.in_flight;
    sched_run = false;
    run_cycles(random_range(1, 300));
    sched_run = true;
    sched_cycle = 0;
    sched_round = 0;
    check(model.aborts == aborts + (in_flight ? 1 : 0),
          "loss of the cadence must abort exactly the line in flight");
    wait_fires(2);
  }
  report("reacquire");
}

// Lines deeper than a round and PRIs longer than a preparation, so that entry 0
// waits for its PRI after a frame and the frame's last line can still be aborted
List make_slow_list(int id, uint32_t count) {
  List list = make_list(id, count, 4, 1);
  for (auto& scan : list.scan) {
    scan = with_pri(with_depth(scan, random_range(3, 4)), random_range(10, 14));
  }
  return list;
}

bool entry_ready() { return model.prep_valid && model.ready_at < cycle_count; }

// Run the single frame that has been requested: entry 0 first, with the given
// frame index, then the rest of the list. Return right after the last fire.
void run_single_frame(uint32_t frame) {
  uint64_t fires = model.fires;
  wait_fires(1, 100000);
  // Take the length after the first fire, since a held swap may come first
  uint32_t count = model.active.count;
  check(model.last_fired.index == 0, "the single frame did not start at entry 0");
  check(model.last_fired.frame == (frame & 0xFFFF), "the single frame has the wrong frame index");
  uint32_t position = read_reg(JBF_POSITION);
  check(JBF_FIELD_GET(JBF_POSITION_FRAME, position) == (frame & 0xFFFF) &&
            JBF_FIELD_GET(JBF_POSITION_FIRING, position) == 0,
        "POSITION is not entry 0 of the unchanged frame");
  run_until([&] { return model.fires == fires + count; }, 100000, "the rest of the single frame");
  check(model.frame == frame + 1, "the single frame did not advance the frame index by one");
}

// Read STATUS and check SCANNING and FROZEN
void check_scan_status(bool scanning, bool frozen, const std::string& when) {
  uint32_t status = read_reg(JBF_STATUS);
  check(((status & JBF_STATUS_SCANNING_MASK) != 0) == scanning,
        std::string("STATUS.SCANNING ") + (scanning ? "clear " : "set ") + when);
  check(((status & JBF_STATUS_FROZEN_MASK) != 0) == frozen,
        std::string("STATUS.FROZEN ") + (frozen ? "clear " : "set ") + when);
}

// Check that the aborted frame stays ended and left the frame index as it was
void check_single_ended(uint32_t frame, uint64_t fires) {
  run_cycles(3000);
  check(model.fires == fires, "fired after the single frame was aborted");
  check_scan_status(false, false, "after the abort");
  check(model.frame == frame, "an abort before the first fire advanced the frame index");
}

// Check that the abort was counted as the wait it was meant to end, once the
// command register and the sequencer have taken it
void check_abort_kind(const uint64_t (&before)[kSingleAbortKinds], SingleAbort kind,
                      SingleAbort other = kSingleAbortKinds) {
  run_cycles(4);
  bool counted = model.single_aborts[kind] == before[kind] + 1;
  if (other != kSingleAbortKinds && model.single_aborts[other] == before[other] + 1) {
    counted = true;
  }
  check(counted, std::string("the abort did not end the scan ") + kSingleAborts[kind]);
}

// Start a single frame right after the previous one, unless its last line is
// still in flight
void follow_last_line() {
  if (!(model.in_flight && model.next == 0)) {
    command(JBF_CMD_SINGLE_MASK);
    run_single_frame(model.frame);
  }
}

// SINGLE with RUN clear, then an abort before the first fire in each wait
void test_abort_single() {
  start_list(make_slow_list(1, random_range(2, 4)));
  knobs.prep_min = 100;
  knobs.prep_max = 300;
  const SingleAbort kinds[7] = {kAbortFetch,  kAbortCopy,    kAbortPri,       kAbortTrigger,
                                kAbortFreeze, kAbortCadence, kAbortWithSingle};
  for (int round = 0; round < 28; round++) {
    SingleAbort kind = kinds[round % 7];
    int variant = round / 7;
    uint64_t before[kSingleAbortKinds];
    std::copy(std::begin(model.single_aborts), std::end(model.single_aborts), before);
    if (kind != kAbortPri && kind != kAbortCadence) {
      wait_idle(200000);
      wait_copy_done(400);
      run_cycles(rng() % 200);
    }
    uint32_t frame = model.frame;
    uint64_t fires = model.fires;
    uint64_t applies = model.applies;

    if (kind == kAbortFetch) {
      // Abort during the table read, or later during the preparation
      command(JBF_CMD_SINGLE_MASK);
      run_cycles(variant % 2 == 0 ? rng() % 3 : random_range(8, 90));
      command(JBF_CMD_ABORT_MASK);
      check_abort_kind(before, kAbortFetch, kAbortPrep);
      check_single_ended(frame, fires);

    } else if (kind == kAbortCopy) {
      // Abort the frame that an idle swap opened, before its delays are ready.
      // A second swap, held for that frame, is applied once the copy-back ends.
      knobs.prep_min = 280;
      List first = make_slow_list(other_list_id(), random_range(2, 4));
      load_shadow(first);
      command(JBF_CMD_SINGLE_MASK | JBF_CMD_SWAP_MASK);
      run_until([&] { return model.applies > applies; }, 10, "the swap written with SINGLE");
      bool second = variant % 2 == 1;
      if (second) {
        List next = make_slow_list(other_list_id(), random_range(1, first.count));
        next.firing = first.firing;
        load_shadow_scan(next);
        command(JBF_CMD_SWAP_MASK);
      }
      run_cycles(rng() % 80);
      check(dut->regs_seq_copy_busy_q, "the abort missed the copy-back");
      command(JBF_CMD_ABORT_MASK);
      check_abort_kind(before, kAbortCopy);
      if (second) {
        run_until([&] { return model.applies > applies + 1; }, 1000, "the held swap");
      }
      knobs.prep_min = 100;
      check_single_ended(frame, fires);

    } else if (kind == kAbortPri) {
      // Entry 0 ready, the previous frame's last line done and its PRI running
      follow_last_line();
      frame = model.frame;
      fires = model.fires;
      command(JBF_CMD_SINGLE_MASK);
      run_until([] { return entry_ready() && !model.in_flight; }, 2000, "entry 0 ready");
      check_scan_status(true, false, "while entry 0 waits for its PRI");
      uint32_t pri = pri_of(expected_line().scan);
      check(model.boundaries_since + 3 < pri, "the PRI elapsed before the abort");
      command(JBF_CMD_ABORT_MASK);
      check_abort_kind(before, kAbortPri);
      check_single_ended(frame, fires);

    } else if (kind == kAbortTrigger) {
      // Trigger edges after the abort arm the next firing but start no frame
      set_ctrl(JBF_CTRL_TRIG_EXT_MASK);
      command(JBF_CMD_SINGLE_MASK);
      run_until(entry_ready, 2000, "entry 0 ready");
      run_cycles(rng() % 300);
      check_scan_status(true, false, "while entry 0 waits for a trigger");
      command(JBF_CMD_ABORT_MASK);
      check_abort_kind(before, kAbortTrigger);
      for (int edge = 0; edge < 3; edge++) {
        run_cycles(random_range(50, 300));
        trig_level = true;
        run_cycles(random_range(1, 20));
        trig_level = false;
      }
      check_single_ended(frame, fires);
      set_ctrl(0);

    } else if (kind == kAbortFreeze) {
      // FROZEN clears with the frame, and a released freeze fires nothing
      set_ctrl(JBF_CTRL_FREEZE_MASK);
      command(JBF_CMD_SINGLE_MASK);
      run_until(entry_ready, 2000, "entry 0 ready");
      run_cycles(rng() % 300);
      check_scan_status(true, true, "while the single frame is frozen");
      command(JBF_CMD_ABORT_MASK);
      check_abort_kind(before, kAbortFreeze);
      run_cycles(random_range(10, 200));
      check_scan_status(false, false, "after the abort with FREEZE still set");
      set_ctrl(0);
      check_single_ended(frame, fires);

    } else if (kind == kAbortCadence) {
      // SINGLE during the previous frame's last line, then the cadence stops
      follow_last_line();
      frame = model.frame;
      fires = model.fires;
      uint64_t aborts = model.aborts;
      // Let the command register pass SINGLE on before the cadence stops
      command(JBF_CMD_SINGLE_MASK);
      run_cycles(random_range(2, 60));
      check(model.in_flight, "the last line ended before the loss of the cadence");
      sched_run = false;
      run_cycles(random_range(1, 300));
      sched_run = true;
      sched_cycle = 0;
      sched_round = 0;
      check(model.aborts == aborts + 1, "the loss of the cadence did not abort the line");
      check_abort_kind(before, kAbortCadence);
      check_single_ended(frame, fires);

    } else {
      // SINGLE and ABORT in one write end the waiting frame and start a new one
      List single_list = model.active;
      if (variant % 3 == 0) {
        command(JBF_CMD_SINGLE_MASK | JBF_CMD_ABORT_MASK);
      } else if (variant % 3 == 1) {
        follow_last_line();
        frame = model.frame;
        fires = model.fires;
        command(JBF_CMD_SINGLE_MASK);
        run_until([] { return entry_ready() && !model.in_flight; }, 2000, "entry 0 ready");
        command(JBF_CMD_SINGLE_MASK | JBF_CMD_ABORT_MASK);
      } else {
        // The abort ends the frame that the first swap opened, so the held
        // swap is applied after the copy-back and the new frame runs on its list
        knobs.prep_min = 280;
        List first = make_slow_list(other_list_id(), random_range(2, 4));
        load_shadow(first);
        command(JBF_CMD_SINGLE_MASK | JBF_CMD_SWAP_MASK);
        run_until([&] { return model.applies > applies; }, 10, "the swap written with SINGLE");
        single_list = make_slow_list(other_list_id(), random_range(1, first.count));
        single_list.firing = first.firing;
        load_shadow_scan(single_list);
        command(JBF_CMD_SWAP_MASK);
        check(dut->regs_seq_copy_busy_q, "the abort missed the copy-back");
        command(JBF_CMD_SINGLE_MASK | JBF_CMD_ABORT_MASK);
        knobs.prep_min = 100;
      }
      check(model.fires == fires, "fired before the abort");
      check_abort_kind(before, kAbortWithSingle);
      run_single_frame(frame);
      check(model.frame_lists.back() == single_list.id, "the new frame ran on the wrong list");
      run_cycles(3000);
      check(model.fires == fires + single_list.count, "SINGLE with ABORT ran more than one frame");
      check_scan_status(false, false, "after the single frame");
      std::printf("round %d: SINGLE with ABORT, frame %u ran on list %d\n", round, frame,
                  single_list.id);
      continue;
    }

    // The next SINGLE starts the frame again
    command(JBF_CMD_SINGLE_MASK);
    run_single_frame(frame);
    std::printf("round %d: aborted %s, frame %u ran again on list %d\n", round,
                kSingleAborts[kind], frame, model.frame_lists.back());
  }

  for (int kind = 0; kind < kAbortOther; kind++) {
    std::printf("single frames aborted %s: %llu\n", kSingleAborts[kind],
                static_cast<unsigned long long>(model.single_aborts[kind]));
    check(model.single_aborts[kind] > 0,
          std::string("no single frame aborted ") + kSingleAborts[kind]);
  }
  report("abort before the first fire");
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  dut = std::make_unique<Vtb_seq>(context.get());

  unit_bench::TestArgs args = unit_bench::start_test(context.get(), "seq", "basic", rng);
  const std::string& test = args.test;
  test_name = args.name;

  reset();
  if (test == "basic") {
    test_basic();
  } else if (test == "swap") {
    test_swap();
  } else if (test == "swap_freeze") {
    test_swap_freeze();
  } else if (test == "swap_drop") {
    test_swap_drop();
  } else if (test == "stretch") {
    test_stretch();
  } else if (test == "trigger") {
    test_trigger();
  } else if (test == "freeze") {
    test_freeze();
  } else if (test == "abort") {
    test_abort();
  } else if (test == "single") {
    test_single();
  } else if (test == "swap_idle_single") {
    test_swap_idle_single();
  } else if (test == "swap_idle_run") {
    test_swap_idle_run();
  } else if (test == "swap_invalid") {
    test_swap_invalid();
  } else if (test == "config") {
    test_config();
  } else if (test == "reacquire") {
    test_reacquire();
  } else if (test == "depth_limit") {
    test_depth_limit();
  } else if (test == "abort_single") {
    test_abort_single();
  } else {
    fail("unknown test " + test);
  }

  uint64_t single_aborts = 0;
  for (uint64_t count : model.single_aborts) {
    single_aborts += count;
  }
  std::printf(
      "PASS %s (%llu cycles, %llu fires, %llu swaps, %llu aborts, %llu of them before a single "
      "frame's first fire)\n",
      test_name.c_str(), static_cast<unsigned long long>(cycle_count),
      static_cast<unsigned long long>(model.fires), static_cast<unsigned long long>(model.applies),
      static_cast<unsigned long long>(model.aborts),
      static_cast<unsigned long long>(single_aborts));
  dut->final();
  return 0;
}
