// Swaps in mid-scan and output backpressure through the top

#include <algorithm>
#include <functional>
#include <map>

#include "../../sw/jbf_regs.h"
#include "../model/jbf_stages.h"
#include "../model/jbf_trim.h"
#include "tb_program.h"
#include "tb_scenario.h"
#include "tb_scan.h"
#include "tb_tap.h"
#include "tb_tests.h"

namespace tb {

namespace {

// Load only the list itself
void load_tables(Env& env, const jbf::Config& config) {
  env.write(JBF_FIRING_COUNT, JBF_FIELD(JBF_FIRING_COUNT, config.firing_count));
  for (unsigned s = 0; s < 2; s++) {
    env.write(JBF_SCAN_WORD0(s), scan_word0(config.scan[s]));
    env.write(JBF_SCAN_WORD1(s), scan_word1(config.scan[s]));
  }
  for (unsigned f = 0; f < config.firing_count; f++) env.write(JBF_FIRING(f), firing_word(config.firing[f]));
}

struct Position {
  unsigned frame;
  unsigned firing;
};

Position position(Env& env) {
  uint32_t value = env.read(JBF_POSITION);
  return {JBF_FIELD_GET(JBF_POSITION_FRAME, value), JBF_FIELD_GET(JBF_POSITION_FIRING, value)};
}

void wait_swap_done(ScanCheck& scan) {
  scan.env.run_until(
      [&] { return (scan.status() & (JBF_STATUS_SWAP_PENDING_MASK | JBF_STATUS_COPY_BUSY_MASK)) == 0; }, 400000,
      "the swap and its copy-back");
  Position now = position(scan.env);
  std::printf("stream: no swap pending at cycle %llu, after line %u.%u\n",
              static_cast<unsigned long long>(scan.env.cycle_count), now.frame, now.firing);
}

struct Request {
  uint64_t cycle;
  int target;        // list the swap brings in
  unsigned first;    // earliest frame that may use it
  unsigned last;     // latest frame that may start using it
  const char* kind;
};

// Check each frame's list against the requests
void check_frames(ScanCheck& scan, const std::vector<Request>& requests) {
  Env& env = scan.env;
  std::map<unsigned, unsigned> frame_mask;
  for (const PacketRecord& record : scan.records) {
    auto found = frame_mask.find(record.frame);
    unsigned mask = found == frame_mask.end() ? ~0u : found->second;
    frame_mask[record.frame] = mask & record.matches;
  }
  int current = 0;
  size_t next = 0;
  for (const auto& [frame, mask] : frame_mask) {
    env.expect(mask != 0, "frame %u mixes lists", frame);
    if (mask == 0) continue;
    env.expect((mask & (mask - 1)) == 0, "frame %u matches both lists", frame);
    int list = __builtin_ctz(mask);
    if (list == current) continue;

    // Match a change to the next request
    while (next < requests.size() && requests[next].target == current) next++;
    if (next >= requests.size()) {
      env.expect(false, "frame %u switched to list %d with no request", frame, list);
    } else {
      const Request& request = requests[next];
      env.expect(list == request.target && frame >= request.first && frame <= request.last,
                 "frame %u switched to list %d; the %s request at cycle %llu allows frames %u to %u", frame, list,
                 request.kind, static_cast<unsigned long long>(request.cycle), request.first, request.last);
      std::printf("stream: frame %u takes list %d after the %s request (window %u to %u)\n", frame, list,
                  request.kind, request.first, request.last);
      next++;
    }
    current = list;
  }
  for (; next < requests.size(); next++)
    env.expect(requests[next].target == current, "the %s request at cycle %llu never took effect",
               requests[next].kind, static_cast<unsigned long long>(requests[next].cycle));
}

void finish(ScanCheck& scan) {
  scan.account(scan.env.read(JBF_DROP_COUNT));
  scan.check_sequence();
  scan.env.expect(scan.unmatched == 0, "%zu packets differ from the model", scan.unmatched);
  scan.env.expect(scan.samples_compared > 0, "no samples compared");
}

void count_outcomes(ScanCheck& scan, size_t* truncated, size_t* aborted) {
  *truncated = 0;
  *aborted = 0;
  for (const PacketRecord& record : scan.records) {
    *truncated += record.truncated;
    *aborted += record.aborted;
  }
}

}  // namespace

void test_stream_swap(Env& env, const Args& args) {
  unsigned rounds = unsigned(args.number("swaps", 2));
  jbf::Config list_a = control_list(5, 40, 0);
  list_a.scan[1].beams = 2;
  set_pri(list_a, 6);
  jbf::Config list_b = control_list(3, 48, 1);
  list_b.scan[0].beams = 3;
  set_pri(list_b, 6);
  ScanCheck scan(env);
  scan.lists = {list_a, list_b};
  scan.start(list_a, 3000, 200);
  env.ready_probability = args.number("ready", 70) / 100.0;
  env.ready_burst_low = 8;
  std::vector<Request> requests;
  int active = 0;
  std::uniform_real_distribution<double> fraction(0.0, 1.0);

  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  for (unsigned round = 0; round < rounds; round++) {
    for (int kind = 0; kind < 4; kind++) {
      wait_swap_done(scan);
      const jbf::Config& active_list = scan.lists[active];
      int other = 1 - active;
      if (kind != 2) load_tables(env, scan.lists[other]);
      Position now = position(env);
      uint64_t line_cycles = 64ull * active_list.scan[0].pri;

      // Pick the point in the frame
      const char* name = "random point";
      bool strict = false;
      if (kind == 0) {
        env.cycle(uint64_t(fraction(env.rng) * active_list.firing_count * line_cycles));
      } else if (kind == 1) {
        name = "last line";
        env.run_until([&] { return position(env).firing == active_list.firing_count - 1; }, 400000, "last line");
        env.cycle(uint64_t(fraction(env.rng) * 0.7 * line_cycles));
        strict = true;
      } else if (kind == 2) {
        name = "copy-back";
        env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
        env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) != 0; }, 400000, "COPY_BUSY");
      } else {
        name = "dropped last line";
        env.run_until([&] { return position(env).firing == 0; }, 400000, "a frame start");
        strict = true;
      }
      now = position(env);
      if (now.firing < scan.lists[active].firing_count - 1) strict = true;
      env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
      env.cycle(4);
      std::printf("stream: STATUS 0x%08X after the swap request\n", scan.status());
      if (kind == 2) {
        // The shadow is being copied from the active list, so this swap changes nothing
        std::printf("stream: swap during the copy-back at cycle %llu\n",
                    static_cast<unsigned long long>(env.cycle_count));
        env.expect((scan.status() & JBF_STATUS_SWAP_PENDING_MASK) != 0, "SWAP_PENDING clear after CMD.SWAP");
        continue;
      }
      requests.push_back({env.cycle_count, other, now.frame + 1, now.frame + (strict ? 1u : 2u), name});
      std::printf("stream: %s swap at cycle %llu, after line %u.%u\n", name,
                  static_cast<unsigned long long>(env.cycle_count), now.frame, now.firing);

      // Hold TREADY low from two lines before the last until the next frame has fired, so that
      // their packets fill the 64-entry FIFO and the last line is dropped whole
      if (kind == 3) {
        unsigned count = active_list.firing_count;
        unsigned from = count >= 3 ? count - 3 : 0;
        env.run_until([&] { return position(env).firing == from; }, 400000, "the line two before the last");
        env.cycle(64 * 4);
        double saved = env.ready_probability;
        env.ready_probability = 0.0;
        env.run_until([&] { return position(env).frame != now.frame; }, 400000, "the next frame");
        env.ready_probability = saved;
      }
      active = other;
    }
  }
  wait_swap_done(scan);
  env.write(JBF_CTRL, 0);
  env.ready_probability = 1.0;
  finish(scan);
  check_frames(scan, requests);
  size_t truncated = 0, aborted = 0;
  count_outcomes(scan, &truncated, &aborted);
  std::printf("stream_swap: %zu swaps, %zu packets, %zu truncated, %zu drops\n", requests.size(),
              scan.records.size(), truncated, scan.dropped_seen);
  env.expect(scan.dropped_seen >= rounds, "only %zu lines dropped whole, every dropped-last-line swap needs one",
             scan.dropped_seen);
}

