// Top-level testbench environment

#include "tb_env.h"

#include <algorithm>
#include <cstdarg>

#include "../../sw/jbf_regs.h"

namespace tb {

namespace {

void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; bit++) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1)
      words[position / 32] |= mask;
    else
      words[position / 32] &= ~mask;
  }
}

}  // namespace

Env::Env(VerilatedContext* context_in, uint64_t seed) : context(context_in), rng(seed) {
  top = new Vjbf_top{context};
  context->fatalOnError(false);

  // Distinct frame-clock phases, never on a core edge
  for (int lane = 0; lane < kLanes; lane++) {
    int64_t phase = 0;
    do {
      phase = int64_t(rng() % kFrameTicks);
    } while (phase % (kCoreTicks / 2) == 0 || phase < 4);
    set_lane_phase(lane, phase);
    frontends.lanes[lane].lag = int(rng() % 2);
  }
  frontends.noise_seed = seed;

  // Quiet inputs
  top->clk = 0;
  top->rst_n = 0;
  top->afe_frame_clk = 0;
  top->afe_rst_n = 0;
  top->afe_frame_valid = 0;
  top->afe_frame_index = 0;
  for (int word = 0; word < 56; word++) top->afe_frame_data[word] = 0;
  top->apb_psel = 0;
  top->apb_penable = 0;
  top->apb_pwrite = 0;
  top->apb_paddr = 0;
  top->apb_pwdata = 0;
  top->apb_pstrb = 0;
  top->apb_pprot = 0;
  top->axis_tready = 1;
  top->trig_in = 0;

  // Reset pins fall after power-up so that every asynchronous reset sees an edge
  top->rst_n = 1;
  top->afe_rst_n = 0xFF;
  top->eval();
  top->rst_n = 0;
  top->afe_rst_n = 0;
  top->eval();

  // Start the receive-front model from the same pins
  for (int e = 0; e < kElements; e++) afe_inputs.channel_map[e] = uint8_t(e);
  afe_inputs.lane_enable = 0xFF;
  afe_inputs.idle = true;
  afe_model.apply_resets();
}

Env::~Env() {
  top->final();
  delete top;
}

void Env::set_lane_phase(int lane, int64_t ticks) {
  lane_phase_[lane] = ticks;
  int64_t base = now - (now % kFrameTicks);
  next_lane_rise_[lane] = base + ticks;
  if (next_lane_rise_[lane] <= now) next_lane_rise_[lane] += kFrameTicks;
  next_lane_fall_[lane] = next_lane_rise_[lane] - kFrameTicks / 2;
  if (next_lane_fall_[lane] <= now) next_lane_fall_[lane] += kFrameTicks;
  frontends.lanes[lane].rise_count = next_lane_rise_[lane] / kFrameTicks;
}

void Env::expect(bool condition, const char* format, ...) {
  if (condition) return;
  va_list args;
  va_start(args, format);
  report_failure(nullptr, format, args);
  va_end(args);
}

void Env::expect_tagged(const char* tag, bool condition, const char* format, ...) {
  if (condition) return;
  va_list args;
  va_start(args, format);
  report_failure(tag, format, args);
  va_end(args);
}

// Print one line per failed check, which the runner reads to match a listed failure
void Env::report_failure(const char* tag, const char* format, va_list args) {
  failures++;
  char buffer[512];
  std::vsnprintf(buffer, sizeof(buffer), format, args);
  std::string label = tag ? std::string(" [") + tag + "]" : std::string();
  std::printf("  check failed%s at cycle %llu: %s\n", label.c_str(), static_cast<unsigned long long>(cycle_count),
              buffer);
  std::fflush(stdout);
}

bool Env::assertion_fired() const { return context->gotError(); }

