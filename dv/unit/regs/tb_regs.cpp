// Register file unit testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vjbf_regs.h"
#include "verilated.h"

#include "../../../sw/jbf_regs.h"
#include "../common/unit_bench.h"

namespace {

// Bits that Registers gives for the clamp flag and the wide format
static_assert(JBF_ERR_CLIPPED_MASK == 1u << 11, "ERR.CLIPPED is bit 11");
static_assert(JBF_ERR_ALL_MASK == 0xFFFu && JBF_IRQ_EN_MASK == 0xFFFu, "ERR and IRQ_EN hold bits 11:0");
static_assert(JBF_POST_WIDE_MASK == 1u << 8, "POST.WIDE is bit 8");

constexpr uint64_t kWatchdogCycles = 2000000;
// Copy-back of the firing table: 256 steps, two cycles to the last write, and
// at most 264 cycles at the sequencer's highest read rate
constexpr int kCopySteps = 256;
constexpr int kCopyPipeline = 2;
constexpr int kCopyBound = 264;

std::unique_ptr<VerilatedContext> context;
std::unique_ptr<Vjbf_regs> dut;
uint64_t cycle_count = 0;
std::string test_name;
std::mt19937 rng;

[[noreturn]] void fail(const std::string& reason) {
  std::printf("FAIL %s: %s\n", test_name.c_str(), reason.c_str());
  dut->final();
  std::exit(1);
}

void check(bool condition, const std::string& what) {
  if (!condition) {
    fail(what);
  }
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Step one clock cycle; inputs change only between edges
void tick() {
  dut->clk = 0;
  dut->eval();
  context->timeInc(1);
  dut->clk = 1;
  dut->eval();
  context->timeInc(1);
  if (++cycle_count > kWatchdogCycles) {
    fail("watchdog expired");
  }
}

// Layout of cfg_t, most significant field first
struct CfgLayout {
  std::map<std::string, int> lsb;
  std::map<std::string, int> width;
  int total = 0;

  CfgLayout() {
    const std::vector<std::pair<std::string, int>> fields = {
        {"firing_count", 11}, {"array_type", 2},  {"element_last", 7},  {"curve_radius", 24},
        {"element_x", 2688},  {"element_z", 2688}, {"element_x_frac", 768}, {"element_z_frac", 768},
        {"channel_map", 896}, {"dead_mask", 128},
        {"nco_step", 16},     {"dc_shift", 4},     {"gain_trim", 1536},  {"fnumber", 8},
        {"window", 2},        {"tukey_taper", 8},  {"cos_limit", 16},    {"read_lag", 12},
        {"sys_offset", 24},   {"decim_log2", 2},   {"out_gain", 16},     {"out_wide", 1},
        {"tx_aperture", 21},
        {"pattern_valid", 4}, {"pattern", 384},    {"scan", 1024}};
    for (const auto& field : fields) {
      total += field.second;
    }
    int top = total;
    for (const auto& field : fields) {
      top -= field.second;
      lsb[field.first] = top;
      width[field.first] = field.second;
    }
  }
};

const CfgLayout layout;

uint64_t cfg_field(const std::string& name, int index = 0, int element_width = -1) {
  int w = element_width < 0 ? layout.width.at(name) : element_width;
  return unit_bench::get_bits(dut->regs_all_cfg_q.data(), layout.lsb.at(name) + index * w, w);
}

// APB master
struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
};

ApbResult apb_access(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  ApbResult result;
  dut->apb_psel = 1;
  dut->apb_penable = 0;
  dut->apb_pwrite = write;
  dut->apb_paddr = address;
  dut->apb_pwdata = write ? data : rng();
  dut->apb_pstrb = write ? strobe : 0;
  dut->apb_pprot = rng() & 7;
  tick();
  dut->apb_penable = 1;
  for (;;) {
    dut->eval();
    if (dut->apb_pready) {
      break;
    }
    result.waits++;
    tick();
  }
  result.data = dut->apb_prdata;
  result.error = dut->apb_pslverr;
  tick();
  dut->apb_psel = 0;
  dut->apb_penable = 0;
  dut->apb_paddr = rng();
  return result;
}

uint32_t read_reg(uint32_t address) {
  ApbResult result = apb_access(false, address, 0, 0);
  check(!result.error, "unexpected error reading " + hex(address));
  return result.data;
}

void write_reg(uint32_t address, uint32_t data, uint32_t strobe = 0xF) {
  ApbResult result = apb_access(true, address, data, strobe);
  check(!result.error, "unexpected error writing " + hex(address));
}

void idle(int cycles) {
  for (int i = 0; i < cycles; i++) {
    tick();
  }
}

// Clear every input and reset the block
void reset() {
  dut->rst_n = 0;
  dut->apb_psel = 0;
  dut->apb_penable = 0;
  dut->apb_pwrite = 0;
  dut->apb_paddr = 0;
  dut->apb_pwdata = 0;
  dut->apb_pstrb = 0;
  dut->apb_pprot = 0;
  dut->seq_regs_fire_req_q = 0;
  dut->seq_regs_fire_addr_q = 0;
  dut->seq_regs_swap_apply_q = 0;
  dut->seq_regs_scanning_q = 0;
  dut->seq_regs_frozen_q = 0;
  for (int i = 0; i < 5; i++) {
    dut->seq_regs_line_q[i] = 0;
  }
  dut->seq_regs_event_q = 0;
  dut->afe_regs_event_q = 0;
  dut->afe_regs_lane_up_q = 0;
  dut->afe_regs_sched_q = 0;
  dut->echo_regs_oow_q = 0;
  dut->post_regs_saturated_q = 0;
  dut->demod_regs_clipped_q = 0;
  dut->out_regs_event_q = 0;
  for (int i = 0; i < 4; i++) {
    tick();
    check(!dut->apb_pready, "pready high in reset");
  }
  dut->rst_n = 1;
  tick();
}

// Register map model written from the register table
enum class Access { kRw, kRo, kW1c, kW1p, kCount };

struct RegModel {
  uint32_t address;
  Access access;
  uint32_t reset;
  uint32_t mask;
  const char* name;
};

std::vector<RegModel> build_map() {
  std::vector<RegModel> map = {
      {JBF_ID, Access::kRo, JBF_ID_VALUE, 0xFFFFFFFF, "ID"},
      {JBF_CTRL, Access::kRw, 0, 0x7, "CTRL"},
      {JBF_CMD, Access::kW1p, 0, 0xF, "CMD"},
      {JBF_STATUS, Access::kRo, 0, 0xFF1F, "STATUS"},
      {JBF_ERR, Access::kW1c, 0, JBF_ERR_ALL_MASK, "ERR"},
      {JBF_IRQ_EN, Access::kRw, 0, JBF_ERR_ALL_MASK, "IRQ_EN"},
      {JBF_LANE_ERR, Access::kW1c, 0, 0xFFFFFFFF, "LANE_ERR"},
      {JBF_LANE_SILENT, Access::kW1c, 0, 0xFF, "LANE_SILENT"},
      {JBF_LANE_EN, Access::kRw, JBF_LANE_EN_RESET, 0xFF, "LANE_EN"},
      {JBF_POSITION, Access::kRo, 0, 0x03FFFFFF, "POSITION"},
      {JBF_OOW_COUNT, Access::kCount, 0, 0xFFFFFFFF, "OOW_COUNT"},
      {JBF_DROP_COUNT, Access::kCount, 0, 0xFFFFFFFF, "DROP_COUNT"},
      {JBF_TRUNC_COUNT, Access::kCount, 0, 0xFFFFFFFF, "TRUNC_COUNT"},
      {JBF_ACQ_COUNT, Access::kCount, 0, 0xFFFFFFFF, "ACQ_COUNT"},
      {JBF_FIRING_COUNT, Access::kRw, JBF_FIRING_COUNT_RESET, JBF_FIRING_COUNT_MASK,
       "FIRING_COUNT"},
      {JBF_ARRAY, Access::kRw, JBF_ARRAY_RESET, JBF_ARRAY_TYPE_MASK | JBF_ARRAY_LAST_MASK,
       "ARRAY"},
      {JBF_CURVE_RADIUS, Access::kRw, 0, JBF_CURVE_RADIUS_MASK, "CURVE_RADIUS"},
      {JBF_NCO_STEP, Access::kRw, 0, JBF_NCO_STEP_MASK, "NCO_STEP"},
      {JBF_DEMOD, Access::kRw, 0, JBF_DEMOD_DC_SHIFT_MASK, "DEMOD"},
      {JBF_APOD, Access::kRw, JBF_APOD_RESET,
       JBF_APOD_FNUMBER_MASK | JBF_APOD_WINDOW_MASK | JBF_APOD_TUKEY_MASK, "APOD"},
      {JBF_APOD_COS, Access::kRw, 0, JBF_APOD_COS_MASK, "APOD_COS"},
      {JBF_READ_LAG, Access::kRw, 0, JBF_READ_LAG_MASK, "READ_LAG"},
      {JBF_SYS_OFFSET, Access::kRw, 0, JBF_SYS_OFFSET_MASK, "SYS_OFFSET"},
      {JBF_POST, Access::kRw, JBF_POST_RESET,
       JBF_POST_DECIM_MASK | JBF_POST_WIDE_MASK | JBF_POST_GAIN_MASK, "POST"},
      {JBF_TX_APERTURE, Access::kRw, 0, JBF_TX_APERTURE_MASK, "TX_APERTURE"},
  };
  for (uint32_t p = 0; p < JBF_PATTERN_COUNT; p++) {
    map.push_back({JBF_PATTERN_LO(p), Access::kRw, 0, 0xFFFFFFFF, "PATTERN_LO"});
    map.push_back({JBF_PATTERN_HI(p), Access::kRw, 0, 0xFFFFFFFF, "PATTERN_HI"});
    map.push_back({JBF_PATTERN_TIME(p), Access::kRw, 0,
                   JBF_PATTERN_TIME_LENGTH_MASK | JBF_PATTERN_TIME_HALF_CYCLE_MASK,
                   "PATTERN_TIME"});
    map.push_back(
        {JBF_PATTERN_CENTROID(p), Access::kRw, 0, JBF_PATTERN_CENTROID_MASK, "PATTERN_CENTROID"});
  }
  for (uint32_t w = 0; w < JBF_CHAN_MAP_WORDS; w++) {
    map.push_back({JBF_CHAN_MAP(w), Access::kRw, JBF_CHAN_MAP_RESET(w), 0x7F7F7F7F, "CHAN_MAP"});
  }
  for (uint32_t w = 0; w < JBF_DEAD_MASK_WORDS; w++) {
    map.push_back({JBF_DEAD_MASK(w), Access::kRw, 0, 0xFFFFFFFF, "DEAD_MASK"});
  }
  for (uint32_t w = 0; w < JBF_GAIN_TRIM_WORDS; w++) {
    map.push_back({JBF_GAIN_TRIM(w), Access::kRw, JBF_GAIN_TRIM_RESET,
                   JBF_GAIN_TRIM_EVEN_MASK | JBF_GAIN_TRIM_ODD_MASK, "GAIN_TRIM"});
  }
  for (uint32_t e = 0; e < JBF_ELEMENTS; e++) {
    map.push_back({JBF_ELEMENT_X(e), Access::kRw, 0, JBF_ELEMENT_POS_MASK | JBF_ELEMENT_FRAC_MASK, "ELEMENT_X"});
    map.push_back({JBF_ELEMENT_Z(e), Access::kRw, 0, JBF_ELEMENT_POS_MASK | JBF_ELEMENT_FRAC_MASK, "ELEMENT_Z"});
  }
  for (uint32_t s = 0; s < JBF_SCAN_ENTRIES; s++) {
    map.push_back({JBF_SCAN_WORD0(s), Access::kRw, 0,
                   JBF_SCAN_BEAMS_M1_MASK | JBF_SCAN_MLA_SPACING_MASK | JBF_SCAN_DEPTH_MASK |
                       JBF_SCAN_PATTERN_MASK,
                   "SCAN_WORD0"});
    map.push_back({JBF_SCAN_WORD1(s), Access::kRw, 0, JBF_SCAN_PRI_MASK | JBF_SCAN_TX_ANGLE_MASK,
                   "SCAN_WORD1"});
  }
  return map;
}

bool is_scan_register(uint32_t address) { return address >= 0x100 && address < 0x1000; }

uint32_t strobe_mask(uint32_t strobe) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++) {
    if (strobe & (1u << b)) {
      mask |= 0xFFu << (8 * b);
    }
  }
  return mask;
}