void test_stream_backpressure(Env& env, const Args& args) {
  unsigned stalls = unsigned(args.number("stalls", 4));
  jbf::Config list = control_list(6, 56, 0);
  list.scan[0].beams = 4;
  set_pri(list, 4);
  ScanCheck scan(env);
  scan.lists = {list};
  scan.start(list, 3000, 200);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  double ready = args.number("ready", 80) / 100.0;
  env.ready_probability = ready;
  env.ready_burst_low = unsigned(args.number("burst", 16));
  uint64_t pri = 64ull * list.scan[0].pri;
  std::uniform_int_distribution<uint64_t> gap(0, pri);
  std::uniform_int_distribution<uint64_t> stall(200, 3 * pri);

  // Stall the sink
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  for (unsigned k = 0; k < stalls; k++) {
    env.cycle(gap(env.rng));
    uint64_t length = k == 0 ? 2 * pri + pri / 2 : stall(env.rng);
    std::printf("stream_backpressure: TREADY low for %llu cycles from cycle %llu\n",
                static_cast<unsigned long long>(length), static_cast<unsigned long long>(env.cycle_count));
    if (k == 1) {
      // Abort 20 rounds into a line, inside the stall
      size_t fired = env.firings.size();
      env.run_until([&] { return env.firings.size() > fired; }, 4 * pri, "a firing");
      env.cycle(64 * 10);
      env.ready_probability = 0.0;
      env.cycle(640);
      scan.abort();
      env.cycle(2000);
    } else {
      env.ready_probability = 0.0;
      env.cycle(length);
    }
    env.ready_probability = ready;
  }
  env.cycle(pri);
  env.write(JBF_CTRL, 0);
  scan.wait_idle(400000);
  env.ready_probability = 1.0;
  finish(scan);

  // Check counters and flags
  size_t truncated = 0, aborted = 0;
  count_outcomes(scan, &truncated, &aborted);
  uint32_t trunc_count = env.read(JBF_TRUNC_COUNT);
  uint32_t drop_count = env.read(JBF_DROP_COUNT);
  uint32_t err = env.read(JBF_ERR);
  std::printf("stream_backpressure: %zu packets, %zu truncated, %zu aborted, %u dropped; TRUNC_COUNT %u\n",
              scan.records.size(), truncated, aborted, drop_count, trunc_count);
  env.expect(trunc_count == truncated, "TRUNC_COUNT %u, %zu packets marked truncated", trunc_count, truncated);
  env.expect(((err & JBF_ERR_TRUNCATED_MASK) != 0) == (truncated > 0), "ERR.TRUNCATED %d with %zu truncated",
             (err & JBF_ERR_TRUNCATED_MASK) != 0, truncated);
  env.expect(((err & JBF_ERR_DROPPED_MASK) != 0) == (drop_count > 0), "ERR.DROPPED %d with %u dropped",
             (err & JBF_ERR_DROPPED_MASK) != 0, drop_count);
  env.expect(truncated > 0 && drop_count > 0, "the stalls caused %zu truncations and %u drops; both are needed",
             truncated, drop_count);
  env.expect(aborted == 1, "%zu aborted packets, one abort was issued in a line", aborted);
}

// Two swap requests in one frame make one swap. A list loaded after that swap stays in the
// shadow, so a second swap would show as a frame of that list.
void test_stream_swap_twice(Env& env, const Args& args) {
  jbf::Config list_a = control_list(4, 40, 0);
  jbf::Config list_b = control_list(3, 48, 1);
  list_b.scan[0].beams = 3;
  set_pri(list_b, 6);
  jbf::Config list_c = control_list(5, 44, 2);
  list_c.scan[0].beams = 4;
  set_pri(list_c, 6);
  ScanCheck scan(env);
  scan.lists = {list_a, list_b, list_c};
  scan.start(list_a, 3000, 200);
  unsigned gap = unsigned(args.number("gap", 0));

  // Request twice inside one frame of list A
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  env.run_until([&] { return position(env).frame >= 1 && position(env).firing == 0; }, 400000, "the second frame");
  load_tables(env, list_b);
  env.run_until([&] { return position(env).firing == 1; }, 400000, "line 1");
  Position before = position(env);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint64_t first_request = env.cycle_count;
  env.cycle(gap);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint64_t second_request = env.cycle_count;
  Position after = position(env);
  std::printf("stream: swap requests at cycles %llu and %llu, lines %u.%u and %u.%u\n",
              static_cast<unsigned long long>(first_request), static_cast<unsigned long long>(second_request),
              before.frame, before.firing, after.frame, after.firing);
  env.expect(before.frame == after.frame && after.firing < list_a.firing_count - 1,
             "the two requests did not fall in one frame");
  env.expect((scan.status() & JBF_STATUS_SWAP_PENDING_MASK) != 0, "SWAP_PENDING clear after two requests");

  // Count the copy-backs until two frames after the swap
  unsigned copies = 0;
  bool busy = false;
  unsigned pending_frames = 0;
  env.run_until(
      [&] {
        unsigned status = scan.status();
        bool now_busy = (status & JBF_STATUS_COPY_BUSY_MASK) != 0;
        copies += now_busy && !busy;
        busy = now_busy;
        if ((status & JBF_STATUS_SWAP_PENDING_MASK) && position(env).frame > after.frame) pending_frames++;
        return position(env).frame >= after.frame + 3;
      },
      800000, "three more frames");
  std::printf("stream: %u copy-backs, SWAP_PENDING seen %u times after the swap frame\n", copies, pending_frames);
  env.expect(copies == 1, "%u copy-backs after two requests in one frame", copies);

  // Load a third list with no request; it must never fire
  wait_swap_done(scan);
  unsigned loaded_frame = position(env).frame;
  load_tables(env, list_c);
  env.run_until([&] { return position(env).frame >= loaded_frame + 3; }, 800000, "three frames after the load");
  env.write(JBF_CTRL, 0);
  finish(scan);

  // Frames up to the requests' frame run list A, every later one list B
  std::map<unsigned, unsigned> frame_mask;
  for (const PacketRecord& record : scan.records) {
    auto found = frame_mask.find(record.frame);
    unsigned mask = found == frame_mask.end() ? ~0u : found->second;
    frame_mask[record.frame] = mask & record.matches;
  }
  for (const auto& [frame, mask] : frame_mask) {
    unsigned expected = frame <= after.frame ? 1u : 2u;
    env.expect(mask == expected, "frame %u matches lists 0x%X, expected 0x%X", frame, mask, expected);
  }
  std::printf("stream_swap_twice: %zu packets over %zu frames, last frame %u\n", scan.records.size(),
              frame_mask.size(), frame_mask.empty() ? 0u : frame_mask.rbegin()->first);
}

