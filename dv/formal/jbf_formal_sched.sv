// Schedule abstraction

// The write and ring proofs drive run freely and take cycle and round from
// this model, which counts them the way jbf_afe does, and they assume that
// run stays low for RestCycles before it rises again (rested). The front proof
// checks jbf_afe's schedule against the same model in every cycle
// (a_sched_follows, a_sched_rested).
module jbf_formal_sched
  import jbf_pkg::*;
#(
    parameter  int unsigned Channels    = 2,
    localparam int unsigned RoundLength = NumSlots * Channels,
    // Shortest time with run low, in the fastest re-acquisition
    localparam int unsigned RestCycles  = 2 * Channels + 3,
    localparam int unsigned RestW       = $clog2(RestCycles + 1)
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   run,
    output sched_t sched,
    output logic   rested
);

  sched_t             last_q;
  logic   [RestW-1:0] low_count_q;
  logic               going;
  logic               wrap;

  // Count from zero while run stays high, and rest at zero otherwise
  assign going = run && last_q.run;
  assign wrap  = last_q.cycle == RoundCycleW'(RoundLength - 1);

  always_comb begin
    sched = '0;
    sched.run = run;
    if (going) begin
      sched.cycle = wrap ? '0 : last_q.cycle + RoundCycleW'(1);
      sched.round = wrap ? last_q.round + RoundW'(1) : last_q.round;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else begin
      last_q <= sched;
    end
  end

  // Count the cycles with run low since it fell or since the reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_count_q <= '0;
    end else if (run) begin
      low_count_q <= '0;
    end else if (!rested) begin
      low_count_q <= low_count_q + RestW'(1);
    end
  end

  assign rested = low_count_q == RestW'(RestCycles);

endmodule
