// Echo ring

module jbf_echo
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    // Samples kept per channel and width of the ring index, narrowed only in proofs
    parameter int unsigned RingSamples = RingDepth,
    parameter int unsigned IndexW = RingIndexW,
    // Cycles from afe_all_sched_q to apod_echo_pair_q, 21 in jbf_delay and 15 in jbf_apod
    parameter int unsigned PairLatency = 36
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Only run is used, the stream position follows from its rising edge
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_t                        afe_all_sched_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  echo_write_t    [   Lanes-1:0] demod_echo_write_q,
    input  weighted_pair_t [   Lanes-1:0] apod_echo_pair_q,
    output window_pair_t   [   Lanes-1:0] echo_sum_pair_q,
    output logic           [NumLanes-1:0] echo_all_oow_q
);

  localparam int unsigned ChannelIdxW = $clog2(Channels);

  logic [PairLatency:1] run_late_q;
  logic run_d0;
  logic run_q1;
  logic [ChannelIdxW-1:0] position_q1;

  if (PairLatency < 1) begin : g_latency_check
    $error("jbf_echo: PairLatency must be at least one cycle");
  end

  // Delay run to the pair stream, so that pairs of a stopped cadence that are
  // still in flight keep their own position after the schedule restarts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_late_q <= '0;
      run_q1 <= 1'b0;
    end else begin
      run_late_q[1] <= afe_all_sched_q.run;
      for (int k = 2; k <= PairLatency; k++) begin
        run_late_q[k] <= run_late_q[k-1];
      end
      run_q1 <= run_d0;
    end
  end

  assign run_d0 = run_late_q[PairLatency];

  // Count the channel of the pair entering the ring pipeline. The schedule
  // cycle is zero when run rises and steps by one while it stays high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q1 <= '0;
    end else if (run_d0 && !run_q1) begin
      position_q1 <= '0;
    end else begin
      position_q1 <= position_q1 + ChannelIdxW'(1);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    jbf_echo_lane #(
        .Channels   (Channels),
        .RingSamples(RingSamples),
        .IndexW     (IndexW)
    ) u_lane (
        .clk                  (clk),
        .rst_n                (rst_n),
        .echo_lane_run_q1     (run_q1),
        .echo_lane_position_q1(position_q1),
        .demod_echo_write_q   (demod_echo_write_q[lane]),
        .apod_echo_pair_q     (apod_echo_pair_q[lane]),
        .echo_sum_pair_q      (echo_sum_pair_q[lane]),
        .echo_all_oow_q       (echo_all_oow_q[lane])
    );
  end

  if (Lanes < NumLanes) begin : g_unused
    assign echo_all_oow_q[NumLanes-1:Lanes] = '0;
  end

endmodule
