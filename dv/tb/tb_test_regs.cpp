// Register tests through the top

#include <set>
#include <vector>

#include "../../sw/jbf_regs.h"
#include "tb_program.h"
#include "tb_tests.h"

namespace tb {

namespace {

// Bits that Registers gives for the clamp flag and the wide format
static_assert(JBF_ERR_CLIPPED_MASK == 1u << 11, "ERR.CLIPPED is bit 11");
static_assert(JBF_ERR_ALL_MASK == 0xFFFu && JBF_IRQ_EN_MASK == 0xFFFu, "ERR and IRQ_EN hold bits 11:0");
static_assert(JBF_POST_WIDE_MASK == 1u << 8, "POST.WIDE is bit 8");

struct Register {
  const char* name;
  uint32_t address;
  uint32_t reset;
  uint32_t writable;
};

std::vector<Register> scan_registers() {
  std::vector<Register> list = {
      {"FIRING_COUNT", JBF_FIRING_COUNT, JBF_FIRING_COUNT_RESET, JBF_FIRING_COUNT_MASK},
      {"ARRAY", JBF_ARRAY, JBF_ARRAY_RESET, JBF_ARRAY_TYPE_MASK | JBF_ARRAY_LAST_MASK},
      {"CURVE_RADIUS", JBF_CURVE_RADIUS, 0, JBF_CURVE_RADIUS_MASK},
      {"NCO_STEP", JBF_NCO_STEP, 0, JBF_NCO_STEP_MASK},
      {"DEMOD", JBF_DEMOD, 0, JBF_DEMOD_DC_SHIFT_MASK},
      {"APOD", JBF_APOD, JBF_APOD_RESET, JBF_APOD_FNUMBER_MASK | JBF_APOD_WINDOW_MASK | JBF_APOD_TUKEY_MASK},
      {"APOD_COS", JBF_APOD_COS, 0, JBF_APOD_COS_MASK},
      {"READ_LAG", JBF_READ_LAG, 0, JBF_READ_LAG_MASK},
      {"SYS_OFFSET", JBF_SYS_OFFSET, 0, JBF_SYS_OFFSET_MASK},
      {"POST", JBF_POST, JBF_POST_RESET, JBF_POST_DECIM_MASK | JBF_POST_WIDE_MASK | JBF_POST_GAIN_MASK},
      {"TX_APERTURE", JBF_TX_APERTURE, 0, JBF_TX_APERTURE_MASK},
  };
  for (unsigned p = 0; p < JBF_PATTERN_COUNT; p++) {
    list.push_back({"PATTERN_LO", JBF_PATTERN_LO(p), 0, 0xFFFFFFFFu});
    list.push_back({"PATTERN_HI", JBF_PATTERN_HI(p), 0, 0xFFFFFFFFu});
    list.push_back(
        {"PATTERN_TIME", JBF_PATTERN_TIME(p), 0, JBF_PATTERN_TIME_LENGTH_MASK | JBF_PATTERN_TIME_HALF_CYCLE_MASK});
    list.push_back({"PATTERN_CENTROID", JBF_PATTERN_CENTROID(p), 0, JBF_PATTERN_CENTROID_MASK});
  }
  for (unsigned w = 0; w < JBF_CHAN_MAP_WORDS; w++)
    list.push_back({"CHAN_MAP", JBF_CHAN_MAP(w), JBF_CHAN_MAP_RESET(w), 0x7F7F7F7Fu});
  for (unsigned w = 0; w < JBF_DEAD_MASK_WORDS; w++) list.push_back({"DEAD_MASK", JBF_DEAD_MASK(w), 0, 0xFFFFFFFFu});
  for (unsigned w = 0; w < JBF_GAIN_TRIM_WORDS; w++)
    list.push_back(
        {"GAIN_TRIM", JBF_GAIN_TRIM(w), JBF_GAIN_TRIM_RESET, JBF_GAIN_TRIM_EVEN_MASK | JBF_GAIN_TRIM_ODD_MASK});
  for (unsigned e = 0; e < JBF_ELEMENTS; e++) {
    list.push_back({"ELEMENT_X", JBF_ELEMENT_X(e), 0, JBF_ELEMENT_POS_MASK | JBF_ELEMENT_FRAC_MASK});
    list.push_back({"ELEMENT_Z", JBF_ELEMENT_Z(e), 0, JBF_ELEMENT_POS_MASK | JBF_ELEMENT_FRAC_MASK});
  }
  for (unsigned s = 0; s < JBF_SCAN_ENTRIES; s++) {
    list.push_back({"SCAN_WORD0", JBF_SCAN_WORD0(s), 0,
                    JBF_SCAN_BEAMS_M1_MASK | JBF_SCAN_MLA_SPACING_MASK | JBF_SCAN_DEPTH_MASK | JBF_SCAN_PATTERN_MASK});
    list.push_back({"SCAN_WORD1", JBF_SCAN_WORD1(s), 0, JBF_SCAN_PRI_MASK | JBF_SCAN_TX_ANGLE_MASK});
  }
  return list;
}

const uint32_t kUnmapped[] = {0x0038, 0x003C, 0x00FC, 0x012C, 0x013C, 0x0180, 0x01FC,
                              0x0290, 0x02FC, 0x0880, 0x0FFC, 0x2000, 0x8000, 0xFFFC};

void check_read(Env& env, const char* name, uint32_t address, uint32_t expected) {
  bool slverr = false;
  uint32_t value = env.read(address, &slverr);
  env.expect(value == expected, "%s at 0x%04X reads 0x%08X, expected 0x%08X", name, address, value, expected);
  env.expect(!slverr, "%s at 0x%04X read raised PSLVERR", name, address);
}

void silence_lanes(Env& env) {
  for (int lane = 0; lane < kLanes; lane++) env.frontends.lanes[lane].present = false;
}

// Start every lane on one global frame shortly after now
void start_lanes(Env& env, int64_t frames_ahead) {
  int64_t start = int64_t(env.now / kFrameTicks) + frames_ahead;
  for (int lane = 0; lane < kLanes; lane++) {
    env.frontends.lanes[lane].present = true;
    env.frontends.lanes[lane].first_frame = start;
  }
}

// Bits that a write with these byte strobes reaches
uint32_t strobed_bits(unsigned strobe) {
  uint32_t bits = 0;
  for (unsigned byte = 0; byte < 4; byte++)
    if (strobe & (1u << byte)) bits |= 0xFFu << (8 * byte);
  return bits;
}

// Spread an address over the word, so that neighbouring registers differ in every field
uint32_t scramble(uint32_t address, uint32_t salt) {
  uint32_t value = address * 0x9E3779B1u + salt * 0x85EBCA77u + 0x165667B1u;
  value ^= value >> 15;
  value *= 0x2C1B3C6Du;
  value ^= value >> 12;
  value *= 0x297A2D39u;
  value ^= value >> 15;
  return value;
}

void check_lane_up(Env& env, uint32_t expected, const char* when) {
  uint32_t up = JBF_FIELD_GET(JBF_STATUS_LANE_UP, env.read(JBF_STATUS));
  env.expect(up == expected, "STATUS.LANE_UP 0x%02X %s, expected 0x%02X", up, when, expected);
}

// Clear ACQ_COUNT, request an acquisition and wait for it to complete
void reacquire(Env& env, const char* what) {
  env.write(JBF_ACQ_COUNT, 0);
  env.write(JBF_CMD, JBF_CMD_REACQUIRE_MASK);
  check_read(env, "CMD after REACQUIRE", JBF_CMD, 0);
  env.run_until([&] { return env.read(JBF_ACQ_COUNT) != 0; }, 4000, what);
  env.cycle(64);
  check_read(env, "ACQ_COUNT", JBF_ACQ_COUNT, 1);
  env.expect((env.read(JBF_STATUS) & JBF_STATUS_ACQUIRED_MASK) != 0, "STATUS.ACQUIRED low after %s", what);
}

}  // namespace

void test_regs_reset(Env& env, const Args&) {
  silence_lanes(env);
  env.power_on_reset();

  // Control block first: LANE_SILENT may rise 1,024 cycles after reset
  std::printf("regs_reset: control registers\n");
  check_read(env, "ID", JBF_ID, JBF_ID_VALUE);
  uint32_t id = env.read(JBF_ID);
  env.expect((id & JBF_ID_BLOCK_MASK) >> JBF_ID_BLOCK_SHIFT == 0x4A4246u, "ID.BLOCK 0x%06X, expected JBF", id >> 8);
  env.expect((id & JBF_ID_MAJOR_MASK) >> JBF_ID_MAJOR_SHIFT == 1u && (id & JBF_ID_MINOR_MASK) >> JBF_ID_MINOR_SHIFT == 0u,
             "ID version %u.%u, expected 1.0", (id >> 4) & 0xFu, id & 0xFu);
  check_read(env, "CTRL", JBF_CTRL, JBF_CTRL_RESET);
  check_read(env, "CMD", JBF_CMD, 0);
  check_read(env, "STATUS", JBF_STATUS, 0);
  check_read(env, "ERR", JBF_ERR, 0);
  check_read(env, "IRQ_EN", JBF_IRQ_EN, JBF_IRQ_EN_RESET);
  check_read(env, "LANE_ERR", JBF_LANE_ERR, 0);
  check_read(env, "LANE_SILENT", JBF_LANE_SILENT, 0);
  check_read(env, "LANE_EN", JBF_LANE_EN, JBF_LANE_EN_RESET);
  check_read(env, "POSITION", JBF_POSITION, 0);
  check_read(env, "OOW_COUNT", JBF_OOW_COUNT, 0);
  check_read(env, "DROP_COUNT", JBF_DROP_COUNT, 0);
  check_read(env, "TRUNC_COUNT", JBF_TRUNC_COUNT, 0);
  check_read(env, "ACQ_COUNT", JBF_ACQ_COUNT, 0);
  env.expect(!env.top->irq, "irq high after reset");

  std::printf("regs_reset: scan registers and scan table\n");
  for (const Register& reg : scan_registers()) check_read(env, reg.name, reg.address, reg.reset);
  env.expect(!env.top->axis_tvalid, "TVALID high with nothing scanned");
  env.expect(!env.pulses_active(), "pulser active after reset");
}

void test_regs_access(Env& env, const Args&) {
  silence_lanes(env);
  env.power_on_reset();

  // Writable bits and reserved bits of every scan register
  std::printf("regs_access: writable fields\n");
  std::vector<Register> list = scan_registers();
  for (const Register& reg : list) {
    env.write(reg.address, 0xFFFFFFFFu);
    check_read(env, reg.name, reg.address, reg.writable);
    env.write(reg.address, 0x5A5A5A5Au);
    check_read(env, reg.name, reg.address, 0x5A5A5A5Au & reg.writable);
    env.write(reg.address, reg.reset);
  }
  env.write(JBF_CTRL, 0xFFFFFFFEu);
  check_read(env, "CTRL", JBF_CTRL, JBF_CTRL_FREEZE_MASK | JBF_CTRL_TRIG_EXT_MASK);
  env.write(JBF_CTRL, 0);
  env.write(JBF_IRQ_EN, 0xFFFFFFFFu);
  check_read(env, "IRQ_EN", JBF_IRQ_EN, JBF_IRQ_EN_MASK);
  env.write(JBF_IRQ_EN, JBF_ERR_CLIPPED_MASK, 0x2);
  check_read(env, "IRQ_EN", JBF_IRQ_EN, JBF_ERR_CLIPPED_MASK | (JBF_IRQ_EN_MASK & 0xFFu));
  env.write(JBF_IRQ_EN, 0);
  env.write(JBF_ERR, ~JBF_ERR_ALL_MASK);
  uint32_t reserved = env.read(JBF_ERR) & ~JBF_ERR_ALL_MASK;
  env.expect(reserved == 0, "ERR bits 31:12 read 0x%08X", reserved);

  // POST.WIDE alone and by byte strobe
  std::printf("regs_access: POST.WIDE\n");
  env.write(JBF_POST, JBF_POST_RESET | JBF_POST_WIDE_MASK);
  check_read(env, "POST", JBF_POST, JBF_POST_RESET | JBF_POST_WIDE_MASK);
  env.write(JBF_POST, 0, 0xD);
  check_read(env, "POST", JBF_POST, JBF_POST_WIDE_MASK);
  env.write(JBF_POST, 0, 0x2);
  check_read(env, "POST", JBF_POST, 0);
  env.write(JBF_POST, JBF_POST_RESET);
  env.write(JBF_LANE_EN, 0xFFFFFF00u);
  check_read(env, "LANE_EN", JBF_LANE_EN, 0);
  env.write(JBF_LANE_EN, 0xFFu);
  env.write(JBF_CMD, 0xFFFFFFF0u);
  check_read(env, "CMD", JBF_CMD, 0);

  // Read-only registers ignore writes and complete without error
  std::printf("regs_access: read-only registers\n");
  const uint32_t read_only[] = {JBF_ID, JBF_STATUS, JBF_POSITION};
  for (uint32_t address : read_only) {
    uint32_t before = env.read(address);
    bool slverr = env.write(address, ~before);
    env.expect(!slverr, "write to read-only 0x%04X raised PSLVERR", address);
    check_read(env, "read-only", address, before);
  }

  // Address bits 1:0 are ignored
  std::printf("regs_access: byte address bits\n");
  for (uint32_t offset = 1; offset < 4; offset++) check_read(env, "ID", JBF_ID + offset, JBF_ID_VALUE);
  env.write(JBF_IRQ_EN + 2, 0x155);
  check_read(env, "IRQ_EN", JBF_IRQ_EN, 0x155);
  env.write(JBF_IRQ_EN, 0);

  // Unmapped addresses
  std::printf("regs_access: unmapped addresses\n");
  env.write(JBF_TX_APERTURE, 0x12345);
  env.write(JBF_PATTERN_LO(3), 0xCAFEF00Du);
  env.write(JBF_SCAN_WORD1(15), 0x00ABCDEFu & (JBF_SCAN_PRI_MASK | JBF_SCAN_TX_ANGLE_MASK));
  for (uint32_t address : kUnmapped) {
    bool slverr = false;
    uint32_t value = env.read(address, &slverr);
    env.expect(slverr, "read of unmapped 0x%04X completed without PSLVERR", address);
    env.expect(value == 0, "read of unmapped 0x%04X returned 0x%08X", address, value);
    slverr = env.write(address, 0xFFFFFFFFu);
    env.expect(slverr, "write to unmapped 0x%04X completed without PSLVERR", address);
  }
  check_read(env, "TX_APERTURE", JBF_TX_APERTURE, 0x12345);
  check_read(env, "PATTERN_LO", JBF_PATTERN_LO(3), 0xCAFEF00Du);
  check_read(env, "PATTERN_CENTROID", JBF_PATTERN_CENTROID(3), 0);
  check_read(env, "SCAN_WORD1", JBF_SCAN_WORD1(15), 0x00ABCDEFu & (JBF_SCAN_PRI_MASK | JBF_SCAN_TX_ANGLE_MASK));
  check_read(env, "CTRL", JBF_CTRL, 0);
  check_read(env, "IRQ_EN", JBF_IRQ_EN, 0);

  // Firing table: full writes, no aliasing, partial strobes refused
  std::printf("regs_access: firing table strobes\n");
  const unsigned entries[] = {0, 1, 255, 256, 511, 767, 1023};
  for (unsigned f : entries) {
    bool slverr = env.write(JBF_FIRING(f), 0x9E3779B9u * (f + 1));
    env.expect(!slverr, "full write to firing entry %u raised PSLVERR", f);
  }
  for (unsigned f : entries) check_read(env, "FIRING", JBF_FIRING(f), 0x9E3779B9u * (f + 1));
  const unsigned partial[] = {0x0, 0x1, 0x3, 0x7, 0xE, 0x8, 0x5};
  for (unsigned strobe : partial) {
    bool slverr = env.write(JBF_FIRING(256), 0x0F0F0F0Fu, strobe);
    env.expect(slverr, "firing write with strobes 0x%X completed without PSLVERR", strobe);
    check_read(env, "FIRING", JBF_FIRING(256), 0x9E3779B9u * 257);
  }

  // Sticky flags: acquire with lane 3 silent, then clear bit by bit
  std::printf("regs_access: sticky flags and interrupt\n");
  // Fresh acquisition, so that flags from the silent start are cleared first
  start_lanes(env, 2);
  env.frontends.lanes[3].present = false;
  env.write(JBF_CMD, JBF_CMD_REACQUIRE_MASK);
  env.write(JBF_LANE_SILENT, 0xFF);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  env.write(JBF_ACQ_COUNT, 0);
  env.run_until([&] { return (env.read(JBF_LANE_SILENT) & 0x08) != 0; }, 4000, "lane 3 silent flag");
  wait_acquired(env, 4000);
  uint32_t err = env.read(JBF_ERR);
  env.expect((err & (JBF_ERR_ACQUIRED_MASK | JBF_ERR_SILENT_MASK)) == (JBF_ERR_ACQUIRED_MASK | JBF_ERR_SILENT_MASK),
             "ERR 0x%03X lacks ACQUIRED and SILENT", err);
  check_read(env, "LANE_SILENT", JBF_LANE_SILENT, 0x08);
  check_read(env, "ACQ_COUNT", JBF_ACQ_COUNT, 1);
  uint32_t status = env.read(JBF_STATUS);
  env.expect(JBF_FIELD_GET(JBF_STATUS_LANE_UP, status) == 0xF7, "STATUS.LANE_UP 0x%02X, expected 0xF7",
             JBF_FIELD_GET(JBF_STATUS_LANE_UP, status));
  env.expect(!env.top->irq, "irq high with IRQ_EN clear");

  env.write(JBF_IRQ_EN, JBF_ERR_SILENT_MASK);
  env.cycle(2);
  env.expect(env.top->irq, "irq low with SILENT set and enabled");
  env.write(JBF_ERR, 0);
  check_read(env, "ERR", JBF_ERR, err);
  env.write(JBF_ERR, JBF_ERR_ACQUIRED_MASK);
  check_read(env, "ERR", JBF_ERR, err & ~JBF_ERR_ACQUIRED_MASK);
  env.expect(env.top->irq, "irq fell when an unrelated flag was cleared");
  env.write(JBF_ERR, JBF_ERR_SILENT_MASK);
  check_read(env, "ERR", JBF_ERR, err & ~(JBF_ERR_ACQUIRED_MASK | JBF_ERR_SILENT_MASK));
  env.cycle(2);
  env.expect(!env.top->irq, "irq high after its flag was cleared");
  env.write(JBF_LANE_SILENT, 0x01);
  check_read(env, "LANE_SILENT", JBF_LANE_SILENT, 0x08);
  env.write(JBF_LANE_SILENT, 0x08);
  check_read(env, "LANE_SILENT", JBF_LANE_SILENT, 0);
  env.write(JBF_ACQ_COUNT, 0);
  check_read(env, "ACQ_COUNT", JBF_ACQ_COUNT, 0);

  // Lane error on lane 5: its index jumps one frame ahead
  std::printf("regs_access: lane error flags\n");
  env.write(JBF_LANE_ERR, 0xFFFFFFFFu);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  env.frontends.lanes[5].index_shift = 1;
  env.cycle(400);
  // Lane 3 is left out, so its bits are not judged here
  uint32_t lane_err = env.read(JBF_LANE_ERR);
  uint32_t lane3 = 0x01010101u << 3;
  env.expect((lane_err & ~lane3) == (1u << (JBF_LANE_ERR_MISSING_SHIFT + 5)),
             "LANE_ERR 0x%08X, expected MISSING on lane 5", lane_err);
  err = env.read(JBF_ERR);
  env.expect((err & JBF_ERR_LANE_MASK) != 0, "ERR.LANE not raised by a lane error");
  env.write(JBF_IRQ_EN, JBF_ERR_LANE_MASK);
  env.cycle(2);
  env.expect(env.top->irq, "irq low with LANE set and enabled");
  env.write(JBF_LANE_ERR, lane_err);
  check_read(env, "LANE_ERR", JBF_LANE_ERR, 0);
  env.write(JBF_ERR, JBF_ERR_LANE_MASK);
  check_read(env, "ERR", JBF_ERR, err & ~JBF_ERR_LANE_MASK);
  env.cycle(2);
  env.expect(!env.top->irq, "irq high after LANE was cleared");

  // Re-acquisition on command
  std::printf("regs_access: reacquire\n");
  env.write(JBF_IRQ_EN, JBF_ERR_ACQUIRED_MASK);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  env.write(JBF_CMD, JBF_CMD_REACQUIRE_MASK);
  env.run_until([&] { return env.read(JBF_ACQ_COUNT) == 1; }, 4000, "ACQ_COUNT after REACQUIRE");
  env.cycle(2);
  env.expect((env.read(JBF_ERR) & JBF_ERR_ACQUIRED_MASK) != 0, "ERR.ACQUIRED not raised by REACQUIRE");
  env.expect(env.top->irq, "irq low after REACQUIRE with ACQUIRED enabled");
  env.expect((env.read(JBF_STATUS) & JBF_STATUS_ACQUIRED_MASK) != 0, "STATUS.ACQUIRED low after REACQUIRE");
}

void test_regs_fields(Env& env, const Args&) {
  silence_lanes(env);
  env.power_on_reset();

  // Give every scan register and table word its own value before reading any back
  std::printf("regs_fields: own value in every register and table word\n");
  std::vector<Register> list = scan_registers();
  for (unsigned f = 0; f < JBF_FIRING_ENTRIES; f++) list.push_back({"FIRING", JBF_FIRING(f), 0, 0xFFFFFFFFu});
  std::vector<uint32_t> values;
  std::set<uint32_t> taken;
  for (const Register& reg : list) {
    uint32_t salt = 0;
    uint32_t value = scramble(reg.address, salt);
    while (taken.count(value & reg.writable)) value = scramble(reg.address, ++salt);
    taken.insert(value & reg.writable);
    values.push_back(value);
  }
  for (size_t k = 0; k < list.size(); k++) {
    bool slverr = env.write(list[k].address, values[k]);
    env.expect(!slverr, "%s at 0x%04X write raised PSLVERR", list[k].name, list[k].address);
  }
  for (size_t k = 0; k < list.size(); k++) check_read(env, list[k].name, list[k].address, values[k] & list[k].writable);
  for (const Register& reg : list) env.write(reg.address, reg.reset);

  // Write data to every counter, which must keep none of it
  std::printf("regs_fields: counters ignore write data\n");
  const Register counters[] = {{"OOW_COUNT", JBF_OOW_COUNT, 0, 0},
                               {"DROP_COUNT", JBF_DROP_COUNT, 0, 0},
                               {"TRUNC_COUNT", JBF_TRUNC_COUNT, 0, 0},
                               {"ACQ_COUNT", JBF_ACQ_COUNT, 0, 0}};
  for (const Register& counter : counters) {
    for (unsigned strobe : {0xFu, 0x1u, 0x8u}) {
      bool slverr = env.write(counter.address, 0xFFFFFFFFu, strobe);
      env.expect(!slverr, "%s write with strobes 0x%X raised PSLVERR", counter.name, strobe);
      check_read(env, counter.name, counter.address, 0);
    }
  }

  // Acquire with lane 6 disabled: it sends frames but is neither waited for nor taken
  std::printf("regs_fields: LANE_EN leaves lane 6 out of the acquisition\n");
  const int lane = 6;
  const uint32_t all_lanes = JBF_LANE_EN_MASK >> JBF_LANE_EN_SHIFT;
  const uint32_t without_lane = all_lanes & ~(1u << lane);
  env.write(JBF_LANE_EN, JBF_FIELD(JBF_LANE_EN, without_lane));
  check_read(env, "LANE_EN", JBF_LANE_EN, JBF_FIELD(JBF_LANE_EN, without_lane));
  env.write(JBF_LANE_ERR, 0xFFFFFFFFu);
  env.write(JBF_LANE_SILENT, JBF_LANE_SILENT_MASK);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  start_lanes(env, 2);
  reacquire(env, "acquisition without lane 6");
  check_lane_up(env, without_lane, "with lane 6 disabled");
  uint32_t err = env.read(JBF_ERR);
  env.expect((err & JBF_ERR_ACQUIRED_MASK) != 0, "ERR.ACQUIRED not raised, ERR 0x%03X", err);
  env.expect((err & JBF_ERR_SILENT_MASK) == 0, "ERR.SILENT raised by a disabled lane, ERR 0x%03X", err);
  check_read(env, "LANE_SILENT", JBF_LANE_SILENT, 0);

  // Keep lane 6 sending past a full FIFO: a disabled lane drops its frames and raises nothing
  env.cycle(600);
  check_read(env, "LANE_ERR", JBF_LANE_ERR, 0);
  env.expect((env.read(JBF_ERR) & JBF_ERR_LANE_MASK) == 0, "ERR.LANE raised with lane 6 disabled");

  // Enable lane 6 without an acquisition: nothing changes until the next one
  std::printf("regs_fields: LANE_EN changes wait for the next acquisition\n");
  env.write(JBF_LANE_EN, JBF_FIELD(JBF_LANE_EN, all_lanes));
  env.cycle(600);
  check_lane_up(env, without_lane, "after enabling lane 6 without an acquisition");
  check_read(env, "LANE_ERR", JBF_LANE_ERR, 0);
  reacquire(env, "acquisition with lane 6");
  check_lane_up(env, all_lanes, "with lane 6 enabled");

  // Disable lane 6 while it is up: it stays up until the next acquisition
  env.write(JBF_LANE_EN, JBF_FIELD(JBF_LANE_EN, without_lane));
  env.cycle(600);
  check_lane_up(env, all_lanes, "after disabling lane 6 without an acquisition");
  reacquire(env, "second acquisition without lane 6");
  check_lane_up(env, without_lane, "with lane 6 disabled again");
  env.write(JBF_LANE_EN, JBF_LANE_EN_RESET);
  reacquire(env, "acquisition of every lane");
  check_lane_up(env, all_lanes, "after LANE_EN was restored");
  check_read(env, "LANE_SILENT", JBF_LANE_SILENT, 0);

  // Clear ACQ_COUNT by writes that strobe no byte or one byte
  std::printf("regs_fields: counter cleared by any write\n");
  env.write(JBF_ACQ_COUNT, 0xFFFFFFFFu, 0x0);
  check_read(env, "ACQ_COUNT", JBF_ACQ_COUNT, 0);
  reacquire(env, "acquisition before the strobed clear");
  env.write(JBF_ACQ_COUNT, 0x00010000u, 0x4);
  check_read(env, "ACQ_COUNT", JBF_ACQ_COUNT, 0);

  // Raise LANE_ERR.MISSING on lane 5 beside ERR.ACQUIRED, then clear them byte by byte
  std::printf("regs_fields: W1C bits act only where their byte is strobed\n");
  env.write(JBF_LANE_ERR, 0xFFFFFFFFu);
  env.frontends.lanes[5].index_shift = 1;
  env.cycle(400);
  const uint32_t missing = 1u << (JBF_LANE_ERR_MISSING_SHIFT + 5);
  check_read(env, "LANE_ERR", JBF_LANE_ERR, missing);
  env.write(JBF_LANE_ERR, 0xFFFFFFFFu, 0xD);
  check_read(env, "LANE_ERR", JBF_LANE_ERR, missing);
  env.write(JBF_LANE_ERR, 0xFFFFFFFFu, 0x2);
  check_read(env, "LANE_ERR", JBF_LANE_ERR, 0);

  err = env.read(JBF_ERR);
  const uint32_t both = JBF_ERR_ACQUIRED_MASK | JBF_ERR_LANE_MASK;
  env.expect((err & both) == both, "ERR 0x%03X lacks ACQUIRED and LANE", err);
  env.write(JBF_ERR, 0xFFFFFFFFu, 0xD);
  check_read(env, "ERR", JBF_ERR, err & ~strobed_bits(0xD));
  env.write(JBF_ERR, 0xFFFFFFFFu, 0x2);
  check_read(env, "ERR", JBF_ERR, 0);
}

}  // namespace tb
