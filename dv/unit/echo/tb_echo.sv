// Echo ring test wrapper

module tb_echo
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned SmallChannels = 2,
    parameter int unsigned SmallLatency = 11,
    localparam int unsigned PairW = $bits(weighted_pair_t),
    localparam int unsigned WindowW = $bits(window_pair_t),
    localparam int unsigned WriteW = $bits(echo_write_t)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     sched_run,
    input  logic [  RoundCycleW-1:0] sched_cycle,
    input  logic [       RoundW-1:0] sched_round,
    input  logic [ Lanes*WriteW-1:0] write,
    input  logic [  Lanes*PairW-1:0] pair,
    output logic [Lanes*WindowW-1:0] window,
    output logic [     NumLanes-1:0] oow,
    input  logic                     small_run,
    input  logic [  RoundCycleW-1:0] small_cycle,
    input  logic [       WriteW-1:0] small_write,
    input  logic [        PairW-1:0] small_pair,
    output logic [      WindowW-1:0] small_window,
    output logic [     NumLanes-1:0] small_oow,
    output logic                     bank_meet
);

  sched_t sched;
  sched_t small_sched;
  echo_write_t [Lanes-1:0] writes;
  weighted_pair_t [Lanes-1:0] pairs;
  window_pair_t [Lanes-1:0] windows;
  window_pair_t [0:0] small_windows;

  assign sched = '{run: sched_run, cycle: sched_cycle, round: sched_round};
  assign small_sched = '{run: small_run, cycle: small_cycle, round: '0};
  assign writes = write;
  assign pairs = pair;
  assign window = windows;
  assign small_window = small_windows;

  jbf_echo #(
      .Lanes   (Lanes),
      .Channels(LaneChannels)
  ) u_full (
      .clk               (clk),
      .rst_n             (rst_n),
      .afe_all_sched_q   (sched),
      .demod_echo_write_q(writes),
      .apod_echo_pair_q  (pairs),
      .echo_sum_pair_q   (windows),
      .echo_all_oow_q    (oow)
  );

  jbf_echo #(
      .Lanes      (1),
      .Channels   (SmallChannels),
      .PairLatency(SmallLatency)
  ) u_small (
      .clk               (clk),
      .rst_n             (rst_n),
      .afe_all_sched_q   (small_sched),
      .demod_echo_write_q(small_write),
      .apod_echo_pair_q  (small_pair),
      .echo_sum_pair_q   (small_windows),
      .echo_all_oow_q    (small_oow)
  );

  // A read touches every residue bank, so any write in the same cycle meets it
  assign bank_meet = u_full.g_lane[0].u_lane.read_q2 && u_full.g_lane[0].u_lane.write_valid_q2;

endmodule
