// Transmit delay preparation

module jbf_tx_prep
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only geometry, aperture and patterns are used
    /* verilator lint_off UNUSEDSIGNAL */
    input tx_cfg_t    regs_tx_cfg_q,
    input line_desc_t seq_tx_prep_line_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       seq_tx_prep_valid_q,
    input logic       seq_all_abort_q,

    // Shared square-root unit
    output sqrt_req_t tx_delay_sqrt_req_q,
    input  logic      delay_tx_sqrt_ready,
    input  sqrt_rsp_t delay_tx_sqrt_rsp_q,

    // Prepared firing
    output logic                                     prep_ready_q,
    output logic     [     DelayW-1:0]               prep_t0_q,
    output logic     [NumElements-1:0][TxDelayW-1:0] prep_delay_q,
    output logic     [NumElements-1:0]               prep_fires_q,
    output pattern_t                                 prep_pattern_q,
    output logic                                     prep_pattern_valid_q
);

  localparam int unsigned AngleW = 16;
  localparam int unsigned TrigW = 24;
  localparam int unsigned TrigFracW = 22;
  localparam int unsigned SinCosW = 27;
  localparam int unsigned SinCosFracW = 25;
  localparam int unsigned SinCosDropW = SinCosFracW - TrigFracW;
  localparam int unsigned PosW = 26;
  localparam int unsigned DiffW = PosW + 1;
  localparam int unsigned ClampW = CoordW + 2;
  localparam int unsigned ProductW = PosW + TrigW;
  localparam int unsigned SumSplitW = 25;
  localparam int unsigned CompareSplitW = 22;
  localparam int unsigned TagSlotW = 8;
  localparam int unsigned MulLatency = 5;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoPtrW = 4;
  localparam int unsigned CountW = FifoPtrW + 1;
  localparam int unsigned FlushCycles = 16;
  localparam int unsigned FlushW = 5;
  localparam int unsigned ReceivedW = 8;
  localparam logic signed [ClampW-1:0] ClampMax = ClampW'(1 << CoordW);
  localparam logic [TagSlotW-1:0] OriginSlot = TagSlotW'(NumElements);

  typedef enum logic [2:0] {
    PrepIdle,
    PrepFlush,
    PrepAngle,
    PrepOrigin,
    PrepSource,
    PrepStream,
    PrepNormalize,
    PrepDone
  } prep_state_e;

  prep_state_e state_q;
  logic [FlushW-1:0] step_q;
  logic restart;
  logic generation_q;
  logic id_q;

  // Firing as requested
  tx_mode_e mode_q;
  logic signed [9:0] origin_q;
  logic [6:0] focus_q;
  logic signed [AngleW-1:0] dir_angle_q;
  logic signed [AngleW-1:0] arc_angle_q;

  // Setup results
  logic [1:0] sincos_inflight_q;
  logic [1:0] sincos_received_q;
  logic sincos_in_valid;
  logic signed [AngleW-1:0] sincos_in_angle;
  logic sincos_out_valid;
  logic signed [SinCosW-1:0] sincos_out_sin;
  logic signed [SinCosW-1:0] sincos_out_cos;
  logic signed [TrigW-1:0] sincos_short_sin;
  logic signed [TrigW-1:0] sincos_short_cos;
  logic signed [TrigW-1:0] dir_sin_q;
  logic signed [TrigW-1:0] dir_cos_q;
  logic signed [TrigW-1:0] arc_sin_q;
  logic signed [TrigW-1:0] arc_cos_q;
  logic signed [PosW-1:0] origin_x_q;
  logic signed [PosW-1:0] origin_z_q;
  logic signed [PosW-1:0] source_x_q;
  logic signed [PosW-1:0] source_z_q;
  logic [2*CoordW-1:0] aperture_sq_q;

  // Multipliers 0 and 1 form the value, 2 and 3 the aperture test
  logic [3:0] mul_in_valid;
  logic [3:0] mul_in_round;
  logic signed [3:0][PosW-1:0] mul_in_a;
  logic signed [3:0][TrigW-1:0] mul_in_b;
  // Valid travels with the stream side band instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] mul_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [3:0][ProductW-1:0] mul_out_product;

  // Element stream
  logic [TagSlotW-1:0] inject_slot_q;
  logic inject_busy_q;
  logic inject;
  logic [CountW-1:0] inflight_q;
  logic s1_valid_q;
  logic [TagSlotW-1:0] s1_slot_q;
  logic s1_live_q;
  logic signed [PosW-1:0] s1_x_q;
  logic signed [PosW-1:0] s1_z_q;
  logic s2_valid_q;
  logic [TagSlotW-1:0] s2_slot_q;
  logic s2_live_q;
  logic signed [DiffW-1:0] s2_ax_q;
  logic signed [DiffW-1:0] s2_az_q;
  logic signed [DiffW-1:0] s2_vx_q;
  logic signed [DiffW-1:0] s2_vz_q;
  logic s3_valid_q;
  logic [TagSlotW-1:0] s3_slot_q;
  logic s3_live_q;
  logic signed [ClampW-1:0] s3_ax_q;
  logic signed [ClampW-1:0] s3_az_q;
  logic signed [ClampW-1:0] s3_vx_q;
  logic signed [ClampW-1:0] s3_vz_q;
  logic [MulLatency-1:0][TagSlotW-1:0] mul_slot_q;
  logic [MulLatency-1:0] mul_live_q;
  logic [MulLatency-1:0] mul_valid_q;
  logic s9_valid_q;
  logic [TagSlotW-1:0] s9_slot_q;
  logic s9_live_q;
  logic [SumSplitW:0] s9_value_low_q;
  logic [SumSplitW:0] s9_aperture_low_q;
  logic signed [ProductW-SumSplitW-1:0] s9_value_high_a_q;
  logic signed [ProductW-SumSplitW-1:0] s9_value_high_b_q;
  logic [ProductW-SumSplitW-1:0] s9_aperture_high_a_q;
  logic [ProductW-SumSplitW-1:0] s9_aperture_high_b_q;
  logic s10_valid_q;
  logic [TagSlotW-1:0] s10_slot_q;
  logic s10_live_q;
  logic signed [SqrtInW-1:0] s10_value_q;
  logic [SqrtInW-1:0] s10_aperture_q;
  logic aperture_inside;

  // Ordering buffer and collection
  logic fifo_push;
  logic push_fires;
  logic [CountW-1:0] fifo_count_q;
  logic outstanding_none;
  logic received_all;
  logic received_none;

  assign restart = seq_tx_prep_valid_q || seq_all_abort_q;

  // Square-root generation follows every abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= 1'b0;
      id_q <= 1'b0;
    end else begin
      if (seq_all_abort_q) begin
        generation_q <= !generation_q;
      end
      if (seq_tx_prep_valid_q) begin
        id_q <= !id_q;
      end
    end
  end

  // Capture the firing
  always_ff @(posedge clk) begin
    if (seq_tx_prep_valid_q) begin
      mode_q   <= seq_tx_prep_line_q.firing.mode;
      origin_q <= seq_tx_prep_line_q.firing.origin;
      focus_q  <= seq_tx_prep_line_q.firing.focus;
      if (seq_tx_prep_line_q.firing.mode == TxFocused &&
          regs_tx_cfg_q.array_type == ArrayCurved) begin
        dir_angle_q <= (AngleW'(seq_tx_prep_line_q.firing.angle) <<< 5) +
            (AngleW'(seq_tx_prep_line_q.firing.origin) <<< 4);
      end else if (seq_tx_prep_line_q.firing.mode == TxFocused) begin
        dir_angle_q <= AngleW'(seq_tx_prep_line_q.firing.angle) <<< 5;
      end else begin
        dir_angle_q <= AngleW'(seq_tx_prep_line_q.scan.tx_angle) <<< 5;
      end
      arc_angle_q <= AngleW'(seq_tx_prep_line_q.firing.origin) <<< 4;
      prep_pattern_q <= regs_tx_cfg_q.pattern[seq_tx_prep_line_q.scan.pattern_sel];
      prep_pattern_valid_q <= regs_tx_cfg_q.pattern_valid[seq_tx_prep_line_q.scan.pattern_sel];
    end
  end

  // Setup sequence, once per firing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PrepIdle;
      step_q  <= '0;
    end else if (seq_all_abort_q) begin
      state_q <= PrepIdle;
      step_q  <= '0;
    end else if (seq_tx_prep_valid_q) begin
      state_q <= PrepFlush;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        PrepFlush: begin
          step_q <= step_q + 1'b1;
          if (step_q >= FlushW'(FlushCycles) && sincos_inflight_q == '0) begin
            state_q <= PrepAngle;
            step_q  <= '0;
          end
        end
        PrepAngle: begin
          if (step_q < FlushW'(2)) begin
            step_q <= step_q + 1'b1;
          end
          if (sincos_received_q == 2'd2) begin
            state_q <= PrepOrigin;
            step_q  <= '0;
          end
        end
        PrepOrigin: begin
          step_q <= step_q + 1'b1;
          if (step_q == FlushW'(MulLatency + 1)) begin
            state_q <= PrepSource;
            step_q  <= '0;
          end
        end
        PrepSource: begin
          if (step_q <= FlushW'(MulLatency + 1)) begin
            step_q <= step_q + 1'b1;
          end
          if (step_q > FlushW'(MulLatency + 1) && outstanding_none &&
              !tx_delay_sqrt_req_q.valid) begin
            state_q <= PrepStream;
            step_q  <= '0;
          end
        end
        PrepStream: begin
          if (received_all) begin
            state_q <= PrepNormalize;
          end
        end
        PrepNormalize: begin
          if (received_none && step_q == FlushW'(3)) begin
            state_q <= PrepDone;
          end else if (received_none) begin
            step_q <= step_q + 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  // Angles of the direction and of the origin on the arc
  assign sincos_in_valid = state_q == PrepAngle && step_q < FlushW'(2) && !restart;
  assign sincos_in_angle = step_q == '0 ? dir_angle_q : arc_angle_q;

  jbf_sincos #(
      .OutW    (SinCosW),
      .OutFracW(SinCosFracW)
  ) u_sincos (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sincos_in_valid),
      .in_angle (sincos_in_angle),
      .out_valid(sincos_out_valid),
      .out_sin  (sincos_out_sin),
      .out_cos  (sincos_out_cos)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sincos_inflight_q <= '0;
      sincos_received_q <= '0;
    end else begin
      sincos_inflight_q <= sincos_inflight_q + 2'(sincos_in_valid) - 2'(sincos_out_valid);
      if (state_q != PrepAngle || restart) begin
        sincos_received_q <= '0;
      end else if (sincos_out_valid) begin
        sincos_received_q <= sincos_received_q + 1'b1;
      end
    end
  end

  // Round to 22 fraction bits, which the transmit delays need
  assign sincos_short_sin = TrigW'((sincos_out_sin + SinCosW'(1 << (SinCosDropW - 1))) >>> SinCosDropW);
  assign sincos_short_cos = TrigW'((sincos_out_cos + SinCosW'(1 << (SinCosDropW - 1))) >>> SinCosDropW);

  always_ff @(posedge clk) begin
    if (state_q == PrepAngle && sincos_out_valid) begin
      if (sincos_received_q == '0) begin
        dir_sin_q <= sincos_short_sin;
        dir_cos_q <= sincos_short_cos;
      end else begin
        arc_sin_q <= sincos_short_sin;
        arc_cos_q <= sincos_short_cos;
      end
    end
  end

  // Origin on the array, then the virtual source
  always_ff @(posedge clk) begin
    if (state_q == PrepOrigin && step_q == FlushW'(MulLatency)) begin
      aperture_sq_q <= mul_out_product[2][2*CoordW-1:0];
      if (regs_tx_cfg_q.array_type == ArrayCurved) begin
        origin_x_q <= PosW'(mul_out_product[0]);
        origin_z_q <= PosW'(mul_out_product[1]);
      end else begin
        origin_x_q <= PosW'(origin_q) <<< 8;
        origin_z_q <= '0;
      end
    end
    if (state_q == PrepOrigin && step_q == FlushW'(MulLatency + 1) &&
        regs_tx_cfg_q.array_type == ArrayCurved) begin
      origin_z_q <= origin_z_q - PosW'(regs_tx_cfg_q.curve_radius);
    end
    if (state_q == PrepSource && step_q == FlushW'(MulLatency)) begin
      if (mode_q == TxDiverging) begin
        source_x_q <= origin_x_q - PosW'(mul_out_product[0]);
        source_z_q <= origin_z_q - PosW'(mul_out_product[1]);
      end else begin
        source_x_q <= origin_x_q + PosW'(mul_out_product[0]);
        source_z_q <= origin_z_q + PosW'(mul_out_product[1]);
      end
    end
  end

  // Multiplier operands for setup and for the stream
  always_comb begin
    mul_in_valid = '0;
    mul_in_round = '0;
    mul_in_a = '0;
    mul_in_b = '0;
    if (state_q == PrepOrigin && step_q == '0) begin
      mul_in_valid = 4'b0111;
      mul_in_round = 4'b0011;
      mul_in_a[0]  = PosW'(regs_tx_cfg_q.curve_radius);
      mul_in_b[0]  = arc_sin_q;
      mul_in_a[1]  = PosW'(regs_tx_cfg_q.curve_radius);
      mul_in_b[1]  = arc_cos_q;
      mul_in_a[2]  = PosW'(regs_tx_cfg_q.tx_aperture);
      mul_in_b[2]  = TrigW'(regs_tx_cfg_q.tx_aperture);
    end else if (state_q == PrepSource && step_q == '0) begin
      mul_in_valid = 4'b0011;
      mul_in_round = 4'b0011;
      mul_in_a[0]  = PosW'(focus_q) <<< 13;
      mul_in_b[0]  = dir_sin_q;
      mul_in_a[1]  = PosW'(focus_q) <<< 13;
      mul_in_b[1]  = dir_cos_q;
    end else if (s3_valid_q) begin
      mul_in_valid = 4'b1111;
      mul_in_a[2]  = PosW'(s3_ax_q);
      mul_in_b[2]  = TrigW'(s3_ax_q);
      mul_in_a[3]  = PosW'(s3_az_q);
      mul_in_b[3]  = TrigW'(s3_az_q);
      if (mode_q == TxPlane) begin
        mul_in_round[1:0] = 2'b11;
        mul_in_a[0] = PosW'(s3_ax_q);
        mul_in_b[0] = dir_sin_q;
        mul_in_a[1] = PosW'(s3_az_q);
        mul_in_b[1] = dir_cos_q;
      end else begin
        mul_in_a[0] = PosW'(s3_vx_q);
        mul_in_b[0] = TrigW'(s3_vx_q);
        mul_in_a[1] = PosW'(s3_vz_q);
        mul_in_b[1] = TrigW'(s3_vz_q);
      end
    end
  end

  for (genvar i = 0; i < 4; i++) begin : g_mul
    jbf_tx_mul #(
        .AW        (PosW),
        .BW        (TrigW),
        .RoundShift(TrigFracW)
    ) u_mul (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (mul_in_valid[i]),
        .in_round   (mul_in_round[i]),
        .in_a       (mul_in_a[i]),
        .in_b       (mul_in_b[i]),
        .out_valid  (mul_out_valid[i]),
        .out_product(mul_out_product[i])
    );
  end

  // Inject elements while the buffer has room for all in flight
  assign inject = state_q == PrepStream && inject_busy_q && !restart &&
      (inflight_q + fifo_count_q) < CountW'(FifoDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_busy_q <= 1'b0;
      inject_slot_q <= '0;
    end else if (restart || state_q != PrepStream) begin
      inject_busy_q <= state_q == PrepSource && !restart;
      inject_slot_q <= '0;
    end else if (inject) begin
      inject_slot_q <= inject_slot_q + 1'b1;
      if (inject_slot_q == (mode_q == TxPlane ? OriginSlot - 1'b1 : OriginSlot)) begin
        inject_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (restart) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + CountW'(inject) - CountW'(fifo_push);
    end
  end

  // Valid and side bands along the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      mul_valid_q <= '0;
      s9_valid_q  <= 1'b0;
      s10_valid_q <= 1'b0;
    end else if (restart) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      mul_valid_q <= '0;
      s9_valid_q  <= 1'b0;
      s10_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= inject;
      s2_valid_q  <= s1_valid_q;
      s3_valid_q  <= s2_valid_q;
      mul_valid_q <= {mul_valid_q[MulLatency-2:0], s3_valid_q};
      s9_valid_q  <= mul_valid_q[MulLatency-1];
      s10_valid_q <= s9_valid_q;
    end
  end

  // Fetch the element position, or the origin for the last slot
  always_ff @(posedge clk) begin
    if (inject) begin
      s1_slot_q <= inject_slot_q;
      if (inject_slot_q == OriginSlot) begin
        s1_x_q <= origin_x_q;
        s1_z_q <= origin_z_q;
        s1_live_q <= 1'b0;
      end else begin
        s1_x_q <= PosW'($signed(regs_tx_cfg_q.element_x[inject_slot_q[ElementW-1:0]]));
        s1_z_q <= PosW'($signed(regs_tx_cfg_q.element_z[inject_slot_q[ElementW-1:0]]));
        s1_live_q <= inject_slot_q[ElementW-1:0] <= regs_tx_cfg_q.element_last &&
            !regs_tx_cfg_q.dead_mask[inject_slot_q[ElementW-1:0]];
      end
    end
  end

  // Offsets from the origin and from the virtual source
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_slot_q <= s1_slot_q;
      s2_live_q <= s1_live_q;
      s2_ax_q   <= DiffW'(s1_x_q) - DiffW'(origin_x_q);
      s2_az_q   <= DiffW'(s1_z_q) - DiffW'(origin_z_q);
      s2_vx_q   <= DiffW'(s1_x_q) - DiffW'(source_x_q);
      s2_vz_q   <= DiffW'(s1_z_q) - DiffW'(source_z_q);
    end
  end

  // Clamp offsets to plus or minus 2^21 fine units
  function automatic logic signed [ClampW-1:0] clamp(input logic signed [DiffW-1:0] value);
    if (value > DiffW'(ClampMax)) begin
      return ClampMax;
    end else if (value < -DiffW'(ClampMax)) begin
      return -ClampMax;
    end
    return ClampW'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_slot_q <= s2_slot_q;
      s3_live_q <= s2_live_q;
      s3_ax_q   <= clamp(s2_ax_q);
      s3_az_q   <= clamp(s2_az_q);
      s3_vx_q   <= clamp(s2_vx_q);
      s3_vz_q   <= clamp(s2_vz_q);
    end
  end

  always_ff @(posedge clk) begin
    mul_slot_q <= {mul_slot_q[MulLatency-2:0], s3_slot_q};
    mul_live_q <= {mul_live_q[MulLatency-2:0], s3_live_q};
  end

  // Sum the two products, lower then upper half
  always_ff @(posedge clk) begin
    if (mul_valid_q[MulLatency-1]) begin
      s9_slot_q <= mul_slot_q[MulLatency-1];
      s9_live_q <= mul_live_q[MulLatency-1];
      s9_value_low_q <= {1'b0, mul_out_product[0][SumSplitW-1:0]} +
          {1'b0, mul_out_product[1][SumSplitW-1:0]};
      s9_aperture_low_q <= {1'b0, mul_out_product[2][SumSplitW-1:0]} +
          {1'b0, mul_out_product[3][SumSplitW-1:0]};
      s9_value_high_a_q <= mul_out_product[0][ProductW-1:SumSplitW];
      s9_value_high_b_q <= mul_out_product[1][ProductW-1:SumSplitW];
      s9_aperture_high_a_q <= mul_out_product[2][ProductW-1:SumSplitW];
      s9_aperture_high_b_q <= mul_out_product[3][ProductW-1:SumSplitW];
    end
  end

  always_ff @(posedge clk) begin
    if (s9_valid_q) begin
      s10_slot_q <= s9_slot_q;
      s10_live_q <= s9_live_q;
      s10_value_q <= SqrtInW'({
        s9_value_high_a_q + s9_value_high_b_q + (ProductW - SumSplitW)'(s9_value_low_q[SumSplitW]),
        s9_value_low_q[SumSplitW-1:0]
      });
      s10_aperture_q <= SqrtInW'({
        s9_aperture_high_a_q + s9_aperture_high_b_q +
            (ProductW - SumSplitW)'(s9_aperture_low_q[SumSplitW]),
        s9_aperture_low_q[SumSplitW-1:0]
      });
    end
  end

  // Compare with the aperture radius squared, in two halves
  always_comb begin
    logic [SqrtInW-CompareSplitW-1:0] high;
    logic [SqrtInW-CompareSplitW-1:0] limit_high;
    high = s10_aperture_q[SqrtInW-1:CompareSplitW];
    limit_high = (SqrtInW - CompareSplitW)'(aperture_sq_q[2*CoordW-1:CompareSplitW]);
    aperture_inside = high < limit_high || (high == limit_high &&
        s10_aperture_q[CompareSplitW-1:0] <= aperture_sq_q[CompareSplitW-1:0]);
  end

  assign fifo_push  = s10_valid_q && state_q == PrepStream;
  assign push_fires = s10_live_q && (regs_tx_cfg_q.tx_aperture == '0 || aperture_inside);

  jbf_tx_order #(
      .TagSlotW (TagSlotW),
      .CountW   (CountW),
      .StepW    (FlushW),
      .ReceivedW(ReceivedW)
  ) u_order (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_all_abort_q    (seq_all_abort_q),
      .restart            (restart),
      .mode_q             (mode_q),
      .generation_q       (generation_q),
      .id_q               (id_q),
      .source             (state_q == PrepSource),
      .stream             (state_q == PrepStream),
      .normalize          (state_q == PrepNormalize),
      .step_q             (step_q),
      .centroid_q         (prep_pattern_q.centroid),
      .fifo_push          (fifo_push),
      .push_slot          (s10_slot_q),
      .push_fires         (push_fires),
      .push_payload       (s10_value_q),
      .fifo_count_q       (fifo_count_q),
      .tx_delay_sqrt_req_q(tx_delay_sqrt_req_q),
      .delay_tx_sqrt_ready(delay_tx_sqrt_ready),
      .delay_tx_sqrt_rsp_q(delay_tx_sqrt_rsp_q),
      .outstanding_none   (outstanding_none),
      .received_all       (received_all),
      .received_none      (received_none),
      .prep_ready_q       (prep_ready_q),
      .prep_t0_q          (prep_t0_q),
      .prep_delay_q       (prep_delay_q),
      .prep_fires_q       (prep_fires_q)
  );

endmodule