namespace {

// Every shadow register, the scan table included, and the control registers that hold still
std::vector<uint32_t> register_addresses() {
  std::vector<uint32_t> addresses;
  for (uint32_t address = 0x0000; address <= 0x0034; address += 4)
    if (address != JBF_CMD && address != JBF_STATUS) addresses.push_back(address);
  for (uint32_t address = 0x0100; address <= 0x0128; address += 4) addresses.push_back(address);
  for (uint32_t address = 0x0140; address <= 0x017C; address += 4) addresses.push_back(address);
  for (uint32_t address = 0x0200; address <= 0x028C; address += 4) addresses.push_back(address);
  for (uint32_t address = 0x0300; address <= 0x07FC; address += 4) addresses.push_back(address);
  for (uint32_t address = 0x0800; address <= 0x087C; address += 4) addresses.push_back(address);
  return addresses;
}

// Table words of one bank: the list's own entries, then a pattern to the end of the table
uint32_t table_word(const jbf::Config& config, unsigned entry, uint32_t salt) {
  if (entry < config.firing_count) return firing_word(config.firing[entry]);
  uint32_t x = (entry + 1) * 0x9E3779B1u ^ salt;
  x ^= x >> 15;
  x *= 0x2C1B3C6Du;
  return x ^ (x >> 12);
}

void load_table(Env& env, const jbf::Config& config, uint32_t salt) {
  for (unsigned f = 0; f < 1024; f++) env.write(JBF_FIRING(f), table_word(config, f, salt));
}

bool copy_busy(Env& env) { return (env.read(JBF_STATUS) & JBF_STATUS_COPY_BUSY_MASK) != 0; }

// Request a swap of an idle scan and poll until its copy-back shows; returns the cycles from the
// request's completion to the first read that saw COPY_BUSY, or -1
int64_t swap_idle(Env& env) {
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint64_t done = env.cycle_count;
  while (env.cycle_count - done < 32) {
    uint64_t setup = env.cycle_count;
    if (copy_busy(env)) return int64_t(setup - done);
  }
  return -1;
}

// Poll STATUS back to back through one copy-back and bound its length from the polls
struct CopyTiming {
  int64_t first_busy = -1;
  int64_t last_busy = -1;
  int64_t first_idle = -1;
  int64_t shortest() const { return last_busy - first_busy + 1; }
};

CopyTiming time_copy(Env& env, uint64_t limit) {
  CopyTiming timing;
  uint64_t start = env.cycle_count;
  while (env.cycle_count - start < limit) {
    int64_t setup = int64_t(env.cycle_count);
    bool busy = copy_busy(env);
    if (busy && timing.first_busy < 0) timing.first_busy = setup;
    if (busy) timing.last_busy = setup;
    if (!busy && timing.first_busy >= 0) {
      timing.first_idle = setup;
      break;
    }
  }
  return timing;
}

}  // namespace

// Register and table accesses during the copy-back after a swap, and its length against the bound
void test_stream_copyback(Env& env, const Args& args) {
  const int64_t bound = args.number("bound", 264);
  TapLog& tap = tap_log();
  tap.cycle = &env.cycle_count;
  jbf::Config list_a = control_list(4, 40, 0);
  jbf::Config list_b = control_list(3, 48, 1);
  ScanCheck scan(env);
  scan.lists = {list_a, list_b};
  scan.start(list_a, 3000, 200);
  wait_swap_done(scan);
  const uint32_t salt_a = 0x5A5A0000u, salt_b = 0x0000A5A5u;

  // Banks: A active, B in the shadow; a read during the copy-back must see B, never the stale A
  load_tables(env, list_a);
  load_table(env, list_a, salt_a);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  wait_swap_done(scan);
  const unsigned entries[] = {0, 1, 2, 511, 1023};
  const jbf::Config* lists[] = {&list_b, &list_a};
  const uint32_t salts[] = {salt_b, salt_a};
  for (size_t k = 0; k < std::size(entries); k++) {
    const jbf::Config& next = *lists[k % 2];
    uint32_t salt = salts[k % 2];
    load_tables(env, next);
    load_table(env, next, salt);
    int64_t latency = swap_idle(env);
    std::printf("stream: swap of the idle scan seen on COPY_BUSY %lld cycles after the request\n",
                static_cast<long long>(latency));
    env.expect(latency >= 0, "no copy-back within 32 cycles of a swap of an idle scan");
    unsigned waits = 0;
    bool slverr = false;
    uint32_t value = env.read(JBF_FIRING(entries[k]), &slverr, &waits);
    uint64_t done = env.cycle_count;
    bool still_busy = copy_busy(env);
    uint32_t expected = table_word(next, entries[k], salt);
    std::printf("stream: entry %u read during the copy-back waited %u cycles, 0x%08X (new list 0x%08X)\n",
                entries[k], waits, value, expected);
    env.expect(value == expected && !slverr, "entry %u read 0x%08X during the copy-back, the new list has 0x%08X",
               entries[k], value, expected);
    env.expect(!still_busy, "the read of entry %u completed at cycle %llu with COPY_BUSY still high", entries[k],
               static_cast<unsigned long long>(done));
    env.expect(waits > 100, "the read of entry %u waited only %u cycles", entries[k], waits);
    wait_swap_done(scan);
  }

  // A full-strobe write waits and lands after the copy-back; a partial one fails at once
  const unsigned written = 700, partial = 701;
  uint32_t before_partial = table_word(list_b, partial, salt_b);
  load_tables(env, list_b);
  load_table(env, list_b, salt_b);
  swap_idle(env);
  unsigned waits = 0;
  bool slverr = env.write(JBF_FIRING(partial), 0x12345678u, 0x3, &waits);
  env.expect(slverr && waits == 0, "partial-strobe table write in the copy-back: PSLVERR %d after %u waits", slverr,
             waits);
  slverr = env.write(JBF_FIRING(written), 0xCAFE0001u, 0xF, &waits);
  bool still_busy = copy_busy(env);
  env.expect(!slverr && waits > 100 && !still_busy, "table write in the copy-back: PSLVERR %d after %u waits, "
             "COPY_BUSY %d after it", slverr, waits, still_busy);
  wait_swap_done(scan);
  uint32_t value = env.read(JBF_FIRING(written));
  env.expect(value == 0xCAFE0001u, "entry %u reads 0x%08X after a write during the copy-back", written, value);
  value = env.read(JBF_FIRING(partial));
  env.expect(value == before_partial, "entry %u reads 0x%08X after a partial write, 0x%08X before", partial, value,
             before_partial);
  env.write(JBF_FIRING(written), table_word(list_b, written, salt_b));

  // Every other register reads as before, with no wait state, in chunks that fit one copy-back
  std::vector<uint32_t> addresses = register_addresses();
  std::vector<uint32_t> expected(addresses.size());
  for (size_t k = 0; k < addresses.size(); k++) expected[k] = env.read(addresses[k]);
  for (unsigned f = 0; f < list_b.firing_count; f++) {
    size_t s = list_b.firing[f].scan_index;
    uint32_t word0 = env.read(JBF_SCAN_WORD0(s));
    env.expect(word0 == scan_word0(list_b.scan[s]), "scan word 0 of entry %zu reads 0x%08X", s, word0);
  }
  size_t checked = 0, chunk = 90;
  for (size_t first = 0; first < addresses.size(); first += chunk) {
    swap_idle(env);
    uint32_t status = env.read(JBF_STATUS);
    env.expect((status & JBF_STATUS_COPY_BUSY_MASK) && !(status & JBF_STATUS_SWAP_PENDING_MASK),
               "STATUS 0x%08X at the start of the copy-back", status);
    for (size_t k = first; k < std::min(addresses.size(), first + chunk); k++) {
      bool error = false;
      unsigned count = 0;
      uint32_t read = env.read(addresses[k], &error, &count);
      env.expect(read == expected[k] && !error && count == 0,
                 "register 0x%04X reads 0x%08X after %u waits in the copy-back, 0x%08X before", addresses[k], read,
                 count, expected[k]);
      checked++;
    }
    status = env.read(JBF_STATUS);
    env.expect((status & JBF_STATUS_COPY_BUSY_MASK) != 0, "the copy-back ended before the chunk from 0x%04X was read",
               addresses[first]);
    wait_swap_done(scan);
  }
  std::printf("stream: %zu register reads inside copy-backs\n", checked);

  // A register write in the copy-back takes effect with no wait
  swap_idle(env);
  env.write(JBF_READ_LAG, 0x5A5, 0xF, &waits);
  value = env.read(JBF_READ_LAG);
  env.expect(waits == 0 && value == 0x5A5 && copy_busy(env), "READ_LAG write in the copy-back: %u waits, reads 0x%X",
             waits, value);
  env.write(JBF_READ_LAG, expected[std::find(addresses.begin(), addresses.end(), JBF_READ_LAG) - addresses.begin()]);
  wait_swap_done(scan);

  // A swap requested in the copy-back of an idle scan is applied once it ends
  swap_idle(env);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  uint32_t status = env.read(JBF_STATUS);
  env.expect((status & JBF_STATUS_COPY_BUSY_MASK) && (status & JBF_STATUS_SWAP_PENDING_MASK),
             "STATUS 0x%08X after a second request in the copy-back", status);
  size_t rises = tap.copy_rise.size();
  CopyTiming first_copy = time_copy(env, 2000);
  env.run_until([&] { return tap.copy_rise.size() > rises; }, 400, "the copy-back of the second request");
  status = env.read(JBF_STATUS);
  env.expect((status & JBF_STATUS_COPY_BUSY_MASK) && !(status & JBF_STATUS_SWAP_PENDING_MASK),
             "STATUS 0x%08X after the second request was applied", status);
  wait_swap_done(scan);
  std::printf("stream: the request made in the copy-back was applied %lld cycles after it ended\n",
              static_cast<long long>(tap.copy_rise.back() - first_copy.first_idle));

  // Copy-backs of an idle scan, then of swaps applied at frame boundaries while lines fire
  std::vector<int64_t> shortest;
  for (int k = 0; k < 4; k++) {
    env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
    shortest.push_back(time_copy(env, 2000).shortest());
  }
  std::printf("stream: idle copy-backs seen on STATUS for at least %lld, %lld, %lld and %lld cycles\n",
              static_cast<long long>(shortest[0]), static_cast<long long>(shortest[1]),
              static_cast<long long>(shortest[2]), static_cast<long long>(shortest[3]));
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  for (int k = 0; k < 6; k++) {
    Position now = position(env);
    env.cycle(uint64_t(env.rng() % 2000));
    env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
    env.run_until([&] { return copy_busy(env) || (scan.status() & JBF_STATUS_SWAP_PENDING_MASK) == 0; }, 400000,
                  "the swap");
    CopyTiming timing = time_copy(env, 2000);
    shortest.push_back(timing.shortest());
    std::printf("stream: swap requested after line %u.%u, copy-back seen on STATUS for at least %lld cycles\n",
                now.frame, now.firing, static_cast<long long>(timing.shortest()));
  }
  env.write(JBF_CTRL, 0);
  finish(scan);

  // Lengths against the bound: from STATUS at two-cycle resolution, and exactly from the net
  for (int64_t length : shortest)
    env.expect(length <= bound, "COPY_BUSY read high over %lld cycles, the bound is %lld",
               static_cast<long long>(length), static_cast<long long>(bound));
  int64_t longest = 0, briefest = INT64_MAX;
  for (size_t k = 0; k < std::min(tap.copy_rise.size(), tap.copy_fall.size()); k++) {
    int64_t length = tap.copy_fall[k] - tap.copy_rise[k];
    longest = std::max(longest, length);
    briefest = std::min(briefest, length);
  }
  std::printf("stream_copyback: %zu copy-backs of %lld to %lld cycles, %zu timed on STATUS (longest at least %lld)\n",
              tap.copy_fall.size(), static_cast<long long>(briefest), static_cast<long long>(longest),
              shortest.size(), static_cast<long long>(*std::max_element(shortest.begin(), shortest.end())));
  env.expect(!tap.copy_fall.empty(), "no copy-back seen");
  env.expect(longest <= bound && briefest >= 258, "copy-backs of %lld to %lld cycles, specified 258 to %lld",
             static_cast<long long>(briefest), static_cast<long long>(longest), static_cast<long long>(bound));
}

