// Demodulator headroom through the top level

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdlib>
#include <string>

#include "../../sw/jbf_regs.h"
#include "../model/jbf_trim.h"
#include "tb_bench.h"
#include "tb_program.h"

namespace tb {

namespace {

constexpr double kRfMhz = 37.5;
constexpr int64_t kFullScale = 8191;

struct Probe {
  const char* name;
  double low;
  double high;
  double carrier;
};

// The band's lowest frequency plus the carrier lies a little above 6 MHz for the first and
// well below it for the second, where the second image of a tone at f_lo still passes
const Probe kProbes[] = {{"above", 2.6, 4.4, 3.5}, {"below", 2.0, 3.0, 2.5}};

const Probe& probe_named(const std::string& name) {
  for (const Probe& probe : kProbes)
    if (name == probe.name) return probe;
  throw std::runtime_error("unknown probe " + name);
}

uint16_t step_for(double mhz) { return uint16_t(std::lround(mhz / kRfMhz * 65536.0)); }

double carrier_of(uint16_t step) { return step * kRfMhz / 65536.0; }

// Rule of Demodulation, Scaling and headroom, with the carrier as NCO_STEP programs it
unsigned rule_trim(const Probe& probe) {
  return jbf::gain_trim_for_band(probe.low, probe.high, carrier_of(step_for(probe.carrier)));
}

int64_t round_shift(int64_t value, int shift) { return (value + (int64_t(1) << (shift - 1))) >> shift; }

int64_t clip_bits(int64_t value, int bits) {
  int64_t high = (int64_t(1) << (bits - 1)) - 1;
  return std::clamp(value, -high - 1, high);
}

enum Stage { kTrim = 0, kMix = 1, kHb1 = 2, kRing = 3, kStages = 4 };
const char* const kStageNames[kStages] = {"gain trim", "mixer", "HB1", "ring word"};

// Demodulator of every slot from Demodulation, Datapath, NCO and Half-band filters, kept
// only to find the clamps, their cycles and the peaks before each clamp
class RingReference {
 public:
  struct Clamp {
    int64_t cycle;  // cycle of the input sample on afe_demod_sample_q
    int slot;
    int stage;
  };

  RingReference() {
    for (int j = 0; j <= 512; j++) quarter_[j] = int(std::lround(131071.0 * std::sin(2.0 * M_PI * j / 2048.0)));
  }

  std::vector<Clamp> clamps;
  std::array<int64_t, kStages> peak{};  // largest magnitude before each stage's clamp
  int64_t frames = 0;

  void begin(const jbf::Config& config, int64_t acquired_frame, int64_t round0_cycle) {
    config_ = config;
    acquired_frame_ = acquired_frame;
    round0_cycle_ = round0_cycle;
    frames = 0;
    channels_.assign(128, Channel());
  }

  // Run every frame that the front ends have presented
  void advance(Env& env, Bench& bench) {
    while (acquired_frame_ + frames <= env.frontends.presented_max) {
      const std::array<int16_t, 128>& samples = bench.frames.frame(acquired_frame_ + frames);
      std::array<int16_t, 128> copy = samples;
      step(copy);
      frames++;
    }
  }

  int64_t last_clamp_cycle() const { return clamps.empty() ? -1 : clamps.back().cycle; }

  size_t count(int stage, int64_t from_cycle = INT64_MIN) const {
    size_t total = 0;
    for (const Clamp& clamp : clamps) total += clamp.stage == stage && clamp.cycle >= from_cycle;
    return total;
  }

  bool any_between(int64_t first, int64_t last) const {
    for (const Clamp& clamp : clamps)
      if (clamp.cycle >= first && clamp.cycle <= last) return true;
    return false;
  }

 private:
  struct Channel {
    int64_t mean = 0;
    std::array<std::array<int64_t, 2>, 16> v{};
    std::array<std::array<int64_t, 2>, 64> u{};
  };

  int table(int index) const {
    int offset = index & 511;
    int magnitude = (index & 512) ? quarter_[512 - offset] : quarter_[offset];
    return (index & 1024) ? -magnitude : magnitude;
  }

