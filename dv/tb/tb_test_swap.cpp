// Swaps after an idle swap

#include <algorithm>
#include <map>

#include "../../sw/jbf_regs.h"
#include "tb_program.h"
#include "tb_scan.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr uint32_t kFlags = JBF_STATUS_SWAP_PENDING_MASK | JBF_STATUS_COPY_BUSY_MASK;

// Cycles of a swap of an idle scan, counted from the completion of the CMD.SWAP write (Scan control,
// Swap while idle)
constexpr uint64_t kApplied = 3;
constexpr uint64_t kCopyLast = 261;
// Sequencer reads that can stall a copy-back (Scan control, Copy-back)
constexpr uint64_t kCopyStalls = 6;

// Three lists that differ in the header of every line
struct Lists {
  jbf::Config a = control_list(4, 40, 0);
  jbf::Config b = control_list(3, 48, 1);
  jbf::Config c = control_list(5, 44, 2);
  Lists() {
    b.scan[0].beams = 3;
    set_pri(b, 6);
    c.scan[0].beams = 4;
    set_pri(c, 6);
  }
};

enum ListIndex { kListA = 0, kListB = 1, kListC = 2 };
const char* const kListName[] = {"A", "B", "C"};

void start(ScanCheck& scan, const Lists& lists) {
  scan.lists = {lists.a, lists.b, lists.c};
  scan.start(lists.a, 3000, 200);
}

// Write the scan registers and the firing table of a list into the shadow
void load_scan_registers(Env& env, const jbf::Config& config) {
  env.write(JBF_FIRING_COUNT, JBF_FIELD(JBF_FIRING_COUNT, config.firing_count));
  for (unsigned s = 0; s < 2; s++) {
    env.write(JBF_SCAN_WORD0(s), scan_word0(config.scan[s]));
    env.write(JBF_SCAN_WORD1(s), scan_word1(config.scan[s]));
  }
}

unsigned load_firing_table(Env& env, const jbf::Config& config) {
  unsigned most = 0;
  for (unsigned f = 0; f < config.firing_count; f++) {
    unsigned waits = 0;
    bool slverr = env.write(JBF_FIRING(f), firing_word(config.firing[f]), 0xF, &waits);
    env.expect(!slverr, "firing table write %u raised PSLVERR", f);
    most = std::max(most, waits);
  }
  return most;
}

void load_list(Env& env, const jbf::Config& config) {
  load_scan_registers(env, config);
  load_firing_table(env, config);
}

uint32_t flags(ScanCheck& scan) { return scan.status() & kFlags; }

const char* flag_text(uint32_t value) {
  static const char* const text[] = {"none", "SWAP_PENDING", "COPY_BUSY", "SWAP_PENDING COPY_BUSY"};
  return text[((value & JBF_STATUS_SWAP_PENDING_MASK) ? 1 : 0) | ((value & JBF_STATUS_COPY_BUSY_MASK) ? 2 : 0)];
}

// STATUS read with its setup phase in the given cycle after the CMD.SWAP write
struct Sample {
  uint64_t setup;
  uint32_t flags;
};

uint64_t setup_cycle(const Env& env, uint64_t written) { return env.cycle_count - written + 1; }

// Poll STATUS back to back until the given setup cycle
void poll(ScanCheck& scan, uint64_t written, uint64_t last, std::vector<Sample>& samples) {
  while (setup_cycle(scan.env, written) <= last) {
    uint64_t setup = setup_cycle(scan.env, written);
    samples.push_back({setup, flags(scan)});
  }
}

// Compare the samples with the swap applied in cycle 3 and a copy-back that the sequencer can stretch by
// up to stalls cycles
void check_samples(Env& env, const char* name, const std::vector<Sample>& samples, uint64_t stalls) {
  unsigned wrong = 0;
  uint64_t first_busy = 0, last_busy = 0;
  for (const Sample& sample : samples) {
    uint32_t expected = 0, care = kFlags;
    if (sample.setup <= kApplied) {
      expected = JBF_STATUS_SWAP_PENDING_MASK;
    } else if (sample.setup <= kCopyLast) {
      expected = JBF_STATUS_COPY_BUSY_MASK;
    } else if (sample.setup <= kCopyLast + stalls) {
      care = JBF_STATUS_SWAP_PENDING_MASK;
    }
    if (sample.flags & JBF_STATUS_COPY_BUSY_MASK) {
      if (!first_busy) first_busy = sample.setup;
      last_busy = sample.setup;
    }
    if ((sample.flags & care) == expected) continue;
    if (wrong++ < 4)
      env.expect(false, "%s: STATUS set up in cycle %llu after CMD.SWAP shows %s, expected %s", name,
                 static_cast<unsigned long long>(sample.setup), flag_text(sample.flags), flag_text(expected));
  }
  if (wrong > 4) env.expect(false, "%s: %u more STATUS reads differ", name, wrong - 4);
  std::printf("%s: %zu STATUS reads from cycle %llu to %llu after CMD.SWAP, COPY_BUSY seen from %llu to %llu, "
              "%u differ\n",
              name, samples.size(), static_cast<unsigned long long>(samples.front().setup),
              static_cast<unsigned long long>(samples.back().setup), static_cast<unsigned long long>(first_busy),
              static_cast<unsigned long long>(last_busy), wrong);
}

