// Ring write timing proof harness

module jbf_formal_write
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes    = 2,
    parameter int unsigned Channels = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    run,
    input afe_sample_t [Lanes-1:0] afe_demod_sample_q
);

  // A write of channel c leaves 4c + 25 cycles after its round starts, which
  // is c + 25 cycles after its last sample (cycle 3c of the round)
  localparam int unsigned LastCycle1 = 3;
  localparam int unsigned WriteDelay0 = 25;
  localparam int unsigned WriteDelay1 = 26;

  cfg_t                     cfg;
  sched_t                   sched;
  echo_write_t [ Lanes-1:0] demod_echo_write_q;
  logic        [PhaseW-1:0] demod_delay_nco_phase_q;

  assign cfg = '0;

  // Start in reset, keep run low while in reset and let it rise only after a
  // rest, as jbf_afe does
  logic init_q = 1'b1;
  logic rested;
  logic sched_last_run;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (!rst_n) assume (!run);
    if (run && !sched_last_run) assume (rested);
  end

  assign sched_last_run = u_sched.last_q.run;

  jbf_formal_sched #(
      .Channels(Channels)
  ) u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .run   (run),
      .sched (sched),
      .rested(rested)
  );

  jbf_demod #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_demod (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_demod_cfg_q       (demod_cfg(cfg)),
      .afe_all_sched_q        (sched),
      .afe_demod_sample_q     (afe_demod_sample_q),
      .seq_all_fire_q         (1'b0),
      .demod_echo_write_q     (demod_echo_write_q),
      .demod_delay_nco_phase_q(demod_delay_nco_phase_q),
      .demod_all_clipped_q    ()
  );

  // Pick the tracked lane once
  logic track_lane_q;

  always_ff @(posedge clk) track_lane_q <= track_lane_q;

  // Follow the last sample of each channel to the write it completes
  logic [WriteDelay1:1]                 last0_q;
  logic [WriteDelay1:1]                 last1_q;
  logic [WriteDelay1:1][RingIndexW-1:0] last_round_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last0_q      <= '0;
      last1_q      <= '0;
      last_round_q <= '0;
    end else begin
      last0_q <= {last0_q[WriteDelay1-1:1], sched.run && sched.cycle == '0};
      last1_q <= {last1_q[WriteDelay1-1:1], sched.run && sched.cycle == RoundCycleW'(LastCycle1)};
      last_round_q <= {last_round_q[WriteDelay1-1:1], sched.round};
    end
  end

  echo_write_t write;

  assign write = demod_echo_write_q[track_lane_q];

  // Write one sample per channel for every round whose frame was presented
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_write_when_due : assert (write.valid == (last0_q[WriteDelay0] || last1_q[WriteDelay1]));
      if (last0_q[WriteDelay0]) begin
        a_write_first_channel :
        assert (write.channel == '0 && write.index == last_round_q[WriteDelay0]);
      end
      if (last1_q[WriteDelay1]) begin
        a_write_second_channel :
        assert (write.channel == ChannelW'(1) && write.index == last_round_q[WriteDelay1]);
      end
    end
  end

endmodule
