// Register programming through the header

#include "tb_program.h"

#include "../../sw/jbf_regs.h"

namespace tb {

uint32_t scan_word0(const jbf::ScanEntry& entry) {
  return JBF_FIELD(JBF_SCAN_BEAMS_M1, entry.beams - 1) | JBF_FIELD(JBF_SCAN_MLA_SPACING, entry.mla_spacing) |
         JBF_FIELD(JBF_SCAN_DEPTH, entry.depth) | JBF_FIELD(JBF_SCAN_PATTERN, entry.pattern);
}

uint32_t scan_word1(const jbf::ScanEntry& entry) {
  return JBF_FIELD(JBF_SCAN_PRI, entry.pri) | JBF_FIELD(JBF_SCAN_TX_ANGLE, uint32_t(entry.tx_angle) & 0x1FF);
}

uint32_t firing_word(const jbf::FiringEntry& entry) {
  return JBF_FIELD(JBF_FIRING_MODE, entry.mode) | JBF_FIELD(JBF_FIRING_SCAN_INDEX, entry.scan_index) |
         JBF_FIELD(JBF_FIRING_ORIGIN, uint32_t(entry.origin) & 0x3FF) |
         JBF_FIELD(JBF_FIRING_ANGLE, uint32_t(entry.angle) & 0x1FF) | JBF_FIELD(JBF_FIRING_FOCUS, entry.focus);
}

void program_config(Env& env, const jbf::Config& config) {
  // Scan registers
  env.write(JBF_FIRING_COUNT, JBF_FIELD(JBF_FIRING_COUNT, config.firing_count));
  env.write(JBF_ARRAY, JBF_FIELD(JBF_ARRAY_TYPE, config.array_type) | JBF_FIELD(JBF_ARRAY_LAST, config.element_last));
  env.write(JBF_CURVE_RADIUS, JBF_FIELD(JBF_CURVE_RADIUS, config.curve_radius));
  env.write(JBF_NCO_STEP, JBF_FIELD(JBF_NCO_STEP, config.nco_step));
  env.write(JBF_DEMOD, JBF_FIELD(JBF_DEMOD_DC_SHIFT, config.dc_shift));
  env.write(JBF_APOD, JBF_FIELD(JBF_APOD_FNUMBER, config.fnumber) | JBF_FIELD(JBF_APOD_WINDOW, config.window) |
                          JBF_FIELD(JBF_APOD_TUKEY, config.tukey_taper));
  env.write(JBF_APOD_COS, JBF_FIELD(JBF_APOD_COS, config.cos_limit));
  env.write(JBF_READ_LAG, JBF_FIELD(JBF_READ_LAG, config.read_lag));
  env.write(JBF_SYS_OFFSET, JBF_FIELD(JBF_SYS_OFFSET, config.sys_offset));
  env.write(JBF_POST, JBF_FIELD(JBF_POST_DECIM, config.decim_log2) | JBF_FIELD(JBF_POST_WIDE, config.out_wide) |
                          JBF_FIELD(JBF_POST_GAIN, config.out_gain));
  env.write(JBF_TX_APERTURE, JBF_FIELD(JBF_TX_APERTURE, config.tx_aperture));

  // Pulse patterns
  for (unsigned p = 0; p < JBF_PATTERN_COUNT; p++) {
    const jbf::Pattern& pattern = config.pattern[p];
    uint32_t low = 0;
    uint32_t high = 0;
    for (unsigned h = 0; h < 16; h++) {
      low |= (uint32_t(pattern.level[h]) << JBF_PATTERN_LEVEL_SHIFT(h)) & JBF_PATTERN_LEVEL_MASK(h);
      high |= (uint32_t(pattern.level[h + 16]) << JBF_PATTERN_LEVEL_SHIFT(h)) & JBF_PATTERN_LEVEL_MASK(h);
    }
    env.write(JBF_PATTERN_LO(p), low);
    env.write(JBF_PATTERN_HI(p), high);
    env.write(JBF_PATTERN_TIME(p), JBF_FIELD(JBF_PATTERN_TIME_LENGTH, pattern.length) |
                                       JBF_FIELD(JBF_PATTERN_TIME_HALF_CYCLE, pattern.half_cycle));
    env.write(JBF_PATTERN_CENTROID(p), JBF_FIELD(JBF_PATTERN_CENTROID, pattern.centroid));
  }

  // Channel map, dead mask and gain trim
  for (unsigned w = 0; w < JBF_CHAN_MAP_WORDS; w++) {
    uint32_t word = 0;
    for (unsigned j = 0; j < 4; j++)
      word |= (uint32_t(config.channel_map[4 * w + j]) << JBF_CHAN_MAP_SLOT_SHIFT(j)) & JBF_CHAN_MAP_SLOT_MASK(j);
    env.write(JBF_CHAN_MAP(w), word);
  }
  for (unsigned w = 0; w < JBF_DEAD_MASK_WORDS; w++) {
    uint32_t word = 0;
    for (unsigned j = 0; j < 32; j++) word |= uint32_t(config.dead[32 * w + j]) << j;
    env.write(JBF_DEAD_MASK(w), word);
  }
  for (unsigned w = 0; w < JBF_GAIN_TRIM_WORDS; w++)
    env.write(JBF_GAIN_TRIM(w), JBF_FIELD(JBF_GAIN_TRIM_EVEN, config.gain_trim[2 * w]) |
                                    JBF_FIELD(JBF_GAIN_TRIM_ODD, config.gain_trim[2 * w + 1]));

  // Element positions, whole fine units and 1/64
  for (unsigned e = 0; e < JBF_ELEMENTS; e++) {
    env.write(JBF_ELEMENT_X(e), JBF_FIELD(JBF_ELEMENT_POS, uint32_t(config.element_x[e])) |
                                    JBF_FIELD(JBF_ELEMENT_FRAC, uint32_t(config.element_x_frac[e])));
    env.write(JBF_ELEMENT_Z(e), JBF_FIELD(JBF_ELEMENT_POS, uint32_t(config.element_z[e])) |
                                    JBF_FIELD(JBF_ELEMENT_FRAC, uint32_t(config.element_z_frac[e])));
  }

  // Scan and firing tables
  for (unsigned s = 0; s < JBF_SCAN_ENTRIES; s++) {
    env.write(JBF_SCAN_WORD0(s), scan_word0(config.scan[s]));
    env.write(JBF_SCAN_WORD1(s), scan_word1(config.scan[s]));
  }
  for (size_t f = 0; f < config.firing.size(); f++) {
    bool slverr = env.write(JBF_FIRING(f), firing_word(config.firing[f]));
    env.expect(!slverr, "firing table write %zu raised PSLVERR", f);
  }
}

// Swap while idle and wait for the copy-back
void swap_now(Env& env) {
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  env.run_until(
      [&] {
        uint32_t status = env.read(JBF_STATUS);
        return (status & (JBF_STATUS_SWAP_PENDING_MASK | JBF_STATUS_COPY_BUSY_MASK)) == 0;
      },
      20000, "swap and copy-back");
}

void wait_acquired(Env& env, uint64_t limit) {
  env.run_until([&] { return (env.read(JBF_STATUS) & JBF_STATUS_ACQUIRED_MASK) != 0; }, limit, "acquisition");
}

}  // namespace tb