namespace {

// Cycles of an idle swap, counted from the completion of the CMD.SWAP write (Scan control,
// Swap while idle): shown to reads set up from cycle 4, copy-back up to cycle 261
constexpr uint64_t kIdleSwapShown = 4;
constexpr uint64_t kIdleCopyLast = 261;

// Request a swap and read with the setup phase in the given cycle after the write
uint32_t read_after_swap(Env& env, uint64_t setup_cycle, uint32_t address, unsigned* waits = nullptr) {
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  env.cycle(setup_cycle - 1);
  return env.read(address, nullptr, waits);
}

}  // namespace

void test_stream_swap_idle(Env& env, const Args&) {
  jbf::Config list_a = control_list(3, 40, 0);
  jbf::Config list_b = control_list(2, 48, 1);
  list_b.scan[0].beams = 3;
  set_pri(list_b, 6);
  ScanCheck scan(env);
  scan.lists = {list_a, list_b};
  scan.start(list_a, 3000, 200);
  wait_swap_done(scan);
  const uint32_t flags = JBF_STATUS_SWAP_PENDING_MASK | JBF_STATUS_COPY_BUSY_MASK;
  int active = 0;

  // Read STATUS around the cycle the swap shows and the end of its copy-back
  struct Probe {
    uint64_t cycle;
    uint32_t expected;
  };
  const Probe probes[] = {
      {kIdleSwapShown - 1, JBF_STATUS_SWAP_PENDING_MASK},
      {kIdleSwapShown, JBF_STATUS_COPY_BUSY_MASK},
      {kIdleCopyLast, JBF_STATUS_COPY_BUSY_MASK},
      {kIdleCopyLast + 1, 0},
  };
  for (const Probe& probe : probes) {
    int other = 1 - active;
    load_tables(env, scan.lists[other]);
    uint32_t status = read_after_swap(env, probe.cycle, JBF_STATUS) & flags;
    std::printf("stream_swap_idle: STATUS set up in cycle %llu after CMD.SWAP: SWAP_PENDING %d COPY_BUSY %d\n",
                static_cast<unsigned long long>(probe.cycle), (status & JBF_STATUS_SWAP_PENDING_MASK) != 0,
                (status & JBF_STATUS_COPY_BUSY_MASK) != 0);
    env.expect(status == probe.expected, "STATUS flags 0x%X in cycle %llu after CMD.SWAP, expected 0x%X", status,
               static_cast<unsigned long long>(probe.cycle), probe.expected);
    wait_swap_done(scan);
    active = other;
  }

  // Read the firing table in the cycle before the swap and in the cycle it is applied
  for (uint64_t cycle : {kIdleSwapShown - 2, kIdleSwapShown - 1}) {
    int other = 1 - active;
    load_tables(env, scan.lists[other]);
    unsigned waits = 0;
    uint64_t written = env.cycle_count;
    uint32_t entry = read_after_swap(env, cycle, JBF_FIRING(1), &waits);
    uint64_t done = env.cycle_count - written;
    uint32_t expected = firing_word(scan.lists[other].firing[1]);
    std::printf("stream_swap_idle: firing-table read set up in cycle %llu: 0x%08X after %u wait states\n",
                static_cast<unsigned long long>(cycle), entry, waits);
    env.expect(entry == expected, "firing entry 1 read 0x%08X, expected 0x%08X", entry, expected);
    if (cycle < kIdleSwapShown - 1) {
      env.expect(waits == 1, "%u wait states on a firing-table read before the swap, expected 1", waits);
    } else {
      env.expect(done > kIdleCopyLast + 1, "a firing-table read set up in the swap cycle done %llu cycles after it",
                 static_cast<unsigned long long>(done));
    }
    wait_swap_done(scan);
    active = other;
  }

  // Scan one frame, which must come from the list now active
  std::printf("stream_swap_idle: CMD.SINGLE on list %d\n", active);
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(scan.lists[active].firing_count, 400000);
  scan.wait_idle(40000);
  finish(scan);
  env.expect(scan.records.size() == scan.lists[active].firing_count, "%zu packets after one frame of %u",
             scan.records.size(), scan.lists[active].firing_count);
  for (const PacketRecord& record : scan.records)
    env.expect(record.matches == (1u << active), "line %u.%u matches lists 0x%X, expected list %d", record.frame,
               record.firing, record.matches, active);
}

