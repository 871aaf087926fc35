// Scene accuracy against the double-precision model

#pragma once

#include <string>
#include <vector>

#include "../model/jbf_model.h"
#include "../model/jbf_packet.h"
#include "tb_env.h"

namespace tb {

// Figure of the requirement
constexpr double kSceneSnrDb = 70.0;

// One line and beam against the double-precision model with exact geometry
struct BeamError {
  double signal = 0.0;     // power of the double-precision model
  double word = 0.0;       // error power of the packet's output word, in its own format
  double word16 = 0.0;     // error power of the bit-exact model's 16-bit output word
  double unrounded = 0.0;  // error power of the bit-exact model before the output rounding
  size_t samples = 0;
  bool wide = false;  // the packet's word is the wide one
  double word_db() const;
  double word16_db() const;
  double unrounded_db() const;
  double rms() const;  // LSB
};

// Errors per beam of a packet's first count samples, beam-interleaved, in the packet's format
std::vector<BeamError> beam_errors(const jbf::LineResult& result, unsigned beams, const jbf::Packet& packet,
                                   size_t count);

// Whole-output SNR and the worst line and beam of a scene test, judged with the output word of the packets, and
// the 16-bit figures of the bit-exact model beside
class SceneJudge {
 public:
  explicit SceneJudge(std::string name) : name_(std::move(name)) {}
  void add(const std::string& where, const std::vector<BeamError>& beams);
  // Print the figures; with check, require 70 dB over the whole output (tag snr-whole) and on every line and beam
  // (tag snr-beam), each with the packets' output word
  void judge(Env& env, bool check) const;
  double whole_db() const;
  double whole16_db() const;

 private:
  struct Entry {
    std::string where;
    BeamError error;
  };
  std::string name_;
  std::vector<Entry> entries_;
};

}  // namespace tb
