module sch_filter_mac
  import sch_pkg::*;
#(
    parameter  int unsigned WINDOW   = SCH_MAX_WINDOW,
    localparam int unsigned AmpW     = 32,
    localparam int unsigned ProductW = SCH_COEF_W + SCH_MAX_SAMPLE_W
) (
    input logic clk_i,
    input logic [SCH_WIN_W-1:0] window_i,
    input logic [WINDOW-1:0][SCH_MAX_SAMPLE_W-1:0] samples_i,
    input logic [WINDOW-1:0][SCH_COEF_W-1:0] a_i,
    input logic [WINDOW-1:0][SCH_COEF_W-1:0] b_i,
    output logic signed [AmpW-1:0] u_o,
    output logic signed [AmpW-1:0] v_o
);

  logic signed [SCH_MAX_SAMPLE_W:0] sample[WINDOW];
  logic [WINDOW-1:0][ProductW-1:0] a_product;
  logic [WINDOW-1:0][ProductW-1:0] b_product;

  // zero past the window
  for (genvar i = 0; i < WINDOW; i++) begin : g_sample
    assign sample[i] = (SCH_WIN_W'(i) < window_i) ? $signed({1'b0, samples_i[i]}) : '0;
  end

  // products
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WINDOW; i++) begin
      a_product[i] <= $signed(a_i[i]) * sample[i];
      b_product[i] <= $signed(b_i[i]) * sample[i];
    end
  end

  // adder trees
  sch_filter_sum #(
      .COUNT(WINDOW),
      .IN_W (ProductW),
      .OUT_W(AmpW)
  ) u_sum_u (
      .clk_i  (clk_i),
      .terms_i(a_product),
      .sum_o  (u_o)
  );

  sch_filter_sum #(
      .COUNT(WINDOW),
      .IN_W (ProductW),
      .OUT_W(AmpW)
  ) u_sum_v (
      .clk_i  (clk_i),
      .terms_i(b_product),
      .sum_o  (v_o)
  );

endmodule