  void record(int64_t f, int slot, int stage, int64_t raw) {
    peak[stage] = std::max(peak[stage], std::abs(raw));
    int64_t cycle = round0_cycle_ + 16 * f + slot % 16;
    if (clamps.empty() || clamps.back().cycle != cycle || clamps.back().stage != stage)
      clamps.push_back({cycle, slot, stage});
  }

  int64_t saturate(int64_t f, int slot, int stage, int64_t raw, int bits) {
    int64_t out = clip_bits(raw, bits);
    peak[stage] = std::max(peak[stage], std::abs(raw));
    if (out != raw) record(f, slot, stage, raw);
    return out;
  }

  int64_t v_at(const Channel& state, int64_t f, int comp) const { return f < 0 ? 0 : state.v[f & 15][comp]; }
  int64_t u_at(const Channel& state, int64_t f, int comp) const { return f < 0 ? 0 : state.u[f & 63][comp]; }

  void step(const std::array<int16_t, 128>& samples) {
    const int64_t f = frames;
    const int taps1[11] = {283, 0, -1832, 0, 9743, 16384, 9743, 0, -1832, 0, 283};
    const int taps2[16] = {-14, 0, 58, 0, -163, 0, 376, 0, -770, 0, 1501, 0, -3093, 0, 10297, 16384};

    // NCO of the frame
    uint32_t phase = (uint32_t(config_.nco_step) * uint32_t(f & 0xFFFF)) & 0xFFFF;
    int index = int(((phase >> 5) + ((phase >> 4) & 1)) & 2047);
    int fine = int(phase & 31);
    if (fine >= 16) fine -= 32;
    int64_t sine = table(index);
    int64_t cosine_coarse = table((index + 512) & 2047);
    int64_t slope = 1608 * int64_t(fine);
    int64_t lo[2] = {std::clamp<int64_t>(cosine_coarse - round_shift(sine * slope, 24), -131071, 131071),
                     std::clamp<int64_t>(-sine - round_shift(cosine_coarse * slope, 24), -131071, 131071)};

    for (int slot = 0; slot < 128; slot++) {
      Channel& state = channels_[slot];
      int c = slot % 16;
      int element = config_.channel_map[slot] & 127;
      int64_t x = config_.dead[element] ? 0 : samples[slot];

      // Remove DC, trim, mix
      int k = int(config_.dc_shift & 15);
      int64_t y = x * 16 - round_shift(state.mean, 12);
      state.mean = k == 0 ? 0 : state.mean + ((x * 65536 - state.mean) >> k);
      int64_t z = saturate(f, slot, kTrim, round_shift(y * int64_t(config_.gain_trim[slot] & 0xFFF), 10), 19);
      for (int comp = 0; comp < 2; comp++)
        state.v[f & 15][comp] = saturate(f, slot, kMix, round_shift(z * lo[comp], 16), 20);

      // HB1 on frames of the channel's parity
      if ((f & 1) != (c & 1)) continue;
      for (int comp = 0; comp < 2; comp++) {
        int64_t sum = 0;
        for (int j = 0; j <= 10; j++) sum += taps1[j] * v_at(state, f - j, comp);
        state.u[f & 63][comp] = saturate(f, slot, kHb1, (sum + (1 << 14)) >> 15, 20);
      }

      // HB2 on the channel's output frames
      if ((f & 3) != (c & 3)) continue;
      for (int comp = 0; comp < 2; comp++) {
        int64_t sum = 0;
        for (int j = 0; j <= 30; j++) sum += taps2[j <= 15 ? j : 30 - j] * u_at(state, f - 2 * j, comp);
        saturate(f, slot, kRing, (sum + (1 << 17)) >> 18, 16);
      }
    }
  }

