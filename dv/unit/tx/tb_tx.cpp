// Transmit beamformer unit testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_tx.h"
#include "verilated.h"

#include "../../../sw/jbf_regs.h"
#include "../common/reference_math.h"
#include "../common/unit_bench.h"

namespace {

using unit_bench::integer_sqrt;
using unit_bench::SinCos;
using unit_bench::sincos22;

constexpr uint64_t kWatchdogCycles = 6000000;
constexpr int kElements = 128;
constexpr int kFireLatency = 3;
constexpr int kSqrtLatency = 25;

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vtb_tx> dut;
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

int64_t random_range(int64_t low, int64_t high) {
  return low + static_cast<int64_t>(rng() % static_cast<uint64_t>(high - low + 1));
}

// Geometry and patterns as programmed
struct Pattern {
  uint64_t levels = 0;
  uint32_t length = 0;
  uint32_t half_cycle = 1;
  uint32_t centroid = 0;
};

struct Geometry {
  int type = 0;
  int last = 127;
  int64_t radius = 0;
  int64_t aperture = 0;
  int64_t x[kElements] = {};
  int64_t z[kElements] = {};
  bool dead[kElements] = {};
  Pattern pattern[4];
};

struct Firing {
  int mode = 0;
  int scan_index = 0;
  int origin = 0;
  int angle = 0;
  int focus = 0;
  int tx_angle = 0;
  int pattern = 0;
};

// Reference model of the transmit specification
struct Expect {
  bool fires[kElements];
  int64_t delay[kElements];
  int64_t t0;
};

int64_t rnd22(__int128 product) {
  __int128 shifted = product + (static_cast<__int128>(1) << 21);
  // Floor division by 2^22
  __int128 quotient = shifted >> 22;
  return static_cast<int64_t>(quotient);
}

int64_t trig(double degrees, bool cosine) {
  double radians = degrees * M_PI / 180.0;
  double value = cosine ? std::cos(radians) : std::sin(radians);
  return static_cast<int64_t>(std::llround(value * 4194304.0));
}

int64_t clamp21(int64_t value) {
  const int64_t limit = 1 << 21;
  return std::max(-limit, std::min(limit, value));
}

// Sine and cosine values of one firing
struct Trig {
  int64_t s;
  int64_t c;
  int64_t arc_s;
  int64_t arc_c;
};

// Direction and arc sines of a firing from the specification, checked against double precision
Trig firing_trig(const Geometry& g, const Firing& f) {
  int direction_angle = 32 * (f.mode == 0 ? f.angle : f.tx_angle);
  // Focus along the arc normal turned by the firing angle on a curved array
  if (f.mode == 0 && g.type == 1) direction_angle += 16 * f.origin;
  SinCos direction = sincos22(direction_angle);
  SinCos arc = sincos22(16 * f.origin);
  Trig t{direction.sine, direction.cosine, arc.sine, arc.cosine};
  double degrees = static_cast<int16_t>(static_cast<uint16_t>(direction_angle & 0xFFFF)) / 128.0;
  check(std::llabs(t.s - trig(degrees, false)) <= 1 && std::llabs(t.c - trig(degrees, true)) <= 1,
        "direction sine or cosine off for " + std::to_string(degrees) + " degrees");
  check(std::llabs(t.arc_s - trig(f.origin / 8.0, false)) <= 1 &&
            std::llabs(t.arc_c - trig(f.origin / 8.0, true)) <= 1,
        "arc sine or cosine off for " + std::to_string(f.origin / 8.0) + " degrees");
  return t;
}

Expect model(const Geometry& g, const Firing& f, const Trig& t) {
  Expect out{};
  int64_t s = t.s;
  int64_t c = t.c;
  int64_t ox = static_cast<int64_t>(f.origin) * 256;
  int64_t oz = 0;
  if (g.type == 1) {
    ox = rnd22(static_cast<__int128>(g.radius) * t.arc_s);
    oz = rnd22(static_cast<__int128>(g.radius) * t.arc_c) - g.radius;
  }
  int64_t focus = static_cast<int64_t>(f.focus) * 8192;
  int64_t vx = ox + rnd22(static_cast<__int128>(focus) * s);
  int64_t vz = oz + rnd22(static_cast<__int128>(focus) * c);
  if (f.mode == 2) {
    vx = ox - rnd22(static_cast<__int128>(focus) * s);
    vz = oz - rnd22(static_cast<__int128>(focus) * c);
  }

  auto value_of = [&](int64_t x, int64_t z) -> int64_t {
    if (f.mode == 1) {
      int64_t ax = clamp21(x - ox);
      int64_t az = clamp21(z - oz);
      return rnd22(static_cast<__int128>(ax) * s) + rnd22(static_cast<__int128>(az) * c);
    }
    int64_t dx = clamp21(x - vx);
    int64_t dz = clamp21(z - vz);
    int64_t root = static_cast<int64_t>(integer_sqrt(static_cast<uint64_t>(dx * dx + dz * dz)));
    return f.mode == 0 ? -root : root;
  };

  int64_t values[kElements];
  bool any = false;
  int64_t minimum = 0;
  for (int e = 0; e < kElements; e++) {
    int64_t ax = clamp21(g.x[e] - ox);
    int64_t az = clamp21(g.z[e] - oz);
    int64_t distance_sq = ax * ax + az * az;
    bool inside = g.aperture == 0 || distance_sq <= g.aperture * g.aperture;
    out.fires[e] = e <= g.last && !g.dead[e] && inside;
    values[e] = value_of(g.x[e], g.z[e]);
    if (out.fires[e] && (!any || values[e] < minimum)) {
      minimum = values[e];
      any = true;
    }
  }
  int64_t origin_value = f.mode == 1 ? 0 : value_of(ox, oz);
  if (!any) {
    minimum = origin_value;
  }
  for (int e = 0; e < kElements; e++) {
    int64_t delay = (values[e] - minimum + 4) >> 3;
    out.delay[e] = std::min<int64_t>(65535, std::max<int64_t>(0, delay));
  }
  int64_t t0 = 8 * kFireLatency + (origin_value - minimum) +
               8 * static_cast<int64_t>(g.pattern[f.pattern].centroid);
  out.t0 = std::max<int64_t>(0, std::min<int64_t>((1 << 24) - 1, t0));
  return out;
}

// Square-root stand-in: exact floor root, fixed latency, random ready
struct SqrtRequest {
  uint64_t due;
  bool generation;
  uint32_t tag;
  uint64_t operand;
};

std::deque<SqrtRequest> sqrt_pipe;
bool sqrt_generation = false;
int ready_percent = 70;
uint64_t sqrt_accepted = 0;

// Pulser monitor
bool monitoring = false;
uint64_t fire_cycle = 0;
std::vector<std::vector<uint8_t>> trace(kElements);
bool abort_now = false;
bool fire_now = false;

template <typename Wide>
bool bit_of(const Wide& wide, int bit) {
  return (wide[bit / 32] >> (bit % 32)) & 1u;
}

void cycle() {
  uint64_t at = cycle_count;

  // Drive the square-root response and ready of this cycle
  uint64_t response = 0;
  if (!sqrt_pipe.empty() && sqrt_pipe.front().due <= at) {
    SqrtRequest request = sqrt_pipe.front();
    sqrt_pipe.pop_front();
    if (request.generation == sqrt_generation) {
      uint64_t root = integer_sqrt(request.operand);
      response = (1ull << 32) | (static_cast<uint64_t>(request.tag) << 22) | root;
    }
  }
  dut->delay_tx_sqrt_rsp_q = response;
  bool ready = static_cast<int>(rng() % 100) < ready_percent;
  dut->delay_tx_sqrt_ready = ready;
  dut->seq_all_fire_q = fire_now;
  dut->seq_all_abort_q = abort_now;
  dut->clk = 0;
  dut->eval();

  // Accept a request
  uint64_t request = dut->tx_delay_sqrt_req_q;
  if (ready && ((request >> 55) & 1)) {
    sqrt_pipe.push_back({at + kSqrtLatency, static_cast<bool>((request >> 54) & 1),
                         static_cast<uint32_t>((request >> 44) & 0x3FF),
                         request & ((1ull << 44) - 1)});
    sqrt_accepted++;
  }

  // Monitor the pulsers
  for (int e = 0; e < kElements; e++) {
    bool p = bit_of(dut->tx_pulse_p, e);
    bool n = bit_of(dut->tx_pulse_n, e);
    check(!(p && n), "both outputs of element " + std::to_string(e) + " high");
    if (monitoring) {
      trace[e].push_back(static_cast<uint8_t>(p ? 1 : (n ? 2 : 0)));
    } else {
      check(!p && !n, "pulse outside a monitored firing on element " + std::to_string(e));
    }
  }

  dut->clk = 1;
  dut->eval();
  context->timeInc(2);
  if (abort_now) {
    sqrt_generation = !sqrt_generation;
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

void apb_write(uint32_t address, uint32_t data) {
  dut->apb_psel = 1;
  dut->apb_penable = 0;
  dut->apb_pwrite = 1;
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
    check(waits < 1000, "APB write never completed");
    cycle();
  }
  check(!dut->apb_pslverr, "APB error");
  cycle();
  dut->apb_psel = 0;
  dut->apb_penable = 0;
}

// Program a geometry and make it active
void program(const Geometry& g) {
  apb_write(JBF_ARRAY, JBF_FIELD(JBF_ARRAY_TYPE, g.type) | JBF_FIELD(JBF_ARRAY_LAST, g.last));
  apb_write(JBF_CURVE_RADIUS, static_cast<uint32_t>(g.radius));
  apb_write(JBF_TX_APERTURE, static_cast<uint32_t>(g.aperture));
  for (int e = 0; e < kElements; e++) {
    apb_write(JBF_ELEMENT_X(e), static_cast<uint32_t>(g.x[e]) & JBF_ELEMENT_POS_MASK);
    apb_write(JBF_ELEMENT_Z(e), static_cast<uint32_t>(g.z[e]) & JBF_ELEMENT_POS_MASK);
  }
  for (int w = 0; w < 4; w++) {
    uint32_t mask = 0;
    for (int j = 0; j < 32; j++) {
      mask |= static_cast<uint32_t>(g.dead[32 * w + j]) << j;
    }
    apb_write(JBF_DEAD_MASK(w), mask);
  }
  for (int p = 0; p < 4; p++) {
    apb_write(JBF_PATTERN_LO(p), static_cast<uint32_t>(g.pattern[p].levels));
    apb_write(JBF_PATTERN_HI(p), static_cast<uint32_t>(g.pattern[p].levels >> 32));
    apb_write(JBF_PATTERN_TIME(p), JBF_FIELD(JBF_PATTERN_TIME_LENGTH, g.pattern[p].length) |
                                       JBF_FIELD(JBF_PATTERN_TIME_HALF_CYCLE,
                                                 g.pattern[p].half_cycle));
    apb_write(JBF_PATTERN_CENTROID(p), g.pattern[p].centroid);
  }
  dut->seq_regs_swap_apply_q = 1;
  cycle();
  dut->seq_regs_swap_apply_q = 0;
  cycle();
}

Geometry make_geometry(int type) {
  Geometry g;
  g.type = type;
  g.last = static_cast<int>(random_range(48, 127));
  int count = g.last + 1;
  if (type == 0 || type == 2) {
    int64_t pitch = type == 0 ? random_range(600, 1200) : random_range(400, 700);
    for (int e = 0; e < kElements; e++) {
      g.x[e] = static_cast<int64_t>(std::llround((e - (count - 1) / 2.0) * pitch));
      g.z[e] = 0;
    }
  } else {
    g.radius = random_range(120000, 220000);
    double step = random_range(30, 60) / 100.0;
    for (int e = 0; e < kElements; e++) {
      double theta = (e - (count - 1) / 2.0) * step * M_PI / 180.0;
      g.x[e] = std::llround(g.radius * std::sin(theta));
      g.z[e] = std::llround(g.radius * std::cos(theta) - g.radius);
    }
  }
  for (int e = 0; e < kElements; e++) {
    g.dead[e] = rng() % 20 == 0;
  }
  g.aperture = rng() % 3 == 0 ? 0 : random_range(5000, 40000);
  for (int p = 0; p < 4; p++) {
    g.pattern[p].levels = (static_cast<uint64_t>(rng()) << 32) | rng();
    g.pattern[p].length = static_cast<uint32_t>(random_range(1, 32));
    g.pattern[p].half_cycle = static_cast<uint32_t>(random_range(1, 12));
    g.pattern[p].centroid = static_cast<uint32_t>(random_range(0, 400));
  }
  // Lengths above 32 play 32 half-cycles, and a half-cycle of 0 lasts 1,024 cycles
  if (rng() % 4 == 0) {
    g.pattern[3].length = 45;
  }
  if (rng() % 4 == 0) {
    g.pattern[2].half_cycle = 0;
    g.pattern[2].length = static_cast<uint32_t>(random_range(1, 3));
  }
  return g;
}

Firing make_firing(const Geometry& g, int mode) {
  Firing f;
  f.mode = mode;
  f.scan_index = static_cast<int>(rng() % 16);
  f.angle = static_cast<int>(random_range(-180, 180));
  f.tx_angle = static_cast<int>(random_range(-180, 180));
  f.focus = static_cast<int>(random_range(3, 120));
  f.pattern = static_cast<int>(rng() % 4);
  int count = g.last + 1;
  if (g.type == 0) {
    int64_t half = static_cast<int64_t>(std::llabs(g.x[0])) / 256;
    f.origin = static_cast<int>(random_range(-half, half));
  } else if (g.type == 2) {
    f.origin = static_cast<int>(random_range(-8, 8));
  } else {
    double half = std::fabs(std::atan2(static_cast<double>(g.x[0]),
                                       static_cast<double>(g.radius + g.z[0]))) *
                  180.0 / M_PI;
    int limit = static_cast<int>(half * 8.0);
    f.origin = static_cast<int>(random_range(-limit, limit));
    (void)count;
  }
  return f;
}

// Present a preparation request
void request_prep(const Firing& f) {
  uint32_t firing = JBF_FIELD(JBF_FIRING_MODE, f.mode) |
                    JBF_FIELD(JBF_FIRING_SCAN_INDEX, f.scan_index) |
                    JBF_FIELD(JBF_FIRING_ORIGIN, f.origin) | JBF_FIELD(JBF_FIRING_ANGLE, f.angle) |
                    JBF_FIELD(JBF_FIRING_FOCUS, f.focus);
  uint32_t word0 = JBF_FIELD(JBF_SCAN_DEPTH, 100) | JBF_FIELD(JBF_SCAN_PATTERN, f.pattern);
  uint32_t word1 = JBF_FIELD(JBF_SCAN_PRI, 10) | JBF_FIELD(JBF_SCAN_TX_ANGLE, f.tx_angle);
  for (int i = 0; i < 5; i++) {
    dut->seq_tx_prep_line_q[i] = 0;
  }
  dut->seq_tx_prep_line_q[0] = word0;
  dut->seq_tx_prep_line_q[1] = word1;
  dut->seq_tx_prep_line_q[2] = firing;
  dut->seq_tx_prep_line_q[4] = static_cast<uint32_t>(rng() & 0x3FFFFF);
  dut->seq_tx_prep_valid_q = 1;
  cycle();
  dut->seq_tx_prep_valid_q = 0;
  dut->clk = 0;
  dut->eval();
  check(!dut->tx_seq_ready_q, "ready did not drop after the preparation request");
}

uint64_t wait_ready() {
  uint64_t start = cycle_count;
  for (int i = 0; i < 20000; i++) {
    dut->clk = 0;
    dut->eval();
    if (dut->tx_seq_ready_q) {
      return cycle_count - start;
    }
    cycle();
  }
  fail("transmit delays never ready");
}

struct Tally {
  uint64_t firings = 0;
  uint64_t exact = 0;
};

Tally tally;

const char* mode_name(int mode) {
  return mode == 0 ? "focused" : (mode == 1 ? "plane" : "diverging");
}

// Fire and compare every element with the model
void fire_and_check(const Geometry& g, const Firing& f, const Expect& want, int64_t abort_after) {
  int64_t t0 = dut->tx_delay_t0_q;
  check(t0 == want.t0, std::string(mode_name(f.mode)) + " t0 " + std::to_string(t0) +
                                       ", model " + std::to_string(want.t0));

  const Pattern& pattern = g.pattern[f.pattern];
  int64_t half = pattern.half_cycle == 0 ? 1024 : pattern.half_cycle;
  int64_t length = std::min<int64_t>(32, pattern.length);
  int64_t max_delay = 0;
  for (int e = 0; e < kElements; e++) {
    if (want.fires[e]) max_delay = std::max(max_delay, want.delay[e]);
  }
  int64_t window = kFireLatency + max_delay + 2 + length * half + 8;

  for (auto& lane : trace) lane.clear();
  fire_now = true;
  monitoring = true;
  fire_cycle = cycle_count;
  cycle();
  fire_now = false;
  int64_t stop = abort_after >= 0 ? std::min(window, abort_after) : window;
  run_cycles(static_cast<uint64_t>(stop));
  if (abort_after >= 0 && abort_after < window) {
    abort_now = true;
    cycle();
    abort_now = false;
    run_cycles(4);
  }
  monitoring = false;

  int64_t abort_index = abort_after >= 0 && abort_after < window ? abort_after + 2 : -1;
  for (int e = 0; e < kElements; e++) {
    const auto& seen = trace[e];
    int64_t first_edge = -1;
    for (size_t t = 0; t < seen.size(); t++) {
      if (seen[t]) {
        first_edge = static_cast<int64_t>(t);
        break;
      }
    }
    bool fires = want.fires[e] && pattern.length != 0;
    // First non-off half-cycle of the pattern
    int64_t first_on = -1;
    for (int64_t h = 0; h < length; h++) {
      uint32_t level = (pattern.levels >> (2 * h)) & 3;
      if (level == 1 || level == 2) {
        first_on = h;
        break;
      }
    }
    if (!fires || first_on < 0) {
      check(first_edge < 0, "element " + std::to_string(e) + " pulsed outside the aperture");
      continue;
    }
    int64_t expect_start = kFireLatency + want.delay[e];
    if (abort_index >= 0 && expect_start + first_on * half >= abort_index) {
      check(first_edge < 0 || first_edge < abort_index, "element pulsed after the abort");
      continue;
    }
    check(first_edge >= 0, std::string(mode_name(f.mode)) + " element " + std::to_string(e) +
                               " never pulsed, delay " + std::to_string(want.delay[e]));
    int64_t start = first_edge - first_on * half;
    int64_t error = start - expect_start;
    check(error == 0, std::string(mode_name(f.mode)) + " element " +
                                      std::to_string(e) + " starts at " + std::to_string(start) +
                                      ", model " + std::to_string(expect_start));
    // The whole waveform must be the pattern from its start
    for (int64_t t = 0; t < static_cast<int64_t>(seen.size()); t++) {
      uint32_t expect_level = 0;
      int64_t offset = t - start;
      if (offset >= 0 && offset < length * half && (abort_index < 0 || t < abort_index)) {
        uint32_t level = (pattern.levels >> (2 * (offset / half))) & 3;
        expect_level = level == 3 ? 0 : level;
      }
      check(seen[t] == expect_level, "element " + std::to_string(e) + " level " +
                                         std::to_string(seen[t]) + " at cycle " +
                                         std::to_string(t) + ", pattern gives " +
                                         std::to_string(expect_level));
    }
    tally.exact++;
  }
  tally.firings++;
}

void run_firing(const Geometry& g, const Firing& f, bool with_abort) {
  request_prep(f);
  uint64_t prep_cycles = wait_ready();
  Expect want = model(g, f, firing_trig(g, f));
  int64_t abort_after = with_abort ? random_range(0, 200) : -1;
  fire_and_check(g, f, want, abort_after);
  if (tally.firings % 8 == 0) {
    std::printf("%llu firings: %s on array type %d, prep %llu cycles, %llu element waveforms "
                "exact\n",
                static_cast<unsigned long long>(tally.firings), mode_name(f.mode), g.type,
                static_cast<unsigned long long>(prep_cycles),
                static_cast<unsigned long long>(tally.exact));
  }
}

void one_firing(const Geometry& g, int mode, bool with_abort) {
  run_firing(g, make_firing(g, mode), with_abort);
}

void reset() {
  dut->rst_n = 0;
  dut->apb_psel = 0;
  dut->apb_penable = 0;
  dut->seq_tx_prep_valid_q = 0;
  dut->seq_all_fire_q = 0;
  dut->seq_all_abort_q = 0;
  dut->seq_regs_swap_apply_q = 0;
  for (int i = 0; i < 4; i++) {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    check(dut->tx_pulse_p[0] == 0 && dut->tx_pulse_n[0] == 0, "pulser high in reset");
  }
  dut->rst_n = 1;
}

// Three modes on one geometry type
void test_geometry(int type, int firings) {
  Geometry g;
  for (int i = 0; i < firings; i++) {
    if (i % 6 == 0) {
      g = make_geometry(type);
      program(g);
    }
    one_firing(g, i % 3, false);
  }
}

// Direction past 45 degrees with a sine or cosine exactly half way between 22-bit steps
bool rounds_on_half(const Firing& f) {
  int angle = static_cast<int>(unit_bench::wrap_signed(32 * f.angle + 16 * f.origin, 16));
  SinCos wide = unit_bench::sincos25(angle);
  bool past_45 = angle < -5760 || angle >= 5760;
  return past_45 && ((wide.sine & 7) == 4 || (wide.cosine & 7) == 4);
}

// Focused firings on a curved array whose direction rounds on a half
void test_curved_ties(int firings) {
  Geometry g = make_geometry(1);
  program(g);
  for (int i = 0; i < firings; i++) {
    Firing f = make_firing(g, 0);
    for (int draws = 1; !rounds_on_half(f); draws++) {
      check(draws < 100000, "no firing of this geometry rounds on a half");
      f = make_firing(g, 0);
    }
    run_firing(g, f, false);
  }
  std::printf("curved ties: %llu firings checked\n", static_cast<unsigned long long>(tally.firings));
}

// Aborts during pulsing and preparation, and a replaced preparation
void test_abort() {
  Geometry g = make_geometry(0);
  program(g);
  for (int i = 0; i < 12; i++) {
    one_firing(g, i % 3, true);
    // Abort in the middle of a preparation, then prepare again
    Firing f = make_firing(g, i % 3);
    request_prep(f);
    run_cycles(static_cast<uint64_t>(random_range(1, 300)));
    abort_now = true;
    cycle();
    abort_now = false;
    dut->clk = 0;
    dut->eval();
    check(!dut->tx_seq_ready_q, "ready high after an abort");
    // Replace one preparation by another before it completes
    Firing first = make_firing(g, (i + 1) % 3);
    request_prep(first);
    run_cycles(static_cast<uint64_t>(random_range(1, 250)));
    Firing second = make_firing(g, (i + 2) % 3);
    request_prep(second);
    wait_ready();
    Expect want = model(g, second, firing_trig(g, second));
    fire_and_check(g, second, want, -1);
  }
  std::printf("abort: %llu firings checked\n", static_cast<unsigned long long>(tally.firings));
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  dut = std::make_unique<Vtb_tx>(context.get());

  unit_bench::TestArgs args = unit_bench::start_test(context.get(), "tx", "linear", rng);
  const std::string& test = args.test;
  test_name = args.name;
  uint32_t seed = static_cast<uint32_t>(args.seed);

  reset();
  if (test == "linear") {
    test_geometry(0, 24);
  } else if (test == "curved") {
    test_geometry(1, 24);
  } else if (test == "phased") {
    test_geometry(2, 24);
  } else if (test == "abort") {
    test_abort();
  } else if (test == "curved_ties") {
    test_curved_ties(16);
  } else if (test == "slow_sqrt") {
    ready_percent = 15;
    test_geometry(static_cast<int>(seed % 3), 9);
  } else {
    fail("unknown test " + test);
  }
  check(tally.exact > 0, "no element was checked");

  std::printf("PASS %s (%llu firings, %llu element waveforms exact)\n", test_name.c_str(),
              static_cast<unsigned long long>(tally.firings),
              static_cast<unsigned long long>(tally.exact));
  dut->final();
  return 0;
}