namespace {

const char* format_name(bool wide) { return wide ? "wide" : "16-bit"; }

// POST as the configuration sets it
uint32_t post_word(const jbf::Config& config) {
  return JBF_FIELD(JBF_POST_DECIM, config.decim_log2) | JBF_FIELD(JBF_POST_WIDE, config.out_wide ? 1u : 0u) |
         JBF_FIELD(JBF_POST_GAIN, config.out_gain);
}

// Write the target's POST into the shadow and request the swap
void request_format(Env& env, const jbf::Config& target) {
  env.write(JBF_POST, post_word(target));
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
}

// Rounds of a line from its fire to its last, read lag included
unsigned rounds_of(const jbf::Config& config, const jbf::Line& line) {
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  jbf::LineGeometry geometry(config, line, plan.t0, 0);
  return geometry.read_lag() + line.scan.depth;
}

// Poll POSITION until a new fire of the given entry shows; returns the cycle of the read that saw
// it, a few cycles after the fire
uint64_t wait_fired(Env& env, unsigned firing, uint64_t limit, const char* what) {
  Position start = position(env);
  env.run_until(
      [&] {
        Position now = position(env);
        return now.firing == firing && (now.frame != start.frame || now.firing != start.firing);
      },
      limit, what);
  return env.cycle_count;
}

// Packets of one format, with the samples that sit on a clamp value
struct FormatCount {
  size_t packets = 0;
  size_t saturated = 0;
  size_t at_limit = 0;
  size_t beyond = 0;
  int64_t peak = 0;
};

FormatCount count_format(const Env& env, size_t first, size_t end, bool wide) {
  const int64_t high = wide ? int64_t{32767} << 16 : 32767;
  const int64_t low = wide ? -(int64_t{32768} << 16) : -32768;
  FormatCount count;
  for (size_t k = first; k < end; k++) {
    const jbf::Packet& packet = env.parser.packets[k];
    if (packet.header.wide != wide) continue;
    count.packets++;
    count.saturated += packet.trailer.saturated;
    for (size_t n = 0; n < packet.i.size(); n++) {
      for (int64_t value : {int64_t(packet.i[n]), int64_t(packet.q[n])}) {
        count.peak = std::max(count.peak, value < 0 ? -value : value);
        count.at_limit += value == high || value == low;
        count.beyond += value > high || value < low;
      }
    }
  }
  return count;
}

// Cycle of each packet's header and first sample beat on the stream, from the cycle hook
class BeatLog {
 public:
  explicit BeatLog(Env& env) : env_(env), chained_(env.on_cycle) {
    env.on_cycle = [this] {
      if (chained_) chained_();
      observe();
    };
  }
  ~BeatLog() { env_.on_cycle = chained_; }

  struct Entry {
    uint64_t header = 0;
    uint64_t first_sample = 0;
  };
  std::map<size_t, Entry> packets;

 private:
  void observe() {
    if (env_.parser.beats == seen_) return;
    seen_ = env_.parser.beats;
    bool open = env_.parser.in_packet();
    if (open && !open_) {
      index_ = env_.parser.packets.size();
      packets[index_].header = env_.cycle_count;
      samples_ = 0;
    } else if (open && samples_++ == 0) {
      packets[index_].first_sample = env_.cycle_count;
    }
    open_ = open;
  }

  Env& env_;
  std::function<void()> chained_;
  uint64_t seen_ = 0;
  bool open_ = false;
  size_t index_ = 0;
  size_t samples_ = 0;
};

}  // namespace

// Format changes requested at each phase of the frame's last line, with an abort, twice in a
// frame and during a copy-back. Every packet is parsed by its own header and must match the list
// of its format bit for bit.
void test_stream_format_swap(Env& env, const Args& args) {
  unsigned rounds = unsigned(args.number("rounds", 1));
  jbf::Config narrow = control_list(4, 40, 0);
  narrow.out_gain = 0x0300;
  jbf::Config wide = narrow;
  wide.out_wide = true;
  ScanCheck scan(env);
  scan.lists = {narrow, wide};
  scan.start(narrow, 3000, 200);
  env.ready_probability = args.number("ready", 70) / 100.0;
  env.ready_burst_low = 8;
  std::vector<Request> requests;
  std::uniform_real_distribution<double> fraction(0.0, 1.0);
  const unsigned count = narrow.firing_count;
  const unsigned last = count - 1;
  int active = 0;

  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  for (unsigned round = 0; round < rounds; round++) {
    for (int kind = 0; kind < 6; kind++) {
      wait_swap_done(scan);
      const int other = 1 - active;
      const jbf::Config& target = scan.lists[other];
      Position now;
      const char* name = "";
      bool strict = true;

      if (kind == 0) {
        // In the PRI before the last line fires
        name = "before the last fire";
        wait_fired(env, last - 1, 400000, "the second-to-last line");
        env.cycle(uint64_t(fraction(env.rng) * 0.8 * 64.0 * narrow.scan[0].pri));
      } else if (kind == 1) {
        name = "during the last line";
        wait_fired(env, last, 400000, "the last line");
        jbf::Line line = make_line(narrow, position(env).frame, last);
        env.cycle(uint64_t((0.1 + 0.6 * fraction(env.rng)) * 64.0 * rounds_of(narrow, line)));
      } else if (kind == 2) {
        // Around the last samples, racing the frame boundary
        name = "in the last samples";
        uint64_t seen = wait_fired(env, last, 400000, "the last line");
        jbf::Line line = make_line(narrow, position(env).frame, last);
        int64_t end = int64_t(seen) + 64 * int64_t(rounds_of(narrow, line));
        int64_t at = end + int64_t(env.rng() % 320) - 256;
        if (at > int64_t(env.cycle_count)) env.cycle(uint64_t(at - int64_t(env.cycle_count)));
        std::printf("stream: request %lld cycles from the estimated end of the last line\n",
                    static_cast<long long>(int64_t(env.cycle_count) - end));
        strict = false;
      } else if (kind == 3) {
        name = "before an abort";
        unsigned firing = unsigned(env.rng() % (count - 1));
        wait_fired(env, firing, 400000, "a line to abort");
        jbf::Line line = make_line(narrow, position(env).frame, firing);
        env.cycle(uint64_t(fraction(env.rng) * 0.4 * 64.0 * rounds_of(narrow, line)));
      } else if (kind == 4) {
        name = "twice in one frame";
        wait_fired(env, 0, 400000, "a frame start");
        env.cycle(env.rng() % 600);
      } else {
        // Swap the same format in, then request the change while that copy-back runs. POSITION
        // still shows the frame before the swap until the next fire.
        name = "during a copy-back";
        env.cycle(env.rng() % (64ull * narrow.scan[0].pri * count));
        request_format(env, scan.lists[active]);
        env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) != 0; }, 800000, "COPY_BUSY");
      }

      now = position(env);
      unsigned first = now.frame + 1;
      unsigned final = now.frame + (strict ? 1u : 2u);
      if (kind == 5) {
        // The frame that the first swap begins has fired nothing yet, so take it or the next one
        // here; stream_format_copyback holds the order to the next boundary
        first = now.firing == last ? now.frame + 1 : now.frame;
        final = first + 1;
      }
      request_format(env, target);
      requests.push_back({env.cycle_count, other, first, final, name});
      std::printf("stream: %s request for the %s format at cycle %llu, after line %u.%u\n", name,
                  format_name(target.out_wide), static_cast<unsigned long long>(env.cycle_count), now.frame,
                  now.firing);

      if (kind == 3) {
        env.cycle(1 + env.rng() % 400);
        Position at_abort = position(env);
        env.expect(at_abort.frame == now.frame, "the abort fell in frame %u, the request in frame %u", at_abort.frame,
                   now.frame);
        scan.abort();
      } else if (kind == 4) {
        // The second request must not make a second swap, which a changed shadow would show
        env.cycle(64 + env.rng() % 400);
        Position second = position(env);
        env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
        env.expect(second.frame == now.frame && second.firing < last, "the second request fell after line %u.%u",
                   second.frame, second.firing);
        wait_swap_done(scan);
        env.write(JBF_POST, post_word(scan.lists[active]));
        wait_fired(env, 0, 800000, "the next frame");
        wait_fired(env, 0, 800000, "the frame after it");
        env.write(JBF_POST, post_word(target));
      } else if (kind == 5) {
        uint32_t status = scan.status();
        env.expect((status & JBF_STATUS_COPY_BUSY_MASK) && (status & JBF_STATUS_SWAP_PENDING_MASK),
                   "STATUS 0x%08X after a request during the copy-back", status);
      }
      active = other;
    }
  }
  // Run two more frames so that the last request shows
  wait_swap_done(scan);
  wait_fired(env, 0, 800000, "the next frame");
  wait_fired(env, 0, 800000, "the frame after it");
  env.write(JBF_CTRL, 0);
  env.ready_probability = 1.0;
  finish(scan);
  check_frames(scan, requests);

  // Both formats present, each packet labelled the same at both ends
  size_t per_format[2] = {0, 0};
  for (const jbf::Packet& packet : env.parser.packets) {
    per_format[packet.header.wide]++;
    env.expect(packet.header.wide == packet.trailer.wide, "line %u.%u header format %d, trailer %d",
               packet.header.frame_index, packet.header.firing_index, packet.header.wide, packet.trailer.wide);
  }
  size_t truncated = 0, aborted = 0;
  count_outcomes(scan, &truncated, &aborted);
  std::printf("stream_format_swap: %zu requests, %zu 16-bit and %zu wide packets, %zu truncated, %zu aborted\n",
              requests.size(), per_format[0], per_format[1], truncated, aborted);
  env.expect(per_format[0] > 0 && per_format[1] > 0, "packets of only one format");
  env.expect(aborted >= rounds, "%zu aborted packets, one abort per round was issued", aborted);
}