// Advance to and through the next core rising edge
void Env::cycle(uint64_t count) {
  for (uint64_t n = 0; n < count; n++) {
    bool posedge_done = false;
    while (!posedge_done) {
      int64_t next = next_core_edge_;
      for (int lane = 0; lane < kLanes; lane++) next = std::min({next, next_lane_rise_[lane], next_lane_fall_[lane]});
      now = next;

      // Frame clock falls need no evaluation of their own
      bool lane_rose[kLanes] = {};
      bool need_eval = false;
      for (int lane = 0; lane < kLanes; lane++) {
        if (next_lane_fall_[lane] == now) {
          top->afe_frame_clk &= ~(1u << lane);
          next_lane_fall_[lane] += kFrameTicks;
        }
        if (next_lane_rise_[lane] == now) {
          top->afe_frame_clk |= (1u << lane);
          next_lane_rise_[lane] += kFrameTicks;
          lane_rose[lane] = true;
          need_eval = true;
        }
      }

      bool core_rise = false;
      if (next_core_edge_ == now) {
        core_rise = next_core_rise_;
        if (core_rise) pre_posedge();
        top->clk = core_rise ? 1 : 0;
        next_core_edge_ += kCoreTicks / 2;
        next_core_rise_ = !next_core_rise_;
        need_eval = true;
      }
      if (need_eval) {
        context->time(uint64_t(now));
        top->eval();
      }

      for (int lane = 0; lane < kLanes; lane++) {
        if (!lane_rose[lane]) continue;
        afe_inputs.frame_valid[lane] = (top->afe_frame_valid >> lane) & 1;
        afe_inputs.frame_index[lane] = uint8_t(top->afe_frame_index >> (8 * lane));
        afe_inputs.frame_seq[lane] = uint32_t(frame_global_[lane]);
        afe_model.frame_edge(lane);
        lane_rise(lane);
      }
      if (core_rise) {
        cycle_count++;
        post_posedge();
        posedge_done = true;
      }
    }
    if (cycle_count > watchdog_cycles) throw WatchdogExpired("cycle watchdog expired");
  }
}

void Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t start = cycle_count;
  while (!done()) {
    if (cycle_count - start > limit) throw WatchdogExpired(std::string("timed out waiting for ") + what);
    cycle();
  }
}

void Env::set_core_reset(bool asserted) {
  top->rst_n = asserted ? 0 : 1;
  top->eval();
  afe_inputs.rst_n = !asserted;
  if (asserted) {
    afe_inputs.reacquire = false;
    afe_inputs.lane_enable = 0xFF;
  }
  afe_model.apply_resets();
}

void Env::set_lane_reset(int lane, bool asserted) {
  if (asserted)
    top->afe_rst_n &= ~(1u << lane);
  else
    top->afe_rst_n |= (1u << lane);
  top->eval();
  afe_inputs.afe_rst_n[lane] = !asserted;
  afe_model.apply_resets();
}

void Env::power_on_reset() {
  set_core_reset(true);
  for (int lane = 0; lane < kLanes; lane++) set_lane_reset(lane, true);

  // Checkers see random power-up state on the first edge of each clock, so they start once every
  // domain has clocked its reset in
  context->assertOn(false);
  cycle(20);
  context->assertOn(true);
  cycle(20);
  for (int lane = 0; lane < kLanes; lane++) set_lane_reset(lane, false);
  cycle(8);
  set_core_reset(false);
  cycle(8);
}

void Env::pre_posedge() {
  // APB access phase completes on this edge
  apb_done_ = top->apb_psel && top->apb_penable && top->apb_pready;
  apb_write_done_ = apb_done_ && top->apb_pwrite && top->rst_n;
  if (apb_done_) {
    apb_rdata_ = top->apb_prdata;
    apb_slverr_ = top->apb_pslverr;
    apb_write_address_ = top->apb_paddr & 0xFFFC;
    apb_write_data_ = top->apb_pwdata;
    apb_write_strobe_ = top->apb_pstrb;
  }

  // Stream beat and protocol checks; a core reset may cut a stalled beat
  bool valid = top->axis_tvalid;
  if (!top->rst_n) {
    // Power-up state is random until the first edges
    if (valid && cycle_count > 4)
      stream_errors.push_back("TVALID high in core reset at cycle " + std::to_string(cycle_count));
    held_valid_ = false;
  }
  if (held_valid_) {
    if (!valid)
      stream_errors.push_back("TVALID fell before the transfer at cycle " + std::to_string(cycle_count));
    else if (top->axis_tdata != held_data_ || top->axis_tuser != held_user_ || top->axis_tlast != held_last_)
      stream_errors.push_back("beat changed while stalled at cycle " + std::to_string(cycle_count));
  }
  held_valid_ = false;
  if (valid && top->rst_n) {
    if (top->axis_tready) {
      jbf::Beat beat{top->axis_tdata, top->axis_tuser, bool(top->axis_tlast), cycle_count};
      size_t before = parser.packets.size();
      parser.push(beat);
      if (parser.packets.size() > before && on_packet) on_packet(parser.packets.back());
    } else {
      held_valid_ = true;
      held_data_ = top->axis_tdata;
      held_user_ = top->axis_tuser;
      held_last_ = top->axis_tlast;
    }
  }
}

