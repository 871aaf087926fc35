// Geometry unit test wrapper

module tb_delay
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned SmallLanes = 2
) (
    input logic clk,
    input logic rst_n,
    input logic two_lane,

    // Scan registers
    input logic [            1:0]                 array_type,
    input logic [   ElementW-1:0]                 element_last,
    input logic [     CurveW-1:0]                 curve_radius,
    input logic [NumElements-1:0][    CoordW-1:0] element_x,
    input logic [NumElements-1:0][    CoordW-1:0] element_z,
    input logic [NumElements-1:0][CoordFracW-1:0] element_x_frac,
    input logic [NumElements-1:0][CoordFracW-1:0] element_z_frac,
    input logic [NumElements-1:0][  ElementW-1:0] channel_map,
    input logic [     PhaseW-1:0]                 nco_step,
    input logic [       LagW-1:0]                 read_lag,
    input logic [     DelayW-1:0]                 sys_offset,
    input logic [            1:0]                 decim_log2,
    input logic [            7:0]                 fnumber,

    // Schedule and line
    input logic [RoundCycleW-1:0] sched_cycle,
    input logic [     RoundW-1:0] sched_round,
    input logic                   fire,
    input logic [            1:0] mode,
    input logic [            9:0] origin,
    input logic [            8:0] angle,
    input logic [            6:0] focus,
    input logic [            8:0] tx_angle,
    input logic [            1:0] beam_count_m1,
    input logic [            7:0] mla_spacing,
    input logic [     DepthW-1:0] depth,
    input logic [     RoundW-1:0] fire_round,
    input logic                   abort_line,
    input logic [     DelayW-1:0] t0,
    input logic [     PhaseW-1:0] nco_phase,
    input logic [             15:0] cos_limit,

    // Transmit square roots
    input  logic                tx_req_valid,
    input  logic [SqrtTagW-1:0] tx_req_tag,
    input  logic [ SqrtInW-1:0] tx_req_operand,
    output logic                tx_ready,
    output logic                tx_rsp_valid,
    output logic [SqrtTagW-1:0] tx_rsp_tag,
    output logic [SqrtOutW-1:0] tx_rsp_root,

    // Pair stream, one field per port
    output logic [Lanes-1:0][           1:0] pair_kind,
    output logic [Lanes-1:0][     BeamW-1:0] pair_beam,
    output logic [Lanes-1:0][  ChannelW-1:0] pair_channel,
    output logic [Lanes-1:0][    DepthW-1:0] pair_sample,
    output logic [Lanes-1:0]                 pair_first,
    output logic [Lanes-1:0]                 pair_last,
    output logic [Lanes-1:0][RingIndexW-1:0] pair_window,
    output logic [Lanes-1:0][  TapCount-1:0] pair_before,
    output logic [Lanes-1:0][     FracW-1:0] pair_fraction,
    output logic [Lanes-1:0][    PhaseW-1:0] pair_phase,
    output logic [Lanes-1:0][    RangeW-1:0] pair_range,

    // Beam geometry and line end
    output logic              geom_valid,
    output logic [ BeamW-1:0] geom_beam,
    output logic [CoordW-1:0] geom_point_x,
    output logic [CoordW-1:0] geom_point_z,
    output logic [CoordW-1:0] geom_center_x,
    output logic [CoordW-1:0] geom_center_z,
    output logic [CenterFracW-1:0] geom_center_x_frac,
    output logic              line_done,
    output logic              lag_error,
    output logic [      31:0] demod_delay_fine
);


  cfg_t cfg;
  sched_t sched;
  line_desc_t line;
  sqrt_req_t tx_req;
  sqrt_rsp_t tx_rsp;
  pair_t [Lanes-1:0] pairs;
  beam_geom_t geom;
  logic full_tx_ready;
  logic small_tx_ready;
  sqrt_rsp_t full_tx_rsp;
  sqrt_rsp_t small_tx_rsp;
  pair_t [Lanes-1:0] full_pairs;
  pair_t [SmallLanes-1:0] small_pairs;
  beam_geom_t full_geom;
  beam_geom_t small_geom;
  logic full_line_done;
  logic small_line_done;
  logic full_lag_error;
  logic small_lag_error;

  always_comb begin
    // The configuration is wider than the replication limit
    /* verilator lint_off WIDTHCONCAT */
    cfg = '0;
    /* verilator lint_on WIDTHCONCAT */
    cfg.array_type = array_type_e'(array_type);
    cfg.element_last = element_last;
    cfg.curve_radius = curve_radius;
    cfg.element_x = element_x;
    cfg.element_z = element_z;
    cfg.element_x_frac = element_x_frac;
    cfg.element_z_frac = element_z_frac;
    cfg.channel_map = channel_map;
    cfg.nco_step = nco_step;
    cfg.read_lag = read_lag;
    cfg.sys_offset = sys_offset;
    cfg.decim_log2 = decim_log2;
    cfg.fnumber = fnumber;
    cfg.cos_limit = cos_limit;
  end

  always_comb begin
    sched.run   = 1'b1;
    sched.cycle = sched_cycle;
    sched.round = sched_round;
  end

  always_comb begin
    line = '0;
    line.fire_round = fire_round;
    line.firing.mode = tx_mode_e'(mode);
    line.firing.origin = origin;
    line.firing.angle = angle;
    line.firing.focus = focus;
    line.scan.tx_angle = tx_angle;
    line.scan.beam_count_m1 = beam_count_m1;
    line.scan.mla_spacing = mla_spacing;
    line.scan.depth = depth;
  end

  always_comb begin
    tx_req.valid = tx_req_valid;
    tx_req.generation = 1'b0;
    tx_req.tag = tx_req_tag;
    tx_req.operand = tx_req_operand;
  end

  // Full build with the real demodulator delay, and a two-lane build with none; only the
  // selected one is fired
  jbf_delay #(
      .Lanes   (Lanes),
      .Channels(LaneChannels),
      .Beams   (NumBeams)
  ) u_delay (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_delay_cfg_q       (delay_cfg(cfg)),
      .afe_all_sched_q        (sched),
      .seq_all_fire_q         (fire && !two_lane),
      .seq_all_line_q         (line),
      .seq_all_abort_q        (abort_line),
      .tx_delay_t0_q          (t0),
      .demod_delay_nco_phase_q(nco_phase),
      .tx_delay_sqrt_req_q    (tx_req),
      .delay_tx_sqrt_ready    (full_tx_ready),
      .delay_tx_sqrt_rsp_q    (full_tx_rsp),
      .delay_apod_pair_q      (full_pairs),
      .delay_apod_beam_q      (full_geom),
      .delay_seq_line_done_q  (full_line_done),
      .delay_all_lag_error_q  (full_lag_error)
  );

  jbf_delay #(
      .Lanes         (SmallLanes),
      .Channels      (LaneChannels),
      .Beams         (NumBeams),
      .DemodDelayFine(0)
  ) u_delay_small (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_delay_cfg_q       (delay_cfg(cfg)),
      .afe_all_sched_q        (sched),
      .seq_all_fire_q         (fire && two_lane),
      .seq_all_line_q         (line),
      .seq_all_abort_q        (abort_line),
      .tx_delay_t0_q          (t0),
      .demod_delay_nco_phase_q(nco_phase),
      .tx_delay_sqrt_req_q    (tx_req),
      .delay_tx_sqrt_ready    (small_tx_ready),
      .delay_tx_sqrt_rsp_q    (small_tx_rsp),
      .delay_apod_pair_q      (small_pairs),
      .delay_apod_beam_q      (small_geom),
      .delay_seq_line_done_q  (small_line_done),
      .delay_all_lag_error_q  (small_lag_error)
  );

  // Show the selected build
  always_comb begin
    pairs = '0;
    if (two_lane) begin
      pairs[SmallLanes-1:0] = small_pairs;
      tx_ready = small_tx_ready;
      tx_rsp = small_tx_rsp;
      geom = small_geom;
      line_done = small_line_done;
      lag_error = small_lag_error;
      demod_delay_fine = '0;
    end else begin
      pairs = full_pairs;
      tx_ready = full_tx_ready;
      tx_rsp = full_tx_rsp;
      geom = full_geom;
      line_done = full_line_done;
      lag_error = full_lag_error;
      demod_delay_fine = 32'(jbf_filter_pkg::DemodDelayFine);
    end
  end

  assign tx_rsp_valid = tx_rsp.valid;
  assign tx_rsp_tag   = tx_rsp.tag;
  assign tx_rsp_root  = tx_rsp.root;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign pair_kind[l] = pairs[l].kind;
    assign pair_beam[l] = pairs[l].beam;
    assign pair_channel[l] = pairs[l].channel;
    assign pair_sample[l] = pairs[l].sample;
    assign pair_first[l] = pairs[l].sample_first;
    assign pair_last[l] = pairs[l].sample_last;
    assign pair_window[l] = pairs[l].window_index;
    assign pair_before[l] = pairs[l].tap_before_start;
    assign pair_fraction[l] = pairs[l].fraction;
    assign pair_phase[l] = pairs[l].phase;
    assign pair_range[l] = pairs[l].range;
  end

  assign geom_valid = geom.valid;
  assign geom_beam = geom.beam;
  assign geom_point_x = geom.point_x;
  assign geom_point_z = geom.point_z;
  assign geom_center_x = geom.center_x;
  assign geom_center_z = geom.center_z;
  assign geom_center_x_frac = geom.center_x_frac;

endmodule
