// Output stream unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_out.h"
#include "verilated.h"

#include "../common/unit_bench.h"

namespace {

constexpr int kOutSample = 1;
constexpr int kOutAbort = 2;
constexpr int kOutEnd = 3;
constexpr int kUserSample = 0;
constexpr int kUserHeader = 1;
constexpr int kUserTrailer = 2;
constexpr uint64_t kWatchdog = 3000000;
constexpr int kFifoDepth = 64;

std::string g_test = "out";

[[noreturn]] void fail(const std::string& why) {
  std::printf("FAIL %s: %s\n", g_test.c_str(), why.c_str());
  std::fflush(stdout);
  std::exit(1);
}

void check(bool condition, const std::string& why) {
  if (!condition) fail(why);
}

struct Token {
  int kind = 0;
  int beam = 0;
  int first = 0;
  int last = 0;
  int wide = 0;
  uint32_t i = 0;
  uint32_t q = 0;
  int sat = 0;
  int line = -1;
};

// One complex sample as driven, sign-extended from 16 bits in the 16-bit format
struct Sample {
  uint32_t i = 0;
  uint32_t q = 0;
};

// Flags are checked only when every event is clearly inside or outside the open window
enum class Flag { kClear, kSet, kEither };

struct Line {
  int id = 0;
  uint64_t fire = 0;
  int frame = 0;
  int firing = 0;
  int first_beam = 0;
  int beams = 1;
  int depth = 1;
  int decim = 0;
  int per_beam = 0;
  int abort_at = -1;
  bool orphan_abort_before = false;
  bool lost = false;
  uint64_t close = 0;
  bool saturated = false;
  bool wide = false;
  std::vector<Sample> delivered;
  Flag lane = Flag::kClear;
  Flag oow = Flag::kClear;
  Flag acquired = Flag::kClear;
  Flag lag = Flag::kClear;
  Flag clipped = Flag::kClear;
  int unmarked = 0;  // overflows of a lane that is down while the line is open
  int expect_count = -1;  // directed tests: samples the packet must carry
  bool expect_dropped = false;
  bool got_packet = false;
  uint64_t header_seen = 0;  // cycle in which the header was on the stream
};

struct Event {
  int lane_kind = 0;
  int lane_index = 0;
  bool oow = false;
  int oow_lane = 0;
  bool acquired = false;
  bool lag = false;
  bool clip = false;
};

// Ways a line closes before the next line is alone in the out-of-window test
enum CloseKind { kClosedBySample, kClosedByEnd, kClosedByAbort, kCloseKinds };
constexpr const char* kClosedBy[kCloseKinds] = {"its last sample", "an end marker", "an abort"};

struct OowCase {
  int older = 0;
  int younger = 0;
  int variant = 0;
  uint64_t first = 0;       // earliest recent event
  uint64_t recent_end = 0;  // latest recent event
  uint64_t late = 0;        // event after 512 cycles, or 0
};

// How the lines stand when a boundary event arrives
enum class Stand { kAlone, kAfterReset, kTwoOpen, kBeforeFire, kOnClose };

// One out-of-window event on a decided cycle, judged by the trailers of the lines around it
struct BoundaryCase {
  std::string name;
  uint64_t at = 0;
  Stand stand = Stand::kAlone;
  int younger = -1;  // line fired last, in the cycle after the event for kBeforeFire
  int older = -1;    // line fired before it, or -1 after a reset
};

struct Profile {
  int lines = 20;
  int max_depth = 40;
  int abort_percent = 0;
  int orphan_percent = 0;
  int short_percent = 0;
  int event_per_mille = 0;
  int sat_percent = 5;
  bool dense = false;
  int ready_mode = 0;  // 0 always, 1 random, 2 long stalls, 3 two beats per line
  bool race = false;
  bool reset_mid = false;
  // Largest lead of a fire over the close of the line before it
  int overlap = 60;
  bool oow_only = false;
  bool split = false;  // both lines of an open pair must get out-of-window events
  int wide_percent = 0;
  bool clip = false;        // demodulator clamp pulses among the events
  bool toggle_cfg = false;  // POST.WIDE moves between fires, so only its value at the fire counts
  std::string directed;     // fixed scenario instead of random lines
};

// Add the 32-bit format to half the lines, clamp pulses, and a POST.WIDE that moves between fires
Profile with_mixed_formats(Profile p) {
  p.wide_percent = 50;
  p.clip = true;
  p.toggle_cfg = true;
  return p;
}

Profile profile_for(const std::string& test) {
  Profile p;
  if (test == "basic") {
    p.lines = 24;
    p.max_depth = 60;
  } else if (test == "random_ready") {
    p.lines = 40;
    p.ready_mode = 1;
    p.dense = true;
  } else if (test == "stall") {
    p.lines = 150;
    p.max_depth = 120;
    p.ready_mode = 2;
    p.dense = true;
  } else if (test == "abort") {
    p.lines = 200;
    p.abort_percent = 50;
    p.orphan_percent = 20;
    p.ready_mode = 2;
    p.dense = true;
  } else if (test == "short_lines") {
    p.lines = 60;
    p.short_percent = 70;
    p.abort_percent = 15;
    p.ready_mode = 1;
  } else if (test == "flags") {
    p.lines = 150;
    p.event_per_mille = 4;
    p.sat_percent = 3;
    p.ready_mode = 1;
  } else if (test == "reset_mid_packet") {
    p.lines = 30;
    p.ready_mode = 1;
    p.dense = true;
    p.reset_mid = true;
    p.event_per_mille = 2;
  } else if (test == "header_race") {
    // The FIFO frees room for a header in the cycle the first sample arrives, and an abort
    // follows one cycle later, so two tokens wait while the header is written
    p.lines = 30;
    p.max_depth = 40;
    p.ready_mode = 3;
    p.dense = true;
    p.race = true;
  } else if (test == "oow_split") {
    // A line fires up to 1,500 cycles before the previous one closes, so out-of-window events
    // fall in both halves of the 512-cycle split
    p.lines = 60;
    p.overlap = 1500;
    p.oow_only = true;
    p.split = true;
    p.sat_percent = 0;
  } else if (test == "mixed") {
    p.lines = 300;
    p.max_depth = 100;
    p.abort_percent = 20;
    p.orphan_percent = 10;
    p.short_percent = 15;
    p.event_per_mille = 2;
    p.ready_mode = 2;
    p.dense = true;
  } else if (test == "wide_basic") {
    p = profile_for("basic");
    p.wide_percent = 100;
  } else if (test == "wide_stall") {
    p = profile_for("stall");
    p.wide_percent = 100;
  } else if (test == "format_mixed") {
    p = with_mixed_formats(profile_for("mixed"));
  } else if (test == "clip_flags") {
    p = with_mixed_formats(profile_for("flags"));
  } else if (test == "fifo_points") {
    p.ready_mode = 4;
    p.sat_percent = 0;
    p.directed = test;
  } else if (test == "event_timing") {
    p.sat_percent = 0;
    p.directed = test;
  } else if (test == "oow_recent") {
    p.sat_percent = 0;
    p.directed = test;
  } else if (test == "oow_boundary") {
    p.sat_percent = 0;
    p.directed = test;
  } else {
    fail("unknown test " + test);
  }
  return p;
}

class Bench {
 public:
  Bench(const Profile& profile, uint32_t seed) : p_(profile), rng_(seed), toggle_rng_(seed ^ 0x5BD1E995u) {}

