// Echo ring

module jbf_echo
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Only run and the position within the slot are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_t                        afe_all_sched_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  echo_write_t    [   Lanes-1:0] demod_echo_write_q,
    input  weighted_pair_t [   Lanes-1:0] apod_echo_pair_q,
    output window_pair_t   [   Lanes-1:0] echo_sum_pair_q,
    output logic           [NumLanes-1:0] echo_all_oow_q
);

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    jbf_echo_lane #(
        .Channels(Channels)
    ) u_lane (
        .clk               (clk),
        .rst_n             (rst_n),
        .afe_echo_run_q    (afe_all_sched_q.run),
        .afe_echo_cycle_q  (afe_all_sched_q.cycle[$clog2(Channels)-1:0]),
        .demod_echo_write_q(demod_echo_write_q[lane]),
        .apod_echo_pair_q  (apod_echo_pair_q[lane]),
        .echo_sum_pair_q   (echo_sum_pair_q[lane]),
        .echo_all_oow_q    (echo_all_oow_q[lane])
    );
  end

  if (Lanes < NumLanes) begin : g_unused
    assign echo_all_oow_q[NumLanes-1:Lanes] = '0;
  end

endmodule
