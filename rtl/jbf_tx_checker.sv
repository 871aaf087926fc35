// Transmit assertions

`ifndef SYNTHESIS
// The reset also gates assertions through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */
module jbf_tx_checker
  import jbf_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tx_seq_ready_q,
    input logic      [     DelayW-1:0] tx_delay_t0_q,
    input logic                        seq_tx_prep_valid_q,
    input logic                        seq_all_fire_q,
    input logic                        seq_all_abort_q,
    input sqrt_req_t                   tx_delay_sqrt_req_q,
    input logic                        delay_tx_sqrt_ready,
    input logic      [NumElements-1:0] tx_pulse_p,
    input logic      [NumElements-1:0] tx_pulse_n,

    // Preparation internals
    input logic [4:0] fifo_count_q,
    input logic       fifo_push,
    input logic       fifo_pop,
    input logic [4:0] inflight_q,
    input logic       collect_in_order
);

  localparam int unsigned FifoDepth = 16;

  // Never drive both sides of a pair
  assert property (@(posedge clk) disable iff (!rst_n) (tx_pulse_p & tx_pulse_n) == '0)
  else $error("jbf_tx: both outputs of a pulser pair high");

  // Every output low from the cycle after an abort
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_all_abort_q |=> tx_pulse_p == '0 && tx_pulse_n == '0)
  else $error("jbf_tx: pulser output high after an abort");

  // Fire only with prepared delays
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> tx_seq_ready_q)
  else $error("jbf_tx: fire without prepared delays");

  // Time zero holds while ready
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_seq_ready_q && !seq_tx_prep_valid_q && !seq_all_abort_q |=> $stable(
      tx_delay_t0_q
  ))
  else $error("jbf_tx: time zero changed while ready");

  // A square-root request holds until accepted or withdrawn by an abort
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_delay_sqrt_req_q.valid && !delay_tx_sqrt_ready && !seq_all_abort_q
        |=> tx_delay_sqrt_req_q.valid && $stable(
      tx_delay_sqrt_req_q
  ))
  else $error("jbf_tx: square-root request changed before acceptance");

  // Ordering buffer never overflows or underflows
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_push && !fifo_pop |-> fifo_count_q < 5'(FifoDepth))
  else $error("jbf_tx: ordering buffer overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_count_q != '0)
  else $error("jbf_tx: ordering buffer underflow");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_q + inflight_q <= 5'(FifoDepth))
  else $error("jbf_tx: more elements in flight than buffer room");

  // Values arrive in element order
  assert property (@(posedge clk) disable iff (!rst_n) collect_in_order)
  else $error("jbf_tx: element values out of order");

endmodule

bind jbf_tx jbf_tx_checker u_tx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tx_seq_ready_q(tx_seq_ready_q),
    .tx_delay_t0_q(tx_delay_t0_q),
    .seq_tx_prep_valid_q(seq_tx_prep_valid_q),
    .seq_all_fire_q(seq_all_fire_q),
    .seq_all_abort_q(seq_all_abort_q),
    .tx_delay_sqrt_req_q(tx_delay_sqrt_req_q),
    .delay_tx_sqrt_ready(delay_tx_sqrt_ready),
    .tx_pulse_p(tx_pulse_p),
    .tx_pulse_n(tx_pulse_n),
    .fifo_count_q(u_prep.fifo_count_q),
    .fifo_push(u_prep.fifo_push),
    .fifo_pop(u_prep.u_order.fifo_pop),
    .inflight_q(u_prep.inflight_q),
    .collect_in_order   (!u_prep.u_order.collect_valid_q || u_prep.state_q != u_prep.PrepStream ||
                       9'(u_prep.u_order.collect_slot_q) == u_prep.u_order.received_q)
);
`endif
