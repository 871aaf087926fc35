// Line packet parser

#include "jbf_packet.h"

#include <cstdio>

namespace jbf {

namespace {

uint64_t field(uint64_t data, unsigned lsb, unsigned width) {
  return (data >> lsb) & ((uint64_t{1} << width) - 1);
}

uint64_t place(uint64_t value, unsigned lsb, unsigned width) {
  return (value & ((uint64_t{1} << width) - 1)) << lsb;
}

}  // namespace

PacketHeader decode_header(uint64_t data) {
  PacketHeader header;
  header.frame_index = field(data, 0, 16);
  header.firing_index = field(data, 16, 10);
  header.first_beam = field(data, 26, 12);
  header.beam_count = field(data, 38, 3);
  header.samples_per_beam = field(data, 41, 12);
  header.dropped = field(data, 53, 8);
  return header;
}

PacketTrailer decode_trailer(uint64_t data) {
  PacketTrailer trailer;
  trailer.sample_count = field(data, 0, 16);
  trailer.truncated = field(data, 16, 1);
  trailer.aborted = field(data, 17, 1);
  trailer.lane_event = field(data, 18, 1);
  trailer.out_of_window = field(data, 19, 1);
  trailer.saturated = field(data, 20, 1);
  trailer.acquired = field(data, 21, 1);
  trailer.lag_range = field(data, 22, 1);
  trailer.frame_index = field(data, 32, 16);
  trailer.firing_index = field(data, 48, 10);
  return trailer;
}

uint64_t encode_header(const PacketHeader& header) {
  return place(header.frame_index, 0, 16) | place(header.firing_index, 16, 10) |
         place(header.first_beam, 26, 12) | place(header.beam_count, 38, 3) |
         place(header.samples_per_beam, 41, 12) | place(header.dropped, 53, 8);
}

uint64_t encode_trailer(const PacketTrailer& trailer) {
  return place(trailer.sample_count, 0, 16) | place(trailer.truncated, 16, 1) |
         place(trailer.aborted, 17, 1) | place(trailer.lane_event, 18, 1) |
         place(trailer.out_of_window, 19, 1) | place(trailer.saturated, 20, 1) |
         place(trailer.acquired, 21, 1) | place(trailer.lag_range, 22, 1) | place(trailer.frame_index, 32, 16) |
         place(trailer.firing_index, 48, 10);
}

void PacketParser::error(const std::string& text, uint64_t cycle) {
  char buffer[64];
  std::snprintf(buffer, sizeof(buffer), " (cycle %llu)", static_cast<unsigned long long>(cycle));
  std::string message = text + buffer;
  errors.push_back(message);
  if (in_packet_) current_.errors.push_back(message);
}

void PacketParser::push(const Beat& beat) {
  beats++;
  if (beat.user == 3) error("TUSER 11 is not a defined beat kind", beat.cycle);
  if (beat.last != (beat.user == 2)) error("TLAST does not match a trailer beat", beat.cycle);

  // Header opens a packet
  if (beat.user == 1) {
    if (in_packet_) {
      error("header inside an open packet", beat.cycle);
      packets.push_back(current_);
    }
    current_ = Packet();
    current_.header = decode_header(beat.data);
    current_.first_cycle = beat.cycle;
    in_packet_ = true;
    upper_pending_zero_ = false;
    if (field(beat.data, 61, 3) != 0) error("header bits 63:61 not zero", beat.cycle);
    if (current_.header.beam_count < 1 || current_.header.beam_count > 4)
      error("header beam count out of range", beat.cycle);
    return;
  }

  if (!in_packet_) {
    error("beat outside a packet", beat.cycle);
    return;
  }

  // Sample beat carries two samples, earlier one low
  if (beat.user == 0) {
    for (unsigned half = 0; half < 2; half++) {
      uint32_t word = static_cast<uint32_t>(beat.data >> (32 * half));
      current_.i.push_back(static_cast<int16_t>(word & 0xFFFF));
      current_.q.push_back(static_cast<int16_t>(word >> 16));
    }
    return;
  }

  if (beat.user == 2) close_packet(beat);
}

void PacketParser::close_packet(const Beat& beat) {
  Packet& packet = current_;
  packet.trailer = decode_trailer(beat.data);
  packet.last_cycle = beat.cycle;
  const PacketTrailer& trailer = packet.trailer;
  const PacketHeader& header = packet.header;

  if (field(beat.data, 23, 9) != 0) error("trailer bits 31:23 not zero", beat.cycle);
  if (field(beat.data, 58, 6) != 0) error("trailer bits 63:58 not zero", beat.cycle);
  if (trailer.frame_index != header.frame_index) error("trailer frame index differs from header", beat.cycle);
  if (trailer.firing_index != header.firing_index)
    error("trailer firing index differs from header", beat.cycle);

  // Match the sample count against the beats received
  size_t received = packet.i.size();
  size_t count = trailer.sample_count;
  if ((count + 1) / 2 * 2 != received) {
    error("trailer count " + std::to_string(count) + " does not match " + std::to_string(received / 2) +
              " sample beats",
          beat.cycle);
  } else if (count & 1) {
    if (packet.i.back() != 0 || packet.q.back() != 0) error("upper half of the last odd beat not zero", beat.cycle);
    packet.i.pop_back();
    packet.q.pop_back();
  }

  size_t expected = size_t{header.beam_count} * header.samples_per_beam;
  if (!trailer.truncated && !trailer.aborted && count != expected)
    error("complete packet has " + std::to_string(count) + " samples, expected " + std::to_string(expected),
          beat.cycle);
  if (trailer.truncated && count >= expected) error("truncated packet is not short", beat.cycle);
  if (count > expected) error("packet longer than beams x samples", beat.cycle);

  packets.push_back(packet);
  in_packet_ = false;
}

// Parser self-check on hand-built packets
int packet_selftest() {
  int failures = 0;
  auto expect = [&](bool condition, const char* what) {
    if (!condition) {
      std::printf("packet selftest: %s\n", what);
      failures++;
    }
  };

  PacketHeader header{0x1234, 0x2A5, 0x7FF, 3, 5, 7};
  expect(decode_header(encode_header(header)).first_beam == 0x7FF, "header round trip");
  uint64_t raw = encode_header(header);
  expect((raw & 0xFFFF) == 0x1234 && ((raw >> 16) & 0x3FF) == 0x2A5 && ((raw >> 38) & 7) == 3 &&
             ((raw >> 41) & 0xFFF) == 5 && ((raw >> 53) & 0xFF) == 7,
         "header bit positions");

  // Build a good packet of 3 beams x 5 samples, odd count
  PacketParser parser;
  uint64_t cycle = 0;
  parser.push({encode_header(header), 1, false, cycle++});
  unsigned count = 15;
  for (unsigned s = 0; s < count; s += 2) {
    uint64_t low = (uint64_t(uint16_t(-(int)s)) << 16) | uint16_t(s);
    uint64_t high = 0;
    if (s + 1 < count) high = (uint64_t(uint16_t(-(int)(s + 1))) << 16) | uint16_t(s + 1);
    parser.push({low | (high << 32), 0, false, cycle++});
  }
  PacketTrailer trailer{};
  trailer.sample_count = count;
  trailer.frame_index = 0x1234;
  trailer.firing_index = 0x2A5;
  parser.push({encode_trailer(trailer), 2, true, cycle++});
  expect(parser.errors.empty(), "good packet raised an error");
  expect(parser.packets.size() == 1 && parser.packets[0].i.size() == 15, "good packet sample count");
  expect(parser.packets.size() == 1 && parser.packets[0].sample_i(2, 4) == 14 &&
             parser.packets[0].sample_q(1, 2) == -7,
         "beam interleave order");

  // Each fault must be caught
  struct Fault {
    const char* name;
    int kind;
  };
  const Fault faults[] = {{"missing trailer", 0},  {"wrong count", 1},       {"tlast on sample", 2},
                          {"tuser 11", 3},         {"trailer firing", 4},    {"short untruncated", 5},
                          {"nonzero odd upper", 6}, {"sample before header", 7}};
  for (const Fault& fault : faults) {
    PacketParser bad;
    cycle = 0;
    PacketHeader small{1, 2, 0, 1, 4, 0};
    if (fault.kind == 7) bad.push({0, 0, false, cycle++});
    bad.push({encode_header(small), 1, false, cycle++});
    unsigned samples = fault.kind == 5 ? 2 : (fault.kind == 6 ? 3 : 4);
    for (unsigned s = 0; s < samples; s += 2) {
      uint64_t data = 0x0001000100010001ull;
      if (fault.kind == 6 && s + 1 >= samples) data = 0x0005000500010001ull;
      bad.push({data, fault.kind == 3 ? 3u : 0u, fault.kind == 2, cycle++});
    }
    PacketTrailer tail{};
    tail.sample_count = fault.kind == 1 ? 3 : samples;
    tail.frame_index = 1;
    tail.firing_index = fault.kind == 4 ? 3 : 2;
    if (fault.kind == 0)
      bad.push({encode_header(small), 1, false, cycle++});
    else
      bad.push({encode_trailer(tail), 2, true, cycle++});
    if (bad.errors.empty()) {
      std::printf("packet selftest: fault '%s' not detected\n", fault.name);
      failures++;
    }
  }
  std::printf("packet selftest: %d failures\n", failures);
  return failures;
}

}  // namespace jbf
