// Repeated firings through the top

#include <algorithm>
#include <cmath>

#include "../../sw/jbf_regs.h"
#include "tb_scan.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;

}  // namespace

// One firing entry repeated through a frame, with a quiet front end, so that every line sees the
// same echoes at the same time after its fire
void test_repeat_firing(Env& env, const Args& args) {
  unsigned repeats = unsigned(args.number("repeats", 3));
  jbf::Config config = control_list(repeats, unsigned(args.number("depth", 96)), 0);
  config.nco_step = uint16_t(args.number("nco", 0x2000));
  config.dc_shift = 0;
  config.scan[0].beams = unsigned(args.number("beams", 2));
  for (unsigned f = 1; f < repeats; f++) config.firing[f] = config.firing[0];

  // Leave the ring clear of the previous line's echoes before each fire
  unsigned margin = unsigned(args.number("margin", 400));
  // An even PRI puts every fire on one NCO phase at this step, an odd one half a turn on
  set_pri(config, margin);
  config.scan[0].pri = (config.scan[0].pri & ~1u) | (args.number("odd", 0) ? 1u : 0u);
  config.out_gain = 0x1000;

  ScanCheck scan(env);
  scan.lists = {config};
  scan.align_round0 = false;
  jbf::Line first = make_line(config, 0, 0);
  jbf::BeamGeometry beam = jbf::beam_geometry(config, first, 0);
  std::vector<Scatterer> points;
  for (double fraction : {0.3, 0.6, 0.85}) {
    jbf::Point point = jbf::beam_point(beam, fraction * first.scan.depth);
    points.push_back({point.x, point.z, 1.0});
  }
  points.push_back({points[1].x + 0.6 * kFinePerMm, points[1].z, 0.5});
  scan.add_echoes(config, points, 8000.0);
  scan.start(config, 0.0, 0.0);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  std::printf("repeat: %u firings of one entry, NCO step 0x%04X, PRI %u rounds\n", repeats, config.nco_step,
              config.scan[0].pri);

  size_t target = config.firing_count;
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  env.run_until([&] { return env.parser.packets.size() >= target; }, 4000000, "the frame");
  scan.wait_idle(200000);
  scan.settle();
  scan.account(env.read(JBF_DROP_COUNT));
  scan.check_sequence();
  env.expect(scan.unmatched == 0, "%zu packets differ from the model", scan.unmatched);
  env.expect(scan.late_echoes == 0, "%zu firings had echoes before they were added", scan.late_echoes);
  env.expect(scan.records.size() == repeats, "%zu packets for %u firings", scan.records.size(), repeats);
  if (scan.records.size() != repeats) return;

  // Compare every line with the first, apart from the header's indices
  const jbf::Packet& reference = env.parser.packets[scan.records[0].packet];
  double peak = 0.0;
  for (size_t k = 0; k < reference.i.size(); k++) peak = std::max(peak, std::hypot(reference.i[k], reference.q[k]));
  std::printf("repeat: line 0 has %zu samples, peak magnitude %.0f\n", reference.i.size(), peak);
  env.expect(peak > 1000.0, "the echoes are too weak to compare (peak %.0f)", peak);
  for (size_t r = 1; r < scan.records.size(); r++) {
    const PacketRecord& record = scan.records[r];
    const jbf::Packet& packet = env.parser.packets[record.packet];
    int64_t rounds = record.fire_round - scan.records[0].fire_round;
    unsigned phase = unsigned((uint64_t(config.nco_step) * 4 * uint64_t(rounds)) & 0xFFFF);
    size_t differ = 0;
    int largest = 0;
    for (size_t k = 0; k < std::min(packet.i.size(), reference.i.size()); k++) {
      int error = std::max(std::abs(packet.i[k] - reference.i[k]), std::abs(packet.q[k] - reference.q[k]));
      differ += error != 0;
      largest = std::max(largest, error);
    }
    std::printf("repeat: line %u.%u fired %lld rounds after line 0 (NCO phase %u apart), %zu samples differ, "
                "largest by %d\n",
                record.frame, record.firing, static_cast<long long>(rounds), phase, differ, largest);
    env.expect(packet.header.beam_count == reference.header.beam_count &&
                   packet.header.samples_per_beam == reference.header.samples_per_beam &&
                   packet.header.dropped == 0,
               "line %u.%u header differs from line 0", record.frame, record.firing);
    env.expect(packet.i.size() == reference.i.size(), "line %u.%u has %zu samples, line 0 %zu", record.frame,
               record.firing, packet.i.size(), reference.i.size());
    const jbf::PacketTrailer& a = packet.trailer;
    const jbf::PacketTrailer& b = reference.trailer;
    env.expect(a.sample_count == b.sample_count && a.truncated == b.truncated && a.aborted == b.aborted &&
                   a.lane_event == b.lane_event && a.out_of_window == b.out_of_window &&
                   a.saturated == b.saturated && a.acquired == b.acquired,
               "line %u.%u trailer differs from line 0 apart from its indices", record.frame, record.firing);

    // Identical NCO phases at the two fires leave no rounding that could differ
    if (phase == 0)
      env.expect(differ == 0, "line %u.%u differs from line 0 in %zu samples", record.frame, record.firing, differ);
  }
}

static Registration repeat_firing("repeat_firing", test_repeat_firing);

}  // namespace tb