// Pulse the swap as the sequencer would
void apply_swap() {
  dut->seq_regs_swap_apply_q = 1;
  tick();
  dut->seq_regs_swap_apply_q = 0;
}

void wait_copy_done() {
  for (int i = 0; i < 2000 && dut->regs_seq_copy_busy_q; i++) {
    tick();
  }
  check(!dut->regs_seq_copy_busy_q, "copy-back never finished");
}

// Read one active firing entry through the sequencer port
uint32_t seq_read(uint32_t index) {
  dut->seq_regs_fire_req_q = 1;
  dut->seq_regs_fire_addr_q = index;
  tick();
  dut->seq_regs_fire_req_q = 0;
  dut->eval();
  check(!dut->regs_seq_fire_valid_q, "firing entry one cycle early");
  tick();
  dut->eval();
  check(dut->regs_seq_fire_valid_q, "firing entry not valid two cycles after the request");
  return dut->regs_seq_fire_entry_q;
}

// Reset values of every register
void test_reset() {
  auto map = build_map();
  std::printf("reading %zu registers after reset\n", map.size());
  for (const auto& reg : map) {
    uint32_t value = read_reg(reg.address);
    check(value == reg.reset, std::string(reg.name) + " at " + hex(reg.address) + " reads " +
                                  hex(value) + ", expected " + hex(reg.reset));
  }
  check(dut->regs_all_ctrl_q != 0, "lane enable should reset to all ones");
  check(cfg_field("firing_count") == 1, "active FIRING_COUNT reset");
  check(cfg_field("element_last") == 127, "active element_last reset");
  check(cfg_field("fnumber") == 0x20, "active F-number reset");
  check(cfg_field("out_gain") == 0x0100, "active output gain reset");
  check(cfg_field("out_wide") == 0, "active POST.WIDE reset");
  check(cfg_field("decim_log2") == 0, "active output decimation reset");
  for (int s = 0; s < 128; s++) {
    check(cfg_field("channel_map", s, 7) == static_cast<uint64_t>(s), "active channel map reset");
    check(cfg_field("gain_trim", s, 12) == 0x400, "active gain trim reset");
  }
  check(!dut->irq, "irq high after reset");
}

