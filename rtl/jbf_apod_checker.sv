// Apodization checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at a few fields of the streams.
/* verilator lint_off UNUSEDSIGNAL */
module jbf_apod_checker
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams,
    parameter int unsigned Latency = 19,
    parameter int unsigned GeomAgeW = 7,
    parameter int unsigned GeomLead = 32
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input pair_t          [Lanes-1:0]               delay_apod_pair_q,
    input beam_geom_t                               delay_apod_beam_q,
    input weighted_pair_t [Lanes-1:0]               apod_echo_pair_q,
    input logic                                     slot_start,
    input logic           [BeamW-1:0]               slot_beam,
    input logic           [Beams-1:0]               pending_valid_q,
    input logic           [Beams-1:0][GeomAgeW-1:0] pending_age_q
);

  localparam logic [WeightW-1:0] WeightOne = WeightW'(1) << (WeightW - 1);

  pair_t head;

  assign head = delay_apod_pair_q[0];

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

  assign settled = (settle_count_q >= 8'(Latency));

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
  else $error("apod: pair channel out of order");

  if (Channels < 2 ** ChannelW) begin : gen_channel_range
    assert property (@(posedge clk) disable iff (!rst_n)
        head.kind == PairData |-> int'(head.channel) < Channels)
    else $error("apod: pair channel out of range");
  end

  if (Beams < 2 ** BeamW) begin : gen_beam_range
    assert property (@(posedge clk) disable iff (!rst_n)
        head.kind == PairData |-> int'(head.beam) < Beams)
    else $error("apod: pair beam out of range");
  end

  // Check geometry at each slot start
  for (genvar beam = 0; beam < Beams; beam++) begin : gen_beam
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_start && slot_beam == BeamW'(beam)) |->
            (pending_valid_q[beam] && pending_age_q[beam] >= GeomAgeW'(GeomLead)))
    else $error("apod: no beam geometry for the slot of beam %0d", beam);
  end

  if (Beams < 2 ** BeamW) begin : gen_geometry_range
    assert property (@(posedge clk) disable iff (!rst_n)
        delay_apod_beam_q.valid |-> int'(delay_apod_beam_q.beam) < Beams)
    else $error("apod: beam geometry for a beam out of range");
  end

  // Check the centre fraction, which lies within half a unit of the whole centre
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_apod_beam_q.valid |->
          int'(delay_apod_beam_q.center_x_frac) >= -32 &&
          int'(delay_apod_beam_q.center_x_frac) <= 32)
  else $error("apod: centre fraction %0d out of range", delay_apod_beam_q.center_x_frac);

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    pair_t pair;
    weighted_pair_t weighted;

    assign pair = delay_apod_pair_q[lane];
    assign weighted = apod_echo_pair_q[lane];

    // Check lanes in lockstep
    assert property (@(posedge clk) disable iff (!rst_n)
        pair.kind == head.kind &&
        (pair.kind != PairData ||
         (pair.beam == head.beam && pair.channel == head.channel && pair.sample == head.sample)))
    else $error("apod: lane %0d out of step with lane 0", lane);

    // Check token order and latency
    // The check needs the full depth of history.
    /* verilator lint_off TICKCOUNT */
    assert property (@(posedge clk) disable iff (!rst_n) settled |-> weighted.pair.kind == $past(
        pair.kind, Latency
    ))
    else $error("apod: lane %0d token kind does not match its input", lane);
    /* verilator lint_on TICKCOUNT */

    // Check weight invariants
    assert property (@(posedge clk) disable iff (!rst_n)
        weighted.in_aperture |-> weighted.pair.kind == PairData)
    else $error("apod: lane %0d aperture flag on a non-data token", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        weighted.weight != '0 |-> weighted.in_aperture && weighted.weight <= WeightOne)
    else
      $error("apod: lane %0d weight %0h outside the aperture or above one", lane, weighted.weight);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind jbf_apod jbf_apod_checker #(
    .Lanes   (Lanes),
    .Channels(Channels),
    .Beams   (Beams),
    .Latency (Latency),
    .GeomAgeW(GeomAgeW),
    .GeomLead(int'(GeomLead))
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .delay_apod_pair_q(delay_apod_pair_q),
    .delay_apod_beam_q(delay_apod_beam_q),
    .apod_echo_pair_q (apod_echo_pair_q),
    .slot_start       (slot_start),
    .slot_beam        (slot_beam),
    .pending_valid_q  (pending_valid_q),
    .pending_age_q    (pending_age_q)
);

`endif
