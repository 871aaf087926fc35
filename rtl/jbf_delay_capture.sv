// Line-start capture

module jbf_delay_capture
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned Beams = NumBeams
) (
    input logic clk,
    input logic rst_n,

    // Fire, abort and the line that is open
    input logic fire,
    input logic abort,
    input logic active,

    // Only the geometry fields of the configuration and the line are read
    /* verilator lint_off UNUSEDSIGNAL */
    input delay_cfg_t              cfg,
    input line_desc_t              line_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [DelayW-1:0] t0,
    input logic       [PhaseW-1:0] nco_phase,

    // Line constants from the fire on
    output line_cfg_t line_q,

    // Setup steps counted from the fire
    output logic [7:0] since_fire_q,
    output logic       start_setup_q,
    output logic       load_start_q,

    // Last sample, known one cycle after the setup starts
    output logic [DepthW:0] last_sample_q,

    // Lane constants, changed only after the previous line has drained
    output logic [    PhaseW-1:0] nco_phase_q,
    output logic [    PhaseW-1:0] nco_step_q,
    output logic [RingIndexW-1:0] window_base_q
);

  localparam int unsigned SinceW = 8;
  localparam logic [3:0][DepthW:0] PostTail = {13'd105, 13'd45, 13'd15, 13'd0};

  logic [DepthW-1:0] depth_q;
  logic [1:0] decim_log2_q;

  // Capture the line and the registers it uses
  always_ff @(posedge clk) begin
    if (fire) begin
      line_q.array_type <= cfg.array_type;
      line_q.mode <= line_desc.firing.mode;
      line_q.origin <= line_desc.firing.origin;
      line_q.angle <= line_desc.firing.angle;
      line_q.focus <= line_desc.firing.focus;
      line_q.tx_angle <= line_desc.scan.tx_angle;
      if (32'(line_desc.scan.beam_count_m1) + 1 > Beams) begin
        line_q.beam_count <= 3'(Beams);
      end else begin
        line_q.beam_count <= {1'b0, line_desc.scan.beam_count_m1} + 3'd1;
      end
      line_q.spacing <= line_desc.scan.mla_spacing;
      depth_q <= line_desc.scan.depth;
      decim_log2_q <= cfg.decim_log2;
      line_q.fire_round <= line_desc.fire_round;
      line_q.curve_radius <= cfg.curve_radius;
      line_q.t0 <= t0;
      line_q.sys_offset <= cfg.sys_offset;
      line_q.read_lag <= cfg.read_lag;
      line_q.fnumber <= cfg.fnumber;
      line_q.cos_limit <= cfg.cos_limit;
      line_q.first_x <= cfg.element_x[0];
      line_q.first_z <= cfg.element_z[0];
      line_q.last_x <= cfg.element_x[cfg.element_last];
      line_q.last_z <= cfg.element_z[cfg.element_last];
      line_q.first_x_frac <= cfg.element_x_frac[0];
      line_q.last_x_frac <= cfg.element_x_frac[cfg.element_last];
    end

    // Run on past the depth so that the post filter completes its last output
    if (start_setup_q) begin
      last_sample_q <= {1'b0, depth_q} + PostTail[decim_log2_q] - 1'b1;
    end

    if (since_fire_q == SinceW'(PhaseCaptureCycle)) begin
      nco_phase_q <= nco_phase;
      nco_step_q <= cfg.nco_step;
      window_base_q <= line_q.fire_round - 1'b1;
    end
  end

  // Count cycles since the fire for the fixed setup steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_fire_q  <= '0;
      start_setup_q <= 1'b0;
      load_start_q  <= 1'b0;
    end else begin
      start_setup_q <= fire && !abort;
      load_start_q  <= active && since_fire_q == SinceW'(LoadStartCycle - 1);
      if (fire) begin
        since_fire_q <= '0;
      end else if (since_fire_q != '1) begin
        since_fire_q <= since_fire_q + 1'b1;
      end
    end
  end

endmodule
