// Transmit distance and transmit time of each beam

module jbf_delay_distance
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line constants
    input tx_mode_e                  mode,
    input logic     [          19:0] focus_fine,
    input logic     [SlotPhaseW-1:0] time_offset,

    // Distance to the virtual source in 1/256 unit, from stage 3 of the beam
    input logic                        source_valid,
    input logic        [    BeamW-1:0] source_beam,
    input logic signed [TxSourceW-1:0] source_x,
    input logic signed [TxSourceW-1:0] source_z,

    // Per-beam values held by the beam pipeline
    input logic        [  NumBeams-1:0] before_focus,
    input logic signed [     TimeW-1:0] plane_time  [NumBeams],
    input logic        [SlotPhaseW-1:0] plane_phase [NumBeams],

    // Shared multipliers
    output logic                       mult_valid,
    output logic signed [   MultW-1:0] mult_x_a,
    output logic signed [   MultW-1:0] mult_x_b,
    output logic signed [   MultW-1:0] mult_z_a,
    output logic signed [   MultW-1:0] mult_z_b,
    input  logic                       product_valid,
    input  logic signed [ProductW-1:0] product_x,
    input  logic signed [ProductW-1:0] product_z,

    // Square-root unit
    output logic                  sqrt_valid,
    output logic [     BeamW-1:0] sqrt_beam,
    output logic [TxOperandW-1:0] sqrt_operand,
    input  logic                  root_valid,
    input  logic [     BeamW-1:0] root_beam,
    input  logic [   TxRootW-1:0] root,
    input  logic                  root_up,
    input  logic [     TxRootW:0] root_remainder,

    // Transmit time in 1/32 unit and phase term in 1/256 unit
    output logic                         time_valid,
    output logic        [     BeamW-1:0] time_beam,
    output logic signed [     TimeW-1:0] transmit_time,
    output logic                         phase_valid,
    output logic        [     BeamW-1:0] phase_beam,
    output logic        [SlotPhaseW-1:0] phase_delay
);

  localparam int unsigned SquareSplit = TxOperandW / 2;
  localparam int unsigned PhaseTimeW = SlotPhaseW;
  localparam int unsigned PhaseScale = PairFracW - TimeFracW;
  localparam int unsigned FineSteps = PairFracW - TimeFracW;
  localparam int unsigned FineRootW = TxRootW + FineSteps;
  localparam int unsigned FineRemW = TxRootW + FineSteps + 2;
  localparam int unsigned FineStages = FineSteps + 2;
  localparam int unsigned CrossW = MultW + FineSteps;
  localparam int unsigned CorrectW = CrossW + 2 * FineSteps - 1;
  localparam int unsigned RestW = 2 * FineSteps;
  localparam int unsigned CorrectHighW = CorrectW - RestW;
  localparam int unsigned LowSumW = SquareSplit + 2;
  localparam int unsigned HighSumW = ProductW - SquareSplit + 2;
  localparam int unsigned MultLatency = 5;

  // Square and sum
  logic signed [MultW-1:0] source_high_x;
  logic signed [MultW-1:0] source_high_z;
  logic signed [CrossW-1:0] cross_x_q4;
  logic signed [CrossW-1:0] cross_z_q4;
  logic [RestW:0] low_square_q4;
  logic signed [CorrectW-1:0] correct_q[NumBeams];
  logic signed [CorrectW-1:0] correct_read;
  logic signed [CorrectHighW-1:0] correct_high;
  logic [MultLatency:0] square_valid_q;
  logic [BeamW-1:0] square_beam_q[MultLatency+1];
  logic square_ready;
  logic [LowSumW-1:0] square_low_q;
  logic [ProductW-SquareSplit-1:0] square_high_x_q;
  logic [ProductW-SquareSplit-1:0] square_high_z_q;
  logic signed [CorrectHighW-SquareSplit-1:0] square_high_correct_q;
  logic [RestW-1:0] square_rest_q;
  logic signed [HighSumW-1:0] square_high_sum;
  logic square_full;
  logic [RestW-1:0] sqrt_rest_q[NumBeams];
  logic time_up;

  // Fine root steps and the phase term
  logic [FineStages-1:0] fine_valid_q;
  logic [BeamW-1:0] fine_beam_q[FineStages];
  logic [FineStages-1:0] fine_before_q;
  logic [FineRootW-1:0] fine_root_q[FineSteps+1];
  logic [FineRemW-1:0] fine_rem_q[FineSteps+1];
  logic [RestW-1:0] fine_rest_q[FineSteps];
  logic fine_up_q;
  logic [FineRootW-1:0] fine_round_root_q;
  logic [PhaseTimeW-1:0] phase_offset_q;
  logic [PhaseTimeW-1:0] phase_focus_q;
  logic [PhaseTimeW-1:0] phase_source_q;
  logic [PhaseTimeW-1:0] phase_base;
  logic [PhaseTimeW-1:0] phase_term;
  logic phase_carry;

  // Square the distance to the virtual source. The multiplier takes 27 bits, so each coordinate
  // 8a + d gives 64a^2 on the multiplier and 16ad + d^2 beside it.
  assign source_high_x = MultW'(source_x >>> FineSteps);
  assign source_high_z = MultW'(source_z >>> FineSteps);

  assign mult_valid = source_valid;
  assign mult_x_a = source_high_x;
  assign mult_x_b = source_high_x;
  assign mult_z_a = source_high_z;
  assign mult_z_b = source_high_z;

  // Product of a and the low bits d, by shifts
  function automatic logic signed [CrossW-1:0] times_low(input logic signed [MultW-1:0] high,
                                                         input logic [FineSteps-1:0] low);
    times_low = '0;
    for (int k = 0; k < FineSteps; k++) begin
      if (low[k]) times_low = times_low + (CrossW'(high) <<< k);
    end
  endfunction

  // Form 16ad + d^2 for both coordinates while the multiplier runs
  always_ff @(posedge clk) begin
    if (source_valid) begin
      cross_x_q4 <= times_low(source_high_x, source_x[FineSteps-1:0]);
      cross_z_q4 <= times_low(source_high_z, source_z[FineSteps-1:0]);
      low_square_q4 <= (RestW + 1)'(source_x[FineSteps-1:0])
          * (RestW + 1)'(source_x[FineSteps-1:0])
          + (RestW + 1)'(source_z[FineSteps-1:0]) * (RestW + 1)'(source_z[FineSteps-1:0]);
    end
    if (square_valid_q[0]) begin
      correct_q[square_beam_q[0]] <= ((CorrectW'(cross_x_q4) + CorrectW'(cross_z_q4)) <<< 4)
          + CorrectW'(low_square_q4);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= '0;
    end else begin
      square_valid_q <= {square_valid_q[MultLatency-1:0], source_valid};
    end
  end

  // Carry the beam index alongside the multiplier
  always_ff @(posedge clk) begin
    if (source_valid) begin
      square_beam_q[0] <= source_beam;
    end
    for (int k = 1; k <= MultLatency; k++) begin
      if (square_valid_q[k-1]) begin
        square_beam_q[k] <= square_beam_q[k-1];
      end
    end
  end

  // Sum q >> 6 in two halves and keep the low six bits of q for the fine root
  assign square_ready = square_valid_q[MultLatency-1] && product_valid;
  assign correct_read = correct_q[square_beam_q[MultLatency-1]];
  assign correct_high = CorrectHighW'(correct_read >>> RestW);

  always_ff @(posedge clk) begin
    if (square_ready) begin
      square_low_q <= LowSumW'(product_x[SquareSplit-1:0]) + LowSumW'(product_z[SquareSplit-1:0])
          + LowSumW'(correct_high[SquareSplit-1:0]);
      square_high_x_q <= product_x[ProductW-1:SquareSplit];
      square_high_z_q <= product_z[ProductW-1:SquareSplit];
      square_high_correct_q <= correct_high[CorrectHighW-1:SquareSplit];
      square_rest_q <= correct_read[RestW-1:0];
    end
  end

  assign square_high_sum = signed'(HighSumW'(square_high_x_q))
      + signed'(HighSumW'(square_high_z_q))
      + HighSumW'(square_high_correct_q)
      + signed'(HighSumW'(square_low_q[LowSumW-1:SquareSplit]));

  // Saturate q to 2^58 - 1, the low bits with it
  assign square_full = square_high_sum[HighSumW-1:TxOperandW-SquareSplit] != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqrt_valid <= 1'b0;
    end else begin
      sqrt_valid <= square_valid_q[MultLatency];
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q[MultLatency]) begin
      sqrt_beam <= square_beam_q[MultLatency];
      sqrt_rest_q[square_beam_q[MultLatency]] <= square_full ? '1 : square_rest_q;
      if (square_full) begin
        sqrt_operand <= '1;
      end else begin
        sqrt_operand <= {
          square_high_sum[TxOperandW-SquareSplit-1:0], square_low_q[SquareSplit-1:0]
        };
      end
    end
  end

  // Round the root of q >> 6 to give (rr0 + 4) >> 3
  assign time_up = root_up || (root_remainder == {1'b0, root}
      && sqrt_rest_q[root_beam][RestW-1-:2] != '0);

  // Form the transmit time from the root
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_valid <= 1'b0;
    end else begin
      time_valid <= root_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (root_valid) begin
      time_beam <= root_beam;
      unique case (mode)
        TxFocused: begin
          if (before_focus[root_beam]) begin
            transmit_time <= (TimeW'(focus_fine) << TimeFracW) - TimeW'(root) - TimeW'(time_up);
          end else begin
            transmit_time <= (TimeW'(focus_fine) << TimeFracW) + TimeW'(root) + TimeW'(time_up);
          end
        end
        TxDiverging:
        transmit_time <= TimeW'(root) + TimeW'(time_up) - (TimeW'(focus_fine) << TimeFracW);
        default: transmit_time <= plane_time[root_beam];
      endcase
    end
  end

  // Line constants of the phase transmit time
  always_ff @(posedge clk) begin
    phase_offset_q <= time_offset << PhaseScale;
    phase_focus_q  <= (time_offset << PhaseScale) + (PhaseTimeW'(focus_fine) << PairFracW);
    phase_source_q <= (time_offset << PhaseScale) - (PhaseTimeW'(focus_fine) << PairFracW);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fine_valid_q <= '0;
    end else begin
      fine_valid_q <= {fine_valid_q[FineStages-2:0], root_valid};
    end
  end

  // Stage 1: take the root and its remainder with the beam and its branch
  always_ff @(posedge clk) begin
    if (root_valid) begin
      fine_beam_q[0] <= root_beam;
      fine_before_q[0] <= before_focus[root_beam];
      fine_root_q[0] <= FineRootW'(root);
      fine_rem_q[0] <= FineRemW'(root_remainder);
      fine_rest_q[0] <= sqrt_rest_q[root_beam];
    end
    for (int k = 1; k < FineStages; k++) begin
      if (fine_valid_q[k-1]) begin
        fine_beam_q[k]   <= fine_beam_q[k-1];
        fine_before_q[k] <= fine_before_q[k-1];
      end
    end
  end

  // Stages 2 to 4: one more root bit each from the next bit pair p of q,
  // h = 4E + p > 4r, E' = 4E + p - h (4r + 1)
  for (genvar i = 0; i < FineSteps; i++) begin : g_fine
    logic [1:0] pair;
    logic [FineRemW-1:0] shifted;
    logic raise;

    assign pair = fine_rest_q[i][RestW-1-2*i-:2];
    assign shifted = {fine_rem_q[i][FineRemW-3:0], pair};
    assign raise = {fine_rem_q[i], pair} > {FineRemW'(fine_root_q[i]), 2'b00};

    always_ff @(posedge clk) begin
      if (fine_valid_q[i]) begin
        fine_root_q[i+1] <= {fine_root_q[i][FineRootW-2:0], raise};
        if (raise) begin
          fine_rem_q[i+1] <= shifted + ~(FineRemW'(fine_root_q[i]) << 2);
        end else begin
          fine_rem_q[i+1] <= shifted;
        end
      end
    end

    if (i < FineSteps - 1) begin : g_rest
      always_ff @(posedge clk) begin
        if (fine_valid_q[i]) begin
          fine_rest_q[i+1] <= fine_rest_q[i];
        end
      end
    end
  end

  // Stage 5: the rounding bit of rr
  always_ff @(posedge clk) begin
    if (fine_valid_q[FineSteps]) begin
      fine_up_q <= fine_rem_q[FineSteps] > FineRemW'(fine_root_q[FineSteps]);
      fine_round_root_q <= fine_root_q[FineSteps];
    end
  end

  // Stage 6: beam term of the phase, rr entering with its rounding bit as the carry
  always_comb begin
    unique case (mode)
      TxFocused: begin
        phase_base = phase_focus_q;
        if (fine_before_q[FineStages-1]) begin
          phase_term  = ~PhaseTimeW'(fine_round_root_q);
          phase_carry = !fine_up_q;
        end else begin
          phase_term  = PhaseTimeW'(fine_round_root_q);
          phase_carry = fine_up_q;
        end
      end
      TxDiverging: begin
        phase_base  = phase_source_q;
        phase_term  = PhaseTimeW'(fine_round_root_q);
        phase_carry = fine_up_q;
      end
      default: begin
        phase_base  = phase_offset_q;
        phase_term  = plane_phase[fine_beam_q[FineStages-1]];
        phase_carry = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid <= 1'b0;
    end else begin
      phase_valid <= fine_valid_q[FineStages-1];
    end
  end

  always_ff @(posedge clk) begin
    if (fine_valid_q[FineStages-1]) begin
      phase_beam  <= fine_beam_q[FineStages-1];
      phase_delay <= phase_base + phase_term + PhaseTimeW'(phase_carry);
    end
  end

endmodule