void Env::post_posedge() {
  step_afe_model();
  if (on_cycle) on_cycle();
  if (context->gotError()) throw WatchdogExpired("assertion failed in the design");
  sample_pulsers();
  drive_ready();
}

// Step the receive-front model on this core edge. A register write that completes on the edge
// is seen by the receive front from the cycle that the edge starts.
void Env::step_afe_model() {
  afe_model.core_edge();
  const afe::Events& events = afe_model.events();
  for (int lane = 0; lane < kLanes; lane++) {
    afe_slip[lane] += (events.slip >> lane) & 1;
    afe_missing[lane] += (events.missing >> lane) & 1;
    afe_lost[lane] += (events.lost >> lane) & 1;
    afe_overflow[lane] += (events.overflow >> lane) & 1;
    afe_silent[lane] += (events.silent >> lane) & 1;
    afe_mark[lane] += (events.mark >> lane) & 1;
  }
  if (events.slip | events.missing | events.lost | events.overflow | events.silent)
    afe_event_cycles.push_back(int64_t(cycle_count));
  if (events.mark) afe_mark_cycles.push_back(int64_t(cycle_count));
  if (events.acquired) {
    afe_acquisitions++;
    afe_round0_cycle = int64_t(cycle_count);
    for (int lane = 0; lane < kLanes; lane++) {
      const afe::Lane& out = afe_model.lane(lane);
      if (out.out_valid && !out.out_zeroed) {
        afe_acquired_frame = int64_t(out.out_seq);
        break;
      }
    }
    afe_slot_frame = afe_acquired_frame - 1;
    std::printf("env: receive-front model acquired frame %lld, round 0 from cycle %lld\n",
                static_cast<long long>(afe_acquired_frame), static_cast<long long>(afe_round0_cycle));
  }

  // Record every slot in which a lane delivers something other than the slot's frame
  const afe::Sched& sched = afe_model.sched();
  if (!sched.run) afe_slot_frame = -1;
  if (sched.run && sched.cycle % afe::kSlotCycles == 0 && afe_slot_frame >= -1) {
    afe_slot_frame++;
    std::array<int64_t, kLanes> delivered;
    bool differs = false;
    for (int lane = 0; lane < kLanes; lane++) {
      const afe::Lane& out = afe_model.lane(lane);
      delivered[lane] = out.out_zeroed ? -1 : int64_t(out.out_seq);
      differs = differs || delivered[lane] != afe_slot_frame;
    }
    if (differs) afe_substitutions[afe_slot_frame] = delivered;
  }

  // Register writes the receive front listens to
  afe_inputs.reacquire = false;
  if (apb_write_done_ && apb_write_address_ == JBF_CMD && (apb_write_strobe_ & 1) &&
      (apb_write_data_ & JBF_CMD_REACQUIRE_MASK))
    afe_inputs.reacquire = true;
  if (apb_write_done_ && apb_write_address_ == JBF_LANE_EN && (apb_write_strobe_ & 1))
    afe_inputs.lane_enable = uint8_t(JBF_FIELD_GET(JBF_LANE_EN, apb_write_data_));
  apb_write_done_ = false;
}

void Env::drive_ready() {
  bool ready = true;
  if (ready_low_left_ > 0) {
    ready_low_left_--;
    ready = false;
  } else if (ready_probability < 1.0) {
    std::uniform_real_distribution<double> uniform(0.0, 1.0);
    ready = uniform(rng) < ready_probability;
    if (!ready && ready_burst_low > 0) ready_low_left_ = unsigned(rng() % ready_burst_low);
  }
  top->axis_tready = ready;
}

bool Env::pulses_active() const {
  for (int word = 0; word < 4; word++)
    if (pulse_p_[word] | pulse_n_[word]) return true;
  return false;
}