// Request a swap of an idle scan and follow STATUS until its copy-back is over
void swap_idle(ScanCheck& scan, const char* name) {
  scan.env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint64_t written = scan.env.cycle_count;
  std::vector<Sample> samples;
  poll(scan, written, kCopyLast + 8, samples);
  check_samples(scan.env, name, samples, 0);
}

// Wait for the first firing after the given count, then read STATUS
uint32_t flags_after_firing(ScanCheck& scan, size_t count, const char* what) {
  scan.env.run_until([&] { return scan.env.firings.size() > count; }, 400000, what);
  uint32_t value = flags(scan);
  std::printf("%s: STATUS shows %s at cycle %llu\n", what, flag_text(value),
              static_cast<unsigned long long>(scan.env.cycle_count));
  return value;
}

void finish(ScanCheck& scan) {
  scan.account(scan.env.read(JBF_DROP_COUNT));
  scan.check_sequence();
  scan.env.expect(scan.unmatched == 0, "%zu packets differ from every list", scan.unmatched);
  scan.env.expect(scan.samples_compared > 0, "no samples compared");
}

// Check that the frames are exactly those given, each whole and on its own list
void check_frames(ScanCheck& scan, const char* name, const std::vector<int>& expected) {
  Env& env = scan.env;
  std::map<unsigned, std::vector<const PacketRecord*>> frames;
  for (const PacketRecord& record : scan.records) frames[record.frame].push_back(&record);
  env.expect(frames.size() == expected.size(), "%s: %zu frames seen, expected %zu", name, frames.size(),
             expected.size());
  for (unsigned frame = 0; frame < expected.size(); frame++) {
    int list = expected[frame];
    auto found = frames.find(frame);
    if (found == frames.end()) {
      env.expect(false, "%s: no packet of frame %u", name, frame);
      continue;
    }
    unsigned wrong = 0, seen = 0;
    for (const PacketRecord* record : found->second) {
      seen |= record->matches;
      if (record->matches == (1u << list)) continue;
      wrong++;
      env.expect(false, "%s: line %u.%u matches lists 0x%X, expected list %s", name, record->frame, record->firing,
                 record->matches, kListName[list]);
    }
    unsigned count = scan.lists[list].firing_count;
    env.expect(found->second.size() == count, "%s: frame %u has %zu packets, list %s has %u lines", name, frame,
               found->second.size(), kListName[list], count);
    std::printf("%s: frame %u, %zu packets matching lists 0x%X, expected list %s (%u lines), %u wrong\n", name,
                frame, found->second.size(), seen, kListName[list], count, wrong);
  }
  for (const auto& [frame, records] : frames)
    env.expect(frame < expected.size(), "%s: frame %u has %zu packets, expected none", name, frame, records.size());
}

// Run list A for a frame, then swap list B in while idle and wait for the copy-back
void first_swap(ScanCheck& scan, const Lists& lists, const char* name) {
  Env& env = scan.env;
  std::printf("%s: CMD.SINGLE on list A\n", name);
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(lists.a.firing_count, 400000);
  scan.wait_idle(40000);

  std::printf("%s: list B into the shadow, CMD.SWAP while idle\n", name);
  load_list(env, lists.b);
  swap_idle(scan, name);
  env.expect(flags(scan) == 0, "%s: STATUS shows %s after the idle swap", name, flag_text(flags(scan)));
}

}  // namespace

// A SWAP written with SINGLE after an idle swap is applied at the boundary the idle scan rests at
void test_swap_idle_single(Env& env, const Args&) {
  const char* name = "swap_idle_single";
  Lists lists;
  ScanCheck scan(env);
  start(scan, lists);
  first_swap(scan, lists, name);

  // Request the swap and the frame in one write
  std::printf("%s: list C into the shadow, CMD with SINGLE and SWAP\n", name);
  load_list(env, lists.c);
  size_t fired = env.firings.size();
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK | JBF_CMD_SWAP_MASK);
  uint64_t written = env.cycle_count;
  std::vector<Sample> samples;
  poll(scan, written, kCopyLast + kCopyStalls + 8, samples);
  check_samples(env, name, samples, kCopyStalls);

  // Expect no swap pending once the frame fires
  uint32_t during = flags_after_firing(scan, fired, "swap_idle_single frame 1");
  env.expect(!(during & JBF_STATUS_SWAP_PENDING_MASK), "%s: SWAP_PENDING set after the first firing of the frame",
             name);
  scan.wait_idle(400000);
  env.expect(flags(scan) == 0, "%s: STATUS shows %s after the frame", name, flag_text(flags(scan)));

  finish(scan);
  check_frames(scan, name, {kListA, kListC});
}

