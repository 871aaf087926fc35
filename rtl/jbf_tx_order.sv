// Transmit delay ordering and normalization

module jbf_tx_order
  import jbf_pkg::*;
#(
    parameter int unsigned TagSlotW = 8,
    parameter int unsigned CountW = 5,
    parameter int unsigned StepW = 5,
    parameter int unsigned ReceivedW = 8
) (
    input logic clk,
    input logic rst_n,

    // Firing and setup sequence
    input logic                 seq_all_abort_q,
    input logic                 restart,
    input tx_mode_e             mode_q,
    input logic                 generation_q,
    input logic                 id_q,
    input logic                 source,
    input logic                 stream,
    input logic                 normalize,
    input logic     [StepW-1:0] step_q,
    input logic     [     15:0] centroid_q,

    // Element stream
    input  logic                fifo_push,
    input  logic [TagSlotW-1:0] push_slot,
    input  logic                push_fires,
    input  logic [ SqrtInW-1:0] push_payload,
    output logic [  CountW-1:0] fifo_count_q,

    // Shared square-root unit
    output sqrt_req_t tx_delay_sqrt_req_q,
    input  logic      delay_tx_sqrt_ready,
    input  sqrt_rsp_t delay_tx_sqrt_rsp_q,

    // Collection state for the setup sequence
    output logic outstanding_none,
    output logic received_all,
    output logic received_none,

    // Prepared firing
    output logic                                 prep_ready_q,
    output logic [     DelayW-1:0]               prep_t0_q,
    output logic [NumElements-1:0][TxDelayW-1:0] prep_delay_q,
    output logic [NumElements-1:0]               prep_fires_q
);

  localparam int unsigned ValueW = 25;
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoPtrW = 4;
  localparam int unsigned OutstandingW = 6;
  localparam int unsigned FireLatency = 3;
  localparam int unsigned FineBits = 3;
  localparam logic [TagSlotW-1:0] OriginSlot = TagSlotW'(NumElements);

  typedef struct packed {
    logic [TagSlotW-1:0] slot;
    logic fires;
    logic [SqrtInW-1:0] payload;
  } stream_entry_t;

  // Ordering buffer in front of the square-root unit
  stream_entry_t fifo_q[FifoDepth];
  logic [FifoPtrW-1:0] fifo_write_q;
  logic [FifoPtrW-1:0] fifo_read_q;
  logic fifo_pop;
  stream_entry_t fifo_head;
  logic [OutstandingW-1:0] outstanding_q;
  logic request_accept;

  // Collection and normalization
  logic collect_valid_q;
  logic [TagSlotW-1:0] collect_slot_q;
  logic collect_fires_q;
  logic signed [ValueW-1:0] collect_value_q;
  logic response_ours;
  logic [ReceivedW:0] received_q;
  logic [ReceivedW:0] expected;
  logic signed [ValueW-1:0] value_q[NumElements];
  logic signed [ValueW-1:0] origin_value_q;
  logic signed [ValueW-1:0] minimum_q;
  logic any_fires_q;
  logic signed [ValueW:0] minimum_round_q;
  logic signed [ValueW:0] shift_q;
  logic signed [ValueW+1:0] t0_base_q;
  logic signed [ValueW+1:0] t0_sum_q;
  logic signed [ValueW:0] normalize_diff;
  logic [TxDelayW-1:0] normalize_delay;
  logic rotate;

  // Store the stream in arrival order
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_write_q].slot <= push_slot;
      fifo_q[fifo_write_q].fires <= push_fires;
      fifo_q[fifo_write_q].payload <= push_payload;
    end
  end

  // Buffer pointers
  assign fifo_head = fifo_q[fifo_read_q];
  assign fifo_pop = fifo_count_q != '0 && stream && !restart &&
      (mode_q == TxPlane || !tx_delay_sqrt_req_q.valid || delay_tx_sqrt_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_q <= '0;
      fifo_read_q  <= '0;
      fifo_count_q <= '0;
    end else if (restart) begin
      fifo_write_q <= '0;
      fifo_read_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      if (fifo_push) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + CountW'(fifo_push) - CountW'(fifo_pop);
    end
  end

  // Square-root requests, withdrawn only by an abort
  assign request_accept = tx_delay_sqrt_req_q.valid && delay_tx_sqrt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_delay_sqrt_req_q <= '0;
    end else if (seq_all_abort_q) begin
      tx_delay_sqrt_req_q.valid <= 1'b0;
    end else if (fifo_pop && mode_q != TxPlane) begin
      tx_delay_sqrt_req_q.valid <= 1'b1;
      tx_delay_sqrt_req_q.generation <= generation_q;
      tx_delay_sqrt_req_q.tag <= {id_q, fifo_head.fires, fifo_head.slot};
      tx_delay_sqrt_req_q.operand <= fifo_head.payload;
    end else if (request_accept) begin
      tx_delay_sqrt_req_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (seq_all_abort_q) begin
      outstanding_q <= '0;
    end else if (request_accept && !delay_tx_sqrt_rsp_q.valid) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!request_accept && delay_tx_sqrt_rsp_q.valid && outstanding_q != '0) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign outstanding_none = outstanding_q == '0;

  // Collect the value of each element
  // Focused firings negate the root so that the element farthest from the focus has the
  // smallest value and fires first.
  assign response_ours = delay_tx_sqrt_rsp_q.valid && stream &&
      delay_tx_sqrt_rsp_q.tag[SqrtTagW-1] == id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid_q <= 1'b0;
    end else begin
      collect_valid_q <= !restart && (response_ours || (fifo_pop && mode_q == TxPlane));
    end
  end

  always_ff @(posedge clk) begin
    if (mode_q == TxPlane) begin
      collect_slot_q  <= fifo_head.slot;
      collect_fires_q <= fifo_head.fires;
      collect_value_q <= ValueW'($signed(fifo_head.payload));
    end else begin
      collect_slot_q  <= delay_tx_sqrt_rsp_q.tag[TagSlotW-1:0];
      collect_fires_q <= delay_tx_sqrt_rsp_q.tag[TagSlotW];
      if (mode_q == TxFocused) begin
        collect_value_q <= -ValueW'(delay_tx_sqrt_rsp_q.root);
      end else begin
        collect_value_q <= ValueW'(delay_tx_sqrt_rsp_q.root);
      end
    end
  end

  // Keep every value in element order and track the minimum
  assign expected = mode_q == TxPlane ? (ReceivedW + 1)'(NumElements) :
      (ReceivedW + 1)'(NumElements + 1);
  assign received_all = received_q == expected;
  assign received_none = received_q == '0;
  assign rotate = normalize && received_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received_q <= '0;
    end else if (restart) begin
      received_q <= '0;
    end else if (stream && received_q == expected) begin
      received_q <= (ReceivedW + 1)'(NumElements + 1);
    end else if (rotate) begin
      received_q <= received_q - 1'b1;
    end else if (collect_valid_q && stream) begin
      received_q <= received_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (collect_valid_q && stream && collect_slot_q != OriginSlot) begin
      for (int e = 0; e < NumElements - 1; e++) begin
        value_q[e] <= value_q[e+1];
        prep_fires_q[e] <= prep_fires_q[e+1];
      end
      value_q[NumElements-1] <= collect_value_q;
      prep_fires_q[NumElements-1] <= collect_fires_q;
    end else if (rotate && received_q <= (ReceivedW + 1)'(NumElements)) begin
      for (int e = 0; e < NumElements - 1; e++) begin
        value_q[e] <= value_q[e+1];
        prep_fires_q[e] <= prep_fires_q[e+1];
      end
      value_q[NumElements-1] <= ValueW'(normalize_delay);
      prep_fires_q[NumElements-1] <= prep_fires_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (source) begin
      origin_value_q <= '0;
      minimum_q <= '0;
      any_fires_q <= 1'b0;
    end else if (collect_valid_q && stream) begin
      if (collect_slot_q == OriginSlot) begin
        origin_value_q <= collect_value_q;
      end else if (collect_fires_q && (!any_fires_q || collect_value_q < minimum_q)) begin
        minimum_q   <= collect_value_q;
        any_fires_q <= 1'b1;
      end
    end
  end

  // Normalize to the earliest element, rounding to the nearest cycle
  always_ff @(posedge clk) begin
    if (normalize && received_q == (ReceivedW + 1)'(NumElements + 1)) begin
      if (any_fires_q) begin
        minimum_round_q <= (ValueW + 1)'(minimum_q) - (ValueW + 1)'(4);
        shift_q <= (ValueW + 1)'(origin_value_q) - (ValueW + 1)'(minimum_q);
      end else begin
        minimum_round_q <= (ValueW + 1)'(origin_value_q) - (ValueW + 1)'(4);
        shift_q <= '0;
      end
    end
  end

  assign normalize_diff = (ValueW + 1)'(value_q[0]) - minimum_round_q;

  always_comb begin
    if (normalize_diff < 0) begin
      normalize_delay = '0;
    end else if (normalize_diff[ValueW-1:FineBits+TxDelayW] != '0) begin
      normalize_delay = '1;
    end else begin
      normalize_delay = normalize_diff[FineBits+:TxDelayW];
    end
  end

  always_comb begin
    for (int e = 0; e < NumElements; e++) begin
      prep_delay_q[e] = value_q[e][TxDelayW-1:0];
    end
  end

  // Form the receive time zero
  always_ff @(posedge clk) begin
    if (normalize && step_q == StepW'(1)) begin
      t0_base_q <= (ValueW + 2)'(shift_q) + (ValueW + 2)'(FireLatency << FineBits);
    end
    if (normalize && step_q == StepW'(2)) begin
      t0_sum_q <= t0_base_q + (ValueW + 2)'({centroid_q, 3'b000});
    end
    if (normalize && step_q == StepW'(3)) begin
      if (t0_sum_q < 0) begin
        prep_t0_q <= '0;
      end else if (t0_sum_q[ValueW:DelayW] != '0) begin
        prep_t0_q <= '1;
      end else begin
        prep_t0_q <= t0_sum_q[DelayW-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_ready_q <= 1'b0;
    end else if (restart) begin
      prep_ready_q <= 1'b0;
    end else if (normalize && received_q == '0 && step_q == StepW'(3)) begin
      prep_ready_q <= 1'b1;
    end
  end

endmodule
