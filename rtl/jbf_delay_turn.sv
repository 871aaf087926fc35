// Rotation phase of each beam

module jbf_delay_turn
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Delay of a beam for the current round
    input logic                  delay_valid_q,
    input logic [     BeamW-1:0] delay_beam_q,
    input logic [SlotPhaseW-1:0] delay_q,
    input logic [SlotPhaseW-1:0] sample_term_q[NumBeams],

    // NCO of the line
    input logic [PhaseW-1:0] nco_phase,
    input logic [PhaseW-1:0] nco_step,

    // Phase handed to the lanes
    input  logic                  slot_phase_valid,
    input  logic [     BeamW-1:0] slot_phase_beam,
    output logic                  phase_valid,
    output logic [     BeamW-1:0] phase_beam,
    output logic [SlotPhaseW-1:0] slot_phase
);

  localparam int unsigned TurnW = PhaseW + PairPhaseFracW;
  localparam int unsigned TurnHighW = TurnW - PhaseW;
  localparam logic [PairPhaseFracW-1:0] TurnHalf = PairPhaseFracW'(1) << (PairPhaseFracW - 1);

  logic [TurnW-1:0] lane_phase_q[NumBeams];
  logic [TurnW-1:0] turn_arg_q;
  logic [2:0] turn_valid_q;
  logic [BeamW-1:0] turn_beam_q[3];
  logic [TurnW-1:0] turn_low_q;
  logic [TurnHighW-1:0] turn_high_q;
  logic [TurnW-1:0] turn_sum_q;
  // The low product bits above the kept turn are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*PhaseW-1:0] turn_low;
  logic [TurnW-1:0] turn_total;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid_q <= '0;
      phase_valid  <= 1'b0;
    end else begin
      turn_valid_q <= {turn_valid_q[1:0], delay_valid_q};
      phase_valid  <= turn_valid_q[2];
    end
  end

  // Form the phase of the beam, nco_phase + nco_step (Cp - 131072 n) / 2^15
  always_ff @(posedge clk) begin
    if (delay_valid_q) begin
      turn_beam_q[0] <= delay_beam_q;
      turn_arg_q <= TurnW'(delay_q + sample_term_q[delay_beam_q]);
    end
    if (turn_valid_q[0]) begin
      turn_beam_q[1] <= turn_beam_q[0];
      turn_low_q <= turn_low[TurnW-1:0];
      turn_high_q <= TurnHighW'(nco_step[TurnHighW-1:0] * turn_arg_q[TurnW-1:PhaseW]);
    end
    if (turn_valid_q[1]) begin
      turn_beam_q[2] <= turn_beam_q[1];
      turn_sum_q <= turn_low_q + {turn_high_q, PhaseW'(0)};
    end
    if (turn_valid_q[2]) begin
      phase_beam <= turn_beam_q[2];
      lane_phase_q[turn_beam_q[2]] <= turn_total;
    end
  end

  assign turn_low   = nco_step * turn_arg_q[PhaseW-1:0];
  assign turn_total = turn_sum_q + {nco_phase, TurnHalf};

  // Hand the slot its beam's phase
  always_ff @(posedge clk) begin
    if (slot_phase_valid) begin
      slot_phase <= lane_phase_q[slot_phase_beam];
    end
  end

endmodule
