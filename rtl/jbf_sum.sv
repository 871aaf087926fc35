// Beamforming sum

module jbf_sum
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    // The beam number travels with the pairs, so no per-beam state is kept.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned Beams = NumBeams
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  window_pair_t [Lanes-1:0] echo_sum_pair_q,
    output beam_sample_t             sum_post_sample_q
);

  localparam int unsigned AccW = 32;
  localparam int unsigned LaneWeightW = WeightW + 4;
  localparam int unsigned WeightSumW = 24;
  localparam int unsigned TreeLevels = (Lanes > 1) ? $clog2(Lanes) : 0;
  localparam int unsigned TreeLanes = 1 << TreeLevels;
  localparam int unsigned TreeNodes = 2 * TreeLanes - 1;
  localparam int unsigned MantW = 16;
  localparam int unsigned ShiftW = $clog2(WeightSumW);
  localparam int unsigned ProductW = 32;
  localparam int unsigned FullW = AccW + MantW;
  localparam int unsigned ScaleW = FullW + 7;
  localparam logic [ShiftW-1:0] GainShiftMax = ShiftW'(22);
  localparam int unsigned TokenLatency = 15 + TreeLevels;

  typedef struct packed {
    logic signed [AccW-1:0] i;
    logic signed [AccW-1:0] q;
    logic [WeightSumW-1:0]  all;
    logic [WeightSumW-1:0]  live;
  } node_t;

  typedef struct packed {
    beam_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
  } token_t;

  // Build the lane slices
  // The lanes run in lockstep, so only lane 0 drives the slot fields. The
  // checker compares the others with it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes-1:0] lane_data;
  logic [Lanes-1:0] lane_abort;
  logic [Lanes-1:0][BeamW-1:0] lane_beam;
  logic [Lanes-1:0] lane_first;
  logic [Lanes-1:0] lane_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Lanes-1:0][AccW-1:0] lane_i;
  logic [Lanes-1:0][AccW-1:0] lane_q;
  logic [Lanes-1:0][LaneWeightW-1:0] lane_all;
  logic [Lanes-1:0][LaneWeightW-1:0] lane_live;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    jbf_sum_lane #(
        .Channels(Channels)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .echo_sum_pair_q(echo_sum_pair_q[lane]),
        .lane_data_q    (lane_data[lane]),
        .lane_abort_q   (lane_abort[lane]),
        .lane_beam_q    (lane_beam[lane]),
        .lane_first_q   (lane_first[lane]),
        .lane_last_q    (lane_last[lane]),
        .lane_i_q       (lane_i[lane]),
        .lane_q_q       (lane_q[lane]),
        .lane_all_q     (lane_all[lane]),
        .lane_live_q    (lane_live[lane])
    );
  end

  // Add lanes in a heap-ordered tree
  node_t  [TreeNodes-1:0] tree_q;
  token_t [ TreeLevels:0] tree_token_q;

  // Tag the tree input
  always_comb begin
    tree_token_q[0] = '0;
    if (lane_data[0]) begin
      tree_token_q[0] = '{
          kind: BeamData,
          beam: lane_beam[0],
          sample_first: lane_first[0],
          sample_last: lane_last[0]
      };
    end else if (lane_abort[0]) begin
      tree_token_q[0].kind = BeamAbort;
    end
  end

  for (genvar leaf = 0; leaf < TreeLanes; leaf++) begin : gen_leaf
    if (leaf < Lanes) begin : gen_used
      assign tree_q[TreeLanes-1+leaf] = '{
              i: lane_i[leaf],
              q: lane_q[leaf],
              all: WeightSumW'(lane_all[leaf]),
              live: WeightSumW'(lane_live[leaf])
          };
    end else begin : gen_pad
      assign tree_q[TreeLanes-1+leaf] = '0;
    end
  end

  for (genvar node = 0; node < TreeLanes - 1; node++) begin : gen_node
    localparam int unsigned Stage = TreeLevels - ($clog2(node + 2) - 1);

    always_ff @(posedge clk) begin
      if (tree_token_q[Stage-1].kind != BeamIdle) begin
        tree_q[node].i    <= tree_q[2*node+1].i + tree_q[2*node+2].i;
        tree_q[node].q    <= tree_q[2*node+1].q + tree_q[2*node+2].q;
        tree_q[node].all  <= tree_q[2*node+1].all + tree_q[2*node+2].all;
        tree_q[node].live <= tree_q[2*node+1].live + tree_q[2*node+2].live;
      end
    end
  end

  for (genvar stage = 1; stage <= TreeLevels; stage++) begin : gen_tree_token
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_token_q[stage] <= '0;
      end else begin
        tree_token_q[stage] <= tree_token_q[stage-1];
      end
    end
  end

  // Compare the weight sums
  token_t token_1_q;
  node_t  sum_1_q;
  logic   equal_1_q;
  logic   empty_1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_1_q <= '0;
    end else begin
      token_1_q <= tree_token_q[TreeLevels];
    end
  end

  always_ff @(posedge clk) begin
    if (tree_token_q[TreeLevels].kind != BeamIdle) begin
      sum_1_q   <= tree_q[0];
      equal_1_q <= (tree_q[0].all == tree_q[0].live);
      empty_1_q <= (tree_q[0].live == '0);
    end
  end

  // Invert the live weight
  typedef struct packed {
    token_t token;
    logic equal;
    logic empty;
    logic signed [AccW-1:0] i;
    logic signed [AccW-1:0] q;
    logic [WeightSumW-1:0] all;
  } renorm_t;

  renorm_t recip_in;
  renorm_t recip_out;
  logic recip_valid;
  logic [MantW-1:0] recip_mantissa;
  logic [ShiftW-1:0] recip_shift;

  assign recip_in = '{
          token: token_1_q,
          equal: equal_1_q,
          empty: empty_1_q,
          i: sum_1_q.i,
          q: sum_1_q.q,
          all: sum_1_q.all
      };

  jbf_recip #(
      .InW     (WeightSumW),
      .PayloadW($bits(renorm_t))
  ) u_recip (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (token_1_q.kind != BeamIdle),
      .in_value    (sum_1_q.live),
      .in_payload  (recip_in),
      .out_valid   (recip_valid),
      .out_mantissa(recip_mantissa),
      .out_shift   (recip_shift),
      .out_payload (recip_out)
  );

  // Find the aperture sum exponent
  logic [ShiftW-1:0] all_lead;
  logic valid_9_q;
  renorm_t renorm_9_q;
  logic [MantW-1:0] live_mantissa_9_q;
  logic [ShiftW-1:0] live_shift_9_q;
  logic [ShiftW-1:0] all_shift_9_q;

  always_comb begin
    all_lead = '0;
    for (int bit_index = 0; bit_index < WeightSumW; bit_index++) begin
      if (recip_out.all[bit_index]) begin
        all_lead = ShiftW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      renorm_9_q        <= recip_out;
      live_mantissa_9_q <= recip_mantissa;
      live_shift_9_q    <= recip_shift;
      all_shift_9_q     <= all_lead;
    end
  end

  // Normalize the aperture sum
  // Bits above the mantissa are always zero after the shift.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WeightSumW+MantW-2:0] all_wide_9;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ShiftW-1:0] gain_shift_9;
  logic valid_10_q;
  renorm_t renorm_10_q;
  logic [MantW-1:0] all_mantissa_10_q;
  logic [MantW-1:0] live_mantissa_10_q;
  logic [ShiftW-1:0] gain_shift_10_q;

  assign all_wide_9   = {renorm_9_q.all, (MantW - 1)'(0)} >> all_shift_9_q;
  assign gain_shift_9 = (all_shift_9_q > live_shift_9_q) ? all_shift_9_q - live_shift_9_q : '0;

  always_ff @(posedge clk) begin
    if (valid_9_q) begin
      renorm_10_q        <= renorm_9_q;
      all_mantissa_10_q  <= all_wide_9[MantW-1:0];
      live_mantissa_10_q <= live_mantissa_9_q;
      gain_shift_10_q    <= (gain_shift_9 > GainShiftMax) ? GainShiftMax : gain_shift_9;
    end
  end

  // Form the gain mantissa
  logic valid_11_q;
  renorm_t renorm_11_q;
  // The gain product is below 2^31, so bit 31 and the low bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductW-1:0] gain_11_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ShiftW-1:0] gain_shift_11_q;

  always_ff @(posedge clk) begin
    if (valid_10_q) begin
      renorm_11_q     <= renorm_10_q;
      gain_11_q       <= all_mantissa_10_q * live_mantissa_10_q;
      gain_shift_11_q <= gain_shift_10_q;
    end
  end

  // Multiply sum halves by the gain
  logic signed [MantW:0] gain_mantissa_11;
  logic valid_12_q;
  renorm_t renorm_12_q;
  logic signed [ProductW-1:0] high_i_12_q;
  logic signed [ProductW-1:0] high_q_12_q;
  logic [ProductW-1:0] low_i_12_q;
  logic [ProductW-1:0] low_q_12_q;
  logic [ShiftW-1:0] gain_shift_12_q;

  assign gain_mantissa_11 = signed'({1'b0, gain_11_q[30:15]});

  always_ff @(posedge clk) begin
    if (valid_11_q) begin
      renorm_12_q     <= renorm_11_q;
      high_i_12_q     <= ProductW'(signed'(renorm_11_q.i[AccW-1:MantW]) * gain_mantissa_11);
      high_q_12_q     <= ProductW'(signed'(renorm_11_q.q[AccW-1:MantW]) * gain_mantissa_11);
      low_i_12_q      <= renorm_11_q.i[MantW-1:0] * gain_11_q[30:15];
      low_q_12_q      <= renorm_11_q.q[MantW-1:0] * gain_11_q[30:15];
      gain_shift_12_q <= gain_shift_11_q;
    end
  end

  // Combine partial products
  logic valid_13_q;
  renorm_t renorm_13_q;
  logic signed [FullW-1:0] scaled_i_13_q;
  logic signed [FullW-1:0] scaled_q_13_q;
  logic [ShiftW-1:0] gain_shift_13_q;

  always_ff @(posedge clk) begin
    if (valid_12_q) begin
      renorm_13_q <= renorm_12_q;
      scaled_i_13_q <= {
        high_i_12_q + ProductW'(low_i_12_q[ProductW-1:MantW]), low_i_12_q[MantW-1:0]
      };
      scaled_q_13_q <= {
        high_q_12_q + ProductW'(low_q_12_q[ProductW-1:MantW]), low_q_12_q[MantW-1:0]
      };
      gain_shift_13_q <= gain_shift_12_q;
    end
  end

  // Apply the gain exponent
  logic valid_14_q;
  // The aperture sum is no longer needed in the last stage.
  /* verilator lint_off UNUSEDSIGNAL */
  renorm_t renorm_14_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ScaleW-1:0] shifted_i_14_q;
  logic signed [ScaleW-1:0] shifted_q_14_q;

  always_ff @(posedge clk) begin
    if (valid_13_q) begin
      renorm_14_q    <= renorm_13_q;
      shifted_i_14_q <= signed'({scaled_i_13_q, 7'b0}) >>> (GainShiftMax - gain_shift_13_q);
      shifted_q_14_q <= signed'({scaled_q_13_q, 7'b0}) >>> (GainShiftMax - gain_shift_13_q);
    end
  end

  // Select, saturate and register
  localparam logic signed [ScaleW-1:0] SampleMax = {
    {(ScaleW - AccW + 1) {1'b0}}, {(AccW - 1) {1'b1}}
  };
  localparam logic signed [ScaleW-1:0] SampleMin = ~SampleMax;

  function automatic logic signed [AccW-1:0] saturate(input logic signed [ScaleW-1:0] value);
    if (value > SampleMax) begin
      return SampleMax[AccW-1:0];
    end else if (value < SampleMin) begin
      return SampleMin[AccW-1:0];
    end
    return value[AccW-1:0];
  endfunction

  beam_kind_e out_kind_q;
  logic [BeamW-1:0] out_beam_q;
  logic out_first_q;
  logic out_last_q;
  logic signed [AccW-1:0] out_i_q;
  logic signed [AccW-1:0] out_q_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_9_q  <= 1'b0;
      valid_10_q <= 1'b0;
      valid_11_q <= 1'b0;
      valid_12_q <= 1'b0;
      valid_13_q <= 1'b0;
      valid_14_q <= 1'b0;
      out_kind_q <= BeamIdle;
    end else begin
      valid_9_q  <= recip_valid;
      valid_10_q <= valid_9_q;
      valid_11_q <= valid_10_q;
      valid_12_q <= valid_11_q;
      valid_13_q <= valid_12_q;
      valid_14_q <= valid_13_q;
      out_kind_q <= valid_14_q ? renorm_14_q.token.kind : BeamIdle;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_14_q) begin
      out_beam_q  <= renorm_14_q.token.beam;
      out_first_q <= renorm_14_q.token.sample_first;
      out_last_q  <= renorm_14_q.token.sample_last;
      if (renorm_14_q.token.kind != BeamData || renorm_14_q.empty) begin
        out_i_q <= '0;
        out_q_q <= '0;
      end else if (renorm_14_q.equal) begin
        out_i_q <= renorm_14_q.i;
        out_q_q <= renorm_14_q.q;
      end else begin
        out_i_q <= saturate(shifted_i_14_q);
        out_q_q <= saturate(shifted_q_14_q);
      end
    end
  end

  assign sum_post_sample_q = '{
          kind: out_kind_q,
          beam: out_beam_q,
          sample_first: out_first_q,
          sample_last: out_last_q,
          i: out_i_q,
          q: out_q_q
      };

endmodule
