// Post filter and output gain

module jbf_post
  import jbf_pkg::*;
  import jbf_filter_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  post_cfg_t    regs_post_cfg_q,
    input  logic         seq_all_fire_q,
    // Only depth and beam_count_m1 are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_desc_t   seq_all_line_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beam_sample_t sum_post_sample_q,
    output out_sample_t  post_out_sample_q,
    output logic         post_all_saturated_q
);

  // Half-band geometry
  localparam int unsigned Taps = Hb2Taps;
  localparam int unsigned Centre = (Taps - 1) / 2;
  localparam int unsigned LongLen = (Taps + 1) / 2;
  localparam int unsigned Pairs = LongLen / 2;
  localparam int unsigned Products = Pairs + 1;
  localparam int unsigned IssueW = $clog2(Products + 1);

  // Filter data is Q18.12 in output LSBs. Four times the input range holds the gain of the
  // three-stage cascade, so the filter never clamps.
  localparam int unsigned NumStages = 3;
  localparam int unsigned StageW = 2;
  localparam int unsigned InFracW = 16;
  localparam int unsigned DataW = 30;
  localparam int unsigned DataFracW = 12;
  localparam int unsigned InShift = InFracW - DataFracW;
  localparam int unsigned InW = 33;
  // The rounded input needs one bit less than the filter data. It crosses to the beam lines at
  // this width, so that synthesis can share the duplicate sign bit in the first stage's lines.
  localparam int unsigned JobW = InW - InShift;
  localparam logic signed [InW-1:0] InHalf = InW'(1) <<< (InShift - 1);

  // First input index that completes output 0 of each stage. Stage 1 runs on odd inputs,
  // stage 2 one input after the stage 1 result it needs, stage 3 on the next free input.
  localparam int unsigned Stage1Start = Centre;
  localparam int unsigned Stage2Start = Stage1Start + 2 * Centre + 1;
  localparam int unsigned Stage3Start = Stage2Start + 4 * Centre + 2;
  localparam logic [DepthW-1:0] FirstStage1 = DepthW'(Stage1Start);
  localparam logic [DepthW-1:0] FirstStage2 = DepthW'(Stage2Start);
  localparam logic [DepthW-1:0] FirstStage3 = DepthW'(Stage3Start);

  // Output gain, unsigned 8.8
  localparam int unsigned OutGainW = 16;

  // Cycles from the job register to the filter result
  localparam int unsigned ResultStage = Products + 6;
  localparam int unsigned LineSlots = 2;

  typedef logic signed [DataW-1:0] data_t;

  typedef struct packed {
    data_t q;
    data_t i;
  } cdata_t;

  typedef struct packed {
    logic signed [JobW-1:0] q;
    logic signed [JobW-1:0] i;
  } job_data_t;

  typedef struct packed {
    logic [DepthW-1:0] out_count;
    logic [1:0] decim_log2;
    logic [OutGainW-1:0] gain;
    logic wide;
    logic [BeamW-1:0] beam_last;
  } post_line_t;

  typedef struct packed {
    out_kind_e kind;
    logic [BeamW-1:0] beam;
    logic sample_first;
    logic sample_last;
    logic push;
    logic [StageW-1:0] push_stage;
    logic push_short;
    logic [OutGainW-1:0] gain;
    logic wide;
  } post_ctrl_t;

  // Line descriptor queue
  post_line_t [LineSlots-1:0] line_q;
  logic [1:0] line_count_q;
  post_line_t line_new;
  post_line_t line_head;
  logic line_push;
  logic line_pop;

  // Input register and decode
  beam_sample_t in_sample_q;
  logic in_valid;
  logic in_data;
  logic in_abort;
  logic in_line_end;
  logic [DepthW-1:0] in_index;
  logic [DepthW-1:0] in_out_index;
  logic [DepthW-1:0] input_count_q[NumBeams];
  logic [DepthW-1:0] output_count_q[NumBeams];
  logic in_compute_final;
  logic in_emit;
  logic [StageW-1:0] in_stage;
  logic in_pass;
  post_ctrl_t in_ctrl;

  // Job register, held while the products issue
  logic job_valid_q;
  logic [BeamW-1:0] job_beam_q;
  logic [StageW-1:0] job_stage_q;
  logic job_pass_q;
  logic job_clear_q;
  logic job_push_q;
  logic job_short_q;
  job_data_t job_sample_q;

  post_ctrl_t ctrl_pipe_q[ResultStage+1];

  // Filter lines and multiply-accumulate
  logic issue_run_q;
  logic [IssueW-1:0] issue_index_q;
  data_t beam_mac_a_i_q[NumBeams];
  data_t beam_mac_a_q_q[NumBeams];
  data_t beam_mac_b_i_q[NumBeams];
  data_t beam_mac_b_q_q[NumBeams];
  cdata_t result_q;
  post_ctrl_t result_ctrl;

  // Capture line descriptors at fire, with the line's decimation, gain and sample format
  always_comb begin
    line_new.out_count = seq_all_line_q.scan.depth >> regs_post_cfg_q.decim_log2;
    line_new.decim_log2 = regs_post_cfg_q.decim_log2;
    line_new.gain = regs_post_cfg_q.out_gain;
    line_new.wide = regs_post_cfg_q.out_wide;
    line_new.beam_last = seq_all_line_q.scan.beam_count_m1;
    line_head = line_q[0];
    line_push = seq_all_fire_q;
    line_pop = in_line_end && (line_count_q != 2'd0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
      line_count_q <= 2'd0;
    end else begin
      if (line_pop) begin
        line_q[0] <= line_q[1];
      end
      if (line_push) begin
        if (line_count_q == 2'd0 || (line_count_q == 2'd1 && line_pop)) begin
          line_q[0] <= line_new;
        end else begin
          line_q[1] <= line_new;
        end
      end
      if (line_push && !line_pop && line_count_q != 2'(LineSlots)) begin
        line_count_q <= line_count_q + 2'd1;
      end else if (line_pop && !line_push) begin
        line_count_q <= line_count_q - 2'd1;
      end
    end
  end

  // Register the input token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sample_q <= '0;
    end else begin
      in_sample_q <= sum_post_sample_q;
    end
  end

  // Decode the token against the head line
  always_comb begin
    in_data = in_sample_q.kind == BeamData;
    in_abort = in_sample_q.kind == BeamAbort;
    in_valid = in_data || in_abort;
    in_line_end = in_abort ||
        (in_data && in_sample_q.sample_last && in_sample_q.beam == line_head.beam_last);
    in_index = in_sample_q.sample_first ? '0 : input_count_q[in_sample_q.beam];
    in_out_index = in_sample_q.sample_first ? '0 : output_count_q[in_sample_q.beam];

    in_compute_final = 1'b0;
    in_stage = '0;
    in_pass = 1'b0;
    in_ctrl = '0;
    unique case (line_head.decim_log2)
      2'd0: begin
        in_compute_final = 1'b1;
        in_pass = 1'b1;
      end
      2'd1: begin
        in_compute_final = in_index[0] && in_index >= FirstStage1;
      end
      2'd2: begin
        if (in_index[0] && in_index >= FirstStage1) begin
          in_ctrl.push = 1'b1;
          in_ctrl.push_stage = StageW'(1);
          in_ctrl.push_short = in_index[1];
        end
        if (in_index[1:0] == 2'b10) begin
          in_stage = StageW'(1);
          in_compute_final = in_index >= FirstStage2;
        end
      end
      default: begin
        if (in_index[0] && in_index >= FirstStage1) begin
          in_ctrl.push = 1'b1;
          in_ctrl.push_stage = StageW'(1);
          in_ctrl.push_short = in_index[1];
        end
        if (in_index[1:0] == 2'b10) begin
          in_stage = StageW'(1);
          if (in_index >= FirstStage2) begin
            in_ctrl.push = 1'b1;
            in_ctrl.push_stage = StageW'(2);
            in_ctrl.push_short = in_index[2];
          end
        end
        if (in_index[2:0] == 3'b100) begin
          in_stage = StageW'(2);
          in_compute_final = in_index >= FirstStage3;
        end
      end
    endcase
    in_emit = in_data && in_compute_final && (in_out_index < line_head.out_count);

    in_ctrl.push = in_ctrl.push && in_data;
    in_ctrl.beam = in_sample_q.beam;
    in_ctrl.gain = line_head.gain;
    in_ctrl.wide = line_head.wide;
    in_ctrl.sample_first = in_emit && (in_out_index == '0);
    in_ctrl.sample_last = in_emit && (in_out_index == line_head.out_count - DepthW'(1));
    if (in_abort) begin
      in_ctrl.kind = OutAbort;
    end else if (in_emit) begin
      in_ctrl.kind = OutSample;
    end else if (in_data && in_line_end && line_head.out_count == '0) begin
      in_ctrl.kind = OutEnd;
      in_ctrl.sample_last = 1'b1;
    end else begin
      in_ctrl.kind = OutIdle;
    end
  end

  // Count input and output samples per beam
  for (genvar b = 0; b < NumBeams; b++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        input_count_q[b]  <= '0;
        output_count_q[b] <= '0;
      end else if (in_data && in_sample_q.beam == BeamW'(b)) begin
        input_count_q[b]  <= in_index + DepthW'(1);
        output_count_q[b] <= in_out_index + DepthW'(in_compute_final);
      end
    end
  end

  // Load the job register. An abort can follow a sample by one cycle, so it only travels down
  // the token pipe and never restarts the products of the sample before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_beam_q  <= '0;
      job_stage_q <= '0;
      job_pass_q  <= 1'b0;
      job_clear_q <= 1'b0;
      job_push_q  <= 1'b0;
      job_short_q <= 1'b0;
    end else begin
      job_valid_q <= in_data;
      if (in_data) begin
        job_beam_q  <= in_sample_q.beam;
        job_stage_q <= in_stage;
        job_pass_q  <= in_pass;
        job_clear_q <= in_data && in_sample_q.sample_first;
        job_push_q  <= in_data;
        job_short_q <= !in_index[0];
      end
    end
  end

  // Round the input to the filter format
  always_ff @(posedge clk) begin
    if (in_data) begin
      job_sample_q.i <= JobW'((InW'(in_sample_q.i) + InHalf) >>> InShift);
      job_sample_q.q <= JobW'((InW'(in_sample_q.q) + InHalf) >>> InShift);
    end
  end

  // Carry the token to the filter result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k <= ResultStage; k++) begin
        ctrl_pipe_q[k] <= '0;
      end
    end else begin
      ctrl_pipe_q[0] <= in_valid ? in_ctrl : '0;
      for (int k = 1; k <= ResultStage; k++) begin
        ctrl_pipe_q[k] <= ctrl_pipe_q[k-1];
      end
    end
  end

  assign result_ctrl = ctrl_pipe_q[ResultStage];

  // Keep the filter lines of each beam
  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    jbf_post_beam #(
        .DataW    (DataW),
        .JobW     (JobW),
        .NumStages(NumStages),
        .StageW   (StageW),
        .IssueW   (IssueW)
    ) u_beam (
        .clk           (clk),
        .beam_index    (BeamW'(b)),
        .job_valid_q   (job_valid_q),
        .job_beam_q    (job_beam_q),
        .job_stage_q   (job_stage_q),
        .job_pass_q    (job_pass_q),
        .job_clear_q   (job_clear_q),
        .job_push_q    (job_push_q),
        .job_short_q   (job_short_q),
        .job_i_q       (job_sample_q.i),
        .job_q_q       (job_sample_q.q),
        .result_push   (result_ctrl.push),
        .result_beam   (result_ctrl.beam),
        .result_stage  (result_ctrl.push_stage),
        .result_short  (result_ctrl.push_short),
        .result_i_q    (result_q.i),
        .result_q_q    (result_q.q),
        .issue_run_q   (issue_run_q),
        .issue_index_q (issue_index_q),
        .beam_mac_a_i_q(beam_mac_a_i_q[b]),
        .beam_mac_a_q_q(beam_mac_a_q_q[b]),
        .beam_mac_b_i_q(beam_mac_b_i_q[b]),
        .beam_mac_b_q_q(beam_mac_b_q_q[b])
    );
  end

  jbf_post_mac #(
      .DataW (DataW),
      .IssueW(IssueW)
  ) u_mac (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid_q   (job_valid_q),
      .job_pass_q    (job_pass_q),
      .beam_mac_a_i_q(beam_mac_a_i_q),
      .beam_mac_a_q_q(beam_mac_a_q_q),
      .beam_mac_b_i_q(beam_mac_b_i_q),
      .beam_mac_b_q_q(beam_mac_b_q_q),
      .issue_run_q   (issue_run_q),
      .issue_index_q (issue_index_q),
      .result_i_q    (result_q.i),
      .result_q_q    (result_q.q)
  );

  jbf_post_gain #(
      .DataW    (DataW),
      .DataFracW(DataFracW),
      .OutGainW (OutGainW)
  ) u_gain (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_gain_kind_q    (result_ctrl.kind),
      .ctrl_gain_beam_q    (result_ctrl.beam),
      .ctrl_gain_first_q   (result_ctrl.sample_first),
      .ctrl_gain_last_q    (result_ctrl.sample_last),
      .ctrl_gain_wide_q    (result_ctrl.wide),
      .ctrl_gain_out_gain_q(result_ctrl.gain),
      .mac_gain_i_q        (result_q.i),
      .mac_gain_q_q        (result_q.q),
      .post_out_sample_q   (post_out_sample_q),
      .post_all_saturated_q(post_all_saturated_q)
  );

endmodule