// Every register with random data and random strobes
void test_access() {
  auto map = build_map();
  std::map<uint32_t, uint32_t> expect;
  for (const auto& reg : map) {
    expect[reg.address] = reg.reset;
  }
  for (int pass = 0; pass < 3; pass++) {
    std::printf("access pass %d\n", pass);
    for (const auto& reg : map) {
      uint32_t data = rng();
      uint32_t strobe = pass == 0 ? 0xF : (rng() & 0xF);
      if (reg.access == Access::kW1c || reg.access == Access::kW1p) {
        continue;
      }
      write_reg(reg.address, data, strobe);
      if (reg.access == Access::kRw) {
        uint32_t bytes = strobe_mask(strobe);
        expect[reg.address] = ((expect[reg.address] & ~bytes) | (data & bytes)) & reg.mask;
      } else if (reg.access == Access::kCount) {
        expect[reg.address] = 0;
      }
    }
    std::vector<size_t> order(map.size());
    for (size_t i = 0; i < order.size(); i++) {
      order[i] = i;
    }
    std::shuffle(order.begin(), order.end(), rng);
    for (size_t i : order) {
      const auto& reg = map[i];
      uint32_t value = read_reg(reg.address);
      if (reg.address == JBF_STATUS || reg.access == Access::kW1c ||
          reg.access == Access::kW1p) {
        continue;
      }
      check(value == expect[reg.address], std::string(reg.name) + " at " + hex(reg.address) +
                                              " reads " + hex(value) + ", expected " +
                                              hex(expect[reg.address]));
    }
  }

  // The active copy must not move until the swap
  uint32_t firing_count = expect[JBF_FIRING_COUNT];
  check(cfg_field("firing_count") == 1, "active copy changed before the swap");
  std::printf("applying a swap\n");
  apply_swap();
  wait_copy_done();
  check(cfg_field("firing_count") == firing_count, "FIRING_COUNT not copied at the swap");
  uint32_t array = expect[JBF_ARRAY];
  check(cfg_field("array_type") == (array & 3), "array type not copied");
  check(cfg_field("element_last") == ((array >> 8) & 0x7F), "element_last not copied");
  for (uint32_t e = 0; e < JBF_ELEMENTS; e++) {
    check(cfg_field("element_x", e, 21) == JBF_FIELD_GET(JBF_ELEMENT_POS, expect[JBF_ELEMENT_X(e)]),
          "element_x not copied");
    check(cfg_field("element_z", e, 21) == JBF_FIELD_GET(JBF_ELEMENT_POS, expect[JBF_ELEMENT_Z(e)]),
          "element_z not copied");
    check(cfg_field("element_x_frac", e, 6) == JBF_FIELD_GET(JBF_ELEMENT_FRAC, expect[JBF_ELEMENT_X(e)]),
          "element_x fraction not copied");
    check(cfg_field("element_z_frac", e, 6) == JBF_FIELD_GET(JBF_ELEMENT_FRAC, expect[JBF_ELEMENT_Z(e)]),
          "element_z fraction not copied");
    check(cfg_field("channel_map", e, 7) == ((expect[JBF_CHAN_MAP(e / 4)] >> (8 * (e % 4))) & 0x7F),
          "channel map not copied");
    check(cfg_field("dead_mask", e, 1) == ((expect[JBF_DEAD_MASK(e / 32)] >> (e % 32)) & 1),
          "dead mask not copied");
    uint32_t trim = expect[JBF_GAIN_TRIM(e / 2)] >> (16 * (e % 2));
    check(cfg_field("gain_trim", e, 12) == (trim & 0xFFF), "gain trim not copied");
  }
  for (uint32_t s = 0; s < JBF_SCAN_ENTRIES; s++) {
    uint64_t word0 = expect[JBF_SCAN_WORD0(s)];
    uint64_t word1 = expect[JBF_SCAN_WORD1(s)];
    check(cfg_field("scan", s, 64) == (word0 | (word1 << 32)), "scan entry not copied");
  }
  for (uint32_t p = 0; p < JBF_PATTERN_COUNT; p++) {
    int lsb = layout.lsb.at("pattern") + p * 96;
    uint64_t pattern = unit_bench::get_bits(dut->regs_all_cfg_q.data(), lsb, 32);
    uint64_t levels = unit_bench::get_bits(dut->regs_all_cfg_q.data(), lsb + 32, 64);
    uint64_t expect_levels =
        expect[JBF_PATTERN_LO(p)] | (static_cast<uint64_t>(expect[JBF_PATTERN_HI(p)]) << 32);
    check(levels == expect_levels, "pattern levels not copied");
    uint32_t time = expect[JBF_PATTERN_TIME(p)];
    check(((pattern >> 26) & 0x3F) == (time & 0x3F), "pattern length not copied");
    check(((pattern >> 16) & 0x3FF) == ((time >> 16) & 0x3FF), "half-cycle not copied");
    check((pattern & 0xFFFF) == expect[JBF_PATTERN_CENTROID(p)], "centroid not copied");
    check(cfg_field("pattern_valid", p, 1) == ((time & 0x3F) != 0), "pattern validity wrong");
  }
  check(cfg_field("sys_offset") == expect[JBF_SYS_OFFSET], "SYS_OFFSET not copied");
  check(cfg_field("tx_aperture") == expect[JBF_TX_APERTURE], "TX_APERTURE not copied");
  check(cfg_field("out_gain") == (expect[JBF_POST] >> 16), "output gain not copied");
  check(cfg_field("out_wide") == JBF_FIELD_GET(JBF_POST_WIDE, expect[JBF_POST]), "POST.WIDE not copied");
  check(cfg_field("decim_log2") == JBF_FIELD_GET(JBF_POST_DECIM, expect[JBF_POST]),
        "output decimation not copied");
  check(cfg_field("read_lag") == expect[JBF_READ_LAG], "READ_LAG not copied");

  // Control registers drive the control outputs directly
  write_reg(JBF_CTRL, 0x5);
  write_reg(JBF_LANE_EN, 0x3C);
  uint32_t ctrl = dut->regs_all_ctrl_q;
  check(((ctrl >> 13) & 1) == 1 && ((ctrl >> 12) & 1) == 0 && ((ctrl >> 11) & 1) == 1,
        "CTRL not driven to the control output");
  check(((ctrl >> 3) & 0xFF) == 0x3C, "LANE_EN not driven to the control output");
}

