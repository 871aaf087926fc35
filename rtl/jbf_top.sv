// Juterbog-BF top level

module jbf_top
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams
) (
    // Core clock domain
    input logic clk,
    input logic rst_n,

    // Front ends, one frame clock domain each
    input logic [Lanes-1:0]                               afe_frame_clk,
    input logic [Lanes-1:0]                               afe_rst_n,
    input logic [Lanes-1:0]                               afe_frame_valid,
    input logic [Lanes-1:0][   Channels-1:0][SampleW-1:0] afe_frame_data,
    input logic [Lanes-1:0][FrameIndexW-1:0]              afe_frame_index,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [  ApbAddrW-1:0] apb_paddr,
    input  logic [  ApbDataW-1:0] apb_pwdata,
    input  logic [ApbDataW/8-1:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [  ApbDataW-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // AXI4-Stream master
    output logic [AxisDataW-1:0] axis_tdata,
    output logic                 axis_tvalid,
    input  logic                 axis_tready,
    output logic                 axis_tlast,
    output logic [AxisUserW-1:0] axis_tuser,

    // Pulsers, indexed by element
    output logic [NumElements-1:0] tx_pulse_p,
    output logic [NumElements-1:0] tx_pulse_n,

    // External trigger, asynchronous
    input logic trig_in,

    output logic irq
);

  logic core_rst_n;
  logic trig_sync;

  cfg_t cfg_q;
  seq_cfg_t regs_seq_cfg_q;
  tx_cfg_t regs_tx_cfg_q;
  afe_cfg_t regs_afe_cfg_q;
  demod_cfg_t regs_demod_cfg_q;
  delay_cfg_t regs_delay_cfg_q;
  apod_cfg_t regs_apod_cfg_q;
  post_cfg_t regs_post_cfg_q;
  out_cfg_t regs_out_cfg_q;
  ctrl_t ctrl_q;
  sched_t afe_all_sched_q;

  // Control and firing path
  logic seq_regs_fire_req_q;
  logic [FiringIndexW-1:0] seq_regs_fire_addr_q;
  logic regs_seq_fire_valid_q;
  firing_entry_t regs_seq_fire_entry_q;
  logic regs_seq_swap_pending_q;
  logic seq_regs_swap_apply_q;
  logic regs_seq_copy_busy_q;

  logic seq_tx_prep_valid_q;
  line_desc_t seq_tx_prep_line_q;
  logic tx_seq_ready_q;
  logic [DelayW-1:0] tx_delay_t0_q;

  logic seq_all_fire_q;
  line_desc_t seq_all_line_q;
  logic seq_all_abort_q;
  logic seq_afe_idle_q;
  logic delay_seq_line_done_q;
  logic delay_all_lag_error_q;
  logic out_seq_line_done_q;
  logic seq_regs_scanning_q;
  logic seq_regs_frozen_q;
  seq_event_t seq_regs_event_q;

  sqrt_req_t tx_delay_sqrt_req_q;
  logic delay_tx_sqrt_ready;
  sqrt_rsp_t delay_tx_sqrt_rsp_q;

  // Receive path
  afe_sample_t [Lanes-1:0] afe_demod_sample_q;
  afe_event_t afe_all_event_q;
  logic [NumLanes-1:0] afe_regs_lane_up_q;
  echo_write_t [Lanes-1:0] demod_echo_write_q;
  logic [PhaseW-1:0] demod_delay_nco_phase_q;

  pair_t [Lanes-1:0] delay_apod_pair_q;
  beam_geom_t delay_apod_beam_q;
  weighted_pair_t [Lanes-1:0] apod_echo_pair_q;
  window_pair_t [Lanes-1:0] echo_sum_pair_q;
  logic [NumLanes-1:0] echo_all_oow_q;

  beam_sample_t sum_post_sample_q;
  out_sample_t post_out_sample_q;
  logic post_all_saturated_q;
  logic demod_all_clipped_q;
  out_event_t out_regs_event_q;

  // Slice the configuration for each unit
  assign regs_seq_cfg_q = seq_cfg(cfg_q);
  assign regs_tx_cfg_q = tx_cfg(cfg_q);
  assign regs_afe_cfg_q = afe_cfg(cfg_q);
  assign regs_demod_cfg_q = demod_cfg(cfg_q);
  assign regs_delay_cfg_q = delay_cfg(cfg_q);
  assign regs_apod_cfg_q = apod_cfg(cfg_q);
  assign regs_post_cfg_q = post_cfg(cfg_q);
  assign regs_out_cfg_q = out_cfg(cfg_q);

  // Core reset, asynchronous assert and synchronous release
  jbf_rst_sync u_core_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_n_sync(core_rst_n)
  );

  // External trigger into the core domain
  jbf_sync u_trig_sync (
      .clk  (clk),
      .rst_n(core_rst_n),
      .d    (trig_in),
      .q    (trig_sync)
  );

  jbf_regs u_regs (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .regs_all_cfg_q         (cfg_q),
      .regs_all_ctrl_q        (ctrl_q),
      .seq_regs_fire_req_q    (seq_regs_fire_req_q),
      .seq_regs_fire_addr_q   (seq_regs_fire_addr_q),
      .regs_seq_fire_valid_q  (regs_seq_fire_valid_q),
      .regs_seq_fire_entry_q  (regs_seq_fire_entry_q),
      .regs_seq_swap_pending_q(regs_seq_swap_pending_q),
      .seq_regs_swap_apply_q  (seq_regs_swap_apply_q),
      .regs_seq_copy_busy_q   (regs_seq_copy_busy_q),
      .seq_regs_scanning_q    (seq_regs_scanning_q),
      .seq_regs_frozen_q      (seq_regs_frozen_q),
      .seq_regs_line_q        (seq_all_line_q),
      .seq_regs_event_q       (seq_regs_event_q),
      .afe_regs_event_q       (afe_all_event_q),
      .afe_regs_lane_up_q     (afe_regs_lane_up_q),
      .afe_regs_sched_q       (afe_all_sched_q),
      .echo_regs_oow_q        (echo_all_oow_q),
      .post_regs_saturated_q  (post_all_saturated_q),
      .demod_regs_clipped_q   (demod_all_clipped_q),
      .out_regs_event_q       (out_regs_event_q),
      .irq                    (irq)
  );

  jbf_seq u_seq (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .regs_seq_cfg_q         (regs_seq_cfg_q),
      .regs_all_ctrl_q        (ctrl_q),
      .afe_all_sched_q        (afe_all_sched_q),
      .trig_sync              (trig_sync),
      .seq_regs_fire_req_q    (seq_regs_fire_req_q),
      .seq_regs_fire_addr_q   (seq_regs_fire_addr_q),
      .regs_seq_fire_valid_q  (regs_seq_fire_valid_q),
      .regs_seq_fire_entry_q  (regs_seq_fire_entry_q),
      .regs_seq_swap_pending_q(regs_seq_swap_pending_q),
      .seq_regs_swap_apply_q  (seq_regs_swap_apply_q),
      .regs_seq_copy_busy_q   (regs_seq_copy_busy_q),
      .seq_tx_prep_valid_q    (seq_tx_prep_valid_q),
      .seq_tx_prep_line_q     (seq_tx_prep_line_q),
      .tx_seq_ready_q         (tx_seq_ready_q),
      .seq_all_fire_q         (seq_all_fire_q),
      .seq_all_line_q         (seq_all_line_q),
      .seq_all_abort_q        (seq_all_abort_q),
      .seq_afe_idle_q         (seq_afe_idle_q),
      .delay_seq_line_done_q  (delay_seq_line_done_q),
      .out_seq_line_done_q    (out_seq_line_done_q),
      .seq_regs_scanning_q    (seq_regs_scanning_q),
      .seq_regs_frozen_q      (seq_regs_frozen_q),
      .seq_regs_event_q       (seq_regs_event_q)
  );

  jbf_tx u_tx (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .regs_tx_cfg_q      (regs_tx_cfg_q),
      .seq_tx_prep_valid_q(seq_tx_prep_valid_q),
      .seq_tx_prep_line_q (seq_tx_prep_line_q),
      .tx_seq_ready_q     (tx_seq_ready_q),
      .tx_delay_t0_q      (tx_delay_t0_q),
      .seq_all_fire_q     (seq_all_fire_q),
      .seq_all_abort_q    (seq_all_abort_q),
      .tx_delay_sqrt_req_q(tx_delay_sqrt_req_q),
      .delay_tx_sqrt_ready(delay_tx_sqrt_ready),
      .delay_tx_sqrt_rsp_q(delay_tx_sqrt_rsp_q),
      .tx_pulse_p         (tx_pulse_p),
      .tx_pulse_n         (tx_pulse_n)
  );

  jbf_afe #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_afe (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .afe_frame_clk     (afe_frame_clk),
      .afe_rst_n         (afe_rst_n),
      .afe_frame_valid   (afe_frame_valid),
      .afe_frame_data    (afe_frame_data),
      .afe_frame_index   (afe_frame_index),
      .regs_afe_cfg_q    (regs_afe_cfg_q),
      .regs_all_ctrl_q   (ctrl_q),
      .seq_afe_idle_q    (seq_afe_idle_q),
      .afe_all_sched_q   (afe_all_sched_q),
      .afe_demod_sample_q(afe_demod_sample_q),
      .afe_all_event_q   (afe_all_event_q),
      .afe_regs_lane_up_q(afe_regs_lane_up_q)
  );

  jbf_demod #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_demod (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .regs_demod_cfg_q       (regs_demod_cfg_q),
      .afe_all_sched_q        (afe_all_sched_q),
      .afe_demod_sample_q     (afe_demod_sample_q),
      .seq_all_fire_q         (seq_all_fire_q),
      .demod_echo_write_q     (demod_echo_write_q),
      .demod_delay_nco_phase_q(demod_delay_nco_phase_q),
      .demod_all_clipped_q    (demod_all_clipped_q)
  );

  jbf_delay #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_delay (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .regs_delay_cfg_q       (regs_delay_cfg_q),
      .afe_all_sched_q        (afe_all_sched_q),
      .seq_all_fire_q         (seq_all_fire_q),
      .seq_all_line_q         (seq_all_line_q),
      .seq_all_abort_q        (seq_all_abort_q),
      .tx_delay_t0_q          (tx_delay_t0_q),
      .demod_delay_nco_phase_q(demod_delay_nco_phase_q),
      .tx_delay_sqrt_req_q    (tx_delay_sqrt_req_q),
      .delay_tx_sqrt_ready    (delay_tx_sqrt_ready),
      .delay_tx_sqrt_rsp_q    (delay_tx_sqrt_rsp_q),
      .delay_apod_pair_q      (delay_apod_pair_q),
      .delay_apod_beam_q      (delay_apod_beam_q),
      .delay_seq_line_done_q  (delay_seq_line_done_q),
      .delay_all_lag_error_q  (delay_all_lag_error_q)
  );

  jbf_apod #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_apod (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_apod_cfg_q  (regs_apod_cfg_q),
      .delay_apod_pair_q(delay_apod_pair_q),
      .delay_apod_beam_q(delay_apod_beam_q),
      .apod_echo_pair_q (apod_echo_pair_q)
  );

  jbf_echo #(
      .Lanes   (Lanes),
      .Channels(Channels)
  ) u_echo (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .afe_all_sched_q   (afe_all_sched_q),
      .demod_echo_write_q(demod_echo_write_q),
      .apod_echo_pair_q  (apod_echo_pair_q),
      .echo_sum_pair_q   (echo_sum_pair_q),
      .echo_all_oow_q    (echo_all_oow_q)
  );

  jbf_sum #(
      .Lanes   (Lanes),
      .Channels(Channels),
      .Beams   (Beams)
  ) u_sum (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .echo_sum_pair_q  (echo_sum_pair_q),
      .sum_post_sample_q(sum_post_sample_q)
  );

  jbf_post u_post (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .regs_post_cfg_q     (regs_post_cfg_q),
      .seq_all_fire_q      (seq_all_fire_q),
      .seq_all_line_q      (seq_all_line_q),
      .sum_post_sample_q   (sum_post_sample_q),
      .post_out_sample_q   (post_out_sample_q),
      .post_all_saturated_q(post_all_saturated_q)
  );

  jbf_out u_out (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .regs_out_cfg_q       (regs_out_cfg_q),
      .seq_all_fire_q       (seq_all_fire_q),
      .seq_all_line_q       (seq_all_line_q),
      .post_out_sample_q    (post_out_sample_q),
      .afe_out_event_q      (afe_all_event_q),
      .echo_out_oow_q       (echo_all_oow_q),
      .delay_out_lag_error_q(delay_all_lag_error_q),
      .post_out_saturated_q (post_all_saturated_q),
      .demod_out_clipped_q  (demod_all_clipped_q),
      .out_seq_line_done_q  (out_seq_line_done_q),
      .out_regs_event_q     (out_regs_event_q),
      .axis_tdata           (axis_tdata),
      .axis_tvalid          (axis_tvalid),
      .axis_tready          (axis_tready),
      .axis_tlast           (axis_tlast),
      .axis_tuser           (axis_tuser)
  );

endmodule
