// Beam sample retire checker

// The model is behavioural, so its clocked process uses blocking assignments
// and reads only some fields of the structs it is given.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */

module jbf_retire_checker
  import jbf_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned Channels = LaneChannels,
    parameter int unsigned Beams = NumBeams
) (
    input logic                     clk,
    input logic                     rst_n,
    input window_pair_t [Lanes-1:0] echo_sum_pair_q,
    input beam_sample_t             sum_post_sample_q
);

`ifndef SYNTHESIS

  localparam int unsigned TreeLevels = $clog2(Lanes);
  localparam longint RetireLatency = 64'(26 + TreeLevels);
  localparam longint MatchWindow = 64'(Channels / 2);

  import "DPI-C" function void jbf_retire_pair_term(
    input int fraction,
    input int phase,
    input int weight,
    input int tap_i0,
    input int tap_i1,
    input int tap_i2,
    input int tap_i3,
    input int tap_q0,
    input int tap_q1,
    input int tap_q2,
    input int tap_q3,
    output longint r_i,
    output longint r_q
  );

  import "DPI-C" function longint jbf_retire_renormalize(
    input longint sum,
    input int all,
    input int live
  );

  typedef struct {
    beam_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
    longint i;
    longint q;
    longint due;
    longint slot_cycle;
  } expected_t;

  expected_t expected_queue[$];
  longint cycle_count;

  // Slot in progress
  logic slot_open;
  int unsigned slot_channel;
  logic [BeamW-1:0] slot_beam;
  logic [DepthW-1:0] slot_sample;
  logic slot_first;
  logic slot_last;
  longint slot_sum_i;
  longint slot_sum_q;
  longint slot_all;
  longint slot_live;

  // Results, read by the self-test
  int unsigned failures;
  int unsigned failures_content;
  int unsigned failures_missing;
  int unsigned failures_extra;
  int unsigned failures_latency;
  int unsigned failures_stream;
  int unsigned samples_checked;
  int unsigned aborts_checked;

  function automatic string kind_name(beam_kind_e kind);
    case (kind)
      BeamIdle:  return "idle";
      BeamData:  return "data";
      BeamAbort: return "abort";
      default:   return "reserved";
    endcase
  endfunction

  // Count a failure and report it
  task automatic fail(input string category, input string message);
    failures++;
    case (category)
      "content": failures_content++;
      "missing": failures_missing++;
      "extra":   failures_extra++;
      "latency": failures_latency++;
      default:   failures_stream++;
    endcase
    $error("jbf_retire_checker %m: cycle %0d: %s: %s", cycle_count, category, message);
  endtask

  // Compare one retiring token with the oldest expected one
  task automatic retire(input beam_sample_t sample);
    expected_t head;
    if (expected_queue.size() == 0) begin
      fail("extra", $sformatf(
           "%s token for beam %0d with no slot or abort behind it",
           kind_name(
               sample.kind
           ),
           sample.beam
           ));
      return;
    end

    // A token far ahead of the oldest expected one is extra, so the queue is kept
    if (expected_queue[0].due > cycle_count + MatchWindow) begin
      fail("extra", $sformatf(
           "%s token for beam %0d, %0d cycles before the next slot is due",
           kind_name(
               sample.kind
           ),
           sample.beam,
           expected_queue[0].due - cycle_count
           ));
      return;
    end
    head = expected_queue.pop_front();
    if (sample.kind != head.kind || sample.beam != head.beam
        || sample.sample_first != head.sample_first || sample.sample_last != head.sample_last
        || longint'(sample.i) != head.i || longint'(sample.q) != head.q) begin
      fail("content", $sformatf(
           "slot of cycle %0d: expected %s beam %0d first %0d last %0d I %0d Q %0d, observed %s beam %0d first %0d last %0d I %0d Q %0d",
           head.slot_cycle,
           kind_name(
               head.kind
           ),
           head.beam,
           head.sample_first,
           head.sample_last,
           head.i,
           head.q,
           kind_name(
               sample.kind
           ),
           sample.beam,
           sample.sample_first,
           sample.sample_last,
           sample.i,
           sample.q
           ));
    end else if (head.kind == BeamData) begin
      samples_checked++;
    end else begin
      aborts_checked++;
    end
    if (cycle_count != head.due) begin
      fail("latency", $sformatf(
           "slot of cycle %0d retired %0d cycles after its last pair, expected %0d",
           head.slot_cycle,
           cycle_count - head.slot_cycle,
           RetireLatency
           ));
    end
  endtask

  // Flag expected tokens that never appeared
  task automatic expire();
    while (expected_queue.size() != 0 && expected_queue[0].due + MatchWindow < cycle_count) begin
      fail("missing", $sformatf(
           "%s token of the slot ending in cycle %0d never retired",
           kind_name(
               expected_queue[0].kind
           ),
           expected_queue[0].slot_cycle
           ));
      void'(expected_queue.pop_front());
    end
  endtask

  // Add one pair to the slot sums
  task automatic accumulate(input window_pair_t window);
    weighted_pair_t wpair;
    logic live;
    longint r_i;
    longint r_q;
    wpair = window.wpair;
    if (wpair.weight > WeightW'(16'h8000)) begin
      fail("stream", $sformatf(
           "weight 0x%04h above 1.0 on channel %0d", wpair.weight, wpair.pair.channel));
    end
    live = wpair.in_aperture && !wpair.dead && !window.out_of_window;
    jbf_retire_pair_term(int'(wpair.pair.fraction), int'(wpair.pair.phase),
                         live ? int'(wpair.weight) : 0, int'(window.taps[0].i),
                         int'(window.taps[1].i), int'(window.taps[2].i), int'(window.taps[3].i),
                         int'(window.taps[0].q), int'(window.taps[1].q), int'(window.taps[2].q),
                         int'(window.taps[3].q), r_i, r_q);
    slot_sum_i += r_i;
    slot_sum_q += r_q;
    if (wpair.in_aperture) slot_all += longint'(wpair.weight);
    if (live) slot_live += longint'(wpair.weight);
  endtask

  // Follow the pair stream and queue what each slot must produce
  task automatic observe_pairs();
    pair_t head;
    expected_t entry;
    head = echo_sum_pair_q[0].wpair.pair;

    // Check the beam index against the build
    if (head.kind == PairData && 32'(head.beam) >= Beams) begin
      fail("stream", $sformatf("beam %0d outside the build's %0d beams", head.beam, Beams));
    end

    // Check that every lane carries the same token
    for (int lane = 1; lane < Lanes; lane++) begin
      pair_t other;
      other = echo_sum_pair_q[lane].wpair.pair;
      if (other.kind != head.kind || (head.kind == PairData && (other.beam != head.beam
          || other.channel != head.channel || other.sample != head.sample
          || other.sample_first != head.sample_first || other.sample_last != head.sample_last)))
      begin
        fail("stream", $sformatf("lane %0d is not in step with lane 0", lane));
      end
    end

    case (head.kind)
      PairAbort: begin
        slot_open = 1'b0;
        entry = '{
            kind: BeamAbort,
            beam: '0,
            sample_first: 1'b0,
            sample_last: 1'b0,
            i: 0,
            q: 0,
            due: cycle_count + RetireLatency,
            slot_cycle: cycle_count
        };
        expected_queue.push_back(entry);
      end

      PairData: begin
        if (head.channel == '0) begin
          if (slot_open) begin
            fail("stream", $sformatf(
                 "beam %0d slot restarted after channel %0d", slot_beam, slot_channel - 1));
          end
          slot_open   = 1'b1;
          slot_channel = 0;
          slot_beam   = head.beam;
          slot_sample = head.sample;
          slot_first  = head.sample_first;
          slot_last   = head.sample_last;
          slot_sum_i  = 0;
          slot_sum_q  = 0;
          slot_all    = 0;
          slot_live   = 0;
        end
        if (slot_open) begin
          if (32'(head.channel) != slot_channel || head.beam != slot_beam
              || head.sample != slot_sample || head.sample_first != slot_first
              || head.sample_last != slot_last) begin
            fail("stream", $sformatf(
                 "beam %0d slot expected channel %0d, observed beam %0d channel %0d",
                 slot_beam,
                 slot_channel,
                 head.beam,
                 head.channel
                 ));
            slot_open = 1'b0;
          end else begin
            for (int lane = 0; lane < Lanes; lane++) accumulate(echo_sum_pair_q[lane]);
            slot_channel++;
            if (slot_channel == Channels) begin
              slot_open = 1'b0;
              entry = '{
                  kind: BeamData,
                  beam: slot_beam,
                  sample_first: slot_first,
                  sample_last: slot_last,
                  i: jbf_retire_renormalize(slot_sum_i, int'(slot_all), int'(slot_live)),
                  q: jbf_retire_renormalize(slot_sum_q, int'(slot_all), int'(slot_live)),
                  due: cycle_count + RetireLatency,
                  slot_cycle: cycle_count
              };
              expected_queue.push_back(entry);
            end
          end
        end
      end

      default: begin
        if (slot_open) begin
          fail("stream", $sformatf(
               "beam %0d slot interrupted after channel %0d", slot_beam, slot_channel - 1));
          slot_open = 1'b0;
        end
      end
    endcase
  endtask

  // Both inputs are registered outputs, so the values seen at an edge are
  // those of the previous cycle on both sides and their distance is exact.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_queue.delete();
      slot_open   = 1'b0;
      cycle_count = 0;
    end else begin
      cycle_count++;
      if (sum_post_sample_q.kind == BeamIdle) begin
        expire();
      end else begin
        retire(sum_post_sample_q);
      end
      observe_pairs();
    end
  end

  initial begin
    failures = 0;
    failures_content = 0;
    failures_missing = 0;
    failures_extra = 0;
    failures_latency = 0;
    failures_stream = 0;
    samples_checked = 0;
    aborts_checked = 0;
  end

  // Report the totals
  final begin
    $display(
        "jbf_retire_checker %m: %0d samples and %0d aborts checked, %0d failures (%0d pending)",
        samples_checked, aborts_checked, failures, expected_queue.size());
  end

  // Retiring tokens use the three defined kinds only
  a_beam_kind_defined :
  assert property (@(posedge clk) disable iff (!rst_n) sum_post_sample_q.kind != beam_kind_e'(2'd3))
  else $error("jbf_retire_checker %m: reserved beam kind");

  // Retiring abort tokens carry no payload
  a_abort_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_post_sample_q.kind == BeamAbort |-> sum_post_sample_q.i == '0 && sum_post_sample_q.q == '0)
  else $error("jbf_retire_checker %m: abort token with a payload");

`endif

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
