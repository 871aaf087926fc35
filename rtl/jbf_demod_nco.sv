// Demodulator NCO

module jbf_demod_nco
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic        [PhaseW-1:0] regs_demod_nco_step,
    input  logic        [PhaseW-1:0] ctrl_nco_frame_d0,
    output logic signed [  NcoW-1:0] nco_lane_cos_q6,
    output logic signed [  NcoW-1:0] nco_lane_nsin_q6
);

  localparam int unsigned TableIdxW = $clog2(NcoEntries);
  localparam int unsigned QuarterIdxW = TableIdxW - 2;
  localparam int unsigned FineW = PhaseW - TableIdxW;
  localparam int unsigned SlopeW = 16;
  localparam int unsigned ProductW = NcoW + SlopeW;
  localparam int unsigned AdjustW = ProductW - NcoSlopeFracW + 1;
  localparam logic signed [ProductW-1:0] SlopeRound = ProductW'(1) <<< (NcoSlopeFracW - 1);
  localparam logic signed [NcoW:0] AmplitudeMax = (NcoW + 1)'(NcoAmplitude);
  localparam logic signed [NcoW:0] AmplitudeMin = -(NcoW + 1)'(NcoAmplitude);

  logic [PhaseW-1:0] phase_q1;
  logic [TableIdxW-1:0] index_q2;
  logic signed [FineW-1:0] fine_q2;
  logic [TableIdxW-1:0] cos_index_d2;
  logic signed [NcoW-1:0] sine_q3;
  logic signed [NcoW-1:0] cosine_q3;
  logic signed [SlopeW-1:0] slope_q3;
  logic signed [ProductW-1:0] sine_slope_q4;
  logic signed [ProductW-1:0] cosine_slope_q4;
  logic signed [NcoW-1:0] sine_q4;
  logic signed [NcoW-1:0] cosine_q4;
  logic signed [AdjustW-1:0] sine_adjust_q5;
  logic signed [AdjustW-1:0] cosine_adjust_q5;
  logic signed [NcoW:0] neg_sine_q5;
  logic signed [NcoW:0] cosine_q5;
  logic signed [NcoW:0] cos_d5;
  logic signed [NcoW:0] nsin_d5;

  // Read one entry of the full sine cycle from the quarter table. The peak is
  // not in the table, which keeps the ROM at 512 rows and under the flow's
  // array limit.
  function automatic logic signed [NcoW-1:0] table_sine(input logic [TableIdxW-1:0] index);
    logic [QuarterIdxW-1:0] offset;
    logic signed [NcoW-1:0] magnitude;
    if (index[TableIdxW-2]) begin
      offset = -index[QuarterIdxW-1:0];
    end else begin
      offset = index[QuarterIdxW-1:0];
    end
    if (index[TableIdxW-2] && index[QuarterIdxW-1:0] == '0) begin
      magnitude = NcoW'(NcoAmplitude);
    end else begin
      magnitude = NcoSine[offset];
    end
    return index[TableIdxW-1] ? -magnitude : magnitude;
  endfunction

  // Phase of the frame, step times frame number
  always_ff @(posedge clk) begin
    phase_q1 <= PhaseW'(regs_demod_nco_step * ctrl_nco_frame_d0);
  end

  // Split into a rounded table index and a signed remainder
  always_ff @(posedge clk) begin
    index_q2 <= phase_q1[PhaseW-1:FineW] + TableIdxW'(phase_q1[FineW-1]);
    fine_q2  <= signed'(phase_q1[FineW-1:0]);
  end

  assign cos_index_d2 = index_q2 + TableIdxW'(NcoQuarter);

  // Look up the coarse sine and cosine
  always_ff @(posedge clk) begin
    sine_q3   <= table_sine(index_q2);
    cosine_q3 <= table_sine(cos_index_d2);
    slope_q3  <= SlopeW'(fine_q2 * SlopeW'(NcoSlope));
  end

  // Scale the first-order correction
  always_ff @(posedge clk) begin
    sine_slope_q4   <= sine_q3 * slope_q3;
    cosine_slope_q4 <= cosine_q3 * slope_q3;
    sine_q4         <= sine_q3;
    cosine_q4       <= cosine_q3;
  end

  // Round the correction terms
  always_ff @(posedge clk) begin
    sine_adjust_q5   <= AdjustW'((sine_slope_q4 + SlopeRound) >>> NcoSlopeFracW);
    cosine_adjust_q5 <= AdjustW'((cosine_slope_q4 + SlopeRound) >>> NcoSlopeFracW);
    neg_sine_q5      <= -(NcoW + 1)'(sine_q4);
    cosine_q5        <= (NcoW + 1)'(cosine_q4);
  end

  // Apply the correction and clip to the table amplitude
  assign cos_d5  = cosine_q5 - (NcoW + 1)'(sine_adjust_q5);
  assign nsin_d5 = neg_sine_q5 - (NcoW + 1)'(cosine_adjust_q5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_lane_cos_q6  <= '0;
      nco_lane_nsin_q6 <= '0;
    end else begin
      nco_lane_cos_q6 <= (cos_d5 > AmplitudeMax) ? NcoW'(AmplitudeMax) :
          (cos_d5 < AmplitudeMin) ? NcoW'(AmplitudeMin) : NcoW'(cos_d5);
      nco_lane_nsin_q6 <= (nsin_d5 > AmplitudeMax) ? NcoW'(AmplitudeMax) :
          (nsin_d5 < AmplitudeMin) ? NcoW'(AmplitudeMin) : NcoW'(nsin_d5);
    end
  end

endmodule
