// Sequencer testbench top: register file and sequencer

module tb_seq
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [  ApbAddrW-1:0] apb_paddr,
    input  logic [  ApbDataW-1:0] apb_pwdata,
    input  logic [ApbDataW/8-1:0] apb_pstrb,
    output logic [  ApbDataW-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    input logic                   sched_run,
    input logic [RoundCycleW-1:0] sched_cycle,
    input logic [     RoundW-1:0] sched_round,
    input logic                   trig_sync,
    input logic                   tx_seq_ready_q,
    input logic                   delay_seq_line_done_q,
    input logic                   out_seq_line_done_q,

    output logic       seq_all_fire_q,
    output line_desc_t seq_all_line_q,
    output logic       seq_all_abort_q,
    output logic       seq_afe_idle_q,
    output logic       seq_tx_prep_valid_q,
    output line_desc_t seq_tx_prep_line_q,
    output logic       seq_regs_swap_apply_q,
    output seq_event_t seq_regs_event_q,
    output ctrl_t      regs_all_ctrl_q,
    output logic       regs_seq_swap_pending_q,
    output logic       regs_seq_copy_busy_q,
    output logic       seq_regs_scanning_q,
    output logic       seq_regs_frozen_q,
    output logic       irq
);

  cfg_t regs_all_cfg_q;
  sched_t afe_all_sched_q;
  logic seq_regs_fire_req_q;
  logic [FiringIndexW-1:0] seq_regs_fire_addr_q;
  logic regs_seq_fire_valid_q;
  firing_entry_t regs_seq_fire_entry_q;

  assign afe_all_sched_q.run   = sched_run;
  assign afe_all_sched_q.cycle = sched_cycle;
  assign afe_all_sched_q.round = sched_round;

  jbf_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (3'b000),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .regs_all_cfg_q         (regs_all_cfg_q),
      .regs_all_ctrl_q        (regs_all_ctrl_q),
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
      .afe_regs_event_q       ('0),
      .afe_regs_lane_up_q     ('0),
      .afe_regs_sched_q       (afe_all_sched_q),
      .echo_regs_oow_q        ('0),
      .post_regs_saturated_q  (1'b0),
      .demod_regs_clipped_q   (1'b0),
      .out_regs_event_q       ('0),
      .irq                    (irq)
  );

  jbf_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_seq_cfg_q         (seq_cfg(regs_all_cfg_q)),
      .regs_all_ctrl_q        (regs_all_ctrl_q),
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

endmodule
