// Sequencer assertions

`ifndef SYNTHESIS
// The reset also gates assertions through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */
module jbf_seq_checker
  import jbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic round_start,
    input logic seq_regs_fire_req_q,
    input logic regs_seq_fire_valid_q,
    input logic regs_seq_swap_pending_q,
    input logic seq_regs_swap_apply_q,
    input logic regs_seq_copy_busy_q,
    input logic seq_tx_prep_valid_q,
    input logic tx_seq_ready_q,
    input logic seq_all_fire_q,
    input logic seq_all_abort_q,
    input logic seq_afe_idle_q
);

  // Fire in the cycle after a round boundary
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> $past(round_start))
  else $error("jbf_seq: fire off a round boundary");

  // Fire needs prepared delays and excludes abort and swap
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> $past(
      tx_seq_ready_q
  ) && !seq_all_abort_q && !seq_regs_swap_apply_q)
  else $error("jbf_seq: fire without delays or together with abort or swap");

  // Swap only on request and outside the copy-back
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_swap_apply_q |-> $past(
      regs_seq_swap_pending_q && !regs_seq_copy_busy_q
  ))
  else $error("jbf_seq: swap without request or during copy-back");

  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_swap_apply_q |=> !seq_regs_swap_apply_q)
  else $error("jbf_seq: swap longer than one cycle");

  // Table reads never meet a swap
  assert property (@(posedge clk) disable iff (!rst_n)
    !(seq_regs_fire_req_q && seq_regs_swap_apply_q))
  else $error("jbf_seq: table read in the swap cycle");

  // One read in flight, answered two cycles later
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_fire_req_q |=> !seq_regs_fire_req_q ##1 regs_seq_fire_valid_q)
  else $error("jbf_seq: table read not answered in two cycles");

  // Preparation waits for a fetched entry
  assert property (@(posedge clk) disable iff (!rst_n) seq_tx_prep_valid_q |-> !seq_all_fire_q)
  else $error("jbf_seq: preparation together with a fire");

  // A fired line is in flight
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> !seq_afe_idle_q)
  else $error("jbf_seq: idle reported during a fire");

endmodule

bind jbf_seq jbf_seq_checker u_seq_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .round_start            (round_start),
    .seq_regs_fire_req_q    (seq_regs_fire_req_q),
    .regs_seq_fire_valid_q  (regs_seq_fire_valid_q),
    .regs_seq_swap_pending_q(regs_seq_swap_pending_q),
    .seq_regs_swap_apply_q  (seq_regs_swap_apply_q),
    .regs_seq_copy_busy_q   (regs_seq_copy_busy_q),
    .seq_tx_prep_valid_q    (seq_tx_prep_valid_q),
    .tx_seq_ready_q         (tx_seq_ready_q),
    .seq_all_fire_q         (seq_all_fire_q),
    .seq_all_abort_q        (seq_all_abort_q),
    .seq_afe_idle_q         (seq_afe_idle_q)
);
`endif
