// Swaps in mid-scan and output backpressure through the top

#include <algorithm>
#include <map>

#include "../../sw/jbf_regs.h"
#include "tb_program.h"
#include "tb_scan.h"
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

static Registration swap("stream_swap", test_stream_swap);
static Registration backpressure("stream_backpressure", test_stream_backpressure);

}  // namespace tb
