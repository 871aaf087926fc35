// Swaps in mid-scan and output backpressure through the top

#include <algorithm>
#include <map>

#include "../../sw/jbf_regs.h"
#include "tb_program.h"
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

      // Hold TREADY low from the second-to-last line until the next frame has fired
      if (kind == 3) {
        unsigned count = active_list.firing_count;
        env.run_until([&] { return position(env).firing == count - 2; }, 400000, "second-to-last line");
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

static Registration swap("stream_swap", test_stream_swap);
static Registration swap_idle("stream_swap_idle", test_stream_swap_idle);
static Registration copyback("stream_copyback", test_stream_copyback);
static Registration swap_twice("stream_swap_twice", test_stream_swap_twice);
static Registration backpressure("stream_backpressure", test_stream_backpressure);

}  // namespace tb