// Command pulses and the swap request
void test_command() {
  const char* names[] = {"single", "abort", "swap", "reacquire"};
  const int ctrl_bits[] = {2, 1, -1, 0};
  for (int c = 0; c < 4; c++) {
    std::printf("command %s\n", names[c]);
    dut->apb_psel = 1;
    dut->apb_penable = 0;
    dut->apb_pwrite = 1;
    dut->apb_paddr = JBF_CMD;
    dut->apb_pwdata = 1u << c;
    dut->apb_pstrb = 0xF;
    tick();
    dut->apb_penable = 1;
    dut->eval();
    check(dut->apb_pready, "CMD write must complete without wait");
    tick();
    dut->apb_psel = 0;
    dut->apb_penable = 0;
    dut->eval();
    if (ctrl_bits[c] >= 0) {
      check(((dut->regs_all_ctrl_q >> ctrl_bits[c]) & 1) == 1,
            std::string(names[c]) + " pulse missing in the cycle after the write");
    }
    tick();
    dut->eval();
    check((dut->regs_all_ctrl_q & 7) == 0, "command pulse longer than one cycle");
  }
  check(dut->regs_seq_swap_pending_q, "SWAP did not set the pending flag");
  check(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK, "STATUS.SWAP_PENDING clear");
  check(read_reg(JBF_CMD) == 0, "CMD must read zero");
  apply_swap();
  check(!dut->regs_seq_swap_pending_q, "swap did not clear the pending flag");
  check(read_reg(JBF_STATUS) & JBF_STATUS_COPY_BUSY_MASK, "COPY_BUSY clear after the swap");
  wait_copy_done();
  check(!(read_reg(JBF_STATUS) & JBF_STATUS_COPY_BUSY_MASK), "COPY_BUSY stuck");

  // A read right behind CMD.SWAP already sees the request
  write_reg(JBF_CMD, JBF_CMD_SWAP_MASK);
  check(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK,
        "STATUS.SWAP_PENDING clear in the read right behind CMD.SWAP");
  check(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK, "STATUS.SWAP_PENDING dropped");
  apply_swap();
  check(!(read_reg(JBF_STATUS) & JBF_STATUS_SWAP_PENDING_MASK), "swap did not clear SWAP_PENDING");
  wait_copy_done();

  // Strobe 0 on a command write pulses nothing
  write_reg(JBF_CMD, JBF_CMD_SWAP_MASK, 0x0);
  idle(2);
  check(!dut->regs_seq_swap_pending_q, "command without strobe took effect");
}

