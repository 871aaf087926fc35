// Line packet parser

#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace jbf {

// Wide-format units per output LSB
constexpr double kWideUnits = 65536.0;

struct Beat {
  uint64_t data;
  unsigned user;
  bool last;
  uint64_t cycle;
};

struct PacketHeader {
  unsigned frame_index;
  unsigned firing_index;
  unsigned first_beam;
  unsigned beam_count;
  unsigned samples_per_beam;
  unsigned dropped;
  bool wide;
};

struct PacketTrailer {
  unsigned sample_count;
  bool truncated;
  bool aborted;
  bool lane_event;
  bool out_of_window;
  bool saturated;
  bool acquired;
  bool lag_range;
  bool clipped;
  bool wide;
  unsigned frame_index;
  unsigned firing_index;
};

struct Packet {
  PacketHeader header;
  PacketTrailer trailer;
  // Complex samples in stream order, beam-interleaved, each the value of the packet's format (16-bit, or wide in
  // kWideUnits per output LSB)
  std::vector<int32_t> i;
  std::vector<int32_t> q;
  uint64_t first_cycle;
  uint64_t last_cycle;
  std::vector<std::string> errors;

  int32_t sample_i(unsigned beam, unsigned n) const { return i[n * header.beam_count + beam]; }
  int32_t sample_q(unsigned beam, unsigned n) const { return q[n * header.beam_count + beam]; }
  bool wide() const { return header.wide; }
  // Units of a sample per output LSB
  double units() const { return header.wide ? kWideUnits : 1.0; }
};

PacketHeader decode_header(uint64_t data);
PacketTrailer decode_trailer(uint64_t data);
uint64_t encode_header(const PacketHeader& header);
uint64_t encode_trailer(const PacketTrailer& trailer);

// Framing checker fed one beat at a time
class PacketParser {
 public:
  void push(const Beat& beat);
  bool in_packet() const { return in_packet_; }
  // Drop an open packet cut short by a core reset
  void discard_open() {
    if (in_packet_) cut_packets++;
    in_packet_ = false;
  }
  unsigned cut_packets = 0;
  std::vector<Packet> packets;
  std::vector<std::string> errors;
  uint64_t beats = 0;

 private:
  void error(const std::string& text, uint64_t cycle);
  void close_packet(const Beat& beat);

  bool in_packet_ = false;
  bool upper_pending_zero_ = false;
  Packet current_;
};

int packet_selftest();

}  // namespace jbf
