// Core and front-end resets under traffic

#include "../../sw/jbf_regs.h"
#include "tb_bench.h"
#include "tb_program.h"

namespace tb {

namespace {

jbf::Config traffic_config(Env& env) {
  UseCase use_case;
  use_case.beams = 4;
  use_case.lines = 8;
  use_case.depth = 128;
  jbf::Config config = use_case_config(use_case);
  config.scan[0].pri = longest_line(config) + 40;
  setup_scene(env, config, "point", 0.2);
  return config;
}

void check_first_access(Env& env, const char* what) {
  bool slverr = true;
  unsigned waits = 0;
  uint32_t id = env.read(JBF_ID, &slverr, &waits);
  env.expect(id == JBF_ID_VALUE && !slverr, "%s: first read returned 0x%08X, PSLVERR %d", what, id, slverr);
  std::printf("%s: first access completed after %u wait cycles\n", what, waits);
  env.write(JBF_IRQ_EN, 0x2AA);
  uint32_t value = env.read(JBF_IRQ_EN);
  env.expect(value == 0x2AA, "%s: IRQ_EN reads 0x%03X after the first write", what, value);
  env.write(JBF_IRQ_EN, 0);
}

}  // namespace

void test_reset_core(Env& env, const Args& args) {
  jbf::Config config = traffic_config(env);
  Bench bench(env);
  // Resets are judged on alignment and framing; exactness is the use-case tests' job
  bench.tolerance_lsb = 1;
  bench.first_release_slot = int(args.number("release_slot", 0));
  bench.release_slot_forced = args.number("release_slot", -1) >= 0;
  bench.start(config);
  config.sys_offset = bench.calibrate(config);
  bench.apply(config);
  bench.continuous = true;
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  bench.expect_frame(config.firing_count);
  env.run_until([&] { return env.parser.packets.size() >= 2 && env.parser.in_packet(); }, 400000,
                "a packet in flight");

  // Core reset in the middle of a packet, frames still arriving
  std::printf("reset_core: core reset at cycle %llu, inside packet %zu\n",
              static_cast<unsigned long long>(env.cycle_count), env.parser.packets.size());
  bench.ignore_firings = true;
  size_t packets_before = env.parser.packets.size();

  // Hold a beat on the stream, then assert reset between clock edges
  env.ready_probability = 0.0;
  env.run_until([&] { return env.top->axis_tvalid != 0; }, 40000, "a beat on the stream");
  env.cycle(2);
  env.set_core_reset(true);
  env.expect(!env.top->axis_tvalid, "TVALID still high right after rst_n fell (reset is asserted asynchronously)");
  env.ready_probability = 1.0;
  for (int k = 0; k < 24; k++) {
    env.cycle();
    env.expect(!env.top->axis_tvalid, "TVALID high in core reset");
  }

  // An APB access during reset must not complete
  env.top->apb_psel = 1;
  env.top->apb_penable = 0;
  env.top->apb_pwrite = 0;
  env.top->apb_paddr = JBF_ID;
  env.cycle();
  env.top->apb_penable = 1;
  for (int k = 0; k < 8; k++) {
    env.cycle();
    uint32_t data;
    bool slverr;
    env.expect(!env.apb_completed(&data, &slverr), "APB transfer completed during core reset");
    env.expect(!env.top->apb_pready, "PREADY high during core reset");
  }
  env.top->apb_psel = 0;
  env.top->apb_penable = 0;
  env.parser.discard_open();
  bench.forget_in_flight();

  // Access in the first cycle after the reset ends
  env.set_core_reset(false);
  check_first_access(env, "reset_core");
  env.expect(env.read(JBF_CTRL) == 0, "CTRL not reset");
  env.expect((env.read(JBF_STATUS) & JBF_STATUS_SCANNING_MASK) == 0, "still scanning after core reset");
  env.expect(env.read(JBF_POSITION) == 0, "POSITION not reset");
  env.expect(env.read(JBF_DROP_COUNT) == 0 && env.read(JBF_TRUNC_COUNT) == 0, "counters not reset");
  uint32_t err = env.read(JBF_ERR);
  env.expect((err & ~JBF_ERR_ACQUIRED_MASK) == 0, "ERR 0x%03X after core reset", err);

  // The lost line never produces a packet and the block re-acquires by itself
  env.run_until([&] { return env.read(JBF_ACQ_COUNT) == 1; }, 20000, "acquisition after core reset");
  env.cycle(3000);
  env.expect(env.parser.packets.size() == packets_before, "packet after core reset with no scan");
  env.expect(env.parser.cut_packets == 1, "%u packets cut by the reset", env.parser.cut_packets);
  env.expect(env.firings.back().closed && !env.pulses_active(), "pulsers active after core reset");

  // Controlled re-acquisition, then a frame checked against the model
  std::printf("reset_core: re-acquiring on a known frame\n");
  for (int lane = 0; lane < kLanes; lane++) env.frontends.lanes[lane].present = false;
  env.cycle(16 * 24);
  env.write(JBF_CMD, JBF_CMD_REACQUIRE_MASK);
  env.cycle(64);
  bench.ignore_firings = false;
  bench.continuous = false;
  bench.acquire(4);
  bench.apply(config);
  env.write(JBF_LANE_ERR, 0xFFFFFFFFu);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  bench.run_single_frame(2000000);
  env.expect(bench.samples_compared > 0, "no samples compared after the reset");
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the model after the reset",
             static_cast<unsigned long long>(bench.exact_mismatches));
}

