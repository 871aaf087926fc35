// Beamforming sum checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at a few fields of the streams.
/* verilator lint_off UNUSEDSIGNAL */
module jbf_sum_checker
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams,
    parameter int unsigned TokenLatency = 20,
    parameter int unsigned WeightSumW = 24
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input window_pair_t [     Lanes-1:0]            echo_sum_pair_q,
    input beam_sample_t                             sum_post_sample_q,
    input logic         [     Lanes-1:0]            lane_data,
    input logic         [     Lanes-1:0]            lane_abort,
    input logic         [     Lanes-1:0][BeamW-1:0] lane_beam,
    input logic                                     root_data,
    input logic         [WeightSumW-1:0]            root_all,
    input logic         [WeightSumW-1:0]            root_live
);

  pair_t head;

  assign head = echo_sum_pair_q[0].wpair.pair;

  // Wait for valid history after reset
  logic [7:0] settle_count_q;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= '0;
    end else if (!settled) begin
      settle_count_q <= settle_count_q + 8'd1;
    end
  end

  assign settled = (settle_count_q >= 8'(TokenLatency));

  // Check channel order
  pair_t head_q;
  logic  follows;

  always_ff @(posedge clk) begin
    head_q <= head;
  end

  assign follows = head_q.kind == PairData && head_q.beam == head.beam &&
      head_q.channel + ChannelW'(1) == head.channel;

  property p_channel_order;
    @(posedge clk) disable iff (!rst_n) (head.kind == PairData && head.channel != '0) |-> follows;
  endproperty

  assert property (p_channel_order)
  else $error("sum: pair channel out of order");

  if (Channels < 2 ** ChannelW) begin : gen_channel_range
    assert property (@(posedge clk) disable iff (!rst_n)
        head.kind == PairData |-> int'(head.channel) < Channels)
    else $error("sum: pair channel out of range");
  end

  if (Beams < 2 ** BeamW) begin : gen_beam_range
    assert property (@(posedge clk) disable iff (!rst_n)
        head.kind == PairData |-> int'(head.beam) < Beams)
    else $error("sum: pair beam out of range");
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    pair_t pair;

    assign pair = echo_sum_pair_q[lane].wpair.pair;

    // Check lanes in lockstep
    assert property (@(posedge clk) disable iff (!rst_n)
        pair.kind == head.kind &&
        (pair.kind != PairData ||
         (pair.beam == head.beam && pair.channel == head.channel &&
          pair.sample_first == head.sample_first && pair.sample_last == head.sample_last)))
    else $error("sum: lane %0d out of step with lane 0", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_data[lane] == lane_data[0] && lane_abort[lane] == lane_abort[0] &&
        (!lane_data[0] || lane_beam[lane] == lane_beam[0]))
    else $error("sum: lane %0d slot total out of step", lane);
  end

  // Check one token per cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_data[0] && lane_abort[0]))
  else $error("sum: slot total and abort in one cycle");

  // Check live weight bound
  // Bound slot totals only. An abort token carries whatever the unreset lane
  // weight sums last held, which is arbitrary before the first slot.
  assert property (@(posedge clk) disable iff (!rst_n) root_data |-> root_live <= root_all)
  else $error("sum: live weight %0d above aperture weight %0d", root_live, root_all);

  // Check token conservation
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_data[0] |-> ##TokenLatency sum_post_sample_q.kind == BeamData)
  else $error("sum: slot total lost in the tree");

  assert property (@(posedge clk) disable iff (!rst_n)
      lane_abort[0] |-> ##TokenLatency sum_post_sample_q.kind == BeamAbort)
  else $error("sum: abort token lost in the tree");

  // The reverse check needs the full depth of history.
  /* verilator lint_off TICKCOUNT */
  assert property (@(posedge clk) disable iff (!rst_n)
      (settled && sum_post_sample_q.kind != BeamIdle) |->
          $past(
      lane_data[0] || lane_abort[0], TokenLatency
  ) && (sum_post_sample_q.kind == BeamData) == $past(
      lane_data[0], TokenLatency
  ))
  else $error("sum: output token without a slot total");
  /* verilator lint_on TICKCOUNT */

  assert property (@(posedge clk) disable iff (!rst_n)
      sum_post_sample_q.kind != BeamAbort || (sum_post_sample_q.i == '0 && sum_post_sample_q.q == '0))
  else $error("sum: abort token carries a sample");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind jbf_sum jbf_sum_checker #(
    .Lanes       (Lanes),
    .Channels    (Channels),
    .Beams       (Beams),
    .TokenLatency(TokenLatency),
    .WeightSumW  (WeightSumW)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .echo_sum_pair_q  (echo_sum_pair_q),
    .sum_post_sample_q(sum_post_sample_q),
    .lane_data        (lane_data),
    .lane_abort       (lane_abort),
    .lane_beam        (lane_beam),
    .root_data        (tree_token_q[TreeLevels].kind == BeamData),
    .root_all         (tree_q[0].all),
    .root_live        (tree_q[0].live)
);

`endif