// A format change, then a second one requested during the first one's copy-back, which must wait
// for the boundary after the frame that the first one began (Scan control, Copy-back)
void test_stream_format_copyback(Env& env, const Args& args) {
  unsigned pairs = unsigned(args.number("pairs", 2));
  jbf::Config narrow = control_list(3, 40, 0);
  narrow.out_gain = 0x0300;
  jbf::Config wide = narrow;
  wide.out_wide = true;
  ScanCheck scan(env);
  scan.lists = {narrow, wide};
  scan.start(narrow, 3000, 200);
  std::vector<Request> requests;
  const unsigned last = narrow.firing_count - 1;
  int active = 0;

  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  for (unsigned pair = 0; pair < pairs; pair++) {
    wait_swap_done(scan);
    wait_fired(env, 1, 400000, "line 1");
    Position now = position(env);
    const int other = 1 - active;
    request_format(env, scan.lists[other]);
    requests.push_back({env.cycle_count, other, now.frame + 1, now.frame + 1, "first"});
    env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) != 0; }, 800000, "COPY_BUSY");
    Position during = position(env);
    unsigned current = during.firing == last ? during.frame + 1 : during.frame;
    request_format(env, scan.lists[active]);
    uint32_t status = scan.status();
    env.expect((status & JBF_STATUS_COPY_BUSY_MASK) && (status & JBF_STATUS_SWAP_PENDING_MASK),
               "STATUS 0x%08X after the request during the copy-back", status);
    requests.push_back({env.cycle_count, active, current + 1, current + 1, "copy-back"});
    std::printf("stream_format_copyback: %s format requested in frame %u, back to %s during its copy-back in "
                "frame %u\n",
                format_name(scan.lists[other].out_wide), now.frame, format_name(scan.lists[active].out_wide), current);
  }
  wait_swap_done(scan);
  wait_fired(env, 0, 800000, "the next frame");
  wait_fired(env, 0, 800000, "the frame after it");
  env.write(JBF_CTRL, 0);
  finish(scan);
  check_frames(scan, requests);
}