void test_reset_lane(Env& env, const Args& args) {
  const int lane = int(args.number("lane", 2));
  jbf::Config config = traffic_config(env);
  Bench bench(env);
  // Resets are judged on alignment and framing; exactness is the use-case tests' job
  bench.tolerance_lsb = 1;
  bench.first_release_slot = int(args.number("release_slot", 0));
  bench.release_slot_forced = args.number("release_slot", -1) >= 0;
  bench.start(config);
  config.sys_offset = bench.calibrate(config);
  bench.apply(config);
  bench.continuous = true;
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  bench.expect_frame(config.firing_count);
  env.run_until([&] { return env.parser.packets.size() >= 2 && bench.firings_seen > env.parser.packets.size(); },
                400000, "a line in flight");
  env.write(JBF_LANE_ERR, 0xFFFFFFFFu);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  uint32_t acquisitions = env.read(JBF_ACQ_COUNT);

  // Lines are flagged where the receive-front model has a lane event under them, and every line
  // is compared, the ones with the lane down included
  bench.lane_events_from_model = true;
  std::array<unsigned, kLanes> lost_before = env.afe_lost, missing_before = env.afe_missing;
  size_t in_flight = env.parser.packets.size();

  std::printf("reset_lane: lane %d reset at cycle %llu during line %zu\n", lane,
              static_cast<unsigned long long>(env.cycle_count), in_flight);
  env.set_lane_reset(lane, true);
  env.cycle(3 * 16);
  env.set_lane_reset(lane, false);
  check_first_access(env, "reset_lane");
  env.expect(env.frontends.lanes[lane].present, "front end not presenting after its reset");

  // Watch the lane drop out and rejoin
  bool seen_down = false;
  size_t rejoin_line = 0;
  env.run_until(
      [&] {
        env.cycle(32);
        uint32_t up = JBF_FIELD_GET(JBF_STATUS_LANE_UP, env.read(JBF_STATUS));
        if (!((up >> lane) & 1)) seen_down = true;
        if (seen_down && ((up >> lane) & 1)) {
          rejoin_line = bench.firings_seen;
          return true;
        }
        return false;
      },
      400000, "the lane to rejoin");
  std::printf("reset_lane: lane %d rejoined before line %zu at cycle %llu, model: %u lost, %u missing\n", lane,
              rejoin_line, static_cast<unsigned long long>(env.cycle_count), env.afe_lost[lane] - lost_before[lane],
              env.afe_missing[lane] - missing_before[lane]);
  size_t target = rejoin_line + 3;
  env.run_until([&] { return env.parser.packets.size() >= target; }, 800000, "lines after the rejoin");

  uint32_t lane_err = env.read(JBF_LANE_ERR);
  uint32_t lost = 1u << (JBF_LANE_ERR_LOST_SHIFT + lane);
  uint32_t others = ~(0x01010101u << lane);
  uint32_t missing = env.afe_missing[lane] != missing_before[lane] ? 1u << (JBF_LANE_ERR_MISSING_SHIFT + lane) : 0;
  env.expect((lane_err & lost) != 0, "LANE_ERR 0x%08X lacks LOST for lane %d", lane_err, lane);
  env.expect((lane_err & others) == 0, "LANE_ERR 0x%08X flags other lanes", lane_err);
  env.expect((lane_err & (0x00000101u << lane)) == missing, "LANE_ERR 0x%08X, the model has MISSING %s", lane_err,
             missing ? "set" : "clear");
  env.expect((env.read(JBF_ERR) & JBF_ERR_LANE_MASK) != 0, "ERR.LANE not raised");
  env.expect(env.read(JBF_ACQ_COUNT) == acquisitions, "front-end reset caused a re-acquisition");
  env.expect((env.read(JBF_STATUS) & JBF_STATUS_ACQUIRED_MASK) != 0, "STATUS.ACQUIRED fell");
  env.expect(bench.samples_compared > 0, "no line checked after the rejoin");
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the model",
             static_cast<unsigned long long>(bench.exact_mismatches));
  env.write(JBF_CTRL, 0);
}

}  // namespace tb
