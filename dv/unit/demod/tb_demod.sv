// Demodulator test wrapper

module tb_demod
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned SmallChannels = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [           PhaseW-1:0] nco_step,
    input  logic [                  3:0] dc_shift,
    input  logic [NumElements*GainW-1:0] gain_trim,
    input  logic                         fire,
    input  logic                         sched_run,
    input  logic [      RoundCycleW-1:0] sched_cycle,
    input  logic [           RoundW-1:0] sched_round,
    input  logic [            Lanes-1:0] sample_valid,
    input  logic [    Lanes*SampleW-1:0] sample,
    input  logic                         small_run,
    input  logic [      RoundCycleW-1:0] small_cycle,
    input  logic [           RoundW-1:0] small_round,
    input  logic                         small_valid,
    input  logic [          SampleW-1:0] small_sample,
    output logic [            Lanes-1:0] write_valid,
    output logic [   Lanes*ChannelW-1:0] write_channel,
    output logic [ Lanes*RingIndexW-1:0] write_index,
    output logic [        Lanes*IqW-1:0] write_i,
    output logic [        Lanes*IqW-1:0] write_q,
    output logic [           PhaseW-1:0] nco_phase,
    output logic                         clipped,
    output logic                         small_write_valid,
    output logic [         ChannelW-1:0] small_write_channel,
    output logic [       RingIndexW-1:0] small_write_index,
    output logic [              IqW-1:0] small_write_i,
    output logic [              IqW-1:0] small_write_q,
    output logic                         small_clipped
);

  cfg_t cfg;
  sched_t sched;
  sched_t small_sched;
  afe_sample_t [Lanes-1:0] samples;
  afe_sample_t [0:0] small_samples;
  echo_write_t [Lanes-1:0] writes;
  echo_write_t [0:0] small_writes;
  logic [PhaseW-1:0] small_phase;

  // Build the configuration and schedule
  always_comb begin
    cfg = '0;
    cfg.nco_step = nco_step;
    cfg.dc_shift = dc_shift;
    for (int e = 0; e < NumElements; e++) begin
      cfg.gain_trim[e] = gain_trim[e*GainW+:GainW];
    end
    sched = '{run: sched_run, cycle: sched_cycle, round: sched_round};
    small_sched = '{run: small_run, cycle: small_cycle, round: small_round};
    for (int lane = 0; lane < Lanes; lane++) begin
      samples[lane] = '{
          valid: sample_valid[lane],
          zeroed: 1'b0,
          channel: sched_cycle[ChannelW-1:0],
          sample : sample[lane*SampleW+:SampleW]
      };
    end
    small_samples[0] = '{
        valid: small_valid,
        zeroed: 1'b0,
        channel: ChannelW'(small_cycle[0]),
        sample : small_sample
    };
  end

  jbf_demod #(
      .Lanes   (Lanes),
      .Channels(LaneChannels)
  ) u_full (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_demod_cfg_q       (demod_cfg(cfg)),
      .afe_all_sched_q        (sched),
      .afe_demod_sample_q     (samples),
      .seq_all_fire_q         (fire),
      .demod_echo_write_q     (writes),
      .demod_delay_nco_phase_q(nco_phase),
      .demod_all_clipped_q    (clipped)
  );

  jbf_demod #(
      .Lanes   (1),
      .Channels(SmallChannels)
  ) u_small (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_demod_cfg_q       (demod_cfg(cfg)),
      .afe_all_sched_q        (small_sched),
      .afe_demod_sample_q     (small_samples),
      .seq_all_fire_q         (1'b0),
      .demod_echo_write_q     (small_writes),
      .demod_delay_nco_phase_q(small_phase),
      .demod_all_clipped_q    (small_clipped)
  );

  // Flatten the writes for the harness
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      write_valid[lane] = writes[lane].valid;
      write_channel[lane*ChannelW+:ChannelW] = writes[lane].channel;
      write_index[lane*RingIndexW+:RingIndexW] = writes[lane].index;
      write_i[lane*IqW+:IqW] = writes[lane].i;
      write_q[lane*IqW+:IqW] = writes[lane].q;
    end
    small_write_valid = small_writes[0].valid;
    small_write_channel = small_writes[0].channel;
    small_write_index = small_writes[0].index;
    small_write_i = small_writes[0].i;
    small_write_q = small_writes[0].q;
  end

endmodule