// TREADY held low from before a fire for just under and just over the time the output FIFO
// covers, in each format, and long enough that the next line is dropped whole
void test_stream_format_backpressure(Env& env, const Args& args) {
  const int64_t margin = args.number("margin", 48);
  jbf::Config narrow = control_list(4, 80, 0);
  for (unsigned f = 0; f < narrow.firing_count; f++) {
    narrow.firing[f].scan_index = 0;
    narrow.firing[f].origin = 0;
    narrow.firing[f].angle = 0;
  }
  narrow.scan[0].beams = 4;
  narrow.decim_log2 = 0;
  set_pri(narrow, 6);
  jbf::Config wide = narrow;
  wide.out_wide = true;
  ScanCheck scan(env);
  scan.lists = {narrow, wide};
  scan.start(narrow, 3000, 200);
  BeatLog log(env);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  const jbf::Line line = make_line(narrow, 0, 0);
  const int64_t pri = 64 * int64_t(narrow.scan[0].pri);
  const size_t full = size_t(jbf::samples_per_beam(narrow, line)) * narrow.scan[0].beams;

  // Expected outcome per line, by frame and firing
  enum Outcome { kComplete, kTruncated, kDropped };
  std::map<std::pair<unsigned, unsigned>, std::pair<Outcome, bool>> expected;
  unsigned drops = 0;

  for (int format = 0; format < 2; format++) {
    const jbf::Config& config = scan.lists[format];
    if (format == 1) {
      scan.load_shadow(wide);
      env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
      wait_swap_done(scan);
    }
    env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);

    // First sample beat against the fire, with the sink always ready
    size_t fired = env.firings.size();
    env.run_until([&] { return env.firings.size() > fired; }, 400000, "a firing");
    int64_t fire = fire_cycle_of(config, line, env.firings[fired]);
    env.run_until(
        [&] {
          for (const auto& [index, entry] : log.packets)
            if (int64_t(entry.header) >= fire && entry.first_sample != 0) return true;
          return false;
        },
        4 * uint64_t(pri), "the first sample beat");
    int64_t anchor = 0;
    for (const auto& [index, entry] : log.packets)
      if (int64_t(entry.header) >= fire && entry.first_sample != 0) anchor = int64_t(entry.first_sample) - fire;
    const int64_t spacing = config.out_wide ? 16 : 32;
    std::printf("stream_format_backpressure: %s format, first sample beat %lld cycles after the fire\n",
                format_name(config.out_wide), static_cast<long long>(anchor));

    for (int stall = 0; stall < 3; stall++) {
      // The next fire is one PRI after the newest, with the FIFO empty
      size_t before = env.firings.size();
      env.run_until([&] { return env.firings.size() > before; }, 400000, "a firing");
      int64_t newest = fire_cycle_of(config, line, env.firings[before]);
      size_t global = before + 1;
      int64_t next = newest + pri;
      int64_t refused = next + anchor + spacing * 62;
      int64_t release = stall == 0 ? refused - margin : (stall == 1 ? refused + margin : next + pri + anchor + 160);
      env.cycle(uint64_t(next - 32 - int64_t(env.cycle_count)));
      env.ready_probability = 0.0;
      env.cycle(uint64_t(release - int64_t(env.cycle_count)));
      env.ready_probability = 1.0;
      const char* names[] = {"just under the FIFO's cover", "just over the FIFO's cover",
                             "past the next line's first sample"};
      std::printf("stream_format_backpressure: %s format, TREADY low for %lld cycles (%lld from the first sample "
                  "beat), %s\n",
                  format_name(config.out_wide), static_cast<long long>(release - next + 32),
                  static_cast<long long>(release - next - anchor), names[stall]);
      const unsigned count = config.firing_count;
      expected[{unsigned(global / count), unsigned(global % count)}] = {stall == 0 ? kComplete : kTruncated,
                                                                        config.out_wide};
      if (stall == 2) {
        expected[{unsigned((global + 1) / count), unsigned((global + 1) % count)}] = {kDropped, config.out_wide};
        drops++;
      }
      env.cycle(uint64_t(3 * pri));
    }
    env.write(JBF_CTRL, 0);
    scan.wait_idle(400000);
  }
  finish(scan);

  // Each stalled line against its expected outcome
  for (const auto& [where, want] : expected) {
    const jbf::Packet* found = nullptr;
    for (const jbf::Packet& packet : env.parser.packets)
      if (packet.header.frame_index == where.first && packet.header.firing_index == where.second) found = &packet;
    const size_t covered = want.second ? 62 : 124;
    const char* format = format_name(want.second);
    if (want.first == kDropped) {
      env.expect(found == nullptr, "line %u.%u (%s) sent a packet, expected a drop", where.first, where.second,
                 format);
      continue;
    }
    env.expect(found != nullptr, "line %u.%u (%s) has no packet", where.first, where.second, format);
    if (!found) continue;
    const jbf::PacketTrailer& trailer = found->trailer;
    std::printf("stream_format_backpressure: line %u.%u (%s) sent %u of %zu samples%s\n", where.first, where.second,
                format, trailer.sample_count, full, trailer.truncated ? ", truncated" : "");
    env.expect(found->header.wide == want.second, "line %u.%u in the wrong format", where.first, where.second);
    if (want.first == kComplete) {
      env.expect(!trailer.truncated && trailer.sample_count == full, "line %u.%u (%s) sent %u of %zu samples",
                 where.first, where.second, format, trailer.sample_count, full);
    } else {
      env.expect(trailer.truncated && trailer.sample_count == covered,
                 "line %u.%u (%s) truncated %d after %u samples, expected after %zu", where.first, where.second,
                 format, trailer.truncated, trailer.sample_count, covered);
    }
  }

  // Counters and sticky flags
  size_t truncated = 0, aborted = 0;
  count_outcomes(scan, &truncated, &aborted);
  uint32_t trunc_count = env.read(JBF_TRUNC_COUNT);
  uint32_t drop_count = env.read(JBF_DROP_COUNT);
  uint32_t err = env.read(JBF_ERR);
  std::printf("stream_format_backpressure: %zu packets, %zu truncated, TRUNC_COUNT %u, DROP_COUNT %u\n",
              scan.records.size(), truncated, trunc_count, drop_count);
  env.expect(truncated == 4 && trunc_count == 4, "%zu truncated packets and TRUNC_COUNT %u, expected 4", truncated,
             trunc_count);
  env.expect(drop_count == drops, "DROP_COUNT %u, expected %u", drop_count, drops);
  env.expect((err & JBF_ERR_TRUNCATED_MASK) && (err & JBF_ERR_DROPPED_MASK), "ERR 0x%03X without TRUNCATED and DROPPED",
             err);
}

// Swap a list in through the shadow registers and wait for the swap
void swap_in(ScanCheck& scan, const jbf::Config& config) {
  scan.load_shadow(config);
  scan.env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  wait_swap_done(scan);
}

// Clear ERR, scan one frame of the active list and return ERR after it
uint32_t run_single_frame(Env& env, ScanCheck& scan, const jbf::Config& config) {
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  size_t first = env.parser.packets.size();
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(first + config.firing_count, 400000);
  scan.wait_idle(200000);
  return env.read(JBF_ERR);
}

// Output gain high enough to clamp in each format
void test_stream_format_saturation(Env& env, const Args& args) {
  jbf::Config narrow = control_list(3, 40, 0);
  narrow.out_gain = uint16_t(args.number("gain", 0xFFFF));
  jbf::Config wide = narrow;
  wide.out_wide = true;
  ScanCheck scan(env);
  scan.lists = {narrow, wide};

  // Reflectors down every line, peaking at the front ends at the given level
  std::vector<Scatterer> points;
  for (unsigned f = 0; f < narrow.firing_count; f++) {
    jbf::Line line = make_line(narrow, 0, f);
    jbf::BeamGeometry beam = jbf::beam_geometry(narrow, line, 0);
    for (double fraction : {0.3, 0.6}) {
      jbf::Point point = jbf::beam_point(beam, fraction * line.scan.depth);
      points.push_back({point.x, point.z, 1.0});
    }
  }
  scan.add_echoes(narrow, points, 1.0);
  EchoScene& scene = env.frontends.scene;
  const double peak = double(args.number("echo", 4096));
  FieldLevel level = field_level(narrow, scene, points);
  for (Scatterer& point : scene.scatterers) point.amplitude *= peak / std::max(level.peak, 1e-9);
  const double tone = double(args.number("tone", 3000));
  std::printf("stream_format_saturation: %zu reflectors peaking at %.0f LSB at the front ends, tone %.0f LSB\n",
              points.size(), peak, tone);
  scan.start(narrow, tone, 200);

  for (int format = 0; format < 2; format++) {
    const jbf::Config& config = scan.lists[format];
    if (format == 1) swap_in(scan, wide);
    size_t first = env.parser.packets.size();
    uint32_t err = run_single_frame(env, scan, config);
    FormatCount count = count_format(env, first, env.parser.packets.size(), config.out_wide);
    std::printf("stream_format_saturation: %zu firings with late echoes, largest lost %.0f LSB\n", scan.late_echoes,
                scan.late_peak);
    std::printf("stream_format_saturation: %s format at gain 0x%04X: %zu packets, %zu marked saturated, %zu "
                "components on a clamp value, peak %lld, ERR 0x%03X\n",
                format_name(config.out_wide), config.out_gain, count.packets, count.saturated, count.at_limit,
                static_cast<long long>(count.peak), err);
    env.expect(count.packets == config.firing_count, "%zu packets in the %s format, expected %u", count.packets,
               format_name(config.out_wide), config.firing_count);
    env.expect(count.saturated > 0 && count.at_limit > 0, "no clamped sample in the %s format",
               format_name(config.out_wide));
    env.expect(count.beyond == 0, "%zu components beyond the clamp values", count.beyond);
    env.expect((err & JBF_ERR_SATURATED_MASK) != 0, "ERR.SATURATED clear after a %s frame with clamped samples",
               format_name(config.out_wide));

    // A marked packet carries a clamp value, and a clamp mark needs ERR.CLIPPED
    for (size_t k = first; k < env.parser.packets.size(); k++) {
      FormatCount one = count_format(env, k, k + 1, config.out_wide);
      const jbf::Packet& packet = env.parser.packets[k];
      env.expect(!packet.trailer.saturated || one.at_limit > 0,
                 "line %u.%u marked saturated with no clamp value", packet.header.frame_index,
                 packet.header.firing_index);
      env.expect(!packet.trailer.clipped || (err & JBF_ERR_CLIPPED_MASK) != 0,
                 "line %u.%u marked clipped with ERR.CLIPPED clear", packet.header.frame_index,
                 packet.header.firing_index);
    }
  }
  finish(scan);
}