  // Drive the stimulus alone and leave every stream check to the bound assertions, to show
  // that they fire on a faulty copy of the RTL
  void set_stream_checks(bool on) { stream_checks_ = on; }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  // Draw a sample in the line's format
  Sample sample_value(bool wide) {
    Sample value;
    if (wide) {
      value.i = static_cast<uint32_t>(uniform(INT32_MIN, INT32_MAX));
      value.q = static_cast<uint32_t>(uniform(INT32_MIN, INT32_MAX));
    } else {
      value.i = static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(uniform(0, 65535))));
      value.q = static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(uniform(0, 65535))));
    }
    return value;
  }

  // Samples a line sends with TREADY low from before its fire and an empty FIFO: the header takes
  // one entry, and every beat needs two free entries so that the trailer always finds one
  static int stalled_count(bool wide, int total) {
    int free = kFifoDepth - 1;
    int sent = 0;
    const int per_beat = wide ? 1 : 2;
    for (int first = 0; first < total; first += per_beat) {
      if (free < 2) break;
      free--;
      sent += std::min(per_beat, total - first);
    }
    return sent;
  }

  // Add a line whose tokens arrive every 16 cycles from `start`; an abort after `abort_after`
  // samples replaces the rest. Returns the line's index.
  int add_line(uint64_t fire, uint64_t start, bool wide, int beams, int per_beam, int abort_after) {
    Line line;
    line.id = static_cast<int>(lines_.size());
    line.fire = fire;
    line.frame = 0x3400 + line.id / 8;
    line.firing = line.id % 8;
    line.first_beam = uniform(0, 4095);
    line.beams = beams;
    line.decim = 0;
    line.depth = per_beam;
    line.per_beam = per_beam;
    line.wide = wide;
    uint64_t at = start;
    const int total = beams * per_beam;
    for (int t = 0; t < total; t++, at += 16) {
      Token tok;
      tok.line = line.id;
      tok.wide = wide;
      if (t == abort_after) {
        tok.kind = kOutAbort;
        line.abort_at = t;
        tokens_[at] = tok;
        line.close = at;
        break;
      }
      const int m = t / beams;
      const Sample value = sample_value(wide);
      tok.kind = kOutSample;
      tok.beam = t % beams;
      tok.first = m == 0;
      tok.last = m == per_beam - 1;
      tok.i = value.i;
      tok.q = value.q;
      line.delivered.push_back(value);
      tokens_[at] = tok;
      line.close = at;
    }
    fires_[fire] = line.id;
    lines_.push_back(line);
    return line.id;
  }

  // Stall the sink over whole lines at each format's truncation point, then fire a line into the
  // full FIFO so that it is dropped whole
  void generate_fifo_points() {
    struct Case {
      bool wide;
      int beams;
      int per_beam;
      int abort_after;
    };
    const Case cases[] = {
        {false, 1, 124, -1}, {false, 1, 125, -1}, {false, 1, 126, -1}, {false, 4, 31, -1},
        {false, 4, 32, -1},  {false, 1, 200, 124}, {false, 1, 200, 125}, {false, 1, 200, 123},
        {true, 1, 62, -1},   {true, 1, 63, -1},    {true, 2, 31, -1},    {true, 2, 32, -1},
        {true, 4, 40, -1},   {true, 1, 100, 62},   {true, 1, 100, 63},   {true, 1, 100, 61},
    };
    uint64_t t = 200;
    for (const Case& c : cases) {
      const int k = add_line(t, t + 64, c.wide, c.beams, c.per_beam, c.abort_after);
      Line& line = lines_[k];
      const int total = static_cast<int>(line.delivered.size());
      line.expect_count = stalled_count(c.wide, total);
      low_.push_back({t - 20, line.close + 40});
      std::printf("tb_out: %s line of %d samples%s under a stall, %d expected\n",
                  c.wide ? "wide" : "16-bit", total, c.abort_after >= 0 ? " and an abort" : "",
                  line.expect_count);
      t = line.close + 40 + 600;
    }

    // A full FIFO drops the next line whole, and the line after it reports the drop
    for (bool wide : {false, true}) {
      const int full = add_line(t, t + 64, wide, 1, wide ? 70 : 140, -1);
      lines_[full].expect_count = stalled_count(wide, wide ? 70 : 140);
      const uint64_t second = lines_[full].close + 20;
      const int dropped = add_line(second, second + 64, wide, 2, 5, -1);
      lines_[dropped].expect_dropped = true;
      low_.push_back({t - 20, lines_[dropped].close + 40});
      t = lines_[dropped].close + 40 + 600;
      const int after = add_line(t, t + 64, !wide, 2, 6, -1);
      lines_[after].expect_count = static_cast<int>(lines_[after].delivered.size());
      t = lines_[after].close + 600;
    }
    end_ = t + 2000;
  }

  // Single event pulses at the edges of the open window of one line, and of two lines open at
  // once, for the clamp pulse and for a lane event. The pulse in the cycle of the close token is
  // only reported, because the cycle in which the trailer is written is not observable.
  void generate_event_timing() {
    enum Edge { kBeforeFire, kAtFire, kBeforeClose, kAtClose, kAfterClose, kEdges };
    uint64_t t = 200;
    for (int kind = 0; kind < 2; kind++) {
      for (int edge = 0; edge < kEdges; edge++) {
        const int k = add_line(t, t + 64, edge % 2 == 1, 2, 6, -1);
        Line& line = lines_[k];
        const uint64_t at = edge == kBeforeFire ? line.fire - 1
                            : edge == kAtFire   ? line.fire
                                                : line.close + static_cast<uint64_t>(edge - kAtClose);
        put_timing_event(kind, at);
        Flag want = edge == kAtFire || edge == kBeforeClose ? Flag::kSet : Flag::kClear;
        if (edge == kAtClose) want = Flag::kEither;
        (kind == 0 ? line.clipped : line.lane) = want;
        line.expect_count = static_cast<int>(line.delivered.size());
        t = line.close + 400;
      }

      // Two lines open: the younger is fired 200 cycles before the older closes
      for (int edge = 0; edge < kEdges; edge++) {
        const int older = add_line(t, t + 64, edge % 2 == 0, 3, 8, -1);
        const uint64_t young_fire = lines_[older].close - 200;
        const int younger = add_line(young_fire, lines_[older].close + 16, edge % 2 == 1, 1, 10, -1);
        const uint64_t older_close = lines_[older].close;
        const uint64_t at = edge == kBeforeFire ? young_fire - 1
                            : edge == kAtFire   ? young_fire
                                                : older_close + static_cast<uint64_t>(edge - kAtClose);
        put_timing_event(kind, at);
        Flag& old_flag = kind == 0 ? lines_[older].clipped : lines_[older].lane;
        Flag& young_flag = kind == 0 ? lines_[younger].clipped : lines_[younger].lane;
        old_flag = edge <= kBeforeClose ? Flag::kSet : (edge == kAtClose ? Flag::kEither : Flag::kClear);
        young_flag = edge >= kAtFire ? Flag::kSet : Flag::kClear;
        lines_[older].expect_count = static_cast<int>(lines_[older].delivered.size());
        lines_[younger].expect_count = static_cast<int>(lines_[younger].delivered.size());
        t = lines_[younger].close + 400;
      }
    }
    end_ = t + 2000;
  }

  void put_timing_event(int kind, uint64_t at) {
    Event ev;
    if (kind == 0) {
      ev.clip = true;
    } else {
      ev.lane_kind = 1;
      ev.lane_index = uniform(0, 7);
    }
    events_[at] = ev;
    std::printf("tb_out: %s pulse at cycle %lu\n", kind == 0 ? "clamp" : "lane", static_cast<unsigned long>(at));
  }

  // Add a line with no output sample (decimation 2, depth 3), which its end marker at `at` closes
  int add_end_line(uint64_t fire, uint64_t at, int beams) {
    Line line;
    line.id = static_cast<int>(lines_.size());
    line.fire = fire;
    line.frame = 0x3400 + line.id / 8;
    line.firing = line.id % 8;
    line.first_beam = uniform(0, 4095);
    line.beams = beams;
    line.decim = 2;
    line.depth = 3;
    line.per_beam = 0;
    Token tok;
    tok.line = line.id;
    tok.kind = kOutEnd;
    tok.beam = beams - 1;
    tok.last = 1;
    tokens_[at] = tok;
    line.close = at;
    fires_[fire] = line.id;
    lines_.push_back(line);
    return line.id;
  }

  // Close a line by its last sample, its end marker or an abort, with the next line fired before
  // or after that close. Out-of-window events after the close and in the next line's first 512
  // cycles must mark no line, and one later than that marks the next line.
  void generate_oow_recent() {
    uint64_t t = 200;
    for (int pass = 0; pass < 2; pass++) {
      for (int variant = 0; variant < kCloseKinds; variant++) {
        for (int fire_first = 0; fire_first < 2; fire_first++) {
          for (int late = 0; late < 2; late++) {
            // Close the older line
            const bool wide = uniform(0, 1) == 1;
            int older = 0;
            if (variant == kClosedByEnd) {
              older = add_end_line(t, t + 64, uniform(1, 4));
            } else {
              const int beams = uniform(1, 4);
              const int per_beam = uniform(2, 8);
              const int abort_after = variant == kClosedByAbort ? uniform(0, beams * per_beam - 1) : -1;
              older = add_line(t, t + 64, wide, beams, per_beam, abort_after);
            }
            const uint64_t older_close = lines_[older].close;

            // Fire the next line on either side of that close
            uint64_t fire = older_close + static_cast<uint64_t>(uniform(8, 200));
            if (fire_first == 1) {
              fire = std::max(lines_[older].fire + 2, older_close - static_cast<uint64_t>(uniform(20, 300)));
            }
            const int younger = add_line(fire, std::max(fire + 64, older_close + 16), !wide, 2, 40, -1);

            // Put events while the next line is the only one open and still recent
            OowCase item;
            item.older = older;
            item.younger = younger;
            item.variant = variant;
            item.first = UINT64_MAX;
            const uint64_t from = std::max(fire + 1, older_close + 20);
            const int count = uniform(1, 3);
            for (int k = 0; k < count; k++) {
              const uint64_t at = from + static_cast<uint64_t>(uniform(0, static_cast<int>(fire + 500 - from)));
              put_oow(at);
              item.first = std::min(item.first, at);
              item.recent_end = std::max(item.recent_end, at);
            }
            if (late == 1) {
              item.late = fire + static_cast<uint64_t>(uniform(520, 1000));
              put_oow(item.late);
            }
            lines_[older].oow = Flag::kClear;
            lines_[younger].oow = late == 1 ? Flag::kSet : Flag::kClear;
            lines_[older].expect_count = static_cast<int>(lines_[older].delivered.size());
            lines_[younger].expect_count = static_cast<int>(lines_[younger].delivered.size());
            oow_cases_.push_back(item);
            std::printf("tb_out: line %d closed by %s at cycle %lu, line %d fired %s it at cycle %lu, "
                        "%d event%s in its first 512 cycles%s\n",
                        older, kClosedBy[variant], static_cast<unsigned long>(older_close), younger,
                        fire_first == 1 ? "before" : "after", static_cast<unsigned long>(fire), count,
                        count == 1 ? "" : "s", late == 1 ? " and one after them" : "");
            t = lines_[younger].close + 400;
          }
        }
      }
    }
    end_ = t + 2000;
  }

  // Drive an out-of-window event on a random lane
  void put_oow(uint64_t at) {
    Event ev;
    ev.oow = true;
    ev.oow_lane = uniform(0, 7);
    events_[at] = ev;
  }

  // Count the cases whose older line was done and whose next line was open for every recent
  // event, by the line done pulses, and fail if a way of closing was never reached
  void check_oow_cases() {
    check(done_cycles_.size() == lines_.size(), "line done pulses do not match the lines");
    int reached[kCloseKinds] = {};
    int late_marked = 0;
    for (const OowCase& item : oow_cases_) {
      const Line& younger = lines_[item.younger];
      const bool alone = done_cycles_[item.older] < item.first && younger.fire < item.first &&
                         done_cycles_[item.younger] > item.recent_end && item.recent_end < younger.fire + 510;
      if (!alone || !younger.got_packet) continue;
      reached[item.variant]++;
      if (item.late != 0 && done_cycles_[item.younger] > item.late) late_marked++;
    }
    for (int variant = 0; variant < kCloseKinds; variant++) {
      std::printf("tb_out: next line alone and recent after a close by %s: %d cases\n", kClosedBy[variant],
                  reached[variant]);
    }
    std::printf("tb_out: next line marked by a later event: %d cases\n", late_marked);
    for (int variant = 0; variant < kCloseKinds; variant++) {
      check(reached[variant] > 0, std::string("no case reached a close by ") + kClosedBy[variant]);
    }
    check(late_marked > 0, "no case marked the next line after 512 cycles");
  }

  // Single out-of-window events on the cycles where the rule changes. The age of an event is its
  // cycle at jbf_out minus the cycle of the fire, so an event in the cycle of the fire has age 0
  // and already counts for that line. TREADY stays high and the older line's header leaves before
  // its close token arrives, so that token waits behind no other and the older line takes no
  // event after the cycle in which it arrives.
  void generate_oow_boundary() {
    // Fire in the first cycle out of reset
    const int first = add_line(4, 4 + 64, false, 1, 40, -1);
    put_boundary("first fire after reset, one line open, age 512", 4 + 512, Stand::kAfterReset, first, -1);
    lines_[first].oow = Flag::kSet;
    uint64_t t = lines_[first].close + 800;

    // Mark a lone line from age 512
    for (int age : {511, 512}) {
      const int k = add_line(t, t + 64, age == 512, 1, 40, -1);
      put_boundary("one line open, age " + std::to_string(age), t + static_cast<uint64_t>(age), Stand::kAlone, k,
                   k - 1);
      lines_[k].oow = age == 512 ? Flag::kSet : Flag::kClear;
      t = lines_[k].close + 800;
    }

    // Move the event from the older to the younger of two open lines at age 512 of the younger
    for (int age : {511, 512}) {
      const int older = add_line(t, t + 64, false, 1, 41, -1);
      const uint64_t fire = t + 100;
      const int younger = add_line(fire, lines_[older].close + 16, true, 1, 10, -1);
      put_boundary("two lines open, younger age " + std::to_string(age), fire + static_cast<uint64_t>(age),
                   Stand::kTwoOpen, younger, older);
      lines_[older].oow = age == 511 ? Flag::kSet : Flag::kClear;
      lines_[younger].oow = age == 511 ? Flag::kClear : Flag::kSet;
      t = lines_[younger].close + 800;
    }

    // Put the event in the cycle before the younger line's fire, while the older line is alone
    // and recent, and in the cycle of that fire, when the younger line is open and recent
    for (int offset : {-1, 0}) {
      const int older = add_line(t, t + 64, offset == 0, 2, 11, -1);
      const uint64_t fire = t + 100;
      const int younger = add_line(fire, lines_[older].close + 16, offset != 0, 1, 10, -1);
      const std::string name =
          offset == 0 ? "in the cycle of the younger line's fire" : "in the cycle before the younger line's fire";
      put_boundary(name, fire + static_cast<uint64_t>(offset), offset == 0 ? Stand::kTwoOpen : Stand::kBeforeFire,
                   younger, older);
      lines_[older].oow = offset == 0 ? Flag::kSet : Flag::kClear;
      lines_[younger].oow = Flag::kClear;
      t = lines_[younger].close + 800;
    }

    // Place the event on the older line's close token and on the two cycles after it, while the
    // older line is retired, with the younger line recent and not
    struct CloseEdge {
      int offset;
      bool recent;
      bool abort;
    };
    const CloseEdge edges[] = {{0, false, false}, {1, false, false}, {2, false, false}, {0, true, false},
                               {1, true, false},  {2, true, false},  {0, false, true},  {1, false, true}};
    for (const CloseEdge& edge : edges) {
      const int per_beam = edge.recent ? 20 : 42;
      const int older = add_line(t, t + 64, edge.abort, 1, per_beam, edge.abort ? per_beam - 1 : -1);
      const uint64_t close = lines_[older].close;
      const uint64_t fire = close - (edge.recent ? 200 : 700);
      const int younger = add_line(fire, close + 16, !edge.abort, 1, 10, -1);
      std::string name = edge.offset == 0 ? "in the cycle of the older line's close token"
                                          : std::to_string(edge.offset) + " cycle" + (edge.offset == 1 ? "" : "s") +
                                                " after the older line's close token";
      name += edge.recent ? ", younger recent" : ", younger not recent";
      if (edge.abort) name += ", closed by an abort";
      put_boundary(name, close + static_cast<uint64_t>(edge.offset), Stand::kOnClose, younger, older);
      lines_[older].oow = edge.recent && edge.offset == 0 ? Flag::kSet : Flag::kClear;
      lines_[younger].oow = edge.recent ? Flag::kClear : Flag::kSet;
      t = lines_[younger].close + 800;
    }

    // Reset with every line done, and fire in the first cycle out of it
    reset_at_ = t;
    const uint64_t fire = reset_at_ + 5;
    const int last = add_line(fire, fire + 64, true, 1, 40, -1);
    put_boundary("first fire after a reset in the run, one line open, age 511", fire + 511, Stand::kAfterReset, last,
                 -1);
    lines_[last].oow = Flag::kClear;
    for (Line& line : lines_) line.expect_count = static_cast<int>(line.delivered.size());
    end_ = lines_[last].close + 2000;
  }

  // Drive one out-of-window event and record the case it belongs to
  void put_boundary(const std::string& name, uint64_t at, Stand stand, int younger, int older) {
    BoundaryCase item;
    item.name = name;
    item.at = at;
    item.stand = stand;
    item.younger = younger;
    item.older = older;
    boundary_.push_back(item);
    put_oow(at);
    std::printf("tb_out: %s: event at cycle %lu, line %d fired at cycle %lu", name.c_str(),
                static_cast<unsigned long>(at), younger, static_cast<unsigned long>(lines_[younger].fire));
    if (older >= 0) {
      std::printf(", line %d fired at cycle %lu and closed at cycle %lu", older,
                  static_cast<unsigned long>(lines_[older].fire), static_cast<unsigned long>(lines_[older].close));
    }
    std::printf("\n");
  }

  // Count a case as reached when the trailers of its lines were compared and the ports show the
  // lines standing as planned at the event: a line meant to be open was not yet done, and the
  // line before a lone line was done. A case on a close token needs the older line's header on
  // the stream before that token arrived, so that the token found the packet open, and the event
  // no later than the older line's done pulse.
  void check_boundary_cases() {
    check(done_cycles_.size() == lines_.size(), "line done pulses do not match the lines");
    int missed = 0;
    for (const BoundaryCase& item : boundary_) {
      const Line& younger = lines_[item.younger];
      bool reached = younger.got_packet && done_cycles_[item.younger] > item.at;
      if (item.older >= 0) reached = reached && lines_[item.older].got_packet;
      switch (item.stand) {
        case Stand::kAlone:
          reached = reached && done_cycles_[item.older] < younger.fire;
          break;
        case Stand::kAfterReset:
          reached = reached && (item.younger == 0 ? younger.fire == 4 : reset_seen_ && younger.fire == reset_at_ + 5);
          break;
        case Stand::kTwoOpen:
          reached = reached && done_cycles_[item.older] > item.at;
          break;
        case Stand::kBeforeFire:
          reached = reached && done_cycles_[item.older] > item.at && younger.fire == item.at + 1;
          break;
        case Stand::kOnClose: {
          const Line& older = lines_[item.older];
          reached = reached && done_cycles_[item.older] >= item.at && older.header_seen != 0 &&
                    older.header_seen < older.close;
          std::printf("tb_out: %s: line %d done pulse %lu cycles after its close token\n", item.name.c_str(),
                      item.older, static_cast<unsigned long>(done_cycles_[item.older] - older.close));
          break;
        }
      }
      std::printf("tb_out: case %s: %s\n", item.name.c_str(), reached ? "reached" : "NOT REACHED");
      missed += !reached;
    }
    std::printf("tb_out: %zu boundary cases, %d reached, %d out-of-window flags differ from the rule\n",
                boundary_.size(), static_cast<int>(boundary_.size()) - missed, boundary_errors_);
    check(boundary_errors_ == 0, std::to_string(boundary_errors_) + " out-of-window flags differ from the rule");
    check(missed == 0, std::to_string(missed) + " boundary cases were not reached");
  }

  // Combine the share of one more event with a flag: a sure mark wins over an unsure one
  static Flag merge(Flag flag, Flag share) {
    if (flag == Flag::kSet || share == Flag::kSet) return Flag::kSet;
    if (flag == Flag::kEither || share == Flag::kEither) return Flag::kEither;
    return Flag::kClear;
  }

  // Decide whether an out-of-window event at cycle `c` marks `line`, which is open then. The line
  // fired last reads no pair in its first 512 cycles, so until then the event belongs to the line
  // before it, or to no line once that one is done. The event is unsure while another line is
  // within a few cycles of its fire or close, or the line fired last within two cycles of 512.
  Flag oow_share(const Line& line, uint64_t c) {
    const Line* other = nullptr;
    for (const Line& any : lines_) {
      if (&any == &line) continue;
      const bool any_inside = c >= any.fire + 1 && c + 1 <= any.close;
      const bool any_outside = c + 1 < any.fire || c > any.close + 5;
      if (!any_inside && !any_outside) return Flag::kEither;
      if (any_inside) other = &any;
    }
    const bool last = other == nullptr || line.fire > other->fire;
    const uint64_t age = c - (last ? line.fire : other->fire);
    if (age >= 510 && age <= 514) return Flag::kEither;
    const bool recent = age < 512;
    if (other == nullptr) {
      ++(recent ? alone_unmarked_ : alone_marked_);
    } else if (last) {
      ++(recent ? split_older_ : split_younger_);
    }
    return last == recent ? Flag::kClear : Flag::kSet;
  }

  // Build lines, their tokens and the event stream
  void generate() {
    if (p_.directed == "fifo_points") {
      generate_fifo_points();
      return;
    }
    if (p_.directed == "event_timing") {
      generate_event_timing();
      return;
    }
    if (p_.directed == "oow_recent") {
      generate_oow_recent();
      return;
    }
    if (p_.directed == "oow_boundary") {
      generate_oow_boundary();
      return;
    }
    uint64_t prev_close = 20;
    uint64_t prev_prev_close = 0;
    uint64_t prev_fire = 0;
    for (int k = 0; k < p_.lines + 1; k++) {
      const bool final_line = k == p_.lines;
      Line line;
      line.id = k;
      line.frame = 0x1200 + k / 8;
      line.firing = (k % 8) * 3 + 1;
      line.first_beam = uniform(0, 4095);
      line.beams = uniform(1, 4);
      line.decim = uniform(0, 3);
      if (p_.wide_percent > 0) line.wide = uniform(0, 99) < p_.wide_percent;
      if (!final_line && uniform(0, 99) < p_.short_percent) {
        line.depth = uniform(1, 2 << line.decim);
      } else {
        line.depth = uniform(1, p_.max_depth) << line.decim;
        line.depth += uniform(0, (1 << line.decim) - 1);
      }
      line.per_beam = line.depth >> line.decim;
      const int total = line.per_beam * line.beams;
      if (p_.race && !final_line) {
        line.beams = 4;
        line.depth = 40 << line.decim;
        line.per_beam = line.depth >> line.decim;
        line.abort_at = k % 2 == 1 ? 1 : -1;
      } else if (!final_line && uniform(0, 99) < p_.abort_percent) {
        const int phase = uniform(0, 2);
        line.abort_at = phase == 0 ? 0 : (phase == 1 ? uniform(0, total) : total);
        if (line.abort_at >= total) line.abort_at = std::max(total - 1, 0);
      }

      // An abort marker with no line open must be ignored
      uint64_t earliest_fire = std::max(prev_prev_close + 4, prev_fire + 1);
      if (!final_line && uniform(0, 99) < p_.orphan_percent) {
        const uint64_t orphan = prev_close + static_cast<uint64_t>(uniform(1, 200));
        Token tok;
        tok.kind = kOutAbort;
        tokens_[orphan] = tok;
        orphan_count_++;
        earliest_fire = std::max(earliest_fire, orphan + 4);
        prev_close = orphan;
      }
      uint64_t fire = 1;
      if (prev_close > static_cast<uint64_t>(p_.overlap)) {
        fire = prev_close - static_cast<uint64_t>(uniform(0, p_.overlap));
      }
      fire = std::max(fire, earliest_fire);
      if (final_line) {
        // Let the stream drain so that the last header reports every drop
        fire = std::max(fire, prev_close + 4000);
        calm_from_ = prev_close + 100;
      }
      line.fire = fire;

      uint64_t cycle = std::max(fire + static_cast<uint64_t>(64 * uniform(1, 3)),
                                prev_close + static_cast<uint64_t>(16 * uniform(1, 4)));
      const uint64_t spacing = p_.dense ? 16 : static_cast<uint64_t>(64 << line.decim);
      race_ready_.insert(cycle - 1);
      race_ready_.insert(cycle);
      int t = 0;
      bool closed = false;
      uint64_t previous = cycle;
      for (int m = 0; m < line.per_beam && !closed; m++) {
        for (int b = 0; b < line.beams; b++, t++) {
          uint64_t at = cycle + (p_.dense ? 16 * t : spacing * m + 16 * b);
          Token tok;
          tok.line = k;
          if (t == line.abort_at) {
            // An abort can follow the previous sample by as little as one cycle
            if (t > 0) at = previous + static_cast<uint64_t>(p_.race ? 1 : uniform(1, 16));
            tok.kind = kOutAbort;
            tok.wide = line.wide;
            tokens_[at] = tok;
            line.close = at;
            line.abort_at = t;
            closed = true;
            break;
          }
          tok.kind = kOutSample;
          tok.beam = b;
          tok.first = m == 0;
          tok.last = m == line.per_beam - 1;
          const Sample value = sample_value(line.wide);
          tok.wide = line.wide;
          tok.i = value.i;
          tok.q = value.q;
          tok.sat = uniform(0, 99) < p_.sat_percent;
          line.saturated = line.saturated || tok.sat;
          line.delivered.push_back(value);
          tokens_[at] = tok;
          line.close = at;
          previous = at;
        }
      }
      if (total == 0) {
        Token tok;
        tok.line = k;
        tok.kind = line.abort_at == 0 ? kOutAbort : kOutEnd;
        tok.wide = line.wide;
        tok.beam = line.beams - 1;
        tok.last = 1;
        tokens_[cycle] = tok;
        line.close = cycle;
      }
      if (line.abort_at >= 0 && total > 0 && !closed) line.abort_at = -1;
      lines_.push_back(line);
      fires_[fire] = static_cast<int>(lines_.size()) - 1;
      prev_fire = fire;
      prev_prev_close = prev_close;
      prev_close = line.close;
    }
    end_ = prev_close + 3000;

    // Put single out-of-window events where two lines are open, so that each flag shows where
    // its event went
    for (size_t k = 1; k < lines_.size() && p_.oow_only; k++) {
      const uint64_t from = lines_[k].fire + 3;
      const uint64_t to = lines_[k - 1].close;
      if (to < from + 8 || uniform(0, 99) >= 70) continue;
      Event ev;
      ev.oow = true;
      ev.oow_lane = uniform(0, 7);
      events_[from + static_cast<uint64_t>(uniform(0, static_cast<int>(to - from - 4)))] = ev;
    }

    // Sparse events, and the flag windows they imply
    for (uint64_t c = 1; c < end_ && p_.event_per_mille > 0; c++) {
      if (uniform(0, 999) >= p_.event_per_mille) continue;
      Event ev;
      const int what = uniform(0, p_.clip ? 4 : 3);
      if (what == 4) {
        ev.clip = true;
      } else if (what == 0) {
        ev.lane_kind = uniform(1, 6);
        ev.lane_index = uniform(0, 7);
      } else if (what == 1) {
        ev.oow = true;
        ev.oow_lane = uniform(0, 7);
      } else if (what == 2) {
        ev.acquired = true;
      } else {
        ev.lag = true;
      }
      events_[c] = ev;
    }
    for (Line& line : lines_) {
      bool oow_inside = false;
      for (const auto& [c, ev] : events_) {
        Flag* flag = nullptr;
        if (ev.lane_kind >= 1 && ev.lane_kind <= 4) flag = &line.lane;
        if (ev.oow) flag = &line.oow;
        if (ev.acquired) flag = &line.acquired;
        if (ev.lag) flag = &line.lag;
        if (ev.clip) flag = &line.clipped;
        const bool inside = c >= line.fire + 1 && c + 1 <= line.close;
        if (ev.lane_kind == 6 && inside) ++line.unmarked;
        if (ev.oow && inside) oow_inside = true;
        if (flag == nullptr) continue;
        const bool outside = c + 1 < line.fire || c > line.close + 5;
        if (ev.lag && inside) {
          // A lag-range report marks only the line fired last
          bool newer = false;
          bool unsure = false;
          for (const Line& any : lines_) {
            if (&any == &line || any.fire <= line.fire) continue;
            if (c >= any.fire + 1) newer = true;
            if (c + 2 >= any.fire && c <= any.fire + 1) unsure = true;
          }
          if (unsure) {
            *flag = merge(*flag, Flag::kEither);
            continue;
          }
          if (newer) continue;
        }
        if (ev.oow && inside) {
          *flag = merge(*flag, oow_share(line, c));
          continue;
        }
        if (inside) *flag = Flag::kSet;
        if (!inside && !outside) *flag = merge(*flag, Flag::kEither);
      }
      if (oow_inside && line.oow == Flag::kClear) ++passed_over_;
    }

    for (const Line& line : lines_)
      if (line.unmarked > 0 && line.lane == Flag::kClear && !line.lost) ++quiet_overflow_lines_;

    if (p_.reset_mid) {
      // Reset in the middle of a packet, half way through the run
      reset_at_ = lines_[lines_.size() / 2].close + 40;
    }
  }

  bool tready(uint64_t cycle) {
    if (calm_from_ != 0 && cycle >= calm_from_) return true;
    switch (p_.ready_mode) {
      case 0:
        return true;
      case 1:
        if (cycle % 512 == 0) ready_percent_ = uniform(3, 95);
        return uniform(0, 99) < ready_percent_;
      case 3:
        return race_ready_.count(cycle) != 0;
      case 4:
        for (const auto& [from, to] : low_)
          if (cycle >= from && cycle <= to) return false;
        return true;
      default:
        if (cycle >= stall_until_) {
          if (cycle >= run_until_) {
            stall_until_ = cycle + static_cast<uint64_t>(uniform(200, 3000));
            run_until_ = stall_until_ + static_cast<uint64_t>(uniform(50, 1500));
            return false;
          }
          return uniform(0, 99) < 90;
        }
        return false;
    }
  }

  void run(Vtb_out* top) {
    uint64_t cycle = 0;
    bool prev_stalled = false;
    uint64_t prev_data = 0;
    int prev_user = 0;
    int prev_last = 0;
    const uint64_t reset_end = reset_at_ + 5;

    // Start released so that the first cycle gives the reset a falling edge
    top->rst_n = 1;
    top->clk = 0;
    top->eval();
    for (cycle = 0; cycle < end_; cycle++) {
      check(cycle < kWatchdog, "watchdog expired");
      const bool in_reset = cycle < 4 || (reset_at_ != 0 && cycle >= reset_at_ && cycle < reset_end);
      top->rst_n = !in_reset;
      top->fire = 0;
      top->tok_kind = 0;
      top->tok_saturated = 0;
      top->lane_event = 0;
      top->oow_event = 0;
      top->lag_event = 0;
      top->acquired_event = 0;
      top->clipped = 0;
      if (p_.toggle_cfg) top->wide = toggle_rng_() & 1;
      if (reset_at_ != 0 && cycle == reset_at_) on_reset(cycle);

      // Stimulus before the reset is dropped, as the upstream pipeline is reset too
      const bool drive = !in_reset && (reset_at_ == 0 || cycle >= reset_end || cycle < reset_at_);
      auto fire = fires_.find(cycle);
      if (drive && fire != fires_.end() && !lines_[fire->second].lost) {
        const Line& line = lines_[fire->second];
        top->fire = 1;
        top->decim_log2 = line.decim;
        top->wide = line.wide;
        top->frame_index = line.frame;
        top->firing_index = line.firing;
        top->first_beam = line.first_beam;
        top->beam_count_m1 = line.beams - 1;
        top->depth = line.depth;
      }
      auto token = tokens_.find(cycle);
      const bool live_token = token != tokens_.end() &&
                              (token->second.line < 0 || !lines_[token->second.line].lost);
      if (drive && live_token) {
        top->tok_kind = token->second.kind;
        top->tok_beam = token->second.beam;
        top->tok_first = token->second.first;
        top->tok_last = token->second.last;
        top->tok_wide = token->second.wide;
        top->tok_i = token->second.i;
        top->tok_q = token->second.q;
        top->tok_saturated = token->second.sat;
      }
      auto event = events_.find(cycle);
      if (drive && event != events_.end()) {
        top->lane_event = event->second.lane_kind;
        top->lane_index = event->second.lane_index;
        top->oow_event = event->second.oow;
        top->lag_event = event->second.lag;
        top->oow_lane = event->second.oow_lane;
        top->acquired_event = event->second.acquired;
        top->clipped = event->second.clip;
      }
      const bool ready = tready(cycle);
      top->axis_tready = ready;
      top->clk = 0;
      top->eval();

      // Check the stream before the edge that transfers it
      if (in_reset && stream_checks_) check(!top->axis_tvalid, "TVALID high in reset");
      if (prev_stalled && !in_reset && stream_checks_) {
        check(top->axis_tvalid, "TVALID withdrawn before transfer");
        check(top->axis_tdata == prev_data && top->axis_tuser == prev_user &&
                  top->axis_tlast == prev_last,
              "beat changed while stalled");
      }
      prev_stalled = top->axis_tvalid && !ready && !in_reset;
      prev_data = top->axis_tdata;
      prev_user = top->axis_tuser;
      prev_last = top->axis_tlast;
      if (top->axis_tvalid && ready && !in_reset && stream_checks_) {
        cycle_ = cycle;
        beat(top->axis_tdata, top->axis_tuser, top->axis_tlast);
      }

      top->clk = 1;
      top->eval();
      if (!in_reset) {
        if (top->line_done) done_cycles_.push_back(cycle);
        line_done_ += top->line_done;
        truncated_pulses_ += top->truncated;
        dropped_pulses_ += top->dropped;
      }
      if (cycle % 20000 == 0 && cycle != 0) {
        std::printf("tb_out: cycle %lu, %d packets, %d dropped\n",
                    static_cast<unsigned long>(cycle), packets_, dropped_lines_);
      }
    }
    if (stream_checks_) finish();
  }

 private:
  void on_reset(uint64_t cycle) {
    std::printf("tb_out: reset at cycle %lu %s packet %d\n", static_cast<unsigned long>(cycle),
                in_packet_ ? "in the middle of" : "before", packets_);
    // The packet in progress and every line fired before the reset ends are lost
    if (in_packet_) next_line_ = current_;
    in_packet_ = false;
    reset_seen_ = true;
    for (Line& line : lines_) {
      if (line.fire < cycle + 5 && line.id >= next_line_) line.lost = true;
    }
    while (next_line_ < static_cast<int>(lines_.size()) && lines_[next_line_].lost) next_line_++;
    line_done_ = 0;
    truncated_pulses_ = 0;
    dropped_pulses_ = 0;
    truncated_packets_ = 0;
    dropped_lines_ = 0;
    first_after_reset_ = next_line_;
    if (std::getenv("TB_OUT_DEBUG")) {
      for (const Line& line : lines_) {
        std::printf("line %d fire %lu close %lu lost %d\n", line.id,
                    static_cast<unsigned long>(line.fire), static_cast<unsigned long>(line.close),
                    line.lost);
      }
    }
  }

  void beat(uint64_t data, int user, int last) {
    check(user != 3, "TUSER 11");
    check(last == (user == kUserTrailer), "TLAST not on the trailer alone");
    if (user == kUserHeader) {
      check(!in_packet_, "header inside a packet");
      const int frame = static_cast<int>(data & 0xFFFF);
      const int firing = static_cast<int>(data >> 16 & 0x3FF);
      int found = -1;
      for (int k = next_line_; k < static_cast<int>(lines_.size()); k++) {
        if (!lines_[k].lost && lines_[k].frame == frame && lines_[k].firing == firing) {
          found = k;
          break;
        }
      }
      check(found >= 0, "header for an unknown or out-of-order line");
      const int skipped = found - next_line_;
      const Line& line = lines_[found];
      check(static_cast<int>(data >> 26 & 0xFFF) == line.first_beam, "header first beam");
      check(static_cast<int>(data >> 38 & 0x7) == line.beams, "header beam count");
      check(static_cast<int>(data >> 41 & 0xFFF) == line.per_beam, "header samples per beam");
      const int drops = static_cast<int>(data >> 53 & 0xFF);
      check(drops == std::min(skipped, 255),
            "header of line " + std::to_string(found) + " reports " + std::to_string(drops) +
                " drops, expected " + std::to_string(skipped));
      check((data >> 62) == 0, "header reserved bits");
      packet_wide_ = data >> 61 & 1;
      check(packet_wide_ == line.wide, "header of line " + std::to_string(found) + " wide bit " +
                                           std::to_string(packet_wide_) + ", the line was fired with " +
                                           std::to_string(line.wide));
      for (int k = next_line_; k < found; k++) {
        check(lines_[k].lost || lines_[k].expect_count < 0,
              "line " + std::to_string(k) + " dropped, expected a packet of " +
                  std::to_string(lines_[k].expect_count) + " samples");
      }
      lines_[found].got_packet = true;
      lines_[found].header_seen = cycle_;
      dropped_lines_ += skipped;
      current_ = found;
      next_line_ = found + 1;
      in_packet_ = true;
      samples_.clear();
      beats_ = 0;
      last_upper_ = 0;
      return;
    }
    check(in_packet_, "beat outside a packet");

    // Unpack by the packet's own header: two samples a beat, or one wide sample
    if (user == kUserSample) {
      if (packet_wide_) {
        samples_.push_back({static_cast<uint32_t>(data), static_cast<uint32_t>(data >> 32)});
      } else {
        for (int half = 0; half < 2; half++) {
          const uint32_t word = static_cast<uint32_t>(data >> (32 * half));
          samples_.push_back({static_cast<uint32_t>(static_cast<int16_t>(word & 0xFFFF)),
                              static_cast<uint32_t>(static_cast<int16_t>(word >> 16))});
        }
      }
      last_upper_ = static_cast<uint32_t>(data >> 32);
      beats_++;
      return;
    }

    // Trailer
    const Line& line = lines_[current_];
    const int count = static_cast<int>(data & 0xFFFF);
    const bool truncated = data >> 16 & 1;
    const bool aborted = data >> 17 & 1;
    const std::string tag = "line " + std::to_string(current_) + ": ";
    check(static_cast<int>(data >> 32 & 0xFFFF) == line.frame, tag + "trailer frame index");
    check(static_cast<int>(data >> 48 & 0x3FF) == line.firing, tag + "trailer firing index");
    check((data >> 25 & 0x7F) == 0 && (data >> 58) == 0, tag + "trailer reserved bits");
    check(static_cast<bool>(data >> 24 & 1) == packet_wide_,
          tag + "trailer wide bit " + std::to_string(data >> 24 & 1) + ", header " + std::to_string(packet_wide_));
    check(beats_ == (packet_wide_ ? count : (count + 1) / 2), tag + "sample beats do not match the count");
    check(count <= static_cast<int>(line.delivered.size()), tag + "more samples than delivered");
    if (count % 2 == 1 && !packet_wide_) {
      check(last_upper_ == 0, tag + "odd count without a zero upper half");
      check(count == static_cast<int>(line.delivered.size()),
            tag + "odd count on a truncated packet");
    }
    for (int k = 0; k < count; k++) {
      const Sample& want = line.delivered[k];
      const Sample& got = samples_[k];
      if (got.i != want.i || got.q != want.q) {
        char text[160];
        std::snprintf(text, sizeof(text), "sample %d is I 0x%08X Q 0x%08X, delivered I 0x%08X Q 0x%08X", k,
                      got.i, got.q, want.i, want.q);
        fail(tag + text);
      }
    }
    if (line.expect_count >= 0) {
      check(count == line.expect_count,
            tag + std::to_string(count) + " samples sent, expected " + std::to_string(line.expect_count));
    }
    check(truncated == (count < static_cast<int>(line.delivered.size())),
          tag + "truncated flag " + std::to_string(truncated) + " with " +
              std::to_string(count) + " of " + std::to_string(line.delivered.size()));
    check(aborted == (line.abort_at >= 0), tag + "aborted flag");
    check(static_cast<bool>(data >> 20 & 1) == line.saturated, tag + "saturated flag");
    check_flag(line.lane, data >> 18 & 1, tag + "lane event flag");
    if (p_.directed == "oow_boundary") {
      // Report every boundary case before the run fails
      const bool got = data >> 19 & 1;
      std::printf("tb_out: line %d out-of-window flag %d, expected %d\n", current_, got, line.oow == Flag::kSet);
      boundary_errors_ += got != (line.oow == Flag::kSet);
    } else {
      check_flag(line.oow, data >> 19 & 1, tag + "out-of-window flag");
    }
    check_flag(line.acquired, data >> 21 & 1, tag + "acquired flag");
    check_flag(line.lag, data >> 22 & 1, tag + "lag-range flag");
    check_flag(line.clipped, data >> 23 & 1, tag + "clipped flag");
    if (line.wide) wide_packets_++;
    if (line.wide && truncated) wide_truncated_++;
    if (data >> 23 & 1) clipped_packets_++;
    if (p_.directed == "event_timing") {
      std::printf("tb_out: line %d trailer on the stream %lu cycles after its close token\n", current_,
                  static_cast<unsigned long>(cycle_ - line.close));
    }
    truncated_packets_ += truncated;
    packets_++;
    in_packet_ = false;
  }

  // The timing scenarios report every flag before they fail, so that the edges can be compared
  void check_flag(Flag want, bool got, const std::string& what) {
    if (p_.directed == "event_timing" && want == Flag::kEither) {
      std::printf("tb_out: %s %d with the pulse in the cycle of the close token\n", what.c_str(), got);
      return;
    }
    if (want == Flag::kEither) return;
    if (p_.directed == "event_timing") {
      std::printf("tb_out: %s %d, expected %d\n", what.c_str(), got, want == Flag::kSet);
      flag_errors_ += got != (want == Flag::kSet);
      return;
    }
    check(got == (want == Flag::kSet), what);
  }

  void finish() {
    check(flag_errors_ == 0, std::to_string(flag_errors_) + " flags differ at the edges of the open window");
    check(!in_packet_, "run ended inside a packet");
    check(next_line_ == static_cast<int>(lines_.size()), "the final line produced no packet");
    for (const Line& line : lines_) {
      if (line.expect_dropped) check(!line.got_packet, "line " + std::to_string(line.id) + " was not dropped");
      if (line.expect_count >= 0) check(line.got_packet, "line " + std::to_string(line.id) + " has no packet");
    }
    int closed = 0;
    for (int k = first_after_reset_; k < static_cast<int>(lines_.size()); k++) {
      closed += !lines_[k].lost;
    }
    check(line_done_ == closed, "line done pulses " + std::to_string(line_done_) + ", lines " +
                                    std::to_string(closed));
    check(truncated_pulses_ == truncated_packets_, "truncation pulses do not match trailers");
    check(dropped_pulses_ == dropped_lines_, "drop pulses do not match header counts");
    if (p_.ready_mode == 0) {
      check(truncated_packets_ == 0 && dropped_lines_ == 0, "loss with TREADY always high");
    }
    if (p_.ready_mode == 2) {
      check(truncated_packets_ > 0 && dropped_lines_ > 0, "stalls caused no truncation or drop");
    }
    if (p_.race) check(packets_ > p_.lines / 2, "headers lost the race for room");
    if (p_.reset_mid) check(reset_seen_, "reset was not applied");
    std::printf("tb_out: out-of-window events with two lines open: %d for the older line, %d for "
                "the younger\n",
                split_older_, split_younger_);
    std::printf("tb_out: out-of-window events with one line open: %d in its first 512 cycles, "
                "which mark no line, %d after them\n",
                alone_unmarked_, alone_marked_);
    std::printf("tb_out: %d lines open during an overflow of a lane that is down and no marking "
                "event\n",
                quiet_overflow_lines_);
    std::printf("tb_out: %d lines open during an out-of-window event that went to the other line\n",
                passed_over_);
    if (p_.split) {
      check(split_older_ > 0 && split_younger_ > 0 && passed_over_ > 0,
            "out-of-window events did not reach both the older and the younger open line");
    }
    if (p_.event_per_mille >= 4 && !p_.oow_only) {
      check(quiet_overflow_lines_ > 0, "no line saw only an overflow of a lane that is down");
    }
    std::printf("tb_out: %d packets, %d truncated, %d dropped whole, %d orphan aborts\n",
                packets_, truncated_packets_, dropped_lines_, orphan_count_);
    std::printf("tb_out: %d wide packets, %d of them truncated, %d packets marked clipped\n", wide_packets_,
                wide_truncated_, clipped_packets_);
    if (p_.wide_percent > 0) check(wide_packets_ > 0, "no wide packet");
    if (p_.ready_mode == 2 && p_.wide_percent > 0) check(wide_truncated_ > 0, "no wide packet was truncated");
    if (p_.clip) check(clipped_packets_ > 0, "no packet marked clipped");
    if (p_.directed == "oow_recent") check_oow_cases();
    if (p_.directed == "oow_boundary") check_boundary_cases();
  }

  Profile p_;
  bool stream_checks_ = true;
  std::mt19937 rng_;
  std::mt19937 toggle_rng_;
  std::vector<std::pair<uint64_t, uint64_t>> low_;
  std::vector<Line> lines_;
  std::map<uint64_t, int> fires_;
  std::map<uint64_t, Token> tokens_;
  std::map<uint64_t, Event> events_;
  uint64_t end_ = 0;
  int split_older_ = 0;
  int split_younger_ = 0;
  int alone_unmarked_ = 0;
  int alone_marked_ = 0;
  std::vector<OowCase> oow_cases_;
  std::vector<BoundaryCase> boundary_;
  int boundary_errors_ = 0;
  std::vector<uint64_t> done_cycles_;
  int quiet_overflow_lines_ = 0;
  int passed_over_ = 0;
  uint64_t reset_at_ = 0;
  uint64_t calm_from_ = 0;
  std::set<uint64_t> race_ready_;
  int ready_percent_ = 50;
  uint64_t stall_until_ = 0;
  uint64_t run_until_ = 0;

  bool in_packet_ = false;
  bool reset_seen_ = false;
  int current_ = 0;
  int next_line_ = 0;
  int first_after_reset_ = 0;
  std::vector<Sample> samples_;
  bool packet_wide_ = false;
  uint64_t cycle_ = 0;
  int flag_errors_ = 0;
  int wide_packets_ = 0;
  int wide_truncated_ = 0;
  int clipped_packets_ = 0;
  int beats_ = 0;
  uint32_t last_upper_ = 0;
  int packets_ = 0;
  int truncated_packets_ = 0;
  int dropped_lines_ = 0;
  int orphan_count_ = 0;
  int line_done_ = 0;
  int truncated_pulses_ = 0;
  int dropped_pulses_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  g_test = unit_bench::plusarg(Verilated::threadContextp(), "test", "mixed");
  const int seed = unit_bench::plusarg_int(Verilated::threadContextp(), "seed", 1);
  std::printf("tb_out: test %s seed %d\n", g_test.c_str(), seed);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_out>(context.get());

  Bench bench(profile_for(g_test), static_cast<uint32_t>(seed));
  const bool stream_checks = unit_bench::plusarg_int(Verilated::threadContextp(), "stream_checks", 1) != 0;
  bench.set_stream_checks(stream_checks);
  if (!stream_checks) std::printf("tb_out: stream checks off, the bound assertions judge the run\n");
  bench.generate();
  bench.run(top.get());
  top->final();
  if (!stream_checks) {
    // An assertion error limit above one lets the run go on, so report what the context saw
    if (context->errorCount() > 0) fail("bound assertions fired with the stream checks off");
    // Exit nonzero, so that a run with the checks off never counts as a pass
    std::printf("DONE %s: stimulus only, no assertion fired, not a pass\n", g_test.c_str());
    return 3;
  }
  std::printf("PASS %s\n", g_test.c_str());
  return 0;
}
