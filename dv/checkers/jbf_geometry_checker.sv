// Delay and weight checker against the exact geometry

// The model is behavioural, so its clocked process uses blocking assignments
// and reads only some fields of the structs it is given.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module jbf_geometry_checker
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams
) (
    input logic                        clk,
    input logic                        rst_n,
    input cfg_t                        regs_all_cfg_q,
    input logic                        seq_all_fire_q,
    input line_desc_t                  seq_all_line_q,
    input logic                        seq_all_abort_q,
    input logic           [DelayW-1:0] tx_delay_t0_q,
    input logic           [PhaseW-1:0] demod_delay_nco_phase_q,
    input pair_t          [ Lanes-1:0] delay_apod_pair_q,
    input weighted_pair_t [ Lanes-1:0] apod_echo_pair_q
);

`ifndef SYNTHESIS

  // Bound of 1/16 RF sample, asserted from 5 mm (two RF samples of range per output sample)
  localparam real DelayBound = 8.0;
  localparam int unsigned MinCheckedSample = 61;
  localparam real RangeBound = 2.5;
  localparam longint PhaseCaptureDelay = 129;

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

  import "DPI-C" function void jbf_geometry_line_element_fraction(
    input int handle,
    input int index,
    input int x_frac,
    input int z_frac
  );

  import "DPI-C" function void jbf_geometry_line_apod(
    input int handle,
    input int fnumber,
    input int window,
    input int tukey_taper,
    input int cos_limit
  );

  import "DPI-C" function void jbf_geometry_line_fraction(
    input int handle,
    input int fraction_bits
  );

  import "DPI-C" function void jbf_geometry_line_phase(
    input int handle,
    input int nco_step,
    input int nco_phase
  );

  import "DPI-C" function int jbf_geometry_check_delay(
    input  int  handle,
    input  int  lane,
    input  int  channel,
    input  int  beam,
    input  int  sample,
    input  int  window_index,
    input  int  fraction,
    input  int  phase,
    input  int  range,
    output real delay_exact,
    output real delay_error,
    output real phase_error,
    output real phase_tolerance,
    output real range_error
  );

  import "DPI-C" function int jbf_geometry_check_weight(
    input  int  handle,
    input  int  lane,
    input  int  channel,
    input  int  beam,
    input  int  sample,
    input  int  in_aperture,
    input  int  weight,
    output int  aperture_expected,
    output int  dead_expected,
    output real weight_expected,
    output real weight_tolerance
  );

  typedef struct {
    int handle;
    longint fire_cycle;
  } fired_t;

  longint cycle_count;
  longint abort_cycle;
  fired_t delay_pending[$];
  fired_t apod_pending[$];
  fired_t phase_pending[$];
  int delay_line;
  int apod_line;

  // Results, read by the self-test and printed at the end
  int unsigned failures;
  int unsigned failures_delay;
  int unsigned failures_phase;
  int unsigned failures_range;
  int unsigned failures_aperture;
  int unsigned failures_weight;
  int unsigned failures_dead;
  int unsigned failures_stream;
  int unsigned phase_misses_ignored;
  bit phase_check;
  int unsigned lines_fired;
  int unsigned delays_checked;
  int unsigned delays_near;
  int unsigned delays_outside;
  int unsigned weights_checked;
  int unsigned weights_edge;
  real worst_delay;
  real worst_delay_near;
  real worst_phase;
  real worst_weight;
  string worst_delay_where;
  string worst_weight_where;

  // Count a failure and report it
  task automatic fail(input string category, input string message);
    failures++;
    case (category)
      "delay": failures_delay++;
      "phase": failures_phase++;
      "range": failures_range++;
      "aperture": failures_aperture++;
      "weight": failures_weight++;
      "dead": failures_dead++;
      default: failures_stream++;
    endcase
    $error("jbf_geometry_checker %m: cycle %0d: %s: %s", cycle_count, category, message);
  endtask

  function automatic string locate(input int line, input pair_t pair, input int lane);
    return $sformatf(
        "line %0d beam %0d sample %0d lane %0d channel %0d",
        line,
        pair.beam,
        pair.sample,
        lane,
        pair.channel
    );
  endfunction

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // Snapshot a fired line and its configuration for the model
  task automatic open_line();
    int handle;
    int beams;
    fired_t entry;
    beams = int'(seq_all_line_q.scan.beam_count_m1) + 1;
    if (beams > int'(Beams)) beams = int'(Beams);
    handle = jbf_geometry_line_open(
        int'(regs_all_cfg_q.array_type),
        int'(regs_all_cfg_q.curve_radius),
        int'(regs_all_cfg_q.sys_offset),
        int'(regs_all_cfg_q.element_last),
        int'(seq_all_line_q.firing.mode),
        int'($signed(
            seq_all_line_q.firing.origin
        )),
        int'($signed(
            seq_all_line_q.firing.angle
        )),
        int'(seq_all_line_q.firing.focus),
        int'($signed(
            seq_all_line_q.scan.tx_angle
        )),
        beams,
        int'(seq_all_line_q.scan.mla_spacing),
        int'(seq_all_line_q.scan.depth),
        int'(seq_all_line_q.fire_round),
        int'(tx_delay_t0_q)
    );
    for (int index = 0; index < NumElements; index++) begin
      jbf_geometry_line_element(handle, index, int'(regs_all_cfg_q.channel_map[index]),
                                int'($signed(regs_all_cfg_q.element_x[index])), int'($signed(
                                regs_all_cfg_q.element_z[index])),
                                int'(regs_all_cfg_q.dead_mask[index]));
      jbf_geometry_line_element_fraction(handle, index, int'(regs_all_cfg_q.element_x_frac[index]),
                                         int'(regs_all_cfg_q.element_z_frac[index]));
    end
    jbf_geometry_line_apod(handle, int'(regs_all_cfg_q.fnumber), int'(regs_all_cfg_q.window),
                           int'(regs_all_cfg_q.tukey_taper), int'(regs_all_cfg_q.cos_limit));
    jbf_geometry_line_fraction(handle, int'(FracW));
    entry = '{handle: handle, fire_cycle: cycle_count};
    delay_pending.push_back(entry);
    apod_pending.push_back(entry);
    entry.fire_cycle = cycle_count + PhaseCaptureDelay;
    phase_pending.push_back(entry);
    lines_fired++;
  endtask

  // Start, end or continue the line of one stream
  task automatic follow_line(input pair_t head, input string stream, ref fired_t pending[$],
                             ref int current);
    if (head.kind == PairAbort) begin
      current = -1;
      while (pending.size() != 0 && pending[0].fire_cycle <= abort_cycle)
      void'(pending.pop_front());
    end else if (head.kind == PairData && head.sample == '0 && head.beam == '0
                 && head.channel == '0) begin
      if (!head.sample_first) fail("stream", {stream, ": sample 0 without sample_first"});
      if (pending.size() == 0) begin
        fail("stream", {stream, ": first pair of a line that was never fired"});
        current = -1;
      end else begin
        current = pending.pop_front().handle;
      end
    end
  endtask

  // Compare the delay, range and phase of every pair
  task automatic check_delays();
    for (int lane = 0; lane < Lanes; lane++) begin
      pair_t pair;
      int in_limits;
      real exact;
      real error;
      real phase_error;
      real phase_tolerance;
      real range_error;
      pair = delay_apod_pair_q[lane];
      if (32'(pair.channel) >= Channels) begin
        fail("stream", $sformatf("lane %0d channel %0d outside the build", lane, pair.channel));
      end
      in_limits = jbf_geometry_check_delay(
          delay_line,
          lane,
          int'(pair.channel),
          int'(pair.beam),
          int'(pair.sample),
          int'(pair.window_index),
          int'(pair.fraction),
          int'(pair.phase),
          int'(pair.range),
          exact,
          error,
          phase_error,
          phase_tolerance,
          range_error
      );
      if (in_limits == 0) begin
        delays_outside++;
      end else if (32'(pair.sample) < MinCheckedSample) begin
        delays_near++;
        if (magnitude(error) > worst_delay_near) worst_delay_near = magnitude(error);
      end else begin
        delays_checked++;
        if (magnitude(error) > worst_delay) begin
          worst_delay = magnitude(error);
          worst_delay_where = locate(delay_line, pair, lane);
        end
        if (magnitude(phase_error) > worst_phase) worst_phase = magnitude(phase_error);
        if (magnitude(error) > DelayBound) begin
          fail("delay", $sformatf(
               "%s: delay used %.2f, exact %.2f, error %.2f fine units",
               locate(
                   delay_line, pair, lane
               ),
               exact + error,
               exact,
               error
               ));
        end
        if (magnitude(phase_error) > phase_tolerance && !phase_check) begin
          phase_misses_ignored++;
        end else if (magnitude(phase_error) > phase_tolerance) begin
          fail("phase", $sformatf(
               "%s: phase %0d off by %.1f, tolerance %.1f",
               locate(
                   delay_line, pair, lane
               ),
               pair.phase,
               phase_error,
               phase_tolerance
               ));
        end
      end
      if (in_limits != 0 && magnitude(range_error) > RangeBound) begin
        fail("range", $sformatf(
             "%s: range %0d off the exact distance by %.2f",
             locate(
                 delay_line, pair, lane
             ),
             pair.range,
             range_error
             ));
      end
    end
  endtask

  // Compare aperture membership, dead flag and weight of every pair
  task automatic check_weights();
    for (int lane = 0; lane < Lanes; lane++) begin
      weighted_pair_t wpair;
      int code;
      int aperture_expected;
      int dead_expected;
      real expected;
      real tolerance;
      real error;
      wpair = apod_echo_pair_q[lane];
      code = jbf_geometry_check_weight(
          apod_line,
          lane,
          int'(wpair.pair.channel),
          int'(wpair.pair.beam),
          int'(wpair.pair.sample),
          int'(wpair.in_aperture),
          int'(wpair.weight),
          aperture_expected,
          dead_expected,
          expected,
          tolerance
      );
      if (int'(wpair.dead) != dead_expected) begin
        fail("dead", $sformatf(
             "%s: dead %0d, expected %0d",
             locate(
                 apod_line, wpair.pair, lane
             ),
             wpair.dead,
             dead_expected
             ));
      end
      if (code == 2) begin
        weights_edge++;
      end else begin
        weights_checked++;
        error = real'(wpair.weight) - expected;
        if (int'(wpair.in_aperture) != aperture_expected) begin
          fail("aperture", $sformatf(
               "%s: in_aperture %0d, expected %0d",
               locate(
                   apod_line, wpair.pair, lane
               ),
               wpair.in_aperture,
               aperture_expected
               ));
        end else if (magnitude(error) > tolerance) begin
          fail("weight", $sformatf(
               "%s: weight %0d, expected %.1f within %.1f",
               locate(
                   apod_line, wpair.pair, lane
               ),
               wpair.weight,
               expected,
               tolerance
               ));
        end else if (32'(wpair.pair.sample) >= MinCheckedSample && magnitude(
                error
            ) > worst_weight) begin
          worst_weight = magnitude(error);
          worst_weight_where = $sformatf(
              "%s (weight %0d, tolerance %.1f)",
              locate(
                  apod_line, wpair.pair, lane
              ),
              wpair.weight,
              tolerance
          );
        end
      end
      if (!wpair.in_aperture && wpair.weight != '0) begin
        fail(
            "weight", $sformatf(
            "%s: weight %0d outside the aperture", locate(apod_line, wpair.pair, lane), wpair.weight
            ));
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_pending.delete();
      apod_pending.delete();
      phase_pending.delete();
      delay_line  = -1;
      apod_line   = -1;
      abort_cycle = -1;
    end else begin
      cycle_count++;
      if (seq_all_abort_q) abort_cycle = cycle_count;
      if (seq_all_fire_q) open_line();

      // Take the NCO phase at its stated cycle after the fire
      if (phase_pending.size() != 0 && phase_pending[0].fire_cycle == cycle_count) begin
        jbf_geometry_line_phase(phase_pending[0].handle, int'(regs_all_cfg_q.nco_step),
                                int'(demod_delay_nco_phase_q));
        void'(phase_pending.pop_front());
      end

      follow_line(delay_apod_pair_q[0], "delay", delay_pending, delay_line);
      if (delay_apod_pair_q[0].kind == PairData && delay_line >= 0) check_delays();

      follow_line(apod_echo_pair_q[0].pair, "apod", apod_pending, apod_line);
      if (apod_echo_pair_q[0].pair.kind == PairData && apod_line >= 0) check_weights();
    end
  end

  initial begin
    cycle_count = 0;
    failures = 0;
    failures_delay = 0;
    failures_phase = 0;
    failures_range = 0;
    failures_aperture = 0;
    failures_weight = 0;
    failures_dead = 0;
    failures_stream = 0;
    phase_misses_ignored = 0;

    // Diagnostic runs can set +geometry_phase_off to count phase misses instead of failing on them
    phase_check = !$test$plusargs("geometry_phase_off");
    lines_fired = 0;
    delays_checked = 0;
    delays_near = 0;
    delays_outside = 0;
    weights_checked = 0;
    weights_edge = 0;
    worst_delay = 0.0;
    worst_delay_near = 0.0;
    worst_phase = 0.0;
    worst_weight = 0.0;
    worst_delay_where = "none";
    worst_weight_where = "none";
  end

  // Report the worst errors seen
  final begin
    $display(
        "jbf_geometry_checker %m: %0d lines, %0d delays checked from 5 mm, %0d nearer, %0d outside the limits",
        lines_fired, delays_checked, delays_near, delays_outside);
    $display(
        "jbf_geometry_checker %m: worst delay error %.3f fine units (%.4f RF sample) at %s, bound %.1f",
        worst_delay, worst_delay / 128.0, worst_delay_where, DelayBound);
    $display(
        "jbf_geometry_checker %m: worst delay error nearer than 5 mm %.3f fine units, worst phase error %.1f",
        worst_delay_near, worst_phase);
    $display(
        "jbf_geometry_checker %m: %0d weights checked, %0d at the aperture edge, worst weight error from 5 mm %.1f LSB at %s",
        weights_checked, weights_edge, worst_weight, worst_weight_where);
    if (!phase_check) begin
      $display("jbf_geometry_checker %m: phase check off, %0d phase misses counted and not failed",
               phase_misses_ignored);
    end
    $display("jbf_geometry_checker %m: %0d failures", failures);
  end

`endif

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