// Sticky flags, counters, status and interrupt
void test_sticky() {
  write_reg(JBF_IRQ_EN, JBF_ERR_ALL_MASK);
  uint32_t err_model = 0;
  uint32_t lane_model = 0;
  uint32_t silent_model = 0;
  uint64_t oow_model = 0;
  uint64_t drop_model = 0;
  uint64_t trunc_model = 0;
  uint64_t acq_model = 0;
  for (int round = 0; round < 200; round++) {
    // Raise random events for a few cycles
    int cycles = 1 + rng() % 4;
    for (int c = 0; c < cycles; c++) {
      uint32_t slip = (rng() % 6 == 0) ? (rng() & 0xFF) : 0;
      uint32_t missing = (rng() % 6 == 0) ? (rng() & 0xFF) : 0;
      uint32_t lost = (rng() % 6 == 0) ? (rng() & 0xFF) : 0;
      uint32_t overflow = (rng() % 6 == 0) ? (rng() & 0xFF) : 0;
      uint32_t silent = (rng() % 8 == 0) ? (rng() & 0xFF) : 0;
      uint32_t acquired = rng() % 8 == 0;
      uint32_t oow = (rng() % 4 == 0) ? (rng() & 0xFF) : 0;
      uint32_t saturated = rng() % 8 == 0;
      uint32_t clipped = rng() % 8 == 0;
      uint32_t truncated = rng() % 8 == 0;
      uint32_t dropped = rng() % 8 == 0;
      uint32_t seq_events = (rng() % 4 == 0) ? (rng() & 7) : 0;
      uint64_t afe = (static_cast<uint64_t>(slip) << 33) | (static_cast<uint64_t>(missing) << 25) |
                     (static_cast<uint64_t>(lost) << 17) | (static_cast<uint64_t>(overflow) << 9) |
                     (static_cast<uint64_t>(silent) << 1) | acquired;
      dut->afe_regs_event_q = afe;
      dut->echo_regs_oow_q = oow;
      dut->post_regs_saturated_q = saturated;
      dut->demod_regs_clipped_q = clipped;
      dut->out_regs_event_q = (truncated << 1) | dropped;
      dut->seq_regs_event_q = seq_events;
      tick();
      lane_model |= slip | (missing << 8) | (lost << 16) | (overflow << 24);
      silent_model |= silent;
      if (acquired) err_model |= JBF_ERR_ACQUIRED_MASK;
      if (silent) err_model |= JBF_ERR_SILENT_MASK;
      if (oow) err_model |= JBF_ERR_OUT_OF_WINDOW_MASK;
      if (truncated) err_model |= JBF_ERR_TRUNCATED_MASK;
      if (dropped) err_model |= JBF_ERR_DROPPED_MASK;
      if (seq_events & 4) err_model |= JBF_ERR_PRI_STRETCH_MASK;
      if (seq_events & 2) err_model |= JBF_ERR_TRIGGER_EARLY_MASK;
      if (seq_events & 1) err_model |= JBF_ERR_CONFIG_INVALID_MASK;
      if (saturated) err_model |= JBF_ERR_SATURATED_MASK;
      if (clipped) err_model |= JBF_ERR_CLIPPED_MASK;
      if (slip | missing | lost | overflow) err_model |= JBF_ERR_LANE_MASK;
      oow_model += __builtin_popcount(oow);
      drop_model += dropped;
      trunc_model += truncated;
      acq_model += acquired;
    }
    dut->afe_regs_event_q = 0;
    dut->echo_regs_oow_q = 0;
    dut->post_regs_saturated_q = 0;
    dut->demod_regs_clipped_q = 0;
    dut->out_regs_event_q = 0;
    dut->seq_regs_event_q = 0;

    check(read_reg(JBF_ERR) == err_model, "ERR " + hex(read_reg(JBF_ERR)) + " expected " +
                                              hex(err_model));
    check(read_reg(JBF_LANE_ERR) == lane_model, "LANE_ERR mismatch");
    check(read_reg(JBF_LANE_SILENT) == silent_model, "LANE_SILENT mismatch");
    check(read_reg(JBF_OOW_COUNT) == oow_model, "OOW_COUNT mismatch");
    check(read_reg(JBF_DROP_COUNT) == drop_model, "DROP_COUNT mismatch");
    check(read_reg(JBF_TRUNC_COUNT) == trunc_model, "TRUNC_COUNT mismatch");
    check(read_reg(JBF_ACQ_COUNT) == acq_model, "ACQ_COUNT mismatch");
    uint32_t irq_enable = rng() & JBF_ERR_ALL_MASK;
    write_reg(JBF_IRQ_EN, irq_enable);
    idle(1);
    dut->eval();
    check(dut->irq == ((err_model & irq_enable) != 0), "irq does not follow ERR and IRQ_EN");

    // Clear a random subset, with random strobes
    uint32_t clear = rng();
    uint32_t strobe = rng() & 0xF;
    write_reg(JBF_ERR, clear, strobe);
    err_model &= ~(clear & strobe_mask(strobe));
    clear = rng();
    strobe = rng() & 0xF;
    write_reg(JBF_LANE_ERR, clear, strobe);
    lane_model &= ~(clear & strobe_mask(strobe));
    clear = rng();
    write_reg(JBF_LANE_SILENT, clear);
    silent_model &= ~clear & 0xFF;
    if (rng() % 4 == 0) {
      write_reg(JBF_OOW_COUNT, rng(), rng() & 0xF);
      oow_model = 0;
    }
    if (rng() % 4 == 0) {
      write_reg(JBF_ACQ_COUNT, 0, 0);
      acq_model = 0;
    }
    if (round % 50 == 0) {
      std::printf("sticky round %d: ERR %s LANE_ERR %s\n", round, hex(err_model).c_str(),
                  hex(lane_model).c_str());
    }
  }

  // An event in the cycle of its clear stays set
  dut->afe_regs_event_q = 1;
  ApbResult result = apb_access(true, JBF_ERR, JBF_ERR_ACQUIRED_MASK, 0xF);
  dut->afe_regs_event_q = 0;
  check(!result.error, "ERR write failed");
  check(read_reg(JBF_ERR) & JBF_ERR_ACQUIRED_MASK, "flag raised during its clear was lost");

  // Status inputs and position
  dut->afe_regs_sched_q = 1u << 22;
  dut->seq_regs_scanning_q = 1;
  dut->seq_regs_frozen_q = 0;
  dut->afe_regs_lane_up_q = 0xA5;
  uint32_t status = read_reg(JBF_STATUS);
  check(status == (JBF_STATUS_ACQUIRED_MASK | JBF_STATUS_SCANNING_MASK | (0xA5u << 8)),
        "STATUS " + hex(status));
  // line_desc_t: frame index in bits 149:134, firing index in 133:124
  dut->seq_regs_line_q[4] = (0x1234u << 6) | (0x2ABu >> 4);
  dut->seq_regs_line_q[3] = (0x2ABu & 0xF) << 28;
  uint32_t position = read_reg(JBF_POSITION);
  check(position == (0x1234u | (0x2ABu << 16)), "POSITION " + hex(position));
}

// Unmapped addresses and partial table writes
void test_errors() {
  std::vector<std::pair<uint32_t, uint32_t>> holes = {
      {0x0038, 0x00FC}, {0x012C, 0x013C}, {0x0180, 0x01FC}, {0x0290, 0x02FC},
      {0x0880, 0x0FFC}, {0x2000, 0xFFFC}};
  uint32_t before = read_reg(JBF_FIRING_COUNT);
  for (int i = 0; i < 400; i++) {
    auto hole = holes[rng() % holes.size()];
    uint32_t address = hole.first + 4 * (rng() % ((hole.second - hole.first) / 4 + 1));
    bool write = rng() & 1;
    ApbResult result = apb_access(write, address, rng(), 0xF);
    check(result.error, "no pslverr for unmapped " + hex(address));
    check(result.waits == 0, "unmapped access waited");
    if (!write) {
      check(result.data == 0, "unmapped read returned data");
    }
  }
  check(read_reg(JBF_FIRING_COUNT) == before, "unmapped write had an effect");
  std::printf("unmapped addresses: pslverr every time\n");

  // Partial-strobe table writes fail and leave the entry alone
  for (uint32_t f = 0; f < 8; f++) {
    write_reg(JBF_FIRING(f), 0x11110000u + f);
  }
  for (int i = 0; i < 50; i++) {
    uint32_t f = rng() % 8;
    uint32_t strobe = rng() % 15;
    ApbResult result = apb_access(true, JBF_FIRING(f), 0xDEADBEEF, strobe);
    check(result.error, "no pslverr for a partial-strobe table write");
  }
  for (uint32_t f = 0; f < 8; f++) {
    check(read_reg(JBF_FIRING(f)) == 0x11110000u + f, "partial write changed the table");
  }

  // A register write with partial strobes is accepted
  write_reg(JBF_SYS_OFFSET, 0x00ABCDEF, 0x2);
  check(read_reg(JBF_SYS_OFFSET) == 0x0000CD00, "byte strobe on a register not honoured");
  std::printf("partial table writes rejected, register strobes honoured\n");
}

