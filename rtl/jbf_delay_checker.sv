// Geometry unit checker

`ifndef SYNTHESIS

// The reset is sampled by the assertions, which is not a second use as a flop reset.
/* verilator lint_off SYNCASYNCNET */
// Each property looks at a few fields of the streams.
/* verilator lint_off UNUSEDSIGNAL */
module jbf_delay_checker
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         seq_all_fire_q,
    input logic                         seq_all_abort_q,
    input sqrt_req_t                    tx_delay_sqrt_req_q,
    input logic                         delay_tx_sqrt_ready,
    input sqrt_rsp_t                    delay_tx_sqrt_rsp_q,
    input pair_t      [      Lanes-1:0] delay_apod_pair_q,
    input beam_geom_t                   delay_apod_beam_q,
    input logic                         delay_seq_line_done_q,
    input logic                         active_q,
    input logic                         counting_q,
    input logic                         setup_done,
    input logic                         bound_done,
    input logic                         bound_root_request,
    input logic       [            7:0] since_fire_q,
    input logic                         rotate_q,
    input logic       [RoundCycleW-1:0] cycle_q,
    input logic                         setup_mult_valid,
    input logic                         load_mult_valid,
    input logic                         beam_mult_valid,
    input logic                         product_valid,
    input logic                         product_valid_z,
    input logic                         beam_sqrt_valid,
    input logic                         load_sqrt_valid,
    input logic                         load_busy,
    input logic                         range_valid_q,
    input logic                         lane_beam_valid,
    input logic       [      BeamW-1:0] lane_beam_index,
    input logic                         phase_beam_valid,
    input logic       [      BeamW-1:0] phase_beam_index
);

  localparam int unsigned TxLatency = TxRootW + 2;
  localparam int unsigned BeamUseCycles = 16;
  localparam int unsigned PhaseUseCycles = 19;
  localparam int unsigned GeometryLeadMin = 32;
  localparam int unsigned GeometryLeadMax = 64;

  pair_t lead;
  logic tx_accept;
  logic [TxLatency-1:0] tx_accept_q;
  logic [NumBeams-1:0][4:0] since_entry_q;
  logic [NumBeams-1:0][6:0] since_geometry_q;

  assign lead = delay_apod_pair_q[0];
  assign tx_accept = tx_delay_sqrt_req_q.valid && delay_tx_sqrt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_accept_q <= '0;
    end else begin
      tx_accept_q <= {tx_accept_q[TxLatency-2:0], tx_accept};
    end
  end

  // Cycles since each beam last entered the lanes, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_entry_q <= '1;
    end else begin
      for (int b = 0; b < NumBeams; b++) begin
        if (rotate_q && cycle_q[RoundCycleW-1-:BeamW] == BeamW'(b)) begin
          since_entry_q[b] <= '0;
        end else if (since_entry_q[b] != '1) begin
          since_entry_q[b] <= since_entry_q[b] + 1'b1;
        end
      end
    end
  end

  // Cycles since each beam's aperture geometry, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_geometry_q <= '1;
    end else begin
      for (int b = 0; b < NumBeams; b++) begin
        if (delay_apod_beam_q.valid && delay_apod_beam_q.beam == BeamW'(b)) begin
          since_geometry_q[b] <= '0;
        end else if (since_geometry_q[b] != '1) begin
          since_geometry_q[b] <= since_geometry_q[b] + 1'b1;
        end
      end
    end
  end

  // Every lane carries the same token kind, beam, channel and sample
  for (genvar l = 1; l < Lanes; l++) begin : g_lane
    a_lanes_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        delay_apod_pair_q[l].kind == lead.kind
        && (lead.kind != PairData || (delay_apod_pair_q[l].beam == lead.beam
        && delay_apod_pair_q[l].channel == lead.channel
        && delay_apod_pair_q[l].sample == lead.sample)));
  end

  // Channels of a slot follow each other in order
  a_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead.kind == PairData && lead.channel != '0 |->
      $past(
      lead.kind
  ) == PairData && lead.channel == $past(
      lead.channel
  ) + 1'b1 && lead.beam == $past(
      lead.beam
  ) && lead.sample == $past(
      lead.sample
  ));

  a_first_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead.kind == PairData |-> lead.sample_first == (lead.sample == '0));

  // A line opens only when the previous one is closed
  a_fire_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_all_fire_q |-> !active_q);

  a_abort_closes_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_abort_q && active_q |=> delay_seq_line_done_q);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_seq_line_done_q |=> !delay_seq_line_done_q);

  // The setup finishes long before the loads start
  a_setup_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && since_fire_q == 8'd120 |-> setup_done);

  a_counting_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) counting_q |-> setup_done && bound_done);

  // The read-lag bound asks for its roots before the loads start
  a_bound_before_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound_root_request |-> !load_sqrt_valid && !beam_sqrt_valid);

  // The shared multipliers and the square-root port never see two users
  a_mult_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {setup_mult_valid, load_mult_valid, beam_mult_valid}
  ));

  a_mult_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid == product_valid_z);

  a_sqrt_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(beam_sqrt_valid && load_sqrt_valid));

  a_tx_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_tx_sqrt_ready == !(beam_sqrt_valid || load_sqrt_valid || bound_root_request));

  // Every transmit result answers a request taken at a fixed latency earlier
  a_tx_result_requested :
  assert property (@(posedge clk) disable iff (!rst_n) delay_tx_sqrt_rsp_q.valid |-> tx_accept_q[TxLatency-1]);

  // Line-start loads are over before the ring starts to turn
  a_loads_before_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) rotate_q |-> !load_busy && !range_valid_q);

  // A beam's lane values are replaced only after its pairs have read them
  a_beam_update_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_beam_valid |-> since_entry_q[lane_beam_index] >= 5'(BeamUseCycles));

  // A beam's phase is replaced only after the phase stage of its last slot
  a_phase_update_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_beam_valid |-> since_entry_q[phase_beam_index] >= 5'(PhaseUseCycles));

  // The aperture geometry of a beam leads its slot by 32 to 64 cycles
  a_geometry_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead.kind == PairData && lead.channel == '0 |->
      since_geometry_q[lead.beam] >= 7'(GeometryLeadMin - 1)
      && since_geometry_q[lead.beam] <= 7'(GeometryLeadMax - 1));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind jbf_delay jbf_delay_checker #(
    .Lanes(Lanes)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_all_fire_q       (seq_all_fire_q),
    .seq_all_abort_q      (seq_all_abort_q),
    .tx_delay_sqrt_req_q  (tx_delay_sqrt_req_q),
    .delay_tx_sqrt_ready  (delay_tx_sqrt_ready),
    .delay_tx_sqrt_rsp_q  (delay_tx_sqrt_rsp_q),
    .delay_apod_pair_q    (delay_apod_pair_q),
    .delay_apod_beam_q    (delay_apod_beam_q),
    .delay_seq_line_done_q(delay_seq_line_done_q),
    .active_q             (active_q),
    .counting_q           (counting_q),
    .setup_done           (setup_done),
    .bound_done           (bound_done),
    .bound_root_request   (bound_root_request),
    .since_fire_q         (since_fire_q),
    .rotate_q             (rotate_q),
    .cycle_q              (cycle_q),
    .setup_mult_valid     (setup_mult_valid),
    .load_mult_valid      (load_mult_valid),
    .beam_mult_valid      (beam_mult_valid),
    .product_valid        (product_valid),
    .product_valid_z      (product_valid_z),
    .beam_sqrt_valid      (beam_sqrt_valid),
    .load_sqrt_valid      (load_sqrt_valid),
    .load_busy            (load_busy),
    .range_valid_q        (range_valid_q),
    .lane_beam_valid      (lane_beam_valid),
    .lane_beam_index      (lane_beam_index),
    .phase_beam_valid     (phase_beam_valid),
    .phase_beam_index     (phase_beam_index)
);

`endif
