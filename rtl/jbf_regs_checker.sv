// Register file assertions

`ifndef SYNTHESIS
// The reset also gates assertions through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */
module jbf_regs_checker
  import jbf_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                apb_psel,
    input logic                apb_penable,
    input logic                apb_pready,
    input logic                apb_pslverr,
    input logic [ApbAddrW-1:0] apb_paddr,
    input logic                seq_regs_fire_req_q,
    input logic                regs_seq_fire_valid_q,
    input logic                seq_regs_swap_apply_q,
    input logic                regs_seq_copy_busy_q,
    input logic                fire_issue
);

  // Ready only in an access phase, error only with ready
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else $error("jbf_regs: ready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else $error("jbf_regs: error without ready");

  // The address holds until the transfer completes
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !(apb_penable && apb_pready) |=> $stable(
      apb_paddr
  ))
  else $error("jbf_regs: APB address changed inside a transfer");

  // Sequencer reads answer in exactly two cycles
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_fire_req_q |-> ##2 regs_seq_fire_valid_q)
  else $error("jbf_regs: firing entry late");

  // APB table accesses wait for the copy-back
  assert property (@(posedge clk) disable iff (!rst_n)
    fire_issue |-> !regs_seq_copy_busy_q && !seq_regs_swap_apply_q)
  else $error("jbf_regs: table access during copy-back");

  // The copy-back starts at the swap
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_swap_apply_q |=> regs_seq_copy_busy_q)
  else $error("jbf_regs: swap without copy-back");

endmodule

bind jbf_regs jbf_regs_checker u_regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .apb_paddr            (apb_paddr),
    .seq_regs_fire_req_q  (seq_regs_fire_req_q),
    .regs_seq_fire_valid_q(regs_seq_fire_valid_q),
    .seq_regs_swap_apply_q(seq_regs_swap_apply_q),
    .regs_seq_copy_busy_q (regs_seq_copy_busy_q),
    .fire_issue           (fire_issue)
);
`endif