// Firing table banks, sequencer reads and copy-back
void test_table() {
  std::vector<uint32_t> list_a(JBF_FIRING_ENTRIES);
  std::vector<uint32_t> list_b(JBF_FIRING_ENTRIES);
  for (auto& word : list_a) word = rng();
  for (auto& word : list_b) word = rng();

  std::printf("writing list A into the shadow bank\n");
  for (uint32_t f = 0; f < JBF_FIRING_ENTRIES; f++) {
    write_reg(JBF_FIRING(f), list_a[f]);
  }
  for (int i = 0; i < 64; i++) {
    uint32_t f = rng() % JBF_FIRING_ENTRIES;
    ApbResult result = apb_access(false, JBF_FIRING(f), 0, 0);
    check(!result.error && result.data == list_a[f], "shadow readback of entry " +
                                                         std::to_string(f));
    check(result.waits == 1, "table read must take exactly one wait state");
  }

  std::printf("swap: list A becomes active, copy-back with sequencer reads\n");
  apply_swap();
  check(dut->regs_seq_copy_busy_q, "copy-back not running");
  // Sequencer reads during the copy-back have priority and see list A
  int seq_reads = 0;
  while (dut->regs_seq_copy_busy_q && seq_reads < 40) {
    uint32_t f = rng() % JBF_FIRING_ENTRIES;
    uint32_t entry = seq_read(f);
    check(entry == list_a[f], "sequencer read of active entry " + std::to_string(f) +
                                  " during copy-back");
    seq_reads++;
    idle(rng() % 3);
  }
  check(seq_reads > 10, "copy-back too short to overlap the sequencer reads");
  // A table access during the copy-back waits for it
  check(dut->regs_seq_copy_busy_q, "copy-back finished too early for the wait check");
  ApbResult waited = apb_access(false, JBF_FIRING(5), 0, 0);
  check(!dut->regs_seq_copy_busy_q, "table read completed during the copy-back");
  check(waited.data == list_a[5], "table read after the copy-back");
  check(waited.waits > 1, "table read did not wait for the copy-back");
  std::printf("table read waited %d cycles for the copy-back\n", waited.waits);

  // Register accesses do not wait during the copy-back
  apply_swap();
  check(dut->regs_seq_copy_busy_q, "copy-back not running");
  ApbResult fast = apb_access(false, JBF_ID, 0, 0);
  check(fast.waits == 0 && fast.data == JBF_ID_VALUE, "register read waited during copy-back");
  wait_copy_done();

  // After the copy-back the shadow reads as the active list
  for (uint32_t f = 0; f < JBF_FIRING_ENTRIES; f++) {
    check(read_reg(JBF_FIRING(f)) == list_a[f], "shadow after copy-back, entry " +
                                                    std::to_string(f));
  }
  std::printf("shadow equals the active list after the copy-back\n");

  // Write list B, active still reads A, then swap to B
  for (uint32_t f = 0; f < JBF_FIRING_ENTRIES; f++) {
    write_reg(JBF_FIRING(f), list_b[f]);
  }
  for (int i = 0; i < 32; i++) {
    uint32_t f = rng() % JBF_FIRING_ENTRIES;
    check(seq_read(f) == list_a[f], "active bank changed by a shadow write");
  }
  apply_swap();
  wait_copy_done();
  for (int i = 0; i < 64; i++) {
    uint32_t f = rng() % JBF_FIRING_ENTRIES;
    check(seq_read(f) == list_b[f], "active bank after the second swap");
    check(read_reg(JBF_FIRING(f)) == list_b[f], "shadow after the second copy-back");
  }

  // A table write issued just before the swap lands in the new active list
  dut->apb_psel = 1;
  dut->apb_penable = 0;
  dut->apb_pwrite = 1;
  dut->apb_paddr = JBF_FIRING(7);
  dut->apb_pwdata = 0x77777777;
  dut->apb_pstrb = 0xF;
  tick();
  dut->seq_regs_swap_apply_q = 1;
  dut->apb_penable = 1;
  dut->eval();
  check(dut->apb_pready, "table write must complete without wait");
  tick();
  dut->seq_regs_swap_apply_q = 0;
  dut->apb_psel = 0;
  dut->apb_penable = 0;
  wait_copy_done();
  check(seq_read(7) == 0x77777777, "write just before the swap lost from the active list");
  check(read_reg(JBF_FIRING(7)) == 0x77777777, "write just before the swap lost from the shadow");
  std::printf("table tests done\n");
}

// Length of the copy-back in cycles with sequencer reads in the given cycles,
// counted from the first cycle after the swap, by the rule of Scan control
int copy_cycles_expected(const std::vector<int>& reads) {
  int stalls = 0;
  for (int t : reads) {
    if ((t - 1) - stalls < kCopySteps) stalls++;
  }
  return kCopySteps + kCopyPipeline + stalls;
}

// Run one copy-back with sequencer reads in the given cycles and return its length
int measure_copy(const std::vector<int>& reads) {
  apply_swap();
  int busy = 0;
  for (int t = 1; t < 2000; t++) {
    dut->eval();
    if (!dut->regs_seq_copy_busy_q) break;
    busy++;
    bool read = std::find(reads.begin(), reads.end(), t) != reads.end();
    dut->seq_regs_fire_req_q = read;
    dut->seq_regs_fire_addr_q = rng() % JBF_FIRING_ENTRIES;
    tick();
  }
  dut->seq_regs_fire_req_q = 0;
  idle(2);
  return busy;
}