  int quarter_[513];
  jbf::Config config_;
  int64_t acquired_frame_ = 0;
  int64_t round0_cycle_ = 0;
  std::vector<Channel> channels_;
};

// Whether a packet's trailer must carry Clipped, must not, or may either way, from the clamps of
// the reference. A clamp's pulse follows its input sample by at most the pipeline to the ring
// write and 48 cycles, and a line is open at jbf_out from its fire until its trailer.
enum class Mark { kRequired, kForbidden, kEither };

Mark expected_mark(const RingReference& reference, const Bench::Flight& flight, uint64_t trailer_cycle) {
  for (const RingReference::Clamp& clamp : reference.clamps)
    if (clamp.cycle >= flight.fire_cycle && clamp.cycle <= flight.end_cycle - 200) return Mark::kRequired;
  if (reference.any_between(flight.fire_cycle - 250, int64_t(trailer_cycle))) return Mark::kEither;
  return Mark::kForbidden;
}

void print_reference(const char* label, const RingReference& reference) {
  std::printf("headroom: %s: %lld frames, clamps %zu gain trim, %zu mixer, %zu HB1, %zu ring word\n", label,
              static_cast<long long>(reference.frames), reference.count(kTrim), reference.count(kMix),
              reference.count(kHb1), reference.count(kRing));
  std::printf("headroom: %s: largest |z| %lld (of 262143), |v| %lld (of 524287), |u| %lld (of 524287), "
              "|w| %lld (of 32767, %.2f dB below)\n",
              label, static_cast<long long>(reference.peak[kTrim]), static_cast<long long>(reference.peak[kMix]),
              static_cast<long long>(reference.peak[kHb1]), static_cast<long long>(reference.peak[kRing]),
              20.0 * std::log10(32767.0 / double(std::max<int64_t>(reference.peak[kRing], 1))));
}

}  // namespace

// A full-scale tone at the lowest frequency of a probe's band, starting abruptly during a line, with
// the gain trim of the rule for this probe or another one, and optionally a DC offset at the input
void test_headroom(Env& env, const Args& args) {
  const Probe& probe = probe_named(args.text("probe", "above"));
  const Probe& trim_probe = probe_named(args.text("trim_of", probe.name));
  const double offset = double(args.number("offset", 0));
  const bool stop_tone = args.number("stop", 0) != 0;
  const double amplitude = double(kFullScale) - std::fabs(offset);

  UseCase use_case;
  use_case.beams = 4;
  use_case.lines = 8;
  use_case.depth = 128;
  use_case.centre_mhz = probe.carrier;
  jbf::Config config = use_case_config(use_case);
  config.dc_shift = 0;
  unsigned trim = rule_trim(trim_probe);
  for (auto& gain : config.gain_trim) gain = uint16_t(trim);
  config.scan[0].pri = longest_line(config) + 40;
  double fc = carrier_of(config.nco_step);
  std::printf("headroom: probe %s (%.2f to %.2f MHz, carrier %.4f MHz, f_lo + fc %.2f MHz), NCO_STEP %u\n",
              probe.name, probe.low, probe.high, fc, probe.low + fc, config.nco_step);
  std::printf("headroom: rule trims: above %u (%.4f), below %u (%.4f); GAIN_TRIM %u of probe %s\n",
              rule_trim(kProbes[0]), rule_trim(kProbes[0]) / 1024.0, rule_trim(kProbes[1]),
              rule_trim(kProbes[1]) / 1024.0, trim, trim_probe.name);
  std::printf("headroom: tone %.0f LSB at %.3f MHz, offset %+.0f LSB, DEMOD shift 0%s\n", amplitude, probe.low, offset,
              stop_tone ? ", tone stopped after 2,500 cycles" : "");

  // Quiet scene: the tone, the offset and 1 LSB of noise
  setup_scene(env, config, "none", 0.0);
  env.frontends.tone_amplitude = amplitude;
  env.frontends.tone_cycles_per_frame = probe.low / kRfMhz;
  env.frontends.tone_first_frame = INT64_MAX;
  env.frontends.dc_offset = offset;

  Bench bench(env);
  RingReference reference;
  bool following = false;
  std::function<void()> bench_cycle = env.on_cycle;
  env.on_cycle = [&] {
    if (bench_cycle) bench_cycle();
    if (following) reference.advance(env, bench);
  };

  bench.start(config);
  reference.begin(config, env.afe_acquired_frame, env.afe_round0_cycle);
  following = true;
  env.write(JBF_IRQ_EN, 0);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  int64_t cleared_cycle = int64_t(env.cycle_count);
  bench.continuous = true;
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  bench.expect_frame(bench.config.firing_count);

  // Tone on, 1,500 cycles into the second line, and off again if asked
  env.run_until([&] { return bench.firings_seen > 1; }, 400000, "the second line to fire");
  env.cycle(1500);
  env.frontends.tone_first_frame = env.frontends.presented_max + 1;
  int64_t tone_cycle = int64_t(env.cycle_count);
  std::printf("headroom: tone from frame %lld, cycle %lld, in line %zu\n",
              static_cast<long long>(env.frontends.tone_first_frame), static_cast<long long>(tone_cycle),
              bench.firings_seen - 1);
  if (stop_tone) {
    env.cycle(2500);
    env.frontends.tone_last_frame = env.frontends.presented_max;
    std::printf("headroom: tone to frame %lld, cycle %llu\n", static_cast<long long>(env.frontends.tone_last_frame),
                static_cast<unsigned long long>(env.cycle_count));
  }

  // Let the last clamp's pulse pass, then read and clear ERR.CLIPPED
  env.cycle(3000);
  env.run_until([&] { return int64_t(env.cycle_count) > reference.last_clamp_cycle() + 600; }, 400000,
                "the clamps to end");
  bool clipped_expected = reference.any_between(cleared_cycle, int64_t(env.cycle_count));
  uint32_t err = env.read(JBF_ERR);
  std::printf("headroom: ERR 0x%03X, reference %s\n", err, clipped_expected ? "clamped" : "did not clamp");
  env.expect(bool(err & JBF_ERR_CLIPPED_MASK) == clipped_expected, "ERR.CLIPPED %d, reference %d",
             bool(err & JBF_ERR_CLIPPED_MASK), clipped_expected);
  env.expect(!env.top->irq, "irq high with IRQ_EN clear");
  env.write(JBF_IRQ_EN, JBF_ERR_ALL_MASK & ~JBF_ERR_CLIPPED_MASK & ~err);
  env.cycle(2);
  env.expect(!env.top->irq, "irq high with bit 11 of IRQ_EN clear");
  env.write(JBF_IRQ_EN, JBF_ERR_CLIPPED_MASK);
  env.cycle(2);
  env.expect(bool(env.top->irq) == clipped_expected, "irq %d with IRQ_EN bit 11, reference clamped %d",
             bool(env.top->irq), clipped_expected);
  env.write(JBF_ERR, JBF_ERR_CLIPPED_MASK, 0x1);
  env.expect(bool(env.read(JBF_ERR) & JBF_ERR_CLIPPED_MASK) == clipped_expected,
             "ERR.CLIPPED changed by a write without byte 1");
  env.write(JBF_ERR, JBF_ERR_CLIPPED_MASK, 0x2);
  cleared_cycle = int64_t(env.cycle_count);
  env.expect(!(env.read(JBF_ERR) & JBF_ERR_CLIPPED_MASK), "ERR.CLIPPED not cleared");
  env.cycle(2);
  env.expect(!env.top->irq, "irq high after ERR.CLIPPED was cleared");

  // Three more lines fired after the clear, then stop and collect every packet
  size_t fired_at_clear = bench.firings_seen;
  env.run_until([&] { return bench.firings_seen >= fired_at_clear + 3; }, 800000, "three lines after the clear");
  env.write(JBF_CTRL, 0);
  env.run_until([&] { return env.parser.packets.size() >= bench.firings_seen; }, 400000, "the last packets");
  env.cycle(500);
  bool clipped_late = reference.any_between(cleared_cycle, int64_t(env.cycle_count));
  err = env.read(JBF_ERR);
  env.expect(bool(err & JBF_ERR_CLIPPED_MASK) == clipped_late, "ERR.CLIPPED %d after the clear, reference %d",
             bool(err & JBF_ERR_CLIPPED_MASK), clipped_late);

  int64_t last_line_clamp = reference.last_clamp_cycle();

  // A clamp while no line is open still sets the sticky flag and raises irq
  if (args.number("idle_burst", 0) != 0) {
    size_t packets = env.parser.packets.size();
    env.write(JBF_ERR, JBF_ERR_CLIPPED_MASK);
    int64_t burst_clear = int64_t(env.cycle_count);
    env.frontends.tone_last_frame = INT64_MAX;
    env.frontends.tone_first_frame = env.frontends.presented_max + 1;
    env.cycle(2000);
    env.frontends.tone_last_frame = env.frontends.presented_max;
    env.cycle(1000);
    bool burst_clipped = reference.any_between(burst_clear, int64_t(env.cycle_count));
    err = env.read(JBF_ERR);
    std::printf("headroom: tone burst with the scan stopped: ERR 0x%03X, reference %s, irq %d\n", err,
                burst_clipped ? "clamped" : "did not clamp", bool(env.top->irq));
    env.expect(burst_clipped, "the burst with no line open does not clamp in the reference");
    env.expect(bool(err & JBF_ERR_CLIPPED_MASK) == burst_clipped, "ERR.CLIPPED %d with no line open, reference %d",
               bool(err & JBF_ERR_CLIPPED_MASK), burst_clipped);
    env.expect(bool(env.top->irq) == burst_clipped, "irq %d after a clamp with no line open", bool(env.top->irq));
    env.expect(env.parser.packets.size() == packets, "packets arrived with the scan stopped");
  }
  following = false;
  print_reference(probe.name, reference);

  // Trailer flag of each line against the reference's clamps
  size_t required = 0, forbidden = 0, late_unmarked = 0;
  for (size_t k = 0; k < env.parser.packets.size() && k < bench.flights.size(); k++) {
    const jbf::Packet& packet = env.parser.packets[k];
    const Bench::Flight& flight = bench.flights[k];
    Mark mark = expected_mark(reference, flight, packet.last_cycle);
    const char* text = mark == Mark::kRequired ? "required" : mark == Mark::kForbidden ? "forbidden" : "either";
    std::printf("headroom: line %zu fired at %lld, trailer at %llu: Clipped %d (%s)\n", k,
                static_cast<long long>(flight.fire_cycle), static_cast<unsigned long long>(packet.last_cycle),
                packet.trailer.clipped, text);
    if (mark == Mark::kRequired) {
      required++;
      env.expect(packet.trailer.clipped, "line %zu open during a clamp lacks Clipped", k);
    } else if (mark == Mark::kForbidden) {
      forbidden++;
      env.expect(!packet.trailer.clipped, "line %zu has Clipped with no clamp while it was open", k);
      if (flight.fire_cycle > cleared_cycle && flight.fire_cycle > last_line_clamp) late_unmarked++;
    }
  }
  std::printf("headroom: %zu lines required Clipped, %zu forbade it, %zu of these fired after the clamps and "
              "the clear\n",
              required, forbidden, late_unmarked);
  env.expect(late_unmarked > 0, "no line fired after the clamps and the clear was checked");
  if (clipped_expected) env.expect(required > 0, "no line open during the clamps was checked");

  std::printf("headroom: %llu samples compared, %llu differ from the bit-exact model\n",
              static_cast<unsigned long long>(bench.samples_compared),
              static_cast<unsigned long long>(bench.exact_mismatches));
  env.expect(bench.samples_compared > 0, "no samples compared");
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the model",
             static_cast<unsigned long long>(bench.exact_mismatches));
  std::printf("headroom: tone at %.2f MHz with trim %u (%.4f) %s the ring word, largest |w| %lld\n", probe.low, trim,
              trim / 1024.0, reference.count(kRing) ? "clamps" : "does not clamp",
              static_cast<long long>(reference.peak[kRing]));
}

namespace {
Registration headroom("headroom", test_headroom);
}  // namespace

}  // namespace tb
