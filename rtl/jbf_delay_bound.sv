// Read-lag bound of a line

module jbf_delay_bound
  import jbf_pkg::*;
  import jbf_delay_pkg::*;
#(
    parameter int DemodDelayFine = 0
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic clear,
    input logic abort,

    // Line parameters, stable from start to the end of the line
    input array_type_e              array_type,
    input tx_mode_e                 mode,
    input logic        [       7:0] fnumber,
    // The two low bits of the limit are below the resolution of the test
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [      15:0] cos_limit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [       2:0] beam_count,
    input logic        [  DepthW:0] last_sample,
    input logic        [DelayW-1:0] t0,
    input logic        [DelayW-1:0] sys_offset,
    input logic        [  LagW-1:0] read_lag,
    input logic        [CurveW-1:0] curve_radius,
    input logic        [      19:0] focus_fine,
    input logic signed [CoordW-1:0] first_x,
    input logic signed [CoordW-1:0] first_z,
    input logic signed [CoordW-1:0] last_x,
    input logic signed [CoordW-1:0] last_z,

    // Beam geometry from the line setup
    input logic signed [      PointW-1:0] origin_x      [NumBeams],
    input logic signed [      PointW-1:0] origin_z      [NumBeams],
    input logic signed [  BoundTrigW-1:0] sine          [NumBeams],
    input logic signed [  BoundTrigW-1:0] cosine        [NumBeams],
    input logic signed [  BoundTrigW-1:0] slant_cos     [NumBeams],
    input logic        [BoundTrigFracW:0] slant_sin     [NumBeams],
    input logic signed [     FixIntW-1:0] project       [NumBeams],
    input logic signed [     FixIntW-1:0] cross_offset  [NumBeams],
    input logic        [    PointW+1-1:0] transmit_reach,

    // Shared square-root unit
    output logic                     root_request,
    output logic [BoundOperandW-1:0] root_operand,
    output logic [    BoundTagW-1:0] root_tag,
    input  logic                     root_taken,
    input  logic                     root_valid,
    input  logic [    BoundTagW-1:0] root_valid_tag,
    input  logic [      TxRootW-1:0] root_result,

    // Line results
    output logic [LagW-1:0] lag,
    output logic            lag_error,
    output logic            done
);

  localparam int unsigned CountW = 7;
  localparam int unsigned Roots = 2 * NumBeams;
  localparam int unsigned ScaleProducts = NumBeams + 1;
  localparam int unsigned SquareProducts = NumBeams;
  localparam int unsigned LeanProducts = NumBeams;
  localparam int unsigned GammaProducts = NumBeams;
  localparam int unsigned SpanProducts = 4 * NumBeams;
  localparam int unsigned EdgeProducts = 14 * NumBeams;
  localparam int unsigned ExtW = PointW + 1;
  localparam int unsigned WideW = ExtW + 3;
  localparam int unsigned FactorW = 13;
  localparam int unsigned ScaleW = 31;
  localparam int unsigned SquareW = 2 * (ScaleW - 7);
  localparam int unsigned TermW = ExtW + 2;
  localparam int unsigned BeamSumW = ExtW + 4;
  localparam int unsigned LineSumW = 30;
  localparam int unsigned RingRounds = 254;
  localparam int unsigned EarliestTap = 384;

  // Directivity and aperture constants of the bound
  localparam int unsigned GammaW = 14;
  localparam int unsigned GammaSlack = 16;
  localparam int unsigned DirectivitySlack = 168;
  localparam int unsigned CentreSlack = 2;
  localparam logic [ProductW-1:0] NumeratorBias = ProductW'(DirectivitySlack * 16384 + 256);
  localparam int unsigned InverseW = 21;
  localparam int unsigned InverseShift = 20;
  localparam int unsigned ReachShift = 9;
  localparam int unsigned LastW = DepthW + 1;
  localparam int unsigned DistanceW = LastW + 8;

  // Restoring divider
  localparam int unsigned DivideW = 30;
  localparam int unsigned QuotientW = 21;
  localparam int unsigned SampleSteps = 14;
  localparam int unsigned Divisions = NumBeams + 1;

  // Second root pass, 652 cycles after the fire, where the first starts at 127
  localparam int unsigned RootPassGap = 525;
  localparam int unsigned GapW = 10;
  localparam int unsigned QuadW = 2 * ExtW + 2;

  typedef enum logic [3:0] {
    PhaseIdle,
    PhaseScale,
    PhaseSquare,
    PhaseRoot,
    PhaseLean,
    PhaseGamma,
    PhaseDivide,
    PhaseSpan,
    PhaseRange,
    PhaseEdge,
    PhaseWait,
    PhaseRootTwo,
    PhaseBeam,
    PhaseLine,
    PhaseDone
  } phase_e;

  phase_e                              phase_q;
  logic        [           CountW-1:0] count_q;
  logic        [           CountW-1:0] issued_q;
  logic        [           CountW-1:0] landed_q;
  logic                                phase_end;
  logic                                phase_multiplies;
  logic        [           CountW-1:0] phase_products;

  logic                                is_curved;
  logic                                is_focused;
  logic                                is_diverging;

  logic                                mult_valid;
  logic signed [            MultW-1:0] mult_a;
  logic signed [            MultW-1:0] mult_b;
  logic                                product_valid;
  logic signed [         ProductW-1:0] product;

  // Array extent and per-beam distances to its ends
  logic signed [           CoordW-1:0] x_low_q;
  logic signed [           CoordW-1:0] x_high_q;
  logic signed [           CoordW-1:0] z_high_q;
  logic signed [             ExtW-1:0] anchor_q           [NumBeams];
  logic        [             ExtW-1:0] outside_q          [NumBeams];
  logic        [             ExtW-1:0] height_q           [NumBeams];
  logic signed [             ExtW-1:0] rise_q             [NumBeams];
  logic signed [             ExtW-1:0] edge_q             [NumBeams] [2];
  logic signed [             ExtW-1:0] eta_q              [NumBeams] [2];

  // Aperture factors
  logic        [                 15:0] fn_square_q;
  logic        [           ScaleW-1:0] scale_q            [NumBeams];
  logic        [          SquareW-1:0] square_q           [NumBeams];
  logic        [          FactorW-1:0] factor_q           [NumBeams] [2];
  logic        [      $clog2(Roots):0] roots_issued_q;
  logic        [      $clog2(Roots):0] roots_landed_q;

  // Last sample from the directivity limit
  logic        [           GammaW-1:0] gamma;
  logic signed [            WideW-1:0] lean_span_q        [NumBeams];
  logic signed [            WideW-1:0] lean_q             [NumBeams];
  logic signed [          DivideW-1:0] numerator_q        [NumBeams];
  logic signed [          DivideW-1:0] divisor_q          [NumBeams];
  logic        [            LastW-1:0] last_n_q           [NumBeams];
  logic        [         InverseW-1:0] inverse_q;

  // Restoring divider, one quotient bit per cycle
  logic        [$clog2(Divisions)-1:0] divide_index_q;
  logic                                divide_all_q;
  logic        [            BeamW-1:0] divide_beam;
  logic                                divide_start;
  logic                                divide_busy;
  logic                                divide_done;
  logic        [                  4:0] divide_last_step;
  logic        [          DivideW-1:0] divide_numerator;
  logic        [          DivideW-1:0] divide_divisor;
  logic        [        QuotientW-1:0] divide_quotient;

  // Span of each beam by its last sample
  logic signed [            WideW-1:0] far_q              [NumBeams];
  logic        [            WideW-1:0] spread_q           [NumBeams];
  logic signed [         ProductW-1:0] forward_q          [NumBeams];
  logic        [         ProductW-1:0] side_q             [NumBeams];
  logic        [        DistanceW-1:0] gap_q              [NumBeams];
  logic signed [            WideW-1:0] centre_low_q       [NumBeams];
  logic signed [            WideW-1:0] centre_high_q      [NumBeams];
  logic signed [            WideW-1:0] element_low_q      [NumBeams];
  logic signed [            WideW-1:0] element_high_q     [NumBeams];
  logic signed [            WideW-1:0] loss_q             [NumBeams];
  logic        [            WideW-1:0] lateral_q          [NumBeams];
  logic signed [            WideW-1:0] axial_q            [NumBeams];
  logic signed [            WideW-1:0] cross_low_q        [NumBeams];
  logic signed [            WideW-1:0] beam_reach_q       [NumBeams];
  logic                                passes_focus_q     [NumBeams];
  logic signed [            WideW-1:0] gap_span_q         [NumBeams];
  logic signed [            WideW-1:0] origin_along_q     [NumBeams];
  logic signed [            WideW-1:0] origin_across_q    [NumBeams];
  logic signed [            WideW-1:0] origin_major_q     [NumBeams];
  logic signed [            WideW-1:0] origin_minor_q     [NumBeams];

  // Products of the edge phase
  logic        [            TermW-1:0] reach_term_q       [NumBeams] [2];
  logic signed [         ProductW-1:0] end_x_q            [NumBeams] [2];
  logic signed [         ProductW-1:0] end_z_q            [NumBeams] [2];
  logic signed [         ProductW-1:0] arc_x_q            [NumBeams];
  logic signed [         ProductW-1:0] arc_z_q            [NumBeams];
  logic signed [         ProductW-1:0] face_x_q           [NumBeams] [2];
  logic signed [         ProductW-1:0] face_z_q           [NumBeams] [2];
  logic        [            QuadW-1:0] axial_square_q     [NumBeams];
  logic        [            QuadW-1:0] cross_square_q     [NumBeams];

  // Wide sums, low half then high half

  // Second root pass
  logic        [             GapW-1:0] since_root_q;
  logic                                since_running_q;
  logic        [    BoundOperandW-1:0] quad_operand       [NumBeams];
  logic        [          TxRootW-1:0] diverge_root_q     [NumBeams];
  logic        [                  2:0] roots_two_issued_q;
  logic        [                  2:0] roots_two_landed_q;

  // Beam and line sums
  logic        [         BeamSumW-1:0] upper_q            [NumBeams];
  logic signed [         BeamSumW-1:0] lower_q            [NumBeams];
  logic        [         BeamSumW-1:0] upper_max_q;
  logic signed [         BeamSumW-1:0] lower_min_q;
  logic signed [         BeamSumW-1:0] transmit_high_q;
  logic signed [         BeamSumW-1:0] origin_span_q      [NumBeams];
  logic signed [         LineSumW-1:0] late_sum_q;
  logic signed [         LineSumW-1:0] early_sum_q;
  logic signed [         LineSumW-1:0] late_rounds_q;
  logic signed [         LineSumW-1:0] early_rounds_q;
  logic                                ring_past_q;

  assign is_curved = array_type == ArrayCurved;
  assign is_focused = mode == TxFocused;
  assign is_diverging = mode == TxDiverging;
  assign gamma = (cos_limit[15:2] > GammaW'(GammaSlack)) ? cos_limit[15:2] - GammaW'(GammaSlack) : '0;

  // Products and waits of each phase
  always_comb begin
    phase_products = '0;
    unique case (phase_q)
      PhaseScale: phase_products = CountW'(ScaleProducts);
      PhaseSquare: phase_products = CountW'(SquareProducts);
      PhaseLean: phase_products = CountW'(LeanProducts);
      PhaseGamma: phase_products = CountW'(GammaProducts);
      PhaseSpan: phase_products = CountW'(SpanProducts);
      PhaseEdge: phase_products = CountW'(EdgeProducts);
      default: ;
    endcase
  end

  assign phase_multiplies = phase_q == PhaseScale || phase_q == PhaseSquare || phase_q == PhaseLean
      || phase_q == PhaseGamma || phase_q == PhaseSpan || phase_q == PhaseEdge;

  always_comb begin
    phase_end = 1'b0;
    unique case (phase_q)
      PhaseScale, PhaseSquare, PhaseLean, PhaseGamma, PhaseSpan, PhaseEdge:
      phase_end = landed_q == phase_products;
      PhaseRoot: phase_end = roots_landed_q == ($clog2(Roots) + 1)'(Roots);
      PhaseDivide: phase_end = divide_all_q;
      PhaseRange: phase_end = count_q == CountW'(6);
      PhaseWait: phase_end = count_q >= CountW'(3) && since_root_q >= GapW'(RootPassGap - 1);
      PhaseRootTwo: phase_end = roots_two_landed_q == 3'(NumBeams);
      PhaseBeam: phase_end = count_q == CountW'(3);
      PhaseLine: phase_end = count_q == CountW'(NumBeams + 5);
      default: ;
    endcase
  end

  // Step through the phases, with a counter in each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PhaseIdle;
      count_q <= '0;
      done <= 1'b0;
      lag_error <= 1'b0;
    end else if (clear) begin
      phase_q <= PhaseIdle;
      count_q <= '0;
      done <= 1'b0;
      lag_error <= 1'b0;
    end else if (abort) begin
      phase_q   <= PhaseIdle;
      count_q   <= '0;
      lag_error <= 1'b0;
    end else if (start) begin
      phase_q <= PhaseScale;
      count_q <= '0;
      done <= 1'b0;
      lag_error <= 1'b0;
    end else begin
      count_q   <= count_q + 1'b1;
      lag_error <= phase_q == PhaseDone && ring_past_q;
      if (phase_end) begin
        count_q <= '0;
        unique case (phase_q)
          PhaseScale: phase_q <= PhaseSquare;
          PhaseSquare: phase_q <= PhaseRoot;
          PhaseRoot: phase_q <= PhaseLean;
          PhaseLean: phase_q <= PhaseGamma;
          PhaseGamma: phase_q <= PhaseDivide;
          PhaseDivide: phase_q <= PhaseSpan;
          PhaseSpan: phase_q <= PhaseRange;
          PhaseRange: phase_q <= PhaseEdge;
          PhaseEdge: phase_q <= PhaseWait;
          PhaseWait: phase_q <= PhaseRootTwo;
          PhaseRootTwo: phase_q <= PhaseBeam;
          PhaseBeam: phase_q <= PhaseLine;
          PhaseLine: phase_q <= PhaseDone;
          default: ;
        endcase
      end
      if (phase_q == PhaseDone) begin
        phase_q <= PhaseIdle;
        done <= 1'b1;
      end
      if (phase_q == PhaseIdle) begin
        count_q <= '0;
      end
      if (phase_q == PhaseWait && count_q >= CountW'(3) && !phase_end) begin
        count_q <= count_q;
      end
    end
  end

  // Count the products issued and landed in the current phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      landed_q <= '0;
    end else if (start || clear || abort || phase_end) begin
      issued_q <= '0;
      landed_q <= '0;
    end else begin
      if (mult_valid) issued_q <= issued_q + 1'b1;
      if (product_valid) landed_q <= landed_q + 1'b1;
    end
  end

  // Count cycles from the first request of the first root pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_root_q <= '0;
      since_running_q <= 1'b0;
    end else if (start || clear || abort) begin
      since_root_q <= '0;
      since_running_q <= 1'b0;
    end else if (root_request && root_taken && phase_q == PhaseRoot && roots_issued_q == '0) begin
      since_root_q <= GapW'(1);
      since_running_q <= 1'b1;
    end else if (since_running_q && since_root_q != '1) begin
      since_root_q <= since_root_q + 1'b1;
    end
  end

  // Find the array's extent and each beam's distance to it
  always_ff @(posedge clk) begin
    if (phase_q == PhaseScale && count_q == CountW'(0)) begin
      x_low_q  <= (first_x < last_x) ? first_x : last_x;
      x_high_q <= (first_x < last_x) ? last_x : first_x;
      z_high_q <= (first_z > last_z) ? first_z : last_z;
    end
    if (phase_q == PhaseScale && count_q == CountW'(1)) begin
      if (z_high_q < 0) z_high_q <= '0;
      for (int b = 0; b < NumBeams; b++) begin
        anchor_q[b] <= ExtW'(origin_x[b]);
        if (!is_curved && origin_x[b] < PointW'(x_low_q)) anchor_q[b] <= ExtW'(x_low_q);
        if (!is_curved && origin_x[b] > PointW'(x_high_q)) anchor_q[b] <= ExtW'(x_high_q);
        edge_q[b][0] <= ExtW'(origin_z[b]) - ExtW'(first_z);
        edge_q[b][1] <= ExtW'(origin_z[b]) - ExtW'(last_z);
      end
    end
    if (phase_q == PhaseScale && count_q == CountW'(2)) begin
      for (int b = 0; b < NumBeams; b++) begin
        outside_q[b] <= (ExtW'(origin_x[b]) > anchor_q[b]) ? ExtW'(origin_x[b]) - anchor_q[b]
            : anchor_q[b] - ExtW'(origin_x[b]);
        height_q[b] <= origin_z[b][PointW-1] ? -ExtW'(origin_z[b]) : ExtW'(origin_z[b]);
        for (int j = 0; j < 2; j++) begin
          if (edge_q[b][j][ExtW-1]) edge_q[b][j] <= -edge_q[b][j];
        end
        rise_q[b] <= ExtW'(origin_z[b]) - ExtW'(z_high_q);
      end
    end
    if (phase_q == PhaseScale && count_q == CountW'(3)) begin
      for (int b = 0; b < NumBeams; b++) begin
        height_q[b] <= farthest(height_q[b], edge_q[b][0], edge_q[b][1]);
        if (rise_q[b] > 0) rise_q[b] <= '0;
        lean_span_q[b] <= sine[b][BoundTrigW-1] ? WideW'(origin_x[b]) - WideW'(x_low_q)
            : WideW'(x_high_q) - WideW'(origin_x[b]);
      end
    end
  end

  // Largest of three distances
  function automatic logic [ExtW-1:0] farthest(input logic [ExtW-1:0] first,
                                               input logic signed [ExtW-1:0] second,
                                               input logic signed [ExtW-1:0] third);
    farthest = first;
    if (ExtW'(second) > farthest) farthest = ExtW'(second);
    if (ExtW'(third) > farthest) farthest = ExtW'(third);
  endfunction

  function automatic logic signed [MultW-1:0] magnitude(input logic signed [MultW-1:0] value);
    magnitude = value[MultW-1] ? -value : value;
  endfunction

  // Element end of the array, j = 0 for element 0
  function automatic logic signed [MultW-1:0] end_x(input logic end_index);
    end_x = end_index ? MultW'(last_x) : MultW'(first_x);
  endfunction

  function automatic logic signed [MultW-1:0] end_z(input logic end_index);
    end_z = end_index ? MultW'(last_z) : MultW'(first_z);
  endfunction

  // Feed the multiplier from the current phase
  always_comb begin
    logic [CountW-1:0] index;
    logic [BeamW-1:0] beam;
    logic end_index;
    logic [CountW-1:0] group;
    mult_valid = phase_multiplies && issued_q < phase_products && !start && !clear && !abort;
    mult_a = '0;
    mult_b = '0;
    index = issued_q;
    beam = index[BeamW-1:0];
    end_index = index[BeamW];
    group = index >> 3;
    unique case (phase_q)
      PhaseScale: begin
        mult_a = MultW'(signed'({1'b0, fnumber}));
        if (index < CountW'(NumBeams)) begin
          mult_b = magnitude(MultW'(sine[beam]));
        end else begin
          mult_b = MultW'(signed'({1'b0, fnumber}));
        end
      end
      PhaseSquare: begin
        mult_a = MultW'(scale_q[beam] >> 7);
        mult_b = MultW'(scale_q[beam] >> 7);
      end
      PhaseLean: begin
        mult_a = MultW'(lean_span_q[beam]);
        mult_b = magnitude(MultW'(sine[beam]));
      end
      PhaseGamma: begin
        mult_a = MultW'(signed'({1'b0, gamma}));
        mult_b = MultW'(lean_q[beam] + 1'b1);
      end
      PhaseSpan: begin
        unique case (index[3:2])
          2'd0: begin
            mult_a = MultW'(signed'({1'b0, last_n_q[beam], 8'b0}));
            mult_b = MultW'(sine[beam]);
          end
          2'd1: begin
            mult_a = MultW'(signed'({1'b0, last_n_q[beam]}));
            mult_b = MultW'(signed'({1'b0, inverse_q}));
          end
          2'd2: begin
            mult_a = MultW'(signed'({1'b0, last_n_q[beam], 8'b0}));
            mult_b = MultW'(slant_cos[beam]);
          end
          default: begin
            mult_a = MultW'(signed'({1'b0, reach_depth(beam)}));
            mult_b = MultW'(signed'({1'b0, slant_sin[beam]}));
          end
        endcase
      end
      PhaseEdge: begin
        if (group == CountW'(0)) begin
          mult_a = MultW'(signed'({1'b0, factor_q[beam][aperture_side(beam, end_index)]}));
          mult_b = magnitude(MultW'(eta_q[beam][end_index]));
        end else if (group == CountW'(1)) begin
          mult_a = is_curved ? MultW'(origin_x[beam]) - end_x(end_index) : MultW'(origin_x[beam]) -
              MultW'(end_index ? element_high_q[beam] : element_low_q[beam]);
          mult_b = MultW'(sine[beam]);
        end else if (group == CountW'(2)) begin
          mult_a = MultW'(origin_z[beam]) - end_z(end_index);
          mult_b = MultW'(cosine[beam]);
        end else if (group == CountW'(3)) begin
          if (end_index) begin
            mult_a = MultW'(origin_z[beam]) + MultW'(signed'({1'b0, curve_radius}));
            mult_b = MultW'(cosine[beam]);
          end else begin
            mult_a = MultW'(origin_x[beam]);
            mult_b = MultW'(sine[beam]);
          end
        end else if (group == CountW'(4)) begin
          mult_a = end_x(end_index);
          mult_b = MultW'(cosine[beam]);
        end else if (group == CountW'(5)) begin
          mult_a = end_z(end_index) + MultW'(signed'({1'b0, curve_radius}));
          mult_b = MultW'(sine[beam]);
        end else begin
          mult_a = end_index ? MultW'(cross_low_q[beam]) : MultW'(axial_q[beam]);
          mult_b = end_index ? MultW'(cross_low_q[beam]) : MultW'(axial_q[beam]);
        end
      end
      default: ;
    endcase
  end

  // Factor index 1 applies where the element lies on the side the beam leans towards
  function automatic logic aperture_side(input logic [BeamW-1:0] beam, input logic end_index);
    aperture_side = eta_q[beam][end_index] != '0 && sine[beam] != '0
        && (eta_q[beam][end_index][ExtW-1] != sine[beam][BoundTrigW-1]);
  endfunction

  // Depth that bounds the before-focus lateral term, m_b
  function automatic logic [DistanceW-1:0] reach_depth(input logic [BeamW-1:0] beam);
    reach_depth = {last_n_q[beam], 8'b0};
    if (is_focused && gap_q[beam] < {last_n_q[beam], 8'b0}) reach_depth = gap_q[beam];
  endfunction

  jbf_delay_mult #(
      .InW(MultW)
  ) u_mult (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mult_valid),
      .in_a       (mult_a),
      .in_b       (mult_b),
      .out_valid  (product_valid),
      .out_product(product)
  );

  // Store each product by its order in the phase
  always_ff @(posedge clk) begin
    if (product_valid) begin
      logic [CountW-1:0] index;
      logic [BeamW-1:0] beam;
      logic end_index;
      logic [CountW-1:0] group;
      index = landed_q;
      beam = index[BeamW-1:0];
      end_index = index[BeamW];
      group = index >> 3;
      unique case (phase_q)
        PhaseScale: begin
          if (index < CountW'(NumBeams)) scale_q[beam] <= product[ScaleW-1:0];
          else fn_square_q <= product[15:0];
        end
        PhaseSquare: square_q[beam] <= product[SquareW-1:0];
        PhaseLean: lean_q[beam] <= WideW'(product >>> BoundTrigFracW);
        PhaseGamma: begin
          numerator_q[beam] <= DivideW'((product + signed'(NumeratorBias)) >>> 8);
        end
        PhaseSpan: begin
          unique case (index[3:2])
            2'd0: far_q[beam] <= WideW'(origin_x[beam]) + WideW'(product >>> BoundTrigFracW);
            2'd1: spread_q[beam] <= WideW'(product >> ReachShift) + WideW'(1 + CentreSlack);
            2'd2: forward_q[beam] <= product;
            default: side_q[beam] <= product;
          endcase
        end
        PhaseEdge: begin
          if (group == CountW'(0)) begin
            reach_term_q[beam][end_index] <= TermW'((product + ProductW'(2047)) >> 11);
          end else if (group == CountW'(1)) begin
            end_x_q[beam][end_index] <= product;
          end else if (group == CountW'(2)) begin
            end_z_q[beam][end_index] <= product;
          end else if (group == CountW'(3)) begin
            if (end_index) arc_z_q[beam] <= product;
            else arc_x_q[beam] <= product;
          end else if (group == CountW'(4)) begin
            face_x_q[beam][end_index] <= product;
          end else if (group == CountW'(5)) begin
            face_z_q[beam][end_index] <= product;
          end else begin
            if (end_index) cross_square_q[beam] <= QuadW'(product);
            else axial_square_q[beam] <= QuadW'(product);
          end
        end
        default: ;
      endcase
    end
  end

  // Ask for the two aperture factors of every beam slot, then the diverging distance of each
  always_comb begin
    logic [BeamW-1:0] beam;
    logic [BoundOperandW-1:0] base;
    logic [ScaleW-2:0] scale_up;
    beam = roots_issued_q[BeamW:1];
    scale_up = {1'b0, scale_q[beam][ScaleW-1:2]} + (ScaleW - 1)'(|scale_q[beam][1:0]);
    base = BoundOperandW'({fn_square_q, 16'b0}) + BoundOperandW'(1 << 22);
    root_request = phase_q == PhaseRoot && roots_issued_q < ($clog2(Roots) + 1)'(Roots) && !clear &&
        !abort;
    root_tag = BoundTagW'(roots_issued_q);
    if (roots_issued_q[0] == 1'b0) begin
      root_operand = base + BoundOperandW'(scale_up);
    end else begin
      root_operand = base - BoundOperandW'(square_q[beam] >> 14);
    end
    if (phase_q == PhaseRootTwo) begin
      root_request = roots_two_issued_q < 3'(NumBeams) && !clear && !abort;
      root_tag = BoundTagW'(roots_two_issued_q);
      root_operand = quad_operand[roots_two_issued_q[BeamW-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      roots_issued_q <= '0;
      roots_landed_q <= '0;
      roots_two_issued_q <= '0;
      roots_two_landed_q <= '0;
    end else if (start || clear || abort) begin
      roots_issued_q <= '0;
      roots_landed_q <= '0;
      roots_two_issued_q <= '0;
      roots_two_landed_q <= '0;
    end else begin
      if (root_request && root_taken && phase_q == PhaseRoot)
        roots_issued_q <= roots_issued_q + 1'b1;
      if (root_valid && phase_q == PhaseRoot) roots_landed_q <= roots_landed_q + 1'b1;
      if (root_request && root_taken && phase_q == PhaseRootTwo) begin
        roots_two_issued_q <= roots_two_issued_q + 1'b1;
      end
      if (root_valid && phase_q == PhaseRootTwo) roots_two_landed_q <= roots_two_landed_q + 1'b1;
    end
  end

  // Turn each root into a factor, never below zero
  always_ff @(posedge clk) begin
    if (root_valid && phase_q == PhaseRoot) begin
      logic signed [TxRootW+1:0] factor;
      factor = signed'((TxRootW + 2)'(root_result)) + 1 - signed'((TxRootW + 2)'({fnumber, 8'b0}));
      if (factor[TxRootW+1]) factor = '0;
      factor_q[root_valid_tag[BoundTagW-1:1]][root_valid_tag[0]] <= FactorW'(factor);
    end
    if (root_valid && phase_q == PhaseRootTwo) begin
      diverge_root_q[root_valid_tag[BeamW-1:0]] <= root_result;
    end
  end

  // Set up the divisions: the F-number reciprocal, then each beam's last sample
  always_ff @(posedge clk) begin
    if (phase_q == PhaseGamma && phase_end) begin
      for (int b = 0; b < NumBeams; b++) begin
        divisor_q[b] <= (DivideW'(signed'({1'b0, gamma, 8'b0})) - DivideW'(cosine[b])) >>> 8;
      end
    end
  end

  assign divide_beam = BeamW'(divide_index_q - 1'b1);
  assign divide_start = phase_q == PhaseDivide && !divide_busy && !divide_all_q && !clear && !abort;

  always_comb begin
    if (divide_index_q == '0) begin
      divide_last_step = 5'(InverseShift);
      divide_numerator = DivideW'((1 << InverseShift) - 1) + DivideW'(fnumber);
      divide_divisor   = DivideW'(fnumber) << InverseShift;
    end else begin
      divide_last_step = 5'(SampleSteps - 1);
      divide_numerator = numerator_q[divide_beam];
      divide_divisor   = divisor_q[divide_beam] << (SampleSteps - 1);
    end
  end

  jbf_delay_divide #(
      .Width    (DivideW),
      .QuotientW(QuotientW)
  ) u_divide (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (divide_start),
      .cancel   (start || clear || abort),
      .last_step(divide_last_step),
      .numerator(divide_numerator),
      .divisor  (divide_divisor),
      .busy     (divide_busy),
      .done     (divide_done),
      .quotient (divide_quotient)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_index_q <= '0;
      divide_all_q   <= 1'b0;
    end else if (start || clear || abort || phase_q != PhaseDivide) begin
      divide_index_q <= '0;
      divide_all_q   <= 1'b0;
    end else if (divide_done) begin
      if (divide_index_q == ($clog2(Divisions))'(Divisions - 1)) divide_all_q <= 1'b1;
      else divide_index_q <= divide_index_q + 1'b1;
    end
  end

  // Take each quotient as its last bit comes in
  always_ff @(posedge clk) begin
    if (divide_done) begin
      if (divide_index_q == '0) begin
        inverse_q <= divide_quotient;
      end else begin
        last_n_q[divide_beam] <= last_sample;
        if (!is_curved && divisor_q[divide_beam] > 0) begin
          if (numerator_q[divide_beam][DivideW-1]) last_n_q[divide_beam] <= '0;
          else if (divide_quotient < QuotientW'(last_sample)) begin
            last_n_q[divide_beam] <= LastW'(divide_quotient);
          end
        end
      end
    end
    if (phase_q == PhaseGamma && phase_end) begin
      for (int b = 0; b < NumBeams; b++) begin
        gap_span_q[b] <= signed'(WideW'({1'b0, focus_fine})) - WideW'(project[b]);
      end
    end
    if (phase_q == PhaseDivide) begin
      for (int b = 0; b < NumBeams; b++) begin
        gap_q[b] <= DistanceW'(gap_span_q[b]);
        if (gap_span_q[b] < 0) gap_q[b] <= '0;
        if (gap_span_q[b] > signed'(WideW'({1'b0, {DistanceW{1'b1}}}))) gap_q[b] <= '1;
      end
    end
  end

  // Aperture centre, admitted elements and the transmit terms of each beam
  always_ff @(posedge clk) begin
    if (phase_q == PhaseRange && count_q == CountW'(0)) begin
      for (int b = 0; b < NumBeams; b++) begin
        centre_low_q[b] <= (far_q[b] < WideW'(origin_x[b])) ? far_q[b] : WideW'(origin_x[b]);
        centre_high_q[b] <= (far_q[b] > WideW'(origin_x[b])) ? far_q[b] : WideW'(origin_x[b]);
        loss_q[b] <= WideW'({last_n_q[b], 8'b0}) + ~WideW'(forward_q[b] >>> BoundTrigFracW)
            + WideW'(forward_q[b][BoundTrigFracW-1:0] == '0);
        lateral_q[b] <= WideW'(side_q[b] >> BoundTrigFracW) + WideW'(side_q[b] >> (BoundTrigFracW + 6));
        axial_q[b] <= WideW'(project[b]) + WideW'({1'b0, focus_fine})
            + WideW'(forward_q[b] >>> BoundTrigFracW);
        cross_low_q[b] <= WideW'(side_q[b] >> BoundTrigFracW) - WideW'(cross_offset[b]) - WideW'(3);
      end
    end
    if (phase_q == PhaseRange && count_q == CountW'(1)) begin
      for (int b = 0; b < NumBeams; b++) begin
        if (is_curved) begin
          centre_low_q[b]  <= WideW'(origin_x[b]);
          centre_high_q[b] <= WideW'(origin_x[b]);
        end else begin
          centre_low_q[b]  <= centre_low_q[b] - WideW'(CentreSlack);
          centre_high_q[b] <= centre_high_q[b] + WideW'(CentreSlack);
        end
        if (axial_q[b] < -WideW'(1)) axial_q[b] <= -WideW'(3) - axial_q[b];
        if (cross_low_q[b] < 0) cross_low_q[b] <= '0;
        beam_reach_q[b] <= WideW'(project[b]) + WideW'(cross_offset[b]) + WideW'(lateral_q[b]);
        origin_along_q[b] <= project[b][FixIntW-1] ? ~WideW'(project[b]) + WideW'(2)
            : WideW'(project[b]) + WideW'(1);
        origin_across_q[b] <= WideW'(cross_offset[b]) + WideW'(3);
        passes_focus_q[b] <= gap_q[b] <= {last_n_q[b], 8'b0};
      end
    end
    if (phase_q == PhaseRange && count_q == CountW'(2)) begin
      for (int b = 0; b < NumBeams; b++) begin
        if (!is_curved) begin
          centre_low_q[b]  <= clip(centre_low_q[b]);
          centre_high_q[b] <= clip(centre_high_q[b]);
        end
        if (axial_q[b] < 0) axial_q[b] <= '0;
        if (!is_diverging) begin
          axial_q[b] <= '0;
          cross_low_q[b] <= '0;
        end
      end
    end
    if (phase_q == PhaseRange && count_q == CountW'(2)) begin
      for (int b = 0; b < NumBeams; b++) begin
        origin_major_q[b] <= (origin_along_q[b] > origin_across_q[b]) ? origin_along_q[b]
            : origin_across_q[b];
        origin_minor_q[b] <= (origin_along_q[b] > origin_across_q[b]) ? origin_across_q[b]
            : origin_along_q[b];
      end
    end
    if (phase_q == PhaseRange && count_q == CountW'(3)) begin
      for (int b = 0; b < NumBeams; b++) begin
        origin_span_q[b] <= BeamSumW'(origin_major_q[b]) + BeamSumW'(origin_minor_q[b] >>> 1);
      end
    end
    if (phase_q == PhaseRange && count_q == CountW'(3)) begin
      for (int b = 0; b < NumBeams; b++) begin
        element_low_q[b]  <= centre_low_q[b] - spread_q[b];
        element_high_q[b] <= centre_high_q[b] + spread_q[b];
      end
    end
    if (phase_q == PhaseRange && count_q == CountW'(4)) begin
      for (int b = 0; b < NumBeams; b++) begin
        if (fnumber == '0 || element_low_q[b] < WideW'(x_low_q))
          element_low_q[b] <= WideW'(x_low_q);
        if (fnumber == '0 || element_high_q[b] > WideW'(x_high_q)) begin
          element_high_q[b] <= WideW'(x_high_q);
        end
      end
    end
    if (phase_q == PhaseRange && count_q == CountW'(5)) begin
      for (int b = 0; b < NumBeams; b++) begin
        eta_q[b][0] <= ExtW'(anchor_q[b] - ExtW'(element_low_q[b]));
        eta_q[b][1] <= ExtW'(anchor_q[b] - ExtW'(element_high_q[b]));
      end
    end
  end

  function automatic logic signed [WideW-1:0] clip(input logic signed [WideW-1:0] value);
    clip = value;
    if (value < WideW'(x_low_q)) clip = WideW'(x_low_q);
    if (value > WideW'(x_high_q)) clip = WideW'(x_high_q);
  endfunction

  // Combine the products and terms of each beam slot
  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    jbf_delay_bound_beam #(
        .ExtW     (ExtW),
        .WideW    (WideW),
        .TermW    (TermW),
        .QuadW    (QuadW),
        .BeamSumW (BeamSumW),
        .DistanceW(DistanceW)
    ) u_beam (
        .clk          (clk),
        .sum_low      (phase_q == PhaseWait && count_q == CountW'(0)),
        .sum_high     (phase_q == PhaseWait && count_q == CountW'(1)),
        .form_operand (phase_q == PhaseWait && count_q == CountW'(2)),
        .form_bounds  (phase_q == PhaseBeam && count_q == CountW'(0)),
        .form_receive (phase_q == PhaseBeam && count_q == CountW'(1)),
        .form_transmit(phase_q == PhaseBeam && count_q == CountW'(1)),
        .form_lower   (phase_q == PhaseBeam && count_q == CountW'(2)),
        .is_curved    (is_curved),
        .is_focused   (is_focused),
        .is_diverging (is_diverging),
        .curve_radius (curve_radius),
        .focus_fine   (focus_fine),
        .last_distance({last_n_q[b], 8'b0}),
        .end_x        (end_x_q[b]),
        .end_z        (end_z_q[b]),
        .arc_x        (arc_x_q[b]),
        .arc_z        (arc_z_q[b]),
        .face_x       (face_x_q[b]),
        .face_z       (face_z_q[b]),
        .axial_square (axial_square_q[b]),
        .cross_square (cross_square_q[b]),
        .reach_term   (reach_term_q[b]),
        .outside      (outside_q[b]),
        .height       (height_q[b]),
        .rise         (rise_q[b]),
        .project      (project[b]),
        .cross_offset (cross_offset[b]),
        .loss         (loss_q[b]),
        .lateral      (lateral_q[b]),
        .diverge_root (diverge_root_q[b]),
        .quad_operand (quad_operand[b]),
        .upper        (upper_q[b]),
        .lower        (lower_q[b])
    );
  end

  // Fold the beams of the line, then form the lag and the fit test
  always_ff @(posedge clk) begin
    if (phase_q == PhaseLine) begin
      if (count_q == CountW'(0)) begin
        upper_max_q <= upper_q[0];
        lower_min_q <= lower_q[0];
        transmit_high_q <= origin_span_q[0];
        if (is_focused && passes_focus_q[0] && BeamSumW'(beam_reach_q[0]) > origin_span_q[0]) begin
          transmit_high_q <= BeamSumW'(beam_reach_q[0]);
        end
      end else if (count_q < CountW'(NumBeams)) begin
        if ({4'b0, count_q} < {8'b0, beam_count} && upper_q[count_q[1:0]] > upper_max_q) begin
          upper_max_q <= upper_q[count_q[1:0]];
        end
        if ({4'b0, count_q} < {8'b0, beam_count} && lower_q[count_q[1:0]] < lower_min_q) begin
          lower_min_q <= lower_q[count_q[1:0]];
        end
        if ({4'b0, count_q} < {8'b0, beam_count}) begin
          if (is_focused && passes_focus_q[count_q[1:0]]
              && BeamSumW'(beam_reach_q[count_q[1:0]]) > transmit_high_q
              && BeamSumW'(beam_reach_q[count_q[1:0]]) > origin_span_q[count_q[1:0]]) begin
            transmit_high_q <= BeamSumW'(beam_reach_q[count_q[1:0]]);
          end else if (origin_span_q[count_q[1:0]] > transmit_high_q) begin
            transmit_high_q <= origin_span_q[count_q[1:0]];
          end
        end
      end else if (count_q == CountW'(NumBeams)) begin
        // Take the setup's bound of the transmit term where it is the smaller
        if (signed'(BeamSumW'({1'b0, transmit_reach})) < transmit_high_q) begin
          transmit_high_q <= BeamSumW'({1'b0, transmit_reach});
        end
      end else if (count_q == CountW'(NumBeams + 1)) begin
        late_sum_q <= LineSumW'(t0) + LineSumW'(sys_offset) + LineSumW'(upper_max_q)
            + LineSumW'(transmit_high_q) + LineSumW'(DemodDelayFine + 511);
        early_sum_q <= LineSumW'(t0) + LineSumW'(sys_offset) + LineSumW'(lower_min_q)
            + LineSumW'(DemodDelayFine) - LineSumW'(EarliestTap);
      end else if (count_q == CountW'(NumBeams + 2)) begin
        late_rounds_q  <= (late_sum_q >>> 9) + LineSumW'(LagTapMargin) + LineSumW'(read_lag);
        early_rounds_q <= early_sum_q >>> 9;
      end else if (count_q == CountW'(NumBeams + 3)) begin
        if (late_rounds_q > signed'(LineSumW'(LagMax))) begin
          lag <= LagW'(LagMax);
        end else if (late_rounds_q < signed'(LineSumW'(LagMin))) begin
          lag <= LagW'(LagMin);
        end else begin
          lag <= LagW'(late_rounds_q);
        end
      end else if (count_q == CountW'(NumBeams + 4)) begin
        // Report a lag clipped at its maximum too, since its latest taps are not written yet
        ring_past_q <= signed'(LineSumW'(lag)) - early_rounds_q > signed'(LineSumW'(RingRounds))
            || late_rounds_q > signed'(LineSumW'(LagMax));
      end
    end
  end

endmodule
