// Scene accuracy against the double-precision model

#include "tb_judge.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace tb {

namespace {

double ratio_db(double signal, double noise) { return noise > 0.0 ? 10.0 * std::log10(signal / noise) : 999.0; }

}  // namespace

double BeamError::word_db() const { return ratio_db(signal, word); }

double BeamError::word16_db() const { return ratio_db(signal, word16); }

double BeamError::unrounded_db() const { return ratio_db(signal, unrounded); }

double BeamError::rms() const { return samples ? std::sqrt(signal / double(samples)) : 0.0; }

std::vector<BeamError> beam_errors(const jbf::LineResult& result, unsigned beams, const jbf::Packet& packet,
                                   size_t count) {
  std::vector<BeamError> out(beams);
  if (beams == 0) return out;
  count = std::min({count, packet.i.size(), packet.q.size(), result.ideal_i.size(), result.unrounded_i.size(),
                    result.i.size()});
  double units = packet.units();
  for (BeamError& beam : out) beam.wide = packet.wide();
  for (size_t k = 0; k < count; k++) {
    BeamError& beam = out[k % beams];
    double ideal_i = result.ideal_i[k];
    double ideal_q = result.ideal_q[k];
    beam.signal += ideal_i * ideal_i + ideal_q * ideal_q;

    // Output word of the packet's own format
    double error_i = packet.i[k] / units - ideal_i;
    double error_q = packet.q[k] / units - ideal_q;
    beam.word += error_i * error_i + error_q * error_q;

    // 16-bit word of the bit-exact model
    error_i = result.i[k] - ideal_i;
    error_q = result.q[k] - ideal_q;
    beam.word16 += error_i * error_i + error_q * error_q;

    // Bit-exact before the output rounding
    error_i = result.unrounded_i[k] - ideal_i;
    error_q = result.unrounded_q[k] - ideal_q;
    beam.unrounded += error_i * error_i + error_q * error_q;
    beam.samples++;
  }
  return out;
}

void SceneJudge::add(const std::string& where, const std::vector<BeamError>& beams) {
  for (size_t b = 0; b < beams.size(); b++)
    if (beams[b].samples > 0) entries_.push_back({where + " beam " + std::to_string(b), beams[b]});
}

double SceneJudge::whole_db() const {
  double signal = 0.0, word = 0.0;
  for (const Entry& entry : entries_) {
    signal += entry.error.signal;
    word += entry.error.word;
  }
  return ratio_db(signal, word);
}

double SceneJudge::whole16_db() const {
  double signal = 0.0, word = 0.0;
  for (const Entry& entry : entries_) {
    signal += entry.error.signal;
    word += entry.error.word16;
  }
  return ratio_db(signal, word);
}

void SceneJudge::judge(Env& env, bool check) const {
  const char* name = name_.c_str();
  const Entry* worst_unrounded = nullptr;
  const Entry* worst_word = nullptr;
  const Entry* worst_word16 = nullptr;
  size_t measured = 0, wide = 0;
  for (const Entry& entry : entries_) {
    if (entry.error.signal <= 0.0) continue;
    measured++;
    wide += entry.error.wide;
    if (!worst_unrounded || entry.error.unrounded_db() < worst_unrounded->error.unrounded_db()) worst_unrounded = &entry;
    if (!worst_word || entry.error.word_db() < worst_word->error.word_db()) worst_word = &entry;
    if (!worst_word16 || entry.error.word16_db() < worst_word16->error.word16_db()) worst_word16 = &entry;
  }
  const char* format = wide == 0 ? "16-bit" : (wide == measured ? "wide" : "mixed");
  double whole = whole_db();
  std::printf("%s: SNR against the double-precision model %.1f dB over the whole output with the %s word (%zu lines "
              "and beams, %zu with no signal)\n",
              name, whole, format, entries_.size(), entries_.size() - measured);
  if (worst_word)
    std::printf("%s: worst line and beam %.1f dB with the %s word (%s, %.0f LSB RMS)\n", name,
                worst_word->error.word_db(), format, worst_word->where.c_str(), worst_word->error.rms());
  if (worst_unrounded)
    std::printf("%s: 16-bit figures, not judged: %.1f dB over the whole output, worst line and beam %.1f dB before "
                "the output word (%s), %.1f dB with the 16-bit word (%s)\n",
                name, whole16_db(), worst_unrounded->error.unrounded_db(), worst_unrounded->where.c_str(),
                worst_word16->error.word16_db(), worst_word16->where.c_str());

  // Name every line and beam below the figure with its level
  for (const Entry& entry : entries_) {
    if (entry.error.signal <= 0.0 || entry.error.word_db() >= kSceneSnrDb) continue;
    std::printf("%s: %s %.1f dB with the %s word, %.1f dB before it, at %.0f LSB RMS\n", name, entry.where.c_str(),
                entry.error.word_db(), entry.error.wide ? "wide" : "16-bit", entry.error.unrounded_db(),
                entry.error.rms());
  }
  std::fflush(stdout);
  if (!check) return;

  env.expect(measured > 0, "no line and beam to measure the SNR on");
  env.expect_tagged("snr-whole", whole >= kSceneSnrDb, "SNR %.1f dB over the whole output, below %.0f dB", whole,
                    kSceneSnrDb);
  unsigned failed = 0;
  for (const Entry& entry : entries_) {
    if (entry.error.signal <= 0.0 || entry.error.word_db() >= kSceneSnrDb) continue;
    if (failed++ < 8)
      env.expect_tagged("snr-beam", false, "%s: SNR %.1f dB with the %s output word, below %.0f dB (%.0f LSB RMS)",
                        entry.where.c_str(), entry.error.word_db(), entry.error.wide ? "wide" : "16-bit", kSceneSnrDb,
                        entry.error.rms());
  }
  if (failed > 8)
    env.expect_tagged("snr-beam", false, "%u lines and beams below %.0f dB with the output word", failed, kSceneSnrDb);
}

}  // namespace tb