// A SWAP written just ahead of RUN after an idle swap is applied before the first frame of the run
void test_swap_idle_run(Env& env, const Args&) {
  const char* name = "swap_idle_run";
  Lists lists;
  ScanCheck scan(env);
  start(scan, lists);
  first_swap(scan, lists, name);

  // Request the swap, then set RUN in the next transfer
  std::printf("%s: list C into the shadow, CMD.SWAP then CTRL.RUN\n", name);
  load_list(env, lists.c);
  size_t fired = env.firings.size();
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint64_t written = env.cycle_count;
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  std::vector<Sample> samples;
  poll(scan, written, kCopyLast + kCopyStalls + 8, samples);
  check_samples(env, name, samples, kCopyStalls);

  // Expect no swap pending in frame 1, and stop once frame 2 fires
  uint32_t during = flags_after_firing(scan, fired, "swap_idle_run frame 1");
  env.expect(!(during & JBF_STATUS_SWAP_PENDING_MASK), "%s: SWAP_PENDING set after the first firing of frame 1",
             name);
  env.run_until([&] { return JBF_FIELD_GET(JBF_POSITION_FRAME, env.read(JBF_POSITION)) >= 2; }, 400000, "frame 2");
  env.write(JBF_CTRL, 0);
  std::printf("%s: RUN cleared in frame 2 at cycle %llu\n", name, static_cast<unsigned long long>(env.cycle_count));
  scan.wait_idle(400000);
  env.expect(flags(scan) == 0, "%s: STATUS shows %s after the run", name, flag_text(flags(scan)));

  finish(scan);
  check_frames(scan, name, {kListA, kListC, kListC});
}

// A swap requested in the copy-back of an idle swap, with RUN behind it, waits for the end of the frame that
// the idle swap opened
void test_swap_fresh_hold(Env& env, const Args&) {
  const char* name = "swap_fresh_hold";
  Lists lists;
  ScanCheck scan(env);
  start(scan, lists);

  // Run list A for a frame
  std::printf("%s: CMD.SINGLE on list A\n", name);
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(lists.a.firing_count, 400000);
  scan.wait_idle(40000);

  // Swap list B in while idle and check the swap has shown
  std::printf("%s: list B into the shadow, CMD.SWAP while idle\n", name);
  load_list(env, lists.b);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint64_t written = env.cycle_count;
  std::vector<Sample> samples;
  poll(scan, written, kApplied - 1, samples);
  while (setup_cycle(env, written) < kApplied + 1) env.cycle();
  poll(scan, written, kApplied + 1, samples);
  check_samples(env, name, samples, 0);

  // Write the scan registers of list C, then request a swap and set RUN in the copy-back. Were the swap
  // applied before frame 1, that frame would mix these registers with the table of list B and match no list.
  load_scan_registers(env, lists.c);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint64_t requested = setup_cycle(env, written) - 1;
  uint32_t after_request = flags(scan);
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  uint64_t run_set = setup_cycle(env, written) - 1;
  uint32_t after_run = flags(scan);
  std::printf("%s: CMD.SWAP done in cycle %llu and CTRL.RUN in cycle %llu after the idle swap; STATUS then %s\n",
              name, static_cast<unsigned long long>(requested), static_cast<unsigned long long>(run_set),
              flag_text(after_run));
  env.expect(after_request == kFlags, "%s: STATUS shows %s after CMD.SWAP in the copy-back", name,
             flag_text(after_request));
  env.expect(after_run == kFlags, "%s: STATUS shows %s after CTRL.RUN, so RUN was not set in the copy-back", name,
             flag_text(after_run));

  // Load the table of list C, whose first write waits for the copy-back
  unsigned waits = load_firing_table(env, lists.c);
  std::printf("%s: table of list C written by cycle %llu, the first write waited %u cycles\n", name,
              static_cast<unsigned long long>(setup_cycle(env, written) - 1), waits);

  // Expect the request held through frame 1 and applied for frame 2
  size_t fired = lists.a.firing_count;
  uint32_t during = flags_after_firing(scan, fired, "swap_fresh_hold frame 1");
  env.expect(during == JBF_STATUS_SWAP_PENDING_MASK, "%s: STATUS shows %s after the first firing of frame 1", name,
             flag_text(during));
  during = flags_after_firing(scan, fired + lists.b.firing_count, "swap_fresh_hold frame 2");
  env.expect(!(during & JBF_STATUS_SWAP_PENDING_MASK), "%s: SWAP_PENDING set after the first firing of frame 2",
             name);
  env.write(JBF_CTRL, 0);
  std::printf("%s: RUN cleared in frame 2 at cycle %llu\n", name, static_cast<unsigned long long>(env.cycle_count));
  scan.wait_idle(400000);
  env.expect(flags(scan) == 0, "%s: STATUS shows %s after the run", name, flag_text(flags(scan)));

  finish(scan);
  check_frames(scan, name, {kListA, kListB, kListC});
}

static Registration idle_single("swap_idle_single", test_swap_idle_single);
static Registration idle_run("swap_idle_run", test_swap_idle_run);
static Registration fresh_hold("swap_fresh_hold", test_swap_fresh_hold);

}  // namespace tb
