// Checker self-test bench

module tb_checkers
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output logic passed,
    output int   errors_reported
);

  localparam int unsigned RoundLength = 4 * Channels;
  localparam int unsigned RetireSlots = 2000;
  localparam int unsigned FractionPerFine = 2 ** (FracW - 9);

  string test_name;
  logic retire_test;
  int unsigned fault_slot;
  int unsigned features;

  // Sum stimulus and the stream the checker sees
  window_pair_t [Lanes-1:0] sum_pair;
  beam_sample_t sum_sample;
  beam_sample_t checked_sample;
  beam_sample_t held_sample;

  int unsigned stream_cycle;
  int unsigned stream_sample;
  int unsigned stream_beams;
  int unsigned retired_data;
  int unsigned run_cycles;
  logic abort_sent;
  logic line_quiet;
  logic fault_done;
  logic hold_valid;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "retire_clean";
    if (!$value$plusargs("fault=%d", fault_slot)) fault_slot = 37;
    if (!$value$plusargs("features=%h", features)) features = 'hff;
    retire_test = test_name.substr(0, 5) == "retire";
    $display("tb_checkers: test %s, fault at sample %0d", test_name, fault_slot);
  end

  // Draw one random window pair for a lane
  function automatic window_pair_t random_pair(input int unsigned beam, input int unsigned channel,
                                               input int unsigned sample, input logic last);
    window_pair_t window;
    int unsigned  draw;
    window = '0;
    window.wpair.pair.kind = PairData;
    window.wpair.pair.beam = BeamW'(beam);
    window.wpair.pair.channel = ChannelW'(channel);
    window.wpair.pair.sample = DepthW'(sample);
    window.wpair.pair.sample_first = sample == 0;
    window.wpair.pair.sample_last = last;
    window.wpair.pair.window_index = RingIndexW'($urandom);
    window.wpair.pair.fraction = features[2] ? FracW'($urandom) : '0;
    window.wpair.pair.phase = features[3] ? PhaseW'($urandom) : '0;
    window.wpair.pair.range = RangeW'($urandom);
    draw = $urandom_range(0, 99);
    window.wpair.in_aperture = !features[0] || draw < 80;
    window.wpair.dead = features[0] && $urandom_range(0, 99) < 8;
    window.wpair.weight = 16'h8000;
    if (features[1]) begin
      window.wpair.weight = window.wpair.in_aperture ? WeightW'($urandom_range(0, 32768)) : '0;
      if ($urandom_range(0, 9) == 0) window.wpair.weight = window.wpair.in_aperture ? 16'h8000 : '0;
    end
    window.out_of_window = features[0] && $urandom_range(0, 99) < 5;
    for (int t = 0; t < TapCount; t++) begin
      if (features[4] && $urandom_range(0, 19) == 0) begin
        window.taps[t].i = $urandom_range(0, 1) != 0 ? 16'sh7fff : 16'sh8000;
        window.taps[t].q = $urandom_range(0, 1) != 0 ? 16'sh7fff : 16'sh8000;
      end else begin
        window.taps[t].i = IqW'($urandom);
        window.taps[t].q = IqW'($urandom);
      end
    end
    return window;
  endfunction

  // Drive a round schedule of pairs with occasional aborts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_pair      <= '0;
      stream_cycle  <= 0;
      stream_sample <= 0;
      stream_beams  <= Beams;
      abort_sent    <= 1'b0;
      line_quiet    <= 1'b0;
    end else begin
      int unsigned slot;
      int unsigned channel;
      slot    = stream_cycle / Channels;
      channel = stream_cycle % Channels;
      stream_cycle <= (stream_cycle + 1) % RoundLength;
      if (stream_cycle == RoundLength - 1) begin
        stream_sample <= line_quiet ? 0 : stream_sample + 1;
        stream_beams  <= $urandom_range(1, Beams);
        line_quiet    <= 1'b0;
      end

      // An aborted line goes quiet until the next round starts a new one
      if (test_name == "retire_abort" && !line_quiet && $urandom_range(0, 199) == 0) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          sum_pair[lane] <= '0;
          sum_pair[lane].wpair.pair.kind <= PairAbort;
        end
        abort_sent <= 1'b1;
        line_quiet <= 1'b1;
      end else if (slot < stream_beams && !line_quiet && retire_test) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          sum_pair[lane] <= random_pair(slot, channel, stream_sample, stream_sample % 50 == 49);
        end
      end else begin
        sum_pair <= '0;
      end
    end
  end

  jbf_sum #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_sum (
      .clk              (clk),
      .rst_n            (rst_n),
      .echo_sum_pair_q  (sum_pair),
      .sum_post_sample_q(sum_sample)
  );

  // Apply the test's fault to the retiring stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_data <= 0;
      fault_done   <= 1'b0;
      hold_valid   <= 1'b0;
      held_sample  <= '0;
    end else begin
      if (sum_sample.kind == BeamData) retired_data <= retired_data + 1;
      if (sum_sample.kind == BeamData && retired_data == fault_slot && !fault_done) begin
        fault_done  <= 1'b1;
        hold_valid  <= test_name == "retire_late" || test_name == "retire_extra";
        held_sample <= sum_sample;
      end else begin
        hold_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    checked_sample = sum_sample;
    if (sum_sample.kind == BeamData && retired_data == fault_slot && !fault_done) begin
      case (test_name)
        "retire_corrupt": checked_sample.i = sum_sample.i ^ 32'sd8;
        "retire_swap": checked_sample.q = sum_sample.i;
        "retire_drop", "retire_late": checked_sample = '0;
        default: ;
      endcase
    end
    if (hold_valid) checked_sample = held_sample;
  end

  jbf_retire_checker #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_retire (
      .clk              (clk),
      .rst_n            (rst_n),
      .echo_sum_pair_q  (sum_pair),
      .sum_post_sample_q(checked_sample)
  );

  // Decide the verdict once enough samples have retired
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done       <= 1'b0;
      passed     <= 1'b0;
      run_cycles <= 0;
    end else if (!done) begin
      run_cycles <= run_cycles + 1;
      if (run_cycles % 8192 == 0) begin
        $display("tb_checkers: cycle %0d, %0d samples retired, %0d delays and %0d weights checked",
                 run_cycles, retired_data, u_geometry.delays_checked, u_geometry.weights_checked);
      end
      if (retire_test && retired_data >= RetireSlots) begin
        done   <= 1'b1;
        passed <= verdict();
      end else if (!retire_test && geometry_finished) begin
        done   <= 1'b1;
        passed <= geometry_verdict();
      end
    end
  end

  // Compare the failures seen with the failures this test must cause
  function automatic logic verdict();
    int unsigned content;
    int unsigned missing;
    int unsigned extra;
    int unsigned latency;
    logic ok;
    content = 0;
    missing = 0;
    extra   = 0;
    latency = 0;
    case (test_name)
      "retire_corrupt", "retire_swap": content = 1;
      "retire_drop": missing = 1;
      "retire_extra": extra = 1;
      "retire_late": latency = 1;
      default: ;
    endcase
    ok = u_retire.failures_content == content && u_retire.failures_missing == missing
        && u_retire.failures_extra == extra && u_retire.failures_latency == latency
        && u_retire.failures_stream == 0 && u_retire.samples_checked + content > RetireSlots / 2
        && u_sum.u_retire_checker.failures == 0
        && u_sum.u_retire_checker.samples_checked > RetireSlots / 2;
    if (test_name == "retire_abort") ok = ok && abort_sent && u_retire.aborts_checked > 0;
    $display(
        "tb_checkers: retire checker saw content %0d, missing %0d, extra %0d, latency %0d, stream %0d",
        u_retire.failures_content, u_retire.failures_missing, u_retire.failures_extra,
        u_retire.failures_latency, u_retire.failures_stream);
    $display("tb_checkers: expected content %0d, missing %0d, extra %0d, latency %0d, stream 0",
             content, missing, extra, latency);
    $display("tb_checkers: %0d samples and %0d aborts checked", u_retire.samples_checked,
             u_retire.aborts_checked);
    $display("tb_checkers: checker bound in jbf_sum checked %0d samples, %0d failures",
             u_sum.u_retire_checker.samples_checked, u_sum.u_retire_checker.failures);
    return ok;
  endfunction

  assign errors_reported = int'(u_retire.failures + u_sum.u_retire_checker.failures
      + u_geometry.failures);

  // Geometry and weight stimulus

  import "DPI-C" function int jbf_geometry_line_open(
    input int array_type,
    input int curve_radius,
    input int sys_offset,
    input int element_last,
    input int mode,
    input int origin,
    input int angle,
    input int focus,
    input int tx_angle,
    input int beams,
    input int spacing,
    input int depth,
    input int fire_round,
    input int t0
  );

  import "DPI-C" function void jbf_geometry_line_element(
    input int handle,
    input int index,
    input int element,
    input int x,
    input int z,
    input int dead
  );

  import "DPI-C" function void jbf_geometry_line_apod(
    input int handle,
    input int fnumber,
    input int window,
    input int tukey_taper,
    input int cos_limit
  );

  import "DPI-C" function void jbf_geometry_line_phase(
    input int handle,
    input int nco_step,
    input int nco_phase
  );

  import "DPI-C" function void jbf_geometry_line_fraction(
    input int handle,
    input int fraction_bits
  );

  import "DPI-C" function void tb_geometry_encode(
    input  int handle,
    input  int lane,
    input  int channel,
    input  int beam,
    input  int sample,
    output int window_index,
    output int fraction,
    output int phase,
    output int range
  );

  import "DPI-C" function void tb_geometry_point(
    input  int handle,
    input  int beam,
    input  int sample,
    output int point_x,
    output int point_z,
    output int center_x,
    output int center_x_frac
  );

  localparam int GeometryFireCycle = 200;
  localparam int GeometryLag = 20;
  localparam int GeometryDepth = 160;
  localparam int GeometryFireRound = 65530;
  localparam int GeometryT0 = 3100;
  localparam int GeometryNcoPhase = 12345;
  localparam int GeometryNcoStep = 8738;
  localparam int BeamLead = 47;
  localparam int FaultLane = Lanes / 2;
  localparam int AbortSample = 70;
  localparam int AbortLead = 22;

  cfg_t geometry_cfg;
  line_desc_t geometry_line;
  logic geometry_fire;
  logic geometry_finished;
  pair_t [Lanes-1:0] geometry_pair;
  beam_geom_t geometry_beam;
  weighted_pair_t [Lanes-1:0] apod_pair;
  weighted_pair_t [Lanes-1:0] checked_apod_pair;
  pair_t [Lanes-1:0] checked_delay_pair;
  int geometry_handle;
  longint geometry_cycle;
  longint geometry_fire_at;
  logic geometry_abort;
  logic geometry_restarted;
  logic delay_fault_done;
  logic weight_fault_done;
  logic weight_fault_now;
  logic delay_fault_now;

  // Linear array of 128 elements at 936 fine units pitch, three dead elements
  always_comb begin
    geometry_cfg = '0;
    geometry_cfg.array_type = ArrayLinear;
    geometry_cfg.element_last = ElementW'(NumElements - 1);
    for (int e = 0; e < NumElements; e++) begin
      geometry_cfg.element_x[e]   = CoordW'((2 * e - 127) * 468);
      geometry_cfg.element_z[e]   = '0;
      geometry_cfg.channel_map[e] = ElementW'(e);
    end
    geometry_cfg.dead_mask[40] = 1'b1;
    geometry_cfg.dead_mask[41] = 1'b1;
    geometry_cfg.dead_mask[90] = 1'b1;
    geometry_cfg.nco_step = PhaseW'(GeometryNcoStep);
    geometry_cfg.fnumber = 8'h18;
    geometry_cfg.window = test_name == "weight_tukey" ? WindowTukey : WindowHann;
    geometry_cfg.tukey_taper = 8'h80;
    geometry_cfg.sys_offset = DelayW'(120);

    geometry_line = '0;
    geometry_line.fire_round = RoundW'(GeometryFireRound);
    geometry_line.firing.mode = TxFocused;
    geometry_line.firing.focus = 7'd12;
    geometry_line.firing.angle = 9'sd12;
    geometry_line.firing.origin = 10'sd3;
    geometry_line.scan.beam_count_m1 = 2'(Beams - 1);
    geometry_line.scan.mla_spacing = 8'd24;
    geometry_line.scan.depth = DepthW'(GeometryDepth);
  end

  // Open the bench's own copy of the line for the encoder
  initial begin
    geometry_handle = jbf_geometry_line_open(
        0,
        0,
        120,
        NumElements - 1,
        0,
        3,
        12,
        12,
        0,
        Beams,
        24,
        GeometryDepth,
        GeometryFireRound,
        GeometryT0
    );
    for (int e = 0; e < NumElements; e++) begin
      jbf_geometry_line_element(geometry_handle, e, e, (2 * e - 127) * 468, 0,
                                (e == 40 || e == 41 || e == 90) ? 1 : 0);
    end
    jbf_geometry_line_apod(geometry_handle, 'h18, test_name == "weight_tukey" ? 2 : 1, 'h80, 0);
    jbf_geometry_line_phase(geometry_handle, GeometryNcoStep, GeometryNcoPhase);
    jbf_geometry_line_fraction(geometry_handle, int'(FracW));
  end

  // Fire one line and stream its pairs and beam geometry on the schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_cycle <= 0;
      geometry_fire <= 1'b0;
      geometry_fire_at <= GeometryFireCycle;
      geometry_abort <= 1'b0;
      geometry_restarted <= 1'b0;
      geometry_pair <= '0;
      geometry_beam <= '0;
      geometry_finished <= 1'b0;
    end else if (!retire_test) begin
      longint since;
      longint ahead;
      geometry_cycle <= geometry_cycle + 1;
      geometry_fire  <= geometry_cycle == geometry_fire_at && test_name != "geometry_unfired";
      since = geometry_cycle - geometry_fire_at - 64 * GeometryLag;
      ahead = since + BeamLead;
      geometry_pair  <= '0;
      geometry_beam  <= '0;
      geometry_abort <= 1'b0;

      // Abort the first line in mid-line and fire it again later
      if (test_name == "geometry_abort" && !geometry_restarted && since >= 64 * AbortSample - AbortLead)
      begin
        if (since == 64 * AbortSample - AbortLead) geometry_abort <= 1'b1;
        if (since == 64 * AbortSample) begin
          for (int lane = 0; lane < Lanes; lane++) geometry_pair[lane].kind <= PairAbort;
          geometry_fire_at   <= geometry_cycle + 300;
          geometry_restarted <= 1'b1;
        end
        since = -1;
        ahead = -1;
      end

      // Pairs of slot s, channel c, sample n
      if (since >= 0 && since / 64 < GeometryDepth && (since % 64) / Channels < Beams) begin
        int sample;
        int beam;
        int channel;
        sample  = int'(since / 64);
        beam    = int'((since % 64) / Channels);
        channel = int'(since % Channels);
        for (int lane = 0; lane < Lanes; lane++) begin
          int window_index;
          int fraction;
          int phase;
          int range;
          tb_geometry_encode(geometry_handle, lane, channel, beam, sample, window_index, fraction,
                             phase, range);
          geometry_pair[lane].kind <= PairData;
          geometry_pair[lane].beam <= BeamW'(beam);
          geometry_pair[lane].channel <= ChannelW'(channel);
          geometry_pair[lane].sample <= DepthW'(sample);
          geometry_pair[lane].sample_first <= sample == 0;
          geometry_pair[lane].sample_last <= sample == GeometryDepth - 1;
          geometry_pair[lane].window_index <= RingIndexW'(window_index);
          geometry_pair[lane].fraction <= FracW'(fraction);
          geometry_pair[lane].phase <= PhaseW'(phase);
          geometry_pair[lane].range <= RangeW'(range);
        end
      end

      // Beam geometry ahead of the channel 0 token of its slot
      if (ahead >= 0 && ahead / 64 < GeometryDepth && ahead % Channels == 0
          && (ahead % 64) / Channels < Beams) begin
        int point_x;
        int point_z;
        int center_x;
        int center_x_frac;
        tb_geometry_point(geometry_handle, int'((ahead % 64) / Channels), int'(ahead / 64), point_x,
                          point_z, center_x, center_x_frac);
        geometry_beam.valid <= 1'b1;
        geometry_beam.beam <= BeamW'((ahead % 64) / Channels);
        geometry_beam.point_x <= CoordW'(point_x);
        geometry_beam.point_z <= CoordW'(point_z);
        geometry_beam.center_x <= CoordW'(center_x);
        geometry_beam.center_x_frac <= CenterFracW'(center_x_frac);
      end

      if (since > 64 * GeometryDepth + 64) geometry_finished <= 1'b1;
    end
  end

  jbf_apod #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_apod (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_apod_cfg_q  (apod_cfg(geometry_cfg)),
      .delay_apod_pair_q(geometry_pair),
      .delay_apod_beam_q(geometry_beam),
      .apod_echo_pair_q (apod_pair)
  );

  // Pick the pairs that carry the injected faults
  assign delay_fault_now = !delay_fault_done && geometry_pair[0].kind == PairData
      && 32'(geometry_pair[0].sample) >= fault_slot && geometry_pair[0].channel == 4'd5;
  assign weight_fault_now = !weight_fault_done && apod_pair[FaultLane].pair.kind == PairData
      && 32'(apod_pair[FaultLane].pair.sample) >= fault_slot && apod_pair[FaultLane].in_aperture
      && apod_pair[FaultLane].weight > 16'h5000 && !apod_pair[FaultLane].dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_fault_done  <= 1'b0;
      weight_fault_done <= 1'b0;
    end else begin
      if (delay_fault_now) delay_fault_done <= 1'b1;
      if (weight_fault_now) weight_fault_done <= 1'b1;
    end
  end

  always_comb begin
    checked_delay_pair = geometry_pair;
    if (delay_fault_now) begin
      case (test_name)
        "geometry_delay":
        checked_delay_pair[0].fraction = geometry_pair[0].fraction + FracW'(10 * FractionPerFine);
        "geometry_window":
        checked_delay_pair[0].window_index = geometry_pair[0].window_index + 1'b1;
        "geometry_phase": checked_delay_pair[0].phase = geometry_pair[0].phase + PhaseW'(3000);
        "geometry_range": checked_delay_pair[0].range = geometry_pair[0].range + RangeW'(4);
        default: ;
      endcase
    end
    checked_apod_pair = apod_pair;
    if (weight_fault_now) begin
      case (test_name)
        "weight_value": begin
          checked_apod_pair[FaultLane].weight = apod_pair[FaultLane].weight - WeightW'(1500);
        end
        "weight_aperture": begin
          checked_apod_pair[FaultLane].in_aperture = 1'b0;
          checked_apod_pair[FaultLane].weight = '0;
        end
        "weight_dead": checked_apod_pair[FaultLane].dead = 1'b1;
        default: ;
      endcase
    end
  end

  jbf_geometry_checker #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_geometry (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_all_cfg_q         (geometry_cfg),
      .seq_all_fire_q         (geometry_fire),
      .seq_all_line_q         (geometry_line),
      .seq_all_abort_q        (geometry_abort),
      .tx_delay_t0_q          (DelayW'(GeometryT0)),
      .demod_delay_nco_phase_q(PhaseW'(GeometryNcoPhase)),
      .delay_apod_pair_q      (checked_delay_pair),
      .apod_echo_pair_q       (checked_apod_pair)
  );

  // Compare the geometry checker's failures with the injected fault
  function automatic logic geometry_verdict();
    int unsigned delay;
    int unsigned phase;
    int unsigned range;
    int unsigned aperture;
    int unsigned weight;
    int unsigned dead;
    int unsigned stream;
    int unsigned lines;
    logic ok;
    stream = 0;
    lines = test_name == "geometry_abort" ? 2 : 1;
    delay = 0;
    phase = 0;
    range = 0;
    aperture = 0;
    weight = 0;
    dead = 0;
    case (test_name)
      "geometry_delay", "geometry_window": delay = 1;
      "geometry_phase": phase = 1;
      "geometry_range": range = 1;
      "weight_value": weight = 1;
      "weight_aperture": aperture = 1;
      "weight_dead": dead = 1;
      "geometry_unfired": begin
        stream = 2;
        lines  = 0;
      end
      default: ;
    endcase
    ok = u_geometry.failures_delay == delay && u_geometry.failures_phase == phase
        && u_geometry.failures_range == range && u_geometry.failures_aperture == aperture
        && u_geometry.failures_weight == weight && u_geometry.failures_dead == dead
        && u_geometry.failures_stream == stream && u_geometry.lines_fired == lines
        && (lines == 0 || (u_geometry.delays_checked > 0 && u_geometry.weights_checked > 0));
    $display(
        "tb_checkers: geometry checker saw delay %0d, phase %0d, range %0d, aperture %0d, weight %0d, dead %0d, stream %0d",
        u_geometry.failures_delay, u_geometry.failures_phase, u_geometry.failures_range,
        u_geometry.failures_aperture, u_geometry.failures_weight, u_geometry.failures_dead,
        u_geometry.failures_stream);
    $display(
        "tb_checkers: expected delay %0d, phase %0d, range %0d, aperture %0d, weight %0d, dead %0d, stream %0d",
        delay, phase, range, aperture, weight, dead, stream);
    $display("tb_checkers: %0d lines fired, expected %0d", u_geometry.lines_fired, lines);
    $display("tb_checkers: %0d delays and %0d weights checked, %0d at the aperture edge",
             u_geometry.delays_checked, u_geometry.weights_checked, u_geometry.weights_edge);
    return ok;
  endfunction

endmodule
