// Echo ring checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at a few fields of the streams.
/* verilator lint_off UNUSEDSIGNAL */
module jbf_echo_checker
  import jbf_pkg::*;
#(
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Banks = TapCount,
    parameter int unsigned Groups = 4,
    parameter int unsigned Latency = 5
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              echo_lane_run_q1,
    input logic           [$clog2(Channels)-1:0]             echo_lane_position_q1,
    input echo_write_t                                       demod_echo_write_q,
    input weighted_pair_t                                    apod_echo_pair_q,
    input window_pair_t                                      echo_sum_pair_q,
    input logic                                              echo_all_oow_q,
    input weighted_pair_t                                    pair_q1,
    input logic           [          Groups-1:0]             hold_valid_q,
    input logic           [          Groups-1:0]             release_d,
    input logic           [           Banks-1:0][Groups-1:0] macro_read,
    input logic           [           Banks-1:0][Groups-1:0] macro_write
);

  localparam int unsigned ChannelIdxW = $clog2(Channels);
  localparam int unsigned GroupShift = $clog2(Channels / Groups);
  localparam int unsigned GroupW = $clog2(Groups);

  logic pair_data;
  logic [Groups-1:0] write_group;

  assign pair_data = pair_q1.pair.kind == PairData;

  always_comb begin
    write_group = '0;
    if (demod_echo_write_q.valid) begin
      write_group[GroupW'(demod_echo_write_q.channel>>GroupShift)] = 1'b1;
    end
  end

  // Never read and write one macro in the same cycle
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar g = 0; g < Groups; g++) begin : g_group
      a_macro_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(macro_read[b][g] && macro_write[b][g]));
    end
  end

  // Pairs arrive in channel order at the fixed latency from the schedule
  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_data |-> echo_lane_run_q1 &&
      pair_q1.pair.channel[ChannelIdxW-1:0] == echo_lane_position_q1);

  // A held write is released before the next one of its group arrives
  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_group & hold_valid_q & ~release_d) == '0);

  a_one_release :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(release_d));

  // Every pair leaves at the fixed latency, unchanged
  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n) ##Latency echo_sum_pair_q.wpair == $past(
      apod_echo_pair_q, Latency
  ));

  // Only weighted data pairs are flagged, and only they carry taps
  a_oow_weighted :
  assert property (@(posedge clk) disable iff (!rst_n)
      echo_all_oow_q |-> echo_sum_pair_q.out_of_window &&
      echo_sum_pair_q.wpair.pair.kind == PairData && echo_sum_pair_q.wpair.in_aperture &&
      !echo_sum_pair_q.wpair.dead && echo_sum_pair_q.wpair.weight != '0);

  a_oow_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      echo_sum_pair_q.out_of_window == echo_all_oow_q);

  a_token_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
      echo_sum_pair_q.wpair.pair.kind != PairData |-> echo_sum_pair_q.taps == '0);

endmodule

bind jbf_echo_lane jbf_echo_checker #(
    .Channels(Channels),
    .Banks   (Banks),
    .Groups  (Groups)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .echo_lane_run_q1     (echo_lane_run_q1),
    .echo_lane_position_q1(echo_lane_position_q1),
    .demod_echo_write_q   (demod_echo_write_q),
    .apod_echo_pair_q     (apod_echo_pair_q),
    .echo_sum_pair_q      (echo_sum_pair_q),
    .echo_all_oow_q       (echo_all_oow_q),
    .pair_q1              (pair_q1),
    .hold_valid_q         (hold_valid_q),
    .release_d            (release_d),
    .macro_read           (macro_read),
    .macro_write          (macro_write)
);

`endif
