// Line-start range loads

module jbf_delay_load
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          start,
    input logic                                          stop,
    input logic        [            2:0]                 beam_count,
    input logic        [NumElements-1:0][  ElementW-1:0] channel_map,
    input logic        [NumElements-1:0][    CoordW-1:0] element_x,
    input logic        [NumElements-1:0][    CoordW-1:0] element_z,
    input logic        [NumElements-1:0][CoordFracW-1:0] element_x_frac,
    input logic        [NumElements-1:0][CoordFracW-1:0] element_z_frac,
    input logic signed [     PointW-1:0]                 origin_x      [NumBeams],
    input logic signed [     PointW-1:0]                 origin_z      [NumBeams],

    // Shared multipliers
    output logic                       mult_valid,
    output logic signed [   MultW-1:0] mult_x_a,
    output logic signed [   MultW-1:0] mult_z_a,
    input  logic                       product_valid,
    input  logic signed [ProductW-1:0] product_x,
    input  logic signed [ProductW-1:0] product_z,

    // Element positions for the lanes
    output logic                         element_valid,
    output logic        [     LaneW-1:0] element_lane,
    output logic        [  ChannelW-1:0] element_channel,
    output logic signed [    CoordW-1:0] element_pos_x,
    output logic signed [    CoordW-1:0] element_pos_z,
    output logic        [CoordFracW-1:0] element_frac_x,
    output logic        [CoordFracW-1:0] element_frac_z,

    // Square-root requests
    output logic                sqrt_valid,
    output logic [SqrtTagW-1:0] sqrt_tag,
    output logic [ SqrtInW-1:0] sqrt_operand,
    output logic                busy
);

  localparam int unsigned MultLatency = 5;
  localparam int unsigned PairTagW = BeamW + LaneW + ChannelW;
  localparam int unsigned SquareSplit = SqrtInW / 2;
  localparam int unsigned HighSumW = ProductW - SquareSplit + 1;
  localparam int unsigned DistanceW = PointW + 1;

  logic active_q;
  logic [BeamW-1:0] beam_q;
  logic [LaneW-1:0] lane_q;
  logic [ChannelW-1:0] channel_q;
  logic last_channel;
  logic last_lane;
  logic last_beam;

  logic valid_q1;
  logic [PairTagW-1:0] tag_q1;
  logic [ElementW-1:0] element_q1;

  logic valid_q2;
  logic [PairTagW-1:0] tag_q2;
  logic signed [CoordW-1:0] x_q2;
  logic signed [CoordW-1:0] z_q2;
  logic [CoordFracW-1:0] x_frac_q2;
  logic [CoordFracW-1:0] z_frac_q2;

  logic valid_q3;
  logic [PairTagW-1:0] tag_q3;
  logic signed [DistanceW-1:0] dx_q3;
  logic signed [DistanceW-1:0] dz_q3;

  logic [MultLatency:0] square_valid_q;
  logic [PairTagW-1:0] square_tag_q[MultLatency+1];
  logic square_ready;
  logic [SquareSplit:0] square_low_q;
  logic [HighSumW-2:0] square_high_x_q;
  logic [HighSumW-2:0] square_high_z_q;
  logic [HighSumW-1:0] square_high_sum;

  // Walk beams, lanes and channels
  assign last_channel = channel_q == ChannelW'(Channels - 1);
  assign last_lane = lane_q == LaneW'(Lanes - 1);
  assign last_beam = {1'b0, beam_q} == beam_count - 3'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beam_q <= '0;
      lane_q <= '0;
      channel_q <= '0;
    end else if (stop) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
      beam_q <= '0;
      lane_q <= '0;
      channel_q <= '0;
    end else if (active_q) begin
      channel_q <= last_channel ? '0 : channel_q + 1'b1;
      if (last_channel) begin
        lane_q <= last_lane ? '0 : lane_q + 1'b1;
        if (last_lane) begin
          beam_q <= beam_q + 1'b1;
          if (last_beam) begin
            active_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
    end else if (stop) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
    end else begin
      valid_q1 <= active_q;
      valid_q2 <= valid_q1;
      valid_q3 <= valid_q2;
    end
  end

  // Look up the element of the slot, then its position
  always_ff @(posedge clk) begin
    if (active_q) begin
      tag_q1 <= {beam_q, lane_q, channel_q};
      element_q1 <= channel_map[{lane_q, channel_q}];
    end
    if (valid_q1) begin
      tag_q2 <= tag_q1;
      x_q2 <= element_x[element_q1];
      z_q2 <= element_z[element_q1];
      x_frac_q2 <= element_x_frac[element_q1];
      z_frac_q2 <= element_z_frac[element_q1];
    end
  end

  // Take the offset from the beam origin
  always_ff @(posedge clk) begin
    if (valid_q2) begin
      tag_q3 <= tag_q2;
      dx_q3  <= DistanceW'(origin_x[tag_q2[PairTagW-1-:BeamW]]) - DistanceW'(x_q2);
      dz_q3  <= DistanceW'(origin_z[tag_q2[PairTagW-1-:BeamW]]) - DistanceW'(z_q2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      element_valid <= 1'b0;
    end else begin
      element_valid <= valid_q2 && tag_q2[PairTagW-1-:BeamW] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q2) begin
      element_lane <= tag_q2[ChannelW+:LaneW];
      element_channel <= tag_q2[ChannelW-1:0];
      element_pos_x <= x_q2;
      element_pos_z <= z_q2;
      element_frac_x <= x_frac_q2;
      element_frac_z <= z_frac_q2;
    end
  end

  // Square both offsets
  assign mult_valid = valid_q3;
  assign mult_x_a   = MultW'(dx_q3);
  assign mult_z_a   = MultW'(dz_q3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= '0;
    end else if (stop) begin
      square_valid_q <= '0;
    end else begin
      square_valid_q <= {square_valid_q[MultLatency-1:0], valid_q3};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q3) begin
      square_tag_q[0] <= tag_q3;
    end
    for (int k = 1; k <= MultLatency; k++) begin
      if (square_valid_q[k-1]) begin
        square_tag_q[k] <= square_tag_q[k-1];
      end
    end
  end

  // Sum the squares in two halves and saturate to the operand width
  assign square_ready = square_valid_q[MultLatency-1] && product_valid;

  always_ff @(posedge clk) begin
    if (square_ready) begin
      square_low_q <= {1'b0, product_x[SquareSplit-1:0]} + {1'b0, product_z[SquareSplit-1:0]};
      square_high_x_q <= product_x[ProductW-1:SquareSplit];
      square_high_z_q <= product_z[ProductW-1:SquareSplit];
    end
  end

  assign square_high_sum = HighSumW'(square_high_x_q) + HighSumW'(square_high_z_q)
      + HighSumW'(square_low_q[SquareSplit]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqrt_valid <= 1'b0;
    end else begin
      sqrt_valid <= square_valid_q[MultLatency] && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q[MultLatency]) begin
      sqrt_tag <= SqrtTagW'(square_tag_q[MultLatency]);
      if (square_high_sum[HighSumW-1:SqrtInW-SquareSplit] != '0) begin
        sqrt_operand <= '1;
      end else begin
        sqrt_operand <= {square_high_sum[SqrtInW-SquareSplit-1:0], square_low_q[SquareSplit-1:0]};
      end
    end
  end

  assign busy = active_q || valid_q1 || valid_q2 || valid_q3 || (|square_valid_q);

endmodule
