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
  header.wide = field(data, 61, 1);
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
  trailer.clipped = field(data, 23, 1);
  trailer.wide = field(data, 24, 1);
  trailer.frame_index = field(data, 32, 16);
  trailer.firing_index = field(data, 48, 10);
  return trailer;
}

uint64_t encode_header(const PacketHeader& header) {
  return place(header.frame_index, 0, 16) | place(header.firing_index, 16, 10) |
         place(header.first_beam, 26, 12) | place(header.beam_count, 38, 3) |
         place(header.samples_per_beam, 41, 12) | place(header.dropped, 53, 8) | place(header.wide, 61, 1);
}

uint64_t encode_trailer(const PacketTrailer& trailer) {
  return place(trailer.sample_count, 0, 16) | place(trailer.truncated, 16, 1) |
         place(trailer.aborted, 17, 1) | place(trailer.lane_event, 18, 1) |
         place(trailer.out_of_window, 19, 1) | place(trailer.saturated, 20, 1) |
         place(trailer.acquired, 21, 1) | place(trailer.lag_range, 22, 1) | place(trailer.clipped, 23, 1) |
         place(trailer.wide, 24, 1) | place(trailer.frame_index, 32, 16) | place(trailer.firing_index, 48, 10);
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
    if (field(beat.data, 62, 2) != 0) error("header bits 63:62 not zero", beat.cycle);
    if (current_.header.beam_count < 1 || current_.header.beam_count > 4)
      error("header beam count out of range", beat.cycle);
    return;
  }

  if (!in_packet_) {
    error("beat outside a packet", beat.cycle);
    return;
  }

  // Wide sample beat carries one sample, I low
  if (beat.user == 0 && current_.header.wide) {
    current_.i.push_back(static_cast<int32_t>(static_cast<uint32_t>(beat.data)));
    current_.q.push_back(static_cast<int32_t>(static_cast<uint32_t>(beat.data >> 32)));
    return;
  }

  // 16-bit sample beat carries two samples, earlier one low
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

  if (field(beat.data, 25, 7) != 0) error("trailer bits 31:25 not zero", beat.cycle);
  if (trailer.wide != header.wide)
    error(std::string("trailer format ") + (trailer.wide ? "wide" : "16-bit") + " differs from header " +
              (header.wide ? "wide" : "16-bit"),
          beat.cycle);
  if (field(beat.data, 58, 6) != 0) error("trailer bits 63:58 not zero", beat.cycle);
  if (trailer.frame_index != header.frame_index) error("trailer frame index differs from header", beat.cycle);
  if (trailer.firing_index != header.firing_index)
    error("trailer firing index differs from header", beat.cycle);

  // Match the sample count against the beats received
  size_t received = packet.i.size();
  size_t count = trailer.sample_count;
  if (header.wide) {
    if (count != received)
      error("trailer count " + std::to_string(count) + " does not match " + std::to_string(received) +
                " wide sample beats",
            beat.cycle);
  } else if ((count + 1) / 2 * 2 != received) {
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

  PacketHeader header{0x1234, 0x2A5, 0x7FF, 3, 5, 7, false};
  expect(decode_header(encode_header(header)).first_beam == 0x7FF, "header round trip");
  uint64_t raw = encode_header(header);
  expect((raw & 0xFFFF) == 0x1234 && ((raw >> 16) & 0x3FF) == 0x2A5 && ((raw >> 38) & 7) == 3 &&
             ((raw >> 41) & 0xFFF) == 5 && ((raw >> 53) & 0xFF) == 7 && ((raw >> 61) & 1) == 0,
         "header bit positions");
  PacketHeader wide_header = header;
  wide_header.wide = true;
  expect(encode_header(wide_header) == (raw | (uint64_t{1} << 61)), "header wide bit position");
  expect(decode_header(encode_header(wide_header)).wide, "header wide round trip");
  PacketTrailer flags{};
  flags.clipped = true;
  expect(encode_trailer(flags) == (uint64_t{1} << 23) && decode_trailer(uint64_t{1} << 23).clipped,
         "trailer clipped bit position");
  flags = PacketTrailer{};
  flags.wide = true;
  expect(encode_trailer(flags) == (uint64_t{1} << 24) && decode_trailer(uint64_t{1} << 24).wide,
         "trailer wide bit position");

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
             parser.packets[0].sample_q(1, 2) == -7 && !parser.packets[0].wide(),
         "beam interleave order");

  // Build a good wide packet of 3 beams x 5 samples, one sample per beat, values past 16 bits
  PacketParser wide_parser;
  cycle = 0;
  wide_parser.push({encode_header(wide_header), 1, false, cycle++});
  for (unsigned s = 0; s < count; s++) {
    int32_t value_i = int32_t(s) * 70001 - 500000;
    int32_t value_q = -int32_t(s) * 1234567 + 3;
    wide_parser.push({uint64_t(uint32_t(value_i)) | (uint64_t(uint32_t(value_q)) << 32), 0, false, cycle++});
  }
  PacketTrailer wide_trailer = trailer;
  wide_trailer.wide = true;
  wide_parser.push({encode_trailer(wide_trailer), 2, true, cycle++});
  expect(wide_parser.errors.empty(), "good wide packet raised an error");
  expect(wide_parser.packets.size() == 1 && wide_parser.packets[0].i.size() == 15 && wide_parser.packets[0].wide(),
         "good wide packet sample count");
  expect(wide_parser.packets.size() == 1 && wide_parser.packets[0].sample_i(2, 4) == 14 * 70001 - 500000 &&
             wide_parser.packets[0].sample_q(1, 2) == -7 * 1234567 + 3,
         "wide beam interleave order and sign");

  // Each fault must be caught, in either format
  struct Fault {
    const char* name;
    int kind;
  };
  const Fault faults[] = {{"missing trailer", 0},  {"wrong count", 1},       {"tlast on sample", 2},
                          {"tuser 11", 3},         {"trailer firing", 4},    {"short untruncated", 5},
                          {"nonzero odd upper", 6}, {"sample before header", 7}, {"trailer format", 8},
                          {"header bit 62", 9},    {"trailer bit 25", 10}};
  for (bool wide : {false, true}) {
    for (const Fault& fault : faults) {
      // An odd count has no padding in the wide format
      if (wide && fault.kind == 6) continue;
      PacketParser bad;
      cycle = 0;
      PacketHeader small{1, 2, 0, 1, 4, 0, wide};
      if (fault.kind == 7) bad.push({0, 0, false, cycle++});
      uint64_t head = encode_header(small);
      if (fault.kind == 9) head |= uint64_t{1} << 62;
      bad.push({head, 1, false, cycle++});
      unsigned samples = fault.kind == 5 ? 2 : (fault.kind == 6 ? 3 : 4);
      unsigned per_beat = wide ? 1 : 2;
      for (unsigned s = 0; s < samples; s += per_beat) {
        uint64_t data = 0x0001000100010001ull;
        if (fault.kind == 6 && s + 1 >= samples) data = 0x0005000500010001ull;
        bad.push({data, fault.kind == 3 ? 3u : 0u, fault.kind == 2, cycle++});
      }
      PacketTrailer tail{};
      tail.sample_count = fault.kind == 1 ? 3 : samples;
      tail.frame_index = 1;
      tail.firing_index = fault.kind == 4 ? 3 : 2;
      tail.wide = fault.kind == 8 ? !wide : wide;
      uint64_t tail_data = encode_trailer(tail);
      if (fault.kind == 10) tail_data |= uint64_t{1} << 25;
      if (fault.kind == 0)
        bad.push({encode_header(small), 1, false, cycle++});
      else
        bad.push({tail_data, 2, true, cycle++});
      if (bad.errors.empty()) {
        std::printf("packet selftest: fault '%s' not detected in the %s format\n", fault.name,
                    wide ? "wide" : "16-bit");
        failures++;
      }
    }
  }
  std::printf("packet selftest: %d failures\n", failures);
  return failures;
}

}  // namespace jbf