// Copy-back length, and every register read during it
void test_copyback() {
  auto map = build_map();
  std::map<uint32_t, uint32_t> expect;
  for (const auto& reg : map) {
    expect[reg.address] = reg.reset;
  }
  // Fixed status inputs, so that STATUS has a known value
  dut->seq_regs_scanning_q = 1;
  dut->afe_regs_lane_up_q = 0xA5;
  for (const auto& reg : map) {
    if (reg.access != Access::kRw) continue;
    uint32_t data = rng();
    write_reg(reg.address, data);
    expect[reg.address] = data & reg.mask;
  }
  std::vector<uint32_t> list(JBF_FIRING_ENTRIES);
  for (uint32_t f = 0; f < JBF_FIRING_ENTRIES; f++) {
    list[f] = rng();
    write_reg(JBF_FIRING(f), list[f]);
  }

  // Length without and with sequencer reads at the highest rate the sequencer has
  std::vector<std::vector<int>> patterns = {
      {}, {1, 65, 129, 193, 257}, {2, 3, 100, 101, 258, 259, 260}, {1, 2, 3, 4, 5, 6}};
  for (size_t p = 0; p < patterns.size(); p++) {
    int measured = measure_copy(patterns[p]);
    int expected = copy_cycles_expected(patterns[p]);
    std::printf("copy-back with %zu sequencer reads: %d cycles, expected %d\n",
                patterns[p].size(), measured, expected);
    check(measured == expected, "copy-back took " + std::to_string(measured) +
                                    " cycles, expected " + std::to_string(expected));
    if (p < 2) {
      check(measured <= kCopyBound, "copy-back longer than its bound of " +
                                        std::to_string(kCopyBound) + " cycles");
    }
  }
  // The list read back after all the swaps is still list A in both banks
  for (int i = 0; i < 32; i++) {
    uint32_t f = rng() % JBF_FIRING_ENTRIES;
    check(seq_read(f) == list[f], "active entry " + std::to_string(f) + " after the swaps");
  }

  // Every register reads as usual during a copy-back, with no wait state
  std::vector<size_t> order(map.size());
  for (size_t i = 0; i < order.size(); i++) order[i] = i;
  std::shuffle(order.begin(), order.end(), rng);
  size_t next = 0;
  int copies = 0;
  while (next < order.size()) {
    apply_swap();
    copies++;
    while (next < order.size()) {
      dut->eval();
      if (!dut->regs_seq_copy_busy_q) break;
      const auto& reg = map[order[next]];
      ApbResult result = apb_access(false, reg.address, 0, 0);
      uint32_t want = expect[reg.address];
      if (reg.address == JBF_STATUS) {
        want = JBF_STATUS_SCANNING_MASK | JBF_STATUS_COPY_BUSY_MASK | (0xA5u << 8);
      }
      check(!result.error && result.waits == 0,
            std::string(reg.name) + " waited or failed during the copy-back");
      check(result.data == want, std::string(reg.name) + " at " + hex(reg.address) +
                                     " reads " + hex(result.data) + " during the copy-back, expected " +
                                     hex(want));
      next++;
    }
    wait_copy_done();
  }
  std::printf("%zu registers read during %d copy-backs\n", map.size(), copies);

  // The firing table waits for the end of the copy-back, within the bound
  apply_swap();
  ApbResult waited = apb_access(false, JBF_FIRING(9), 0, 0);
  check(!dut->regs_seq_copy_busy_q, "table read completed during the copy-back");
  check(waited.data == list[9], "table read after the copy-back");
  check(waited.waits >= kCopySteps && waited.waits <= kCopyBound + 2,
        "table read waited " + std::to_string(waited.waits) + " cycles");
  std::printf("table read at the swap waited %d cycles\n", waited.waits);

  // A table write waits too, and the copy-back never overwrites it
  apply_swap();
  idle(10);
  ApbResult written = apb_access(true, JBF_FIRING(9), 0x5A5A0009u, 0xF);
  check(!written.error && written.waits > 100, "table write did not wait for the copy-back");
  check(read_reg(JBF_FIRING(9)) == 0x5A5A0009u, "table write during the copy-back lost");
  check(seq_read(9) == list[9], "table write during the copy-back reached the active list");

  // A partial-strobe table write completes at once with an error
  apply_swap();
  ApbResult partial = apb_access(true, JBF_FIRING(10), 0x12345678u, 0x3);
  check(partial.error && partial.waits == 0, "partial table write during the copy-back");
  wait_copy_done();
  check(read_reg(JBF_FIRING(10)) == list[10], "partial table write changed the entry");
  std::printf("copy-back tests done\n");
}


// Level of irq one cycle after the registers settle
bool irq_now() {
  idle(1);
  dut->eval();
  return dut->irq;
}

