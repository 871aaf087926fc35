// Pair recurrence checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
module jbf_delay_lane_checker
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned LoopStages = 15
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rotate,
    input logic                  load_hit,
    input logic [LoopStages+3:0] valid_q,
    input logic [LoopStages+3:0] live_q,
    input logic [    RangeW-1:0] loop_range,
    input logic [RemainderW-1:0] loop_remainder
);

  logic loop_live;

  assign loop_live = valid_q[LoopStages-1] && live_q[LoopStages-1];

  // The search lands on the floor root: the remainder never exceeds twice the root
  a_floor_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_live |-> (RemainderW + 1)'(loop_remainder) <= (RemainderW + 1)'({loop_range, 1'b0}));

  // Ranges are loaded only while the ring stands still
  a_load_at_rest :
  assert property (@(posedge clk) disable iff (!rst_n) load_hit |-> !rotate);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind jbf_delay_lane jbf_delay_lane_checker #(
    .LoopStages(LoopStages)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rotate        (rotate),
    .load_hit      (load_hit),
    .valid_q       (valid_q),
    .live_q        (live_q),
    .loop_range    (loop_range),
    .loop_remainder(loop_remainder)
);

`endif
