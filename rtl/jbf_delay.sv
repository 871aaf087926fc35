// Receive focusing

module jbf_delay
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams,
    parameter int DemodDelayFine = jbf_filter_pkg::DemodDelayFine
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Only the geometry fields of the configuration and the line are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  delay_cfg_t              regs_delay_cfg_q,
    input  sched_t                  afe_all_sched_q,
    input  logic                    seq_all_fire_q,
    input  line_desc_t              seq_all_line_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    seq_all_abort_q,
    input  logic       [DelayW-1:0] tx_delay_t0_q,
    input  logic       [PhaseW-1:0] demod_delay_nco_phase_q,
    // The generation of a transmit request is replaced by the current one
    /* verilator lint_off UNUSEDSIGNAL */
    input  sqrt_req_t               tx_delay_sqrt_req_q,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    delay_tx_sqrt_ready,
    output sqrt_rsp_t               delay_tx_sqrt_rsp_q,
    output pair_t      [ Lanes-1:0] delay_apod_pair_q,
    output beam_geom_t              delay_apod_beam_q,
    output logic                    delay_seq_line_done_q,
    output logic                    delay_all_lag_error_q
);

  localparam int unsigned PairLatency = 21;
  localparam int unsigned ErrorStage = 8;
  localparam int unsigned WindowStage = 15;
  localparam int unsigned PhaseStage = 17;
  localparam int unsigned SampleIndexW = 16;
  localparam int unsigned SinceW = 8;
  localparam int unsigned PairTagW = BeamW + LaneW + ChannelW;

  typedef struct packed {
    logic [BeamW-1:0] beam;
    logic [ChannelW-1:0] channel;
    logic [DepthW-1:0] sample;
    logic sample_first;
    logic sample_last;
  } pair_meta_t;

  // Line state
  logic active_q;
  logic counting_q;
  logic offset_ready_q;
  logic setup_ready;
  logic generation_q;
  logic [SinceW-1:0] since_fire_q;
  logic start_setup_q;
  logic [RoundW-1:0] round_offset_q;
  line_cfg_t line_q;
  logic [DepthW:0] last_sample_q;
  logic [PhaseW-1:0] nco_phase_q;
  logic [PhaseW-1:0] nco_step_q;
  logic [RingIndexW-1:0] window_base_q;

  // Sample counters: the sample of this round and of the next
  logic signed [SampleIndexW-1:0] sample_q;
  logic signed [SampleIndexW-1:0] next_sample_q;
  logic sample_live;
  logic next_live;
  logic round_end;
  logic line_end;
  logic abort;

  // Entry into the lanes
  logic rotate_q;
  logic live_q;
  logic [RoundCycleW-1:0] cycle_q;
  pair_kind_e entry_kind;
  logic channel_live;
  pair_meta_t entry_meta;
  pair_kind_e kind_q[PairLatency];
  pair_meta_t meta_q[PairLatency];

  // Setup results
  logic setup_done;
  logic setup_done_q;
  logic bound_done;
  logic [LagW-1:0] lag;
  logic signed [FixIntW-1:0] cross_offset[NumBeams];
  logic signed [BoundTrigW-1:0] bound_sine[NumBeams];
  logic signed [BoundTrigW-1:0] bound_cosine[NumBeams];
  logic signed [BoundTrigW-1:0] bound_slant_cos[NumBeams];
  logic [BoundTrigFracW:0] slant_sin[NumBeams];
  logic [PointW:0] transmit_reach;
  logic bound_root_request;
  logic [BoundOperandW-1:0] bound_root_operand;
  logic [BoundTagW-1:0] bound_root_tag;
  logic bound_root_taken;
  logic bound_root_valid_q;
  logic [BoundTagW-1:0] bound_tag_q;
  logic signed [TrigW-1:0] step_x[NumBeams];
  logic signed [TrigW-1:0] step_z[NumBeams];
  logic signed [TrigW-1:0] gain[NumBeams];
  logic signed [FixIntW-1:0] point_int_x[NumBeams];
  logic signed [FixIntW-1:0] point_int_z[NumBeams];
  logic [GeomFracW-1:0] point_frac_x[NumBeams];
  logic [GeomFracW-1:0] point_frac_z[NumBeams];
  logic signed [PointW-1:0] origin_x[NumBeams];
  logic signed [PointW-1:0] origin_z[NumBeams];
  logic signed [FixIntW-1:0] source_int_x[NumBeams];
  logic signed [FixIntW-1:0] source_int_z[NumBeams];
  logic [GeomFracW-1:0] source_frac_x[NumBeams];
  logic [GeomFracW-1:0] source_frac_z[NumBeams];
  logic signed [FixIntW-1:0] project_int[NumBeams];
  logic [GeomFracW-1:0] project_frac[NumBeams];
  logic [19:0] focus_fine;
  logic [TimeW-1:0] time_offset;

  // Shared multipliers
  logic setup_mult_valid;
  logic signed [MultW-1:0] setup_mult_x_a;
  logic signed [MultW-1:0] setup_mult_x_b;
  logic signed [MultW-1:0] setup_mult_z_a;
  logic signed [MultW-1:0] setup_mult_z_b;
  logic load_mult_valid;
  logic signed [MultW-1:0] load_mult_x_a;
  logic signed [MultW-1:0] load_mult_z_a;
  logic beam_mult_valid;
  logic signed [MultW-1:0] beam_mult_x_a;
  logic signed [MultW-1:0] beam_mult_x_b;
  logic signed [MultW-1:0] beam_mult_z_a;
  logic signed [MultW-1:0] beam_mult_z_b;
  logic product_valid;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic product_valid_z;
  logic load_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ProductW-1:0] product_x;
  logic signed [ProductW-1:0] product_z;

  // Beam geometry
  logic beam_go;
  logic beam_go_q;
  logic [BeamW-1:0] beam_go_beam_q;
  logic beam_go_first_q;
  logic [DepthW-1:0] beam_go_sample_q;
  logic beam_sqrt_valid;
  logic [BeamW-1:0] beam_sqrt_beam;
  logic [TxOperandW-1:0] beam_sqrt_operand;
  logic lane_beam_valid;
  logic [BeamW-1:0] lane_beam_index;
  logic phase_beam_valid;
  logic [BeamW-1:0] phase_beam_index;

  // Slot values shared by the lanes
  logic slot_enter;
  logic signed [SumW-1:0] slot_sum_x;
  logic signed [SumW-1:0] slot_sum_z;
  logic signed [DeltaW-1:0] slot_delta_x;
  logic signed [DeltaW-1:0] slot_delta_z;
  logic signed [FixFracW-1:0] slot_error_x;
  logic signed [FixFracW-1:0] slot_error_z;
  logic signed [TimeW-1:0] slot_window;
  logic [SlotPhaseW-1:0] slot_phase;

  // Line-start loads
  logic load_start_q;
  logic load_sqrt_valid;
  logic [SqrtTagW-1:0] load_sqrt_tag;
  logic [SqrtInW-1:0] load_sqrt_operand;
  logic element_valid;
  logic [LaneW-1:0] element_lane;
  logic [ChannelW-1:0] element_channel;
  logic signed [CoordW-1:0] element_pos_x;
  logic signed [CoordW-1:0] element_pos_z;
  logic [CoordFracW-1:0] element_frac_x;
  logic [CoordFracW-1:0] element_frac_z;

  // Square-root unit
  logic root_valid_q;
  logic [BeamW-1:0] root_beam_q;
  logic [TxRootW-1:0] root_q;
  logic root_up_q;
  logic [TxRootW:0] root_remainder_q;
  logic range_valid_q;
  logic [PairTagW-1:0] range_tag_q;
  logic [RangeW-1:0] range_root_q;
  logic [RemainderW-1:0] range_remainder_q;

  // Lane results
  logic [Lanes-1:0][RingIndexW-1:0] lane_window_index;
  logic [Lanes-1:0][TapCount-1:0] lane_tap_before_start;
  logic [Lanes-1:0][FracW-1:0] lane_fraction;
  logic [Lanes-1:0][PhaseW-1:0] lane_phase;
  logic [Lanes-1:0][RangeW-1:0] lane_range;

  assign abort = seq_all_abort_q;

  // Open a line on fire, close it on its last round or on abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      generation_q <= 1'b0;
      delay_seq_line_done_q <= 1'b0;
    end else begin
      delay_seq_line_done_q <= 1'b0;
      if (abort) begin
        generation_q <= !generation_q;
        if (active_q) begin
          active_q <= 1'b0;
          delay_seq_line_done_q <= 1'b1;
        end
      end else if (seq_all_fire_q) begin
        active_q <= 1'b1;
      end else if (line_end) begin
        active_q <= 1'b0;
        delay_seq_line_done_q <= 1'b1;
      end
    end
  end

  // Capture the line constants at the fire
  jbf_delay_capture #(
      .Beams(Beams)
  ) u_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .fire         (seq_all_fire_q),
      .abort        (abort),
      .active       (active_q),
      .cfg          (regs_delay_cfg_q),
      .line_desc    (seq_all_line_q),
      .t0           (tx_delay_t0_q),
      .nco_phase    (demod_delay_nco_phase_q),
      .line_q       (line_q),
      .since_fire_q (since_fire_q),
      .start_setup_q(start_setup_q),
      .load_start_q (load_start_q),
      .last_sample_q(last_sample_q),
      .nco_phase_q  (nco_phase_q),
      .nco_step_q   (nco_step_q),
      .window_base_q(window_base_q)
  );

  // Find the sample of the current round once the read lag is known
  assign round_end = afe_all_sched_q.cycle == RoundCycleW'(RoundCycles - 1);
  assign sample_live = !sample_q[SampleIndexW-1] && sample_q <= signed'(SampleIndexW'(last_sample_q));
  assign next_live = !next_sample_q[SampleIndexW-1]
      && next_sample_q <= signed'(SampleIndexW'(last_sample_q));
  assign line_end = active_q && counting_q && round_end
      && sample_q == signed'(SampleIndexW'(last_sample_q));

  assign setup_ready = bound_done && since_fire_q > SinceW'(4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q <= 1'b0;
      offset_ready_q <= 1'b0;
      round_offset_q <= '0;
      sample_q <= '0;
      next_sample_q <= '0;
    end else if (!active_q || seq_all_fire_q) begin
      counting_q <= 1'b0;
      offset_ready_q <= 1'b0;
    end else if (!counting_q) begin
      if (setup_ready && afe_all_sched_q.cycle == RoundCycleW'(8)) begin
        round_offset_q <= afe_all_sched_q.round - line_q.fire_round;
        offset_ready_q <= 1'b1;
      end else if (offset_ready_q && afe_all_sched_q.cycle == RoundCycleW'(9)) begin
        sample_q <= signed'(SampleIndexW'(round_offset_q)) - signed'(SampleIndexW'(lag));
        next_sample_q <= signed'(SampleIndexW'(round_offset_q)) - signed'(SampleIndexW'(lag)) + 1'b1;
        counting_q <= 1'b1;
      end
    end else if (round_end) begin
      sample_q <= sample_q + 1'b1;
      next_sample_q <= next_sample_q + 1'b1;
    end
  end

  // Start each beam of the next round in cycle 16b
  assign beam_go = active_q && counting_q && next_live && !abort
      && afe_all_sched_q.cycle[ChannelW-1:0] == '0
      && {1'b0, afe_all_sched_q.cycle[RoundCycleW-1-:BeamW]} < line_q.beam_count;

  // Enter the pairs of this round, one slot per cycle
  if (Channels < LaneChannels) begin : g_channel_limit
    assign channel_live = afe_all_sched_q.cycle[ChannelW-1:0] < ChannelW'(Channels);
  end else begin : g_channel_all
    assign channel_live = 1'b1;
  end

  assign entry_kind = ({1'b0, afe_all_sched_q.cycle[RoundCycleW-1-:BeamW]} < line_q.beam_count
      && channel_live) ? PairData : PairIdle;
  assign entry_meta.beam = afe_all_sched_q.cycle[RoundCycleW-1-:BeamW];
  assign entry_meta.channel = afe_all_sched_q.cycle[ChannelW-1:0];
  assign entry_meta.sample = DepthW'(sample_q);
  assign entry_meta.sample_first = sample_q == '0;
  assign entry_meta.sample_last = sample_q == signed'(SampleIndexW'(last_sample_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= 1'b0;
      live_q <= 1'b0;
      beam_go_q <= 1'b0;
      for (int k = 0; k < PairLatency; k++) begin
        kind_q[k] <= PairIdle;
      end
    end else begin
      rotate_q <= slot_enter;
      live_q <= entry_kind == PairData;
      beam_go_q <= beam_go;
      // Close a slot cut short by an abort with no gap before the marker
      if (abort && active_q) begin
        kind_q[0] <= PairAbort;
      end else if (active_q && counting_q && sample_live && !abort) begin
        kind_q[0] <= entry_kind;
      end else begin
        kind_q[0] <= PairIdle;
      end
      for (int k = 1; k < PairLatency; k++) begin
        kind_q[k] <= kind_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    cycle_q <= afe_all_sched_q.cycle;
    if (active_q && counting_q && sample_live) begin
      meta_q[0] <= entry_meta;
    end
    for (int k = 1; k < PairLatency; k++) begin
      if (kind_q[k-1] != PairIdle) begin
        meta_q[k] <= meta_q[k-1];
      end
    end
    if (beam_go) begin
      beam_go_beam_q   <= afe_all_sched_q.cycle[RoundCycleW-1-:BeamW];
      beam_go_first_q  <= next_sample_q == '0;
      beam_go_sample_q <= DepthW'(next_sample_q);
    end
  end

  jbf_delay_setup u_setup (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start_setup_q),
      .array_type     (line_q.array_type),
      .mode           (line_q.mode),
      .origin         (line_q.origin),
      .angle          (line_q.angle),
      .focus          (line_q.focus),
      .tx_angle       (line_q.tx_angle),
      .beam_count     (line_q.beam_count),
      .spacing        (line_q.spacing),
      .curve_radius   (line_q.curve_radius),
      .t0             (line_q.t0),
      .sys_offset     (line_q.sys_offset),
      .mult_valid     (setup_mult_valid),
      .mult_x_a       (setup_mult_x_a),
      .mult_x_b       (setup_mult_x_b),
      .mult_z_a       (setup_mult_z_a),
      .mult_z_b       (setup_mult_z_b),
      .product_valid  (product_valid),
      .product_x      (product_x),
      .product_z      (product_z),
      .step_x         (step_x),
      .step_z         (step_z),
      .gain           (gain),
      .point_int_x    (point_int_x),
      .point_int_z    (point_int_z),
      .point_frac_x   (point_frac_x),
      .point_frac_z   (point_frac_z),
      .origin_x       (origin_x),
      .origin_z       (origin_z),
      .source_int_x   (source_int_x),
      .source_int_z   (source_int_z),
      .source_frac_x  (source_frac_x),
      .source_frac_z  (source_frac_z),
      .project_int    (project_int),
      .project_frac   (project_frac),
      .cross_offset   (cross_offset),
      .bound_sine     (bound_sine),
      .bound_cosine   (bound_cosine),
      .bound_slant_cos(bound_slant_cos),
      .slant_sin      (slant_sin),
      .focus_fine     (focus_fine),
      .time_offset    (time_offset),
      .transmit_reach (transmit_reach),
      .done           (setup_done)
  );

  // Bound the read lag once the beam geometry is known
  jbf_delay_bound #(
      .DemodDelayFine(DemodDelayFine)
  ) u_bound (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (setup_done && !setup_done_q && active_q),
      .clear         (seq_all_fire_q),
      .abort         (abort),
      .array_type    (line_q.array_type),
      .mode          (line_q.mode),
      .fnumber       (line_q.fnumber),
      .cos_limit     (line_q.cos_limit),
      .beam_count    (line_q.beam_count),
      .last_sample   (last_sample_q),
      .t0            (line_q.t0),
      .sys_offset    (line_q.sys_offset),
      .read_lag      (line_q.read_lag),
      .curve_radius  (line_q.curve_radius),
      .focus_fine    (focus_fine),
      .first_x       (line_q.first_x),
      .first_z       (line_q.first_z),
      .last_x        (line_q.last_x),
      .last_z        (line_q.last_z),
      .origin_x      (origin_x),
      .origin_z      (origin_z),
      .sine          (bound_sine),
      .cosine        (bound_cosine),
      .slant_cos     (bound_slant_cos),
      .slant_sin     (slant_sin),
      .project       (project_int),
      .cross_offset  (cross_offset),
      .transmit_reach(transmit_reach),
      .root_request  (bound_root_request),
      .root_operand  (bound_root_operand),
      .root_tag      (bound_root_tag),
      .root_taken    (bound_root_taken),
      .root_valid    (bound_root_valid_q),
      .root_valid_tag(bound_tag_q),
      .root_result   (root_q),
      .lag           (lag),
      .lag_error     (delay_all_lag_error_q),
      .done          (bound_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_done_q <= 1'b0;
    end else begin
      setup_done_q <= setup_done;
    end
  end

  jbf_delay_load #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_load (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (load_start_q),
      .stop           (abort),
      .beam_count     (line_q.beam_count),
      .channel_map    (regs_delay_cfg_q.channel_map),
      .element_x      (regs_delay_cfg_q.element_x),
      .element_z      (regs_delay_cfg_q.element_z),
      .element_x_frac (regs_delay_cfg_q.element_x_frac),
      .element_z_frac (regs_delay_cfg_q.element_z_frac),
      .origin_x       (origin_x),
      .origin_z       (origin_z),
      .mult_valid     (load_mult_valid),
      .mult_x_a       (load_mult_x_a),
      .mult_z_a       (load_mult_z_a),
      .product_valid  (product_valid),
      .product_x      (product_x),
      .product_z      (product_z),
      .element_valid  (element_valid),
      .element_lane   (element_lane),
      .element_channel(element_channel),
      .element_pos_x  (element_pos_x),
      .element_pos_z  (element_pos_z),
      .element_frac_x (element_frac_x),
      .element_frac_z (element_frac_z),
      .sqrt_valid     (load_sqrt_valid),
      .sqrt_tag       (load_sqrt_tag),
      .sqrt_operand   (load_sqrt_operand),
      .busy           (load_busy)
  );

  // Enter a slot in the next cycle
  assign slot_enter = active_q && counting_q && sample_live && !abort;

  jbf_delay_beam #(
      .DemodDelayFine(DemodDelayFine)
  ) u_beam (
      .clk                (clk),
      .rst_n              (rst_n),
      .go                 (beam_go_q),
      .go_beam            (beam_go_beam_q),
      .go_first           (beam_go_first_q),
      .go_sample          (beam_go_sample_q),
      .array_type         (line_q.array_type),
      .mode               (line_q.mode),
      .step_x             (step_x),
      .step_z             (step_z),
      .gain               (gain),
      .point_int_x        (point_int_x),
      .point_int_z        (point_int_z),
      .point_frac_x       (point_frac_x),
      .point_frac_z       (point_frac_z),
      .origin_x           (origin_x),
      .origin_z           (origin_z),
      .source_int_x       (source_int_x),
      .source_int_z       (source_int_z),
      .source_frac_x      (source_frac_x),
      .source_frac_z      (source_frac_z),
      .project_int        (project_int),
      .project_frac       (project_frac),
      .focus_fine         (focus_fine),
      .time_offset        (time_offset),
      .first_x            (line_q.first_x),
      .last_x             (line_q.last_x),
      .first_x_frac       (line_q.first_x_frac),
      .last_x_frac        (line_q.last_x_frac),
      .mult_valid         (beam_mult_valid),
      .mult_x_a           (beam_mult_x_a),
      .mult_x_b           (beam_mult_x_b),
      .mult_z_a           (beam_mult_z_a),
      .mult_z_b           (beam_mult_z_b),
      .product_valid      (product_valid),
      .product_x          (product_x),
      .product_z          (product_z),
      .sqrt_valid         (beam_sqrt_valid),
      .sqrt_beam          (beam_sqrt_beam),
      .sqrt_operand       (beam_sqrt_operand),
      .root_valid         (root_valid_q),
      .root_beam          (root_beam_q),
      .root               (root_q),
      .root_up            (root_up_q),
      .root_remainder     (root_remainder_q),
      .nco_phase          (nco_phase_q),
      .nco_step           (nco_step_q),
      .slot_enter         (slot_enter),
      .slot_enter_beam    (afe_all_sched_q.cycle[RoundCycleW-1-:BeamW]),
      .slot_rotate        (rotate_q),
      .slot_error_valid   (kind_q[ErrorStage] != PairIdle),
      .slot_error_beam    (meta_q[ErrorStage].beam),
      .slot_window_valid  (kind_q[WindowStage] != PairIdle),
      .slot_window_beam   (meta_q[WindowStage].beam),
      .slot_window_residue(meta_q[WindowStage].channel[1:0]),
      .slot_phase_valid   (kind_q[PhaseStage] != PairIdle),
      .slot_phase_beam    (meta_q[PhaseStage].beam),
      .lane_valid         (lane_beam_valid),
      .lane_beam          (lane_beam_index),
      .phase_valid        (phase_beam_valid),
      .phase_beam         (phase_beam_index),
      .slot_sum_x         (slot_sum_x),
      .slot_sum_z         (slot_sum_z),
      .slot_delta_x       (slot_delta_x),
      .slot_delta_z       (slot_delta_z),
      .slot_error_x       (slot_error_x),
      .slot_error_z       (slot_error_z),
      .slot_window        (slot_window),
      .slot_phase         (slot_phase),
      .geom               (delay_apod_beam_q)
  );

  // Shared multipliers and square-root unit
  jbf_delay_share #(
      .PairTagW(PairTagW)
  ) u_share (
      .clk                (clk),
      .rst_n              (rst_n),
      .active_q           (active_q),
      .generation         (generation_q),
      .setup_mult_valid   (setup_mult_valid),
      .setup_mult_x_a     (setup_mult_x_a),
      .setup_mult_x_b     (setup_mult_x_b),
      .setup_mult_z_a     (setup_mult_z_a),
      .setup_mult_z_b     (setup_mult_z_b),
      .load_mult_valid    (load_mult_valid),
      .load_mult_x_a      (load_mult_x_a),
      .load_mult_z_a      (load_mult_z_a),
      .beam_mult_valid    (beam_mult_valid),
      .beam_mult_x_a      (beam_mult_x_a),
      .beam_mult_x_b      (beam_mult_x_b),
      .beam_mult_z_a      (beam_mult_z_a),
      .beam_mult_z_b      (beam_mult_z_b),
      .product_valid      (product_valid),
      .product_valid_z    (product_valid_z),
      .product_x          (product_x),
      .product_z          (product_z),
      .beam_sqrt_valid    (beam_sqrt_valid),
      .beam_sqrt_beam     (beam_sqrt_beam),
      .beam_sqrt_operand  (beam_sqrt_operand),
      .load_sqrt_valid    (load_sqrt_valid),
      .load_sqrt_tag      (load_sqrt_tag),
      .load_sqrt_operand  (load_sqrt_operand),
      .bound_root_request (bound_root_request),
      .bound_root_tag     (bound_root_tag),
      .bound_root_operand (bound_root_operand),
      .bound_root_taken   (bound_root_taken),
      .tx_delay_sqrt_req_q(tx_delay_sqrt_req_q),
      .delay_tx_sqrt_ready(delay_tx_sqrt_ready),
      .delay_tx_sqrt_rsp_q(delay_tx_sqrt_rsp_q),
      .root_valid_q       (root_valid_q),
      .root_beam_q        (root_beam_q),
      .root_q             (root_q),
      .root_up_q          (root_up_q),
      .root_remainder_q   (root_remainder_q),
      .range_valid_q      (range_valid_q),
      .range_tag_q        (range_tag_q),
      .range_root_q       (range_root_q),
      .range_remainder_q  (range_remainder_q),
      .bound_root_valid_q (bound_root_valid_q),
      .bound_tag_q        (bound_tag_q)
  );

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    jbf_delay_lane #(
        .LaneIndex(l)
    ) u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .rotate              (rotate_q),
        .live                (live_q),
        .channel             (cycle_q[ChannelW-1:0]),
        .load_valid          (range_valid_q),
        .load_tag            (range_tag_q),
        .load_root           (range_root_q),
        .load_remainder      (range_remainder_q),
        .element_valid       (element_valid),
        .element_lane        (element_lane),
        .element_channel     (element_channel),
        .element_pos_x       (element_pos_x),
        .element_pos_z       (element_pos_z),
        .element_frac_x      (element_frac_x),
        .element_frac_z      (element_frac_z),
        .slot_sum_x          (slot_sum_x),
        .slot_sum_z          (slot_sum_z),
        .slot_delta_x        (slot_delta_x),
        .slot_delta_z        (slot_delta_z),
        .slot_error_x        (slot_error_x),
        .slot_error_z        (slot_error_z),
        .slot_window         (slot_window),
        .slot_phase          (slot_phase),
        .window_base         (window_base_q),
        .nco_step            (nco_step_q),
        .out_window_index    (lane_window_index[l]),
        .out_tap_before_start(lane_tap_before_start[l]),
        .out_fraction        (lane_fraction[l]),
        .out_phase           (lane_phase[l]),
        .out_range           (lane_range[l])
    );

    // Join the shared token fields with the lane results
    always_comb begin
      delay_apod_pair_q[l].kind = kind_q[PairLatency-1];
      delay_apod_pair_q[l].beam = meta_q[PairLatency-1].beam;
      delay_apod_pair_q[l].channel = meta_q[PairLatency-1].channel;
      delay_apod_pair_q[l].sample = meta_q[PairLatency-1].sample;
      delay_apod_pair_q[l].sample_first = meta_q[PairLatency-1].sample_first;
      delay_apod_pair_q[l].sample_last = meta_q[PairLatency-1].sample_last;
      delay_apod_pair_q[l].window_index = lane_window_index[l];
      delay_apod_pair_q[l].tap_before_start = lane_tap_before_start[l];
      delay_apod_pair_q[l].fraction = lane_fraction[l];
      delay_apod_pair_q[l].phase = lane_phase[l];
      delay_apod_pair_q[l].range = lane_range[l];
    end
  end

endmodule
