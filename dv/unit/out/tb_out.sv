// Output stream unit harness wrapper

module tb_out
  import jbf_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [       1:0] decim_log2,
    input  logic              wide,
    input  logic              fire,
    input  logic [      15:0] frame_index,
    input  logic [       9:0] firing_index,
    input  logic [      11:0] first_beam,
    input  logic [       1:0] beam_count_m1,
    input  logic [DepthW-1:0] depth,
    input  logic [       1:0] tok_kind,
    input  logic [ BeamW-1:0] tok_beam,
    input  logic              tok_first,
    input  logic              tok_last,
    input  logic              tok_wide,
    input  logic [      31:0] tok_i,
    input  logic [      31:0] tok_q,
    input  logic              tok_saturated,
    input  logic [       2:0] lane_event,
    input  logic [       2:0] lane_index,
    input  logic              oow_event,
    input  logic              lag_event,
    input  logic [       2:0] oow_lane,
    input  logic              acquired_event,
    input  logic              clipped,
    input  logic              axis_tready,
    output logic [      63:0] axis_tdata,
    output logic              axis_tvalid,
    output logic              axis_tlast,
    output logic [       1:0] axis_tuser,
    output logic              line_done,
    output logic              truncated,
    output logic              dropped
);

  cfg_t cfg;
  line_desc_t line;
  out_sample_t sample;
  afe_event_t afe_event;
  logic [NumLanes-1:0] oow;
  out_event_t out_event;

  // Assemble the unit's structured inputs
  always_comb begin
    cfg = '0;
    cfg.decim_log2 = decim_log2;
    cfg.out_wide = wide;
    line = '0;
    line.frame_index = frame_index;
    line.firing_index = firing_index;
    line.first_beam = first_beam;
    line.scan.beam_count_m1 = beam_count_m1;
    line.scan.depth = depth;
    sample.kind = out_kind_e'(tok_kind);
    sample.beam = tok_beam;
    sample.sample_first = tok_first;
    sample.sample_last = tok_last;
    sample.wide = tok_wide;
    sample.i = tok_i;
    sample.q = tok_q;

    // Event kinds: 1 slip, 2 missing, 3 lost, 4 overflow of a lane that is up,
    // 5 silent, 6 overflow of a lane that is down
    afe_event = '0;
    unique case (lane_event)
      3'd1: afe_event.slip[lane_index] = 1'b1;
      3'd2: afe_event.missing[lane_index] = 1'b1;
      3'd3: afe_event.lost[lane_index] = 1'b1;
      3'd4, 3'd6: afe_event.overflow[lane_index] = 1'b1;
      3'd5: afe_event.silent[lane_index] = 1'b1;
      default: ;
    endcase
    afe_event.mark[lane_index] = lane_event inside {3'd1, 3'd2, 3'd3, 3'd4};
    afe_event.acquired = acquired_event;
    oow = '0;
    oow[oow_lane] = oow_event;
  end

  jbf_out u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_out_cfg_q       (out_cfg(cfg)),
      .seq_all_fire_q       (fire),
      .seq_all_line_q       (line),
      .post_out_sample_q    (sample),
      .afe_out_event_q      (afe_event),
      .echo_out_oow_q       (oow),
      .delay_out_lag_error_q(lag_event),
      .post_out_saturated_q (tok_saturated),
      .demod_out_clipped_q  (clipped),
      .out_seq_line_done_q  (line_done),
      .out_regs_event_q     (out_event),
      .axis_tdata           (axis_tdata),
      .axis_tvalid          (axis_tvalid),
      .axis_tready          (axis_tready),
      .axis_tlast           (axis_tlast),
      .axis_tuser           (axis_tuser)
  );

  assign truncated = out_event.truncated;
  assign dropped   = out_event.dropped;

endmodule
