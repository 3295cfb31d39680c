module sch_filter_quality
  import sch_pkg::*;
#(
    parameter  int unsigned WINDOW   = SCH_MAX_WINDOW,
    localparam int unsigned AmpW     = 32,
    localparam int unsigned QualityW = 16
) (
    input logic clk_i,
    input logic [SCH_WIN_W-1:0] window_i,
    input logic [WINDOW-1:0][SCH_MAX_SAMPLE_W-1:0] samples_i,
    input logic signed [AmpW-1:0] u_i,
    input logic signed [AmpW-1:0] v_i,
    input logic [WINDOW-1:0][SCH_COEF_W-1:0] g_i,
    input logic [WINDOW-1:0][SCH_COEF_W-1:0] h_i,
    output logic [QualityW-1:0] quality_o,
    output logic clamped_o
);

  localparam int unsigned WordW = 16;
  localparam int unsigned DiffW = SCH_MAX_SAMPLE_W + 1;
  localparam int unsigned ProductW = 2 * WordW;
  localparam int unsigned ResidualW = ProductW + 2;
  localparam int unsigned SumW = ProductW + $clog2(WINDOW);
  localparam int unsigned AmpShift = 9;
  localparam int unsigned DiffShift = 18;
  localparam int unsigned ResidualShift = 14;
  localparam int unsigned SquareShift = 8;
  localparam int unsigned SquareStages = 3;

  typedef struct packed {
    logic clamped;
    logic [WordW-1:0] value;
  } saturated_t;

  function automatic saturated_t saturate(logic signed [ResidualW-1:0] value);
    saturated_t result;
    result.clamped = 1'b1;
    if (value > ResidualW'((1 << (WordW - 1)) - 1)) begin
      result.value = {1'b0, {(WordW - 1) {1'b1}}};
    end else if (value < -ResidualW'(1 << (WordW - 1))) begin
      result.value = {1'b1, {(WordW - 1) {1'b0}}};
    end else begin
      result.value   = value[WordW-1:0];
      result.clamped = 1'b0;
    end
    return result;
  endfunction

  // scaled amplitude and phase
  saturated_t amp;
  saturated_t amp_phase;
  logic signed [WordW-1:0] amp_q;
  logic signed [WordW-1:0] amp_phase_q;
  logic scale_clamped_q;
  logic signed [DiffW-1:0] diff_q[WINDOW];
  logic [WINDOW-1:0] active_q;

  // pulse fit
  logic signed [ProductW-1:0] shape_q[WINDOW];
  logic signed [ProductW-1:0] slope_q[WINDOW];
  logic signed [DiffW-1:0] fit_diff_q[WINDOW];
  logic [WINDOW-1:0] fit_active_q;
  logic fit_clamped_q;
  logic signed [ResidualW-1:0] residual_q[WINDOW];
  logic [WINDOW-1:0] residual_active_q;
  logic residual_clamped_q;

  // squared residuals
  saturated_t term[WINDOW];
  logic signed [WordW-1:0] term_q[WINDOW];
  logic term_clamped_q;
  logic [WINDOW-1:0][ProductW-1:0] square_q;
  logic [SquareStages-1:0] square_clamped_q;
  logic signed [SumW-1:0] sum;
  logic [SumW-SquareShift-1:0] square_total;

  // u_q, v_q and sample differences
  assign amp = saturate((ResidualW'(u_i) + ResidualW'(1 << (AmpShift - 1))) >>> AmpShift);
  assign amp_phase = saturate((ResidualW'(v_i) + ResidualW'(1 << (AmpShift - 1))) >>> AmpShift);

  always_ff @(posedge clk_i) begin
    amp_q <= amp.value;
    amp_phase_q <= amp_phase.value;
    scale_clamped_q <= amp.clamped || amp_phase.clamped;
    for (int i = 0; i < WINDOW; i++) begin
      diff_q[i]   <= $signed({1'b0, samples_i[i]}) - $signed({1'b0, samples_i[0]});
      active_q[i] <= SCH_WIN_W'(i) < window_i;
    end
  end

  // products with g and h
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WINDOW; i++) begin
      shape_q[i] <= amp_q * $signed(g_i[i]);
      slope_q[i] <= amp_phase_q * $signed(h_i[i]);
      fit_diff_q[i] <= diff_q[i];
    end
    fit_active_q  <= active_q;
    fit_clamped_q <= scale_clamped_q;
  end

  // residuals
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WINDOW; i++) begin
      residual_q[i] <= (ResidualW'(fit_diff_q[i]) <<< DiffShift) - (ResidualW'(shape_q[i]) <<< 1)
          - ResidualW'(slope_q[i]);
    end
    residual_active_q  <= fit_active_q;
    residual_clamped_q <= fit_clamped_q;
  end

  // q_i, zero past the window
  for (genvar i = 0; i < WINDOW; i++) begin : g_term
    assign term[i] = saturate(
        (residual_q[i] + ResidualW'(1 << (ResidualShift - 1))) >>> ResidualShift
    );
  end

  always_ff @(posedge clk_i) begin
    term_clamped_q <= residual_clamped_q;
    for (int i = 0; i < WINDOW; i++) begin
      term_q[i] <= residual_active_q[i] ? term[i].value : '0;
      if (residual_active_q[i] && term[i].clamped) begin
        term_clamped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WINDOW; i++) begin
      square_q[i] <= term_q[i] * term_q[i];
    end
  end

  // sum of squares
  sch_filter_sum #(
      .COUNT(WINDOW),
      .IN_W (ProductW),
      .OUT_W(SumW)
  ) u_sum (
      .clk_i  (clk_i),
      .terms_i(square_q),
      .sum_o  (sum)
  );

  always_ff @(posedge clk_i) begin
    square_clamped_q <= {square_clamped_q[SquareStages-2:0], term_clamped_q};
  end

  assign square_total = (SumW - SquareShift)'(sum >>> SquareShift);

  always_ff @(posedge clk_i) begin
    if (square_total > (SumW - SquareShift)'({QualityW{1'b1}})) begin
      quality_o <= '1;
      clamped_o <= 1'b1;
    end else begin
      quality_o <= square_total[QualityW-1:0];
      clamped_o <= square_clamped_q[SquareStages-1];
    end
  end

endmodule
