// Scan scoreboard for control, stream and random tests

#pragma once

#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

// Outcome of one packet against the candidate lists
struct PacketRecord {
  size_t packet = 0;
  unsigned frame = 0;
  unsigned firing = 0;
  int list = -1;          // list that matched, -1 if none
  unsigned matches = 0;   // bit per list whose model equals the packet
  int64_t firing_record = -1;
  int64_t fire_cycle = -1;
  int64_t fire_round = -1;
  unsigned dropped_before = 0;
  bool aborted = false;
  bool truncated = false;
  size_t samples = 0;
  size_t expected_samples = 0;
  unsigned read_lag = 0;
};

class ScanCheck {
 public:
  explicit ScanCheck(Env& env);

  Env& env;
  Bench bench;
  std::vector<jbf::Config> lists;  // candidate active lists, by list number
  std::vector<unsigned> allowed;   // per frame index, bit mask of lists; missing means all
  std::vector<PacketRecord> records;
  std::vector<uint64_t> abort_cycles;  // cycles in which a CMD.ABORT write completed
  std::vector<uint64_t> frame_ends;    // other frame ends seen by the test, such as an invalid entry
  size_t firings_used = 0;
  size_t aborted_unfired = 0;   // aborted packets with no pulser activity of their own
  size_t dropped_seen = 0;      // lines reported dropped by headers
  uint64_t samples_compared = 0;
  size_t unmatched = 0;         // packets that match no list
  size_t uncertain = 0;         // lines with a weighted tap where the ring timing is unspecified
  size_t late_echoes = 0;       // firings with an echo that reached a frame already built
  double late_peak = 0.0;       // largest echo sample those frames lost, LSB
  bool check_pulses = true;
  bool verbose = true;
  // Search nine alignments of round 0 on the first line, or take it from the receive-front model
  bool align_round0 = true;

  // Program a list before acquisition so that the model's demodulator history matches
  void start(const jbf::Config& first, double tone, double noise);
  // Point echoes of every firing, so that beams see coherent targets
  void add_echoes(const jbf::Config& config, const std::vector<Scatterer>& points, double scale);
  // Write a list into the shadow copy without a swap
  void load_shadow(const jbf::Config& config);
  void abort();
  void run_cycles(uint64_t count);
  void wait_packets(size_t count, uint64_t limit);
  void wait_idle(uint64_t limit);
  // Judge every packet received so far
  void settle();
  // Account for every fired line
  void account(uint32_t drop_count);
  unsigned status() { return env.read(0x000C); }
  // Check the packet order
  void check_sequence();
  int64_t line_end_cycle(const PacketRecord& record) const;

 private:
  void judge(size_t index);
  bool align(const jbf::Config& config, const jbf::Line& line, const jbf::Packet& packet, int64_t fire_cycle);
  bool aligned_ = false;
  size_t judged_ = 0;
  std::vector<uint64_t> firing_order_;
};

// Build short focused lines, the second scan entry with a long pattern
jbf::Config control_list(unsigned lines, unsigned depth, int variant);
void set_pri(jbf::Config& config, unsigned margin);
jbf::Line make_line(const jbf::Config& config, unsigned frame, unsigned firing);
int64_t fire_cycle_of(const jbf::Config& config, const jbf::Line& line, const Firing& firing);
void check_firing(Env& env, const jbf::Config& config, const jbf::Line& line, const Firing& firing, int64_t cut);

}  // namespace tb
