// Transmit testbench top: register file and transmit beamformer

module tb_tx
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
    input  logic                  seq_regs_swap_apply_q,

    input  logic                    seq_tx_prep_valid_q,
    input  line_desc_t              seq_tx_prep_line_q,
    output logic                    tx_seq_ready_q,
    output logic       [DelayW-1:0] tx_delay_t0_q,
    input  logic                    seq_all_fire_q,
    input  logic                    seq_all_abort_q,

    output sqrt_req_t tx_delay_sqrt_req_q,
    input  logic      delay_tx_sqrt_ready,
    input  sqrt_rsp_t delay_tx_sqrt_rsp_q,

    output logic [NumElements-1:0] tx_pulse_p,
    output logic [NumElements-1:0] tx_pulse_n
);

  cfg_t regs_all_cfg_q;
  ctrl_t regs_all_ctrl_q;
  logic regs_seq_fire_valid_q;
  firing_entry_t regs_seq_fire_entry_q;
  logic regs_seq_swap_pending_q;
  logic regs_seq_copy_busy_q;
  logic irq;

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
      .seq_regs_fire_req_q    (1'b0),
      .seq_regs_fire_addr_q   ('0),
      .regs_seq_fire_valid_q  (regs_seq_fire_valid_q),
      .regs_seq_fire_entry_q  (regs_seq_fire_entry_q),
      .regs_seq_swap_pending_q(regs_seq_swap_pending_q),
      .seq_regs_swap_apply_q  (seq_regs_swap_apply_q),
      .regs_seq_copy_busy_q   (regs_seq_copy_busy_q),
      .seq_regs_scanning_q    (1'b0),
      .seq_regs_frozen_q      (1'b0),
      .seq_regs_line_q        ('0),
      .seq_regs_event_q       ('0),
      .afe_regs_event_q       ('0),
      .afe_regs_lane_up_q     ('0),
      .afe_regs_sched_q       ('0),
      .echo_regs_oow_q        ('0),
      .post_regs_saturated_q  (1'b0),
      .demod_regs_clipped_q   (1'b0),
      .out_regs_event_q       ('0),
      .irq                    (irq)
  );

  jbf_tx u_tx (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_tx_cfg_q      (tx_cfg(regs_all_cfg_q)),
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

endmodule