namespace {

// Packets, Clipped marks and ERR of one single frame, and the model's demodulator clamps over its rounds
struct ClipCount {
  size_t packets = 0;
  size_t marked = 0;
  uint32_t err = 0;
  int64_t first_round = 0;
  int64_t last_round = 0;
  uint64_t clamps = 0;
};

ClipCount clip_frame(Env& env, ScanCheck& scan, const jbf::Config& config) {
  const Bench& bench = scan.bench;
  const int64_t cleared = int64_t(env.cycle_count) + 8;
  const size_t first = env.parser.packets.size();
  ClipCount count;
  count.err = run_single_frame(env, scan, config);
  const int64_t read = int64_t(env.cycle_count);
  scan.settle();
  for (size_t k = first; k < env.parser.packets.size(); k++) {
    count.packets++;
    count.marked += env.parser.packets[k].trailer.clipped;
  }

  // Rounds whose clamp events reach ERR between its clear and its read, with 256 cycles for the ring write and
  // the event's delay. The idle wait puts every line of the frame inside them.
  count.first_round = (cleared - bench.round0_cycle) / 64 + 1;
  count.last_round = (read - bench.round0_cycle - 256) / 64;

  // Count with the model's demodulator at the frame's trim, not with the scoreboard's model. That one runs only
  // as packets are judged, at the trim of the judged line, and counts from the acquisition. A trim in force
  // before the window does not matter, because a sample reaches the ring only through the last 71 frames.
  jbf::Demodulator demodulator;
  demodulator.reset(bench.model.acquired_frame());
  demodulator.run_to_round(config, scan.bench.frames, count.first_round - 1);
  const uint64_t before = demodulator.clamps();
  demodulator.run_to_round(config, scan.bench.frames, count.last_round);
  count.clamps = demodulator.clamps() - before;
  return count;
}

// Frames of one trim in both formats, judged against the model's clamps
void check_clipped(Env& env, ScanCheck& scan, int list, bool clamps_expected) {
  for (int format = 0; format < 2; format++) {
    const jbf::Config& config = scan.lists[list + format];
    if (format == 1) swap_in(scan, config);
    ClipCount count = clip_frame(env, scan, config);
    const bool clamped = count.clamps > 0;
    std::printf("stream_clipped: %s format at gain trim 0x%04X: %llu values clamped in the model in rounds %lld to "
                "%lld, %zu of %zu packets marked clipped, ERR 0x%03X\n",
                format_name(config.out_wide), config.gain_trim[0], static_cast<unsigned long long>(count.clamps),
                static_cast<long long>(count.first_round), static_cast<long long>(count.last_round), count.marked,
                count.packets, count.err);
    env.expect(clamped == clamps_expected, "%llu values clamped in the model in the %s frame at gain trim 0x%04X",
               static_cast<unsigned long long>(count.clamps), format_name(config.out_wide), config.gain_trim[0]);
    env.expect(count.packets == config.firing_count, "%zu packets in the %s frame, expected %u", count.packets,
               format_name(config.out_wide), config.firing_count);
    for (size_t k = scan.records.size() - count.packets; k < scan.records.size(); k++) {
      const PacketRecord& record = scan.records[k];
      env.expect(record.fire_round > count.first_round &&
                     scan.line_end_cycle(record) < scan.bench.round0_cycle + 64 * count.last_round,
                 "line %u.%u falls outside rounds %lld to %lld", record.frame, record.firing,
                 static_cast<long long>(count.first_round), static_cast<long long>(count.last_round));
    }
    env.expect(((count.err & JBF_ERR_CLIPPED_MASK) != 0) == clamped, "ERR.CLIPPED %d after a %s frame in which the "
               "model clamped %llu values", (count.err & JBF_ERR_CLIPPED_MASK) != 0, format_name(config.out_wide),
               static_cast<unsigned long long>(count.clamps));
    const size_t marks = clamped ? config.firing_count : 0;
    env.expect(count.marked == marks, "%zu of %zu packets marked clipped in the %s frame, expected %zu", count.marked,
               count.packets, format_name(config.out_wide), marks);
  }
}

}  // namespace

// A gain trim past the rule's limit clamps the ring word on every channel while lines are open, so every packet
// carries the Clipped flag in either format. The same tone at the rule's trim stays below the limit.
void test_stream_clipped(Env& env, const Args& args) {
  jbf::Config narrow = control_list(3, 40, 0);
  const uint16_t trim = uint16_t(args.number("trim", 0x0C00));
  for (uint16_t& slot : narrow.gain_trim) slot = trim;
  jbf::Config wide = narrow;
  wide.out_wide = true;
  ScanCheck scan(env);
  scan.lists = {narrow, wide};
  const double tone = double(args.number("tone", 6000));
  scan.start(narrow, tone, 200);

  // Take the rule's trim for a band that holds only the tone
  const double tone_mhz = env.frontends.tone_cycles_per_frame * jbf::kRfRate * 1e-6;
  const double carrier_mhz = narrow.nco_step * jbf::kRfRate * 1e-6 / 65536.0;
  const double peak = jbf::band_peak(tone_mhz, tone_mhz, carrier_mhz);
  const uint16_t rule = uint16_t(jbf::gain_trim_for_band(tone_mhz, tone_mhz, carrier_mhz));
  jbf::Config rule_narrow = narrow;
  rule_narrow.gain_trim.fill(rule);
  jbf::Config rule_wide = rule_narrow;
  rule_wide.out_wide = true;

  // The tone's images reach 2 A g P in the ring (Demodulation, Scaling and headroom)
  auto ring = [&](uint16_t gain) { return 2.0 * tone * gain / 1024.0 * peak; };
  std::printf("stream_clipped: tone %.0f LSB at %.4f MHz, carrier %.4f MHz, P %.4f; gain trim 0x%04X gives %.0f "
              "ring LSB, the rule's 0x%04X gives %.0f, against a limit of 32767\n",
              tone, tone_mhz, carrier_mhz, peak, trim, ring(trim), rule, ring(rule));
  env.expect(ring(trim) > 32767.0 * 1.05, "the tone does not reach the ring's limit at gain trim 0x%04X", trim);
  env.expect(ring(rule) < 32767.0 && rule < trim, "the tone reaches the ring's limit at the rule's trim 0x%04X", rule);

  // Clamp at the given trim
  check_clipped(env, scan, 0, true);

  // Judge the later frames by the rule's lists only, so that the scoreboard's model runs them at the rule's trim
  const size_t next = scan.records.empty() ? 0 : scan.records.back().frame + 1;
  scan.lists.push_back(rule_narrow);
  scan.lists.push_back(rule_wide);
  scan.allowed.assign(next, 0x3u);
  scan.allowed.resize(next + 16, 0xCu);
  swap_in(scan, rule_narrow);

  // The old trim's samples take 71 frames to leave HB1 and HB2 and still clamp there, so wait before ERR is
  // cleared. The scoreboard's model runs every frame since the last line at the rule's trim, and no line reads a
  // ring sample that these frames reach.
  env.cycle(64 * 32);
  check_clipped(env, scan, 2, false);
  finish(scan);
}

static Registration swap("stream_swap", test_stream_swap);
static Registration swap_idle("stream_swap_idle", test_stream_swap_idle);
static Registration copyback("stream_copyback", test_stream_copyback);
static Registration swap_twice("stream_swap_twice", test_stream_swap_twice);
static Registration backpressure("stream_backpressure", test_stream_backpressure);
static Registration format_swap("stream_format_swap", test_stream_format_swap);
static Registration format_backpressure("stream_format_backpressure", test_stream_format_backpressure);
static Registration format_saturation("stream_format_saturation", test_stream_format_saturation);
static Registration format_copyback("stream_format_copyback", test_stream_format_copyback);
static Registration clipped("stream_clipped", test_stream_clipped);

}  // namespace tb