void Env::sample_pulsers() {
  bool changed = false;
  for (int word = 0; word < 4; word++) {
    uint32_t p = top->tx_pulse_p[word];
    uint32_t n = top->tx_pulse_n[word];
    if (p & n) pulse_errors.push_back("both pulser outputs high at cycle " + std::to_string(cycle_count));
    if (!top->rst_n && (p | n)) pulse_errors.push_back("pulser high in core reset at cycle " + std::to_string(cycle_count));
    if (p != pulse_p_[word] || n != pulse_n_[word]) changed = true;
  }
  if (!changed) {
    if (firing_open_ && cycle_count - firings.back().last_change_cycle > pulse_quiet_close && !pulses_active())
      close_firing();
    return;
  }
  if (!firing_open_) {
    firings.emplace_back();
    Firing& firing = firings.back();
    firing.first_edge_cycle = cycle_count;
    firing.edge_cycle.assign(kElements, -1);
    firing.events.resize(kElements);
    firing_open_ = true;
    if (on_firing_open) on_firing_open(firing);
  }
  Firing& firing = firings.back();
  firing.last_change_cycle = cycle_count;
  for (int element = 0; element < kElements; element++) {
    int word = element / 32;
    uint32_t mask = 1u << (element % 32);
    int old_level = (pulse_p_[word] & mask) ? 1 : (pulse_n_[word] & mask) ? 2 : 0;
    uint32_t p = top->tx_pulse_p[word];
    uint32_t n = top->tx_pulse_n[word];
    int level = (p & mask) ? 1 : (n & mask) ? 2 : 0;
    if (level == old_level) continue;
    firing.events[element].push_back({cycle_count, level});
    if (firing.edge_cycle[element] < 0 && level != 0) {
      firing.edge_cycle[element] = int64_t(cycle_count);
      frontends.scene.element_fired(element, int64_t(cycle_count), level == 2 ? -1 : 1);
    }
  }
  for (int word = 0; word < 4; word++) {
    pulse_p_[word] = top->tx_pulse_p[word];
    pulse_n_[word] = top->tx_pulse_n[word];
  }
}

void Env::close_firing() {
  firing_open_ = false;
  firings.back().closed = true;
  firings.back().echo = frontends.close_echoes();
  if (on_firing) on_firing(firings.back());
}

void Env::lane_rise(int lane) {
  FrameOut frame = frontends.next_frame(lane);
  frame_global_[lane] = frame.frame;
  if (frame.valid)
    top->afe_frame_valid |= (1u << lane);
  else
    top->afe_frame_valid &= ~(1u << lane);
  uint64_t index = top->afe_frame_index;
  index &= ~(uint64_t{0xFF} << (8 * lane));
  index |= uint64_t(frame.index) << (8 * lane);
  top->afe_frame_index = index;
  for (int channel = 0; channel < kChannels; channel++)
    set_bits(&top->afe_frame_data[0], (lane * kChannels + channel) * 14, 14,
             uint32_t(frame.samples[channel]) & 0x3FFF);
}

// One APB4 transfer: setup phase, then access until PREADY
static uint32_t apb_transfer(Env& env, bool write, uint32_t address, uint32_t data, unsigned strobe, bool* slverr,
                             unsigned* waits);

uint32_t Env::read(uint32_t address, bool* slverr, unsigned* waits) {
  return apb_transfer(*this, false, address, 0, 0, slverr, waits);
}

bool Env::write(uint32_t address, uint32_t data, unsigned strobe, unsigned* waits) {
  bool slverr = false;
  apb_transfer(*this, true, address, data, strobe, &slverr, waits);
  return slverr;
}

static uint32_t apb_transfer(Env& env, bool write, uint32_t address, uint32_t data, unsigned strobe, bool* slverr,
                             unsigned* waits) {
  Vjbf_top* top = env.top;
  top->apb_psel = 1;
  top->apb_penable = 0;
  top->apb_pwrite = write;
  top->apb_paddr = address;
  top->apb_pwdata = write ? data : 0;
  top->apb_pstrb = write ? strobe : 0;
  top->apb_pprot = 0;
  env.cycle();
  top->apb_penable = 1;
  unsigned wait_count = 0;
  uint32_t result = 0;
  bool error = false;
  while (true) {
    env.cycle();
    if (env.apb_completed(&result, &error)) break;
    if (++wait_count > 5000) throw WatchdogExpired("APB transfer never completed");
  }
  top->apb_psel = 0;
  top->apb_penable = 0;
  top->apb_pwrite = 0;
  env.apb_transfers++;
  if (slverr) *slverr = error;
  if (waits) *waits = wait_count;
  return result;
}

}  // namespace tb