// ERR.CLIPPED from the demodulator's pulse: sticky, W1C by byte 1, interrupt enable bit 11
void test_clipped() {
  check(read_reg(JBF_ERR) == 0, "ERR not clear after reset");
  std::printf("clipped: one-cycle pulse sets ERR.CLIPPED\n");
  dut->demod_regs_clipped_q = 1;
  tick();
  dut->demod_regs_clipped_q = 0;
  idle(3);
  check(read_reg(JBF_ERR) == JBF_ERR_CLIPPED_MASK, "ERR " + hex(read_reg(JBF_ERR)) + " after a clamp pulse");
  check(!irq_now(), "irq high with IRQ_EN clear");

  // Interrupt enable: bit 11 alone raises irq, the other bits do not
  write_reg(JBF_IRQ_EN, JBF_ERR_ALL_MASK & ~JBF_ERR_CLIPPED_MASK);
  check(!irq_now(), "irq high with CLIPPED set and bit 11 of IRQ_EN clear");
  write_reg(JBF_IRQ_EN, JBF_ERR_CLIPPED_MASK);
  check(irq_now(), "irq low with CLIPPED set and enabled");
  check(read_reg(JBF_IRQ_EN) == JBF_ERR_CLIPPED_MASK, "IRQ_EN bit 11 does not read back");
  write_reg(JBF_IRQ_EN, 0xFFFFFFFFu);
  check(read_reg(JBF_IRQ_EN) == 0xFFFu, "IRQ_EN reads " + hex(read_reg(JBF_IRQ_EN)) + ", bits 31:12 are reserved");
  write_reg(JBF_IRQ_EN, 0x0000F800u, 0x2);
  check(read_reg(JBF_IRQ_EN) == 0x8FFu, "IRQ_EN byte 1 write reads " + hex(read_reg(JBF_IRQ_EN)));
  write_reg(JBF_IRQ_EN, JBF_ERR_CLIPPED_MASK);

  // Clear by byte strobe: byte 0 and the reserved bytes leave bit 11 alone
  std::printf("clipped: write one to clear with strobes\n");
  const uint32_t other_bytes[] = {0x1, 0x4, 0x8, 0xD, 0x0};
  for (uint32_t strobe : other_bytes) {
    write_reg(JBF_ERR, 0xFFFFFFFFu, strobe);
    check(read_reg(JBF_ERR) == JBF_ERR_CLIPPED_MASK, "ERR.CLIPPED cleared with strobes " + hex(strobe));
    check(irq_now(), "irq fell on a write that did not clear CLIPPED");
  }
  write_reg(JBF_ERR, 0xFFFFF7FFu, 0x2);
  check(read_reg(JBF_ERR) == JBF_ERR_CLIPPED_MASK, "ERR.CLIPPED cleared by a zero in bit 11");
  write_reg(JBF_ERR, JBF_ERR_CLIPPED_MASK, 0x2);
  check(read_reg(JBF_ERR) == 0, "ERR.CLIPPED not cleared by a one in bit 11 with byte 1 strobed");
  check(!irq_now(), "irq high after CLIPPED was cleared");

  // A clamp in the cycle of the clearing write stays set
  std::printf("clipped: clamp during its own clear\n");
  dut->demod_regs_clipped_q = 1;
  ApbResult result = apb_access(true, JBF_ERR, JBF_ERR_CLIPPED_MASK, 0xF);
  dut->demod_regs_clipped_q = 0;
  check(!result.error, "ERR write failed");
  check(read_reg(JBF_ERR) & JBF_ERR_CLIPPED_MASK, "clamp during its clear was lost");
  write_reg(JBF_ERR, JBF_ERR_CLIPPED_MASK);
  check(read_reg(JBF_ERR) == 0, "ERR.CLIPPED not cleared");

  // A long run of pulses sets nothing else, and writes never set a flag
  for (int k = 0; k < 50; k++) {
    dut->demod_regs_clipped_q = rng() & 1;
    tick();
  }
  dut->demod_regs_clipped_q = 1;
  tick();
  dut->demod_regs_clipped_q = 0;
  write_reg(JBF_ERR, 0);
  check(read_reg(JBF_ERR) == JBF_ERR_CLIPPED_MASK, "ERR " + hex(read_reg(JBF_ERR)) + " after clamp pulses");
  write_reg(JBF_ERR, 0xFFFFFFFFu);
  check(read_reg(JBF_ERR) == 0, "ERR not clear after writing ones");
  write_reg(JBF_IRQ_EN, JBF_ERR_ALL_MASK);
  check(!irq_now(), "irq high with every flag clear");
  std::printf("clipped: done\n");
}

// POST.WIDE: reset value, strobes, shadow until the swap
void test_wide() {
  check(read_reg(JBF_POST) == JBF_POST_RESET, "POST reset " + hex(read_reg(JBF_POST)));
  check(cfg_field("out_wide") == 0, "active POST.WIDE not zero after reset");
  for (int pass = 0; pass < 40; pass++) {
    uint32_t before = read_reg(JBF_POST);
    uint32_t active = uint32_t(cfg_field("out_wide"));
    uint32_t data = rng();
    uint32_t strobe = pass < 4 ? 0x2 : (rng() & 0xF);
    write_reg(JBF_POST, data, strobe);
    uint32_t mask = JBF_POST_DECIM_MASK | JBF_POST_WIDE_MASK | JBF_POST_GAIN_MASK;
    uint32_t bytes = strobe_mask(strobe);
    uint32_t want = ((before & ~bytes) | (data & bytes)) & mask;
    uint32_t value = read_reg(JBF_POST);
    check(value == want, "POST reads " + hex(value) + " after writing " + hex(data) + " with strobes " +
                             hex(strobe) + ", expected " + hex(want));
    check(cfg_field("out_wide") == active, "active POST.WIDE changed before the swap");
    if (rng() % 3 == 0) {
      apply_swap();
      wait_copy_done();
      check(cfg_field("out_wide") == JBF_FIELD_GET(JBF_POST_WIDE, want), "POST.WIDE not copied at the swap");
      check(cfg_field("out_gain") == JBF_FIELD_GET(JBF_POST_GAIN, want), "output gain not copied at the swap");
      check(cfg_field("decim_log2") == JBF_FIELD_GET(JBF_POST_DECIM, want), "decimation not copied at the swap");
      check(read_reg(JBF_POST) == want, "POST changed by the swap");
    }
  }

  // Set the bit alone, swap it in, then reset
  write_reg(JBF_POST, JBF_POST_RESET | JBF_POST_WIDE_MASK);
  check(read_reg(JBF_POST) == (JBF_POST_RESET | JBF_POST_WIDE_MASK), "POST.WIDE alone does not read back");
  apply_swap();
  wait_copy_done();
  check(cfg_field("out_wide") == 1, "POST.WIDE not active after the swap");
  write_reg(JBF_POST, JBF_POST_RESET);
  check(cfg_field("out_wide") == 1, "active POST.WIDE followed the shadow");
  reset();
  check(read_reg(JBF_POST) == JBF_POST_RESET, "POST after reset " + hex(read_reg(JBF_POST)));
  check(cfg_field("out_wide") == 0, "active POST.WIDE not cleared by reset");
  std::printf("wide: POST.WIDE shadowed, copied at the swap and reset\n");
}

}  // namespace

int main(int argc, char** argv) {
  context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  dut = std::make_unique<Vjbf_regs>(context.get());

  unit_bench::TestArgs args = unit_bench::start_test(context.get(), "regs", "reset", rng);
  const std::string& test = args.test;
  test_name = args.name;

  reset();
  if (test == "reset") {
    test_reset();
  } else if (test == "access") {
    test_access();
  } else if (test == "command") {
    test_command();
  } else if (test == "sticky") {
    test_sticky();
  } else if (test == "errors") {
    test_errors();
  } else if (test == "table") {
    test_table();
  } else if (test == "copyback") {
    test_copyback();
  } else if (test == "clipped") {
    test_clipped();
  } else if (test == "wide") {
    test_wide();
  } else {
    fail("unknown test " + test);
  }

  // Reset in the middle of traffic, then access at once
  dut->apb_psel = 1;
  dut->apb_paddr = JBF_LANE_EN;
  dut->apb_pwrite = 1;
  dut->apb_pwdata = 0;
  dut->apb_pstrb = 0xF;
  tick();
  reset();
  check(read_reg(JBF_LANE_EN) == JBF_LANE_EN_RESET, "LANE_EN after a reset in mid-transfer");
  check(read_reg(JBF_ID) == JBF_ID_VALUE, "first access after reset");

  std::printf("PASS %s (%llu cycles)\n", test_name.c_str(),
              static_cast<unsigned long long>(cycle_count));
  dut->final();
  return 0;
}
