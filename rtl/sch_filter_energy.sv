module sch_filter_energy #(
    localparam int unsigned AmpW    = 32,
    localparam int unsigned FineW   = 24,
    localparam int unsigned CoefW   = 16,
    localparam int unsigned EnergyW = 20
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic signed [AmpW-1:0] u_i,
    input logic signed [FineW-1:0] fine_phase_i,
    input logic signed [CoefW-1:0] k1_i,
    input logic signed [CoefW-1:0] k2_i,
    input logic [CoefW-1:0] calib_i,
    input logic signed [CoefW-1:0] threshold_i,
    output logic valid_o,
    output logic signed [EnergyW-1:0] energy_o,
    output logic clamped_o,
    output logic raw_request_o
);

  localparam int unsigned Stages = 11;
  localparam int unsigned HalfW = 16;
  localparam int unsigned FineHighW = FineW - HalfW;
  localparam int unsigned LinearW = 34;
  localparam int unsigned SquareW = 31;
  localparam int unsigned SquareHighW = SquareW - HalfW;
  localparam int unsigned SquareSumW = SquareW + 2;
  localparam int unsigned FactorW = 37;
  localparam int unsigned FactorTopW = FactorW - 2 * HalfW;
  localparam int unsigned MidW = 2 * HalfW + 2;
  localparam int unsigned HighW = 37;
  localparam int unsigned WideW = HighW + HalfW;
  localparam int unsigned CorrectedW = 37;
  localparam int unsigned CorrectedTopW = CorrectedW - 2 * HalfW;
  localparam int unsigned ScaledW = 2 * HalfW + 1;
  localparam int unsigned EnergySumW = CorrectedTopW + CoefW + HalfW + 2;
  localparam int unsigned FullEnergyW = 32;
  localparam int unsigned LinearShift = 6;
  localparam int unsigned QuadShift = 10;
  localparam int unsigned FactorShift = 30;
  localparam int unsigned CalibShift = 22;
  localparam int unsigned ThresholdShift = 4;
  localparam int unsigned K2Delay = 2;
  localparam int unsigned AmpDelay = 4;
  localparam int unsigned CalibDelay = 7;
  localparam int unsigned ThresholdDelay = 10;
  localparam logic signed [LinearW-1:0] FactorOne = LinearW'(1) <<< FactorShift;
  localparam logic signed [MidW-1:0] CorrectedHalf = MidW'(1) <<< (FactorShift - 1 - HalfW);
  localparam logic [ScaledW-1:0] EnergyHalf = ScaledW'(1) << (CalibShift - 1 - HalfW);
  localparam int unsigned CorrectedTopBit = FactorShift - HalfW + CorrectedW - 1;
  localparam logic signed [WideW-1:0] CorrectedLimit = WideW'(1) <<< CorrectedTopBit;
  localparam logic signed [FullEnergyW-1:0] EnergyMax = FullEnergyW'((1 << (EnergyW - 1)) - 1);
  localparam logic signed [FullEnergyW-1:0] EnergyMin = -FullEnergyW'(1 << (EnergyW - 1));

  logic [Stages:1] valid_q;
  logic signed [AmpW-1:0] amp_q[AmpDelay];
  logic signed [CoefW-1:0] k2_q[K2Delay];
  logic [CoefW-1:0] calib_q[CalibDelay];
  logic signed [CoefW-1:0] threshold_q[ThresholdDelay];

  // k1 t and t^2
  logic [HalfW-1:0] fine_low;
  logic signed [FineHighW-1:0] fine_high;
  logic signed [2*HalfW:0] linear_low_q;
  logic signed [CoefW+FineHighW-1:0] linear_high_q;
  logic [2*HalfW-1:0] square_low_q;
  logic signed [HalfW+FineHighW:0] square_cross_q;
  logic signed [2*FineHighW-1:0] square_high_q;
  logic signed [LinearW-1:0] linear_q;
  logic signed [SquareSumW-1:0] square_sum;
  logic [SquareW-1:0] square_q;

  // correction factor F
  logic signed [2*HalfW:0] quad_low_q;
  logic signed [CoefW+SquareHighW-1:0] quad_high_q;
  logic signed [LinearW-1:0] linear_quad_q;
  logic signed [FactorW:0] factor_wide;
  logic signed [FactorW-1:0] factor_q;

  // u x F
  logic [HalfW-1:0] amp_low;
  logic signed [HalfW-1:0] amp_high;
  logic [HalfW-1:0] factor_low_half;
  logic [HalfW-1:0] factor_mid_half;
  logic signed [FactorTopW-1:0] factor_top;
  logic [2*HalfW-1:0] low_low_q;
  logic [2*HalfW-1:0] low_mid_q;
  logic signed [HalfW+FactorTopW:0] low_top_q;
  logic signed [2*HalfW:0] high_low_q;
  logic signed [2*HalfW:0] high_mid_q;
  logic signed [HalfW+FactorTopW-1:0] high_top_q;
  logic signed [MidW-1:0] weight16_q;
  logic signed [HighW-1:0] weight32_q;
  logic signed [WideW-1:0] corrected_wide;
  logic signed [CorrectedW-1:0] corrected_q;

  // calibration
  logic [HalfW-1:0] corrected_low;
  logic [HalfW-1:0] corrected_mid;
  logic signed [CorrectedTopW-1:0] corrected_top;
  logic [2*HalfW-1:0] calib_low_q;
  logic [2*HalfW-1:0] calib_mid_q;
  logic signed [CorrectedTopW+CoefW:0] calib_top_q;
  logic [ScaledW-1:0] scaled_q;
  logic signed [CorrectedTopW+CoefW:0] scaled_top_q;
  logic signed [EnergySumW-1:0] energy_sum;
  logic signed [FullEnergyW-1:0] energy_full;
  logic signed [EnergyW-1:0] energy_q;
  logic clamped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  // operands kept until their stage
  always_ff @(posedge clk_i) begin
    amp_q[0] <= u_i;
    k2_q[0] <= k2_i;
    calib_q[0] <= calib_i;
    threshold_q[0] <= threshold_i;
    for (int k = 1; k < AmpDelay; k++) begin
      amp_q[k] <= amp_q[k-1];
    end
    for (int k = 1; k < K2Delay; k++) begin
      k2_q[k] <= k2_q[k-1];
    end
    for (int k = 1; k < CalibDelay; k++) begin
      calib_q[k] <= calib_q[k-1];
    end
    for (int k = 1; k < ThresholdDelay; k++) begin
      threshold_q[k] <= threshold_q[k-1];
    end
  end

  // k1 t and t^2 partial products
  assign fine_low  = fine_phase_i[HalfW-1:0];
  assign fine_high = fine_phase_i[FineW-1:HalfW];

  always_ff @(posedge clk_i) begin
    linear_low_q   <= k1_i * $signed({1'b0, fine_low});
    linear_high_q  <= k1_i * fine_high;
    square_low_q   <= fine_low * fine_low;
    square_cross_q <= fine_high * $signed({1'b0, fine_low});
    square_high_q  <= fine_high * fine_high;
  end

  // the high partial products are multiples of the divisors, so the floors split exactly
  assign square_sum = SquareSumW'(square_low_q[2*HalfW-1:HalfW])
      + (SquareSumW'(square_cross_q) <<< 1)
      + (SquareSumW'(square_high_q) <<< HalfW);

  always_ff @(posedge clk_i) begin
    linear_q <= FactorOne + (LinearW'(linear_high_q) <<< (HalfW - LinearShift))
        + LinearW'(linear_low_q >>> LinearShift);
    square_q <= square_sum[SquareW-1:0];
  end

  // k2 floor(t^2 / 2^16) in two halves
  always_ff @(posedge clk_i) begin
    quad_low_q <= k2_q[K2Delay-1] * $signed({1'b0, square_q[HalfW-1:0]});
    quad_high_q <= k2_q[K2Delay-1] * $signed({1'b0, square_q[SquareW-1:HalfW]});
    linear_quad_q <= linear_q;
  end

  // F, where the high half of the quadratic term needs no rounding
  assign factor_wide = (FactorW + 1)'(linear_quad_q)
      + ((FactorW + 1)'(quad_high_q) <<< (HalfW - QuadShift))
      + (FactorW + 1)'(quad_low_q >>> QuadShift);

  always_ff @(posedge clk_i) begin
    factor_q <= factor_wide[FactorW-1:0];
  end

  // u x F partial products
  assign amp_low = amp_q[AmpDelay-1][HalfW-1:0];
  assign amp_high = amp_q[AmpDelay-1][AmpW-1:HalfW];
  assign factor_low_half = factor_q[HalfW-1:0];
  assign factor_mid_half = factor_q[2*HalfW-1:HalfW];
  assign factor_top = factor_q[FactorW-1:2*HalfW];

  always_ff @(posedge clk_i) begin
    low_low_q  <= amp_low * factor_low_half;
    low_mid_q  <= amp_low * factor_mid_half;
    low_top_q  <= $signed({1'b0, amp_low}) * factor_top;
    high_low_q <= amp_high * $signed({1'b0, factor_low_half});
    high_mid_q <= amp_high * $signed({1'b0, factor_mid_half});
    high_top_q <= amp_high * factor_top;
  end

  // partial products by weight, from bit 16 on
  always_ff @(posedge clk_i) begin
    weight16_q <= MidW'(low_low_q[2*HalfW-1:HalfW]) + MidW'(low_mid_q) + MidW'(high_low_q);
    weight32_q <= HighW'(low_top_q) + HighW'(high_mid_q) + (HighW'(high_top_q) <<< HalfW);
  end

  // A_c, rounded at 2^29
  assign corrected_wide = WideW'(weight16_q) + WideW'(CorrectedHalf)
      + (WideW'(weight32_q) <<< HalfW);

  always_ff @(posedge clk_i) begin
    corrected_q <= CorrectedW'(corrected_wide >>> (FactorShift - HalfW));
  end

  // A_c x calib partial products
  assign corrected_low = corrected_q[HalfW-1:0];
  assign corrected_mid = corrected_q[2*HalfW-1:HalfW];
  assign corrected_top = corrected_q[CorrectedW-1:2*HalfW];

  always_ff @(posedge clk_i) begin
    calib_low_q <= corrected_low * calib_q[CalibDelay-1];
    calib_mid_q <= corrected_mid * calib_q[CalibDelay-1];
    calib_top_q <= corrected_top * $signed({1'b0, calib_q[CalibDelay-1]});
  end

  // E, rounded at 2^21
  always_ff @(posedge clk_i) begin
    scaled_q <= ScaledW'(calib_low_q[2*HalfW-1:HalfW]) + ScaledW'(calib_mid_q) + EnergyHalf;
    scaled_top_q <= calib_top_q;
  end

  assign energy_sum  = $signed(EnergySumW'(scaled_q)) + (EnergySumW'(scaled_top_q) <<< HalfW);
  assign energy_full = FullEnergyW'(energy_sum >>> (CalibShift - HalfW));

  always_ff @(posedge clk_i) begin
    clamped_q <= 1'b1;
    if (energy_full > EnergyMax) begin
      energy_q <= EnergyMax[EnergyW-1:0];
    end else if (energy_full < EnergyMin) begin
      energy_q <= EnergyMin[EnergyW-1:0];
    end else begin
      energy_q  <= energy_full[EnergyW-1:0];
      clamped_q <= 1'b0;
    end
  end

  // raw request on the clamped energy
  always_ff @(posedge clk_i) begin
    energy_o <= energy_q;
    clamped_o <= clamped_q;
    raw_request_o <= energy_q >= (EnergyW'(threshold_q[ThresholdDelay-1]) <<< ThresholdShift);
  end

  assign valid_o = valid_q[Stages];

  // dropped low halves
  logic unused_low;
  assign unused_low = ^{square_low_q[HalfW-1:0], low_low_q[HalfW-1:0], calib_low_q[HalfW-1:0]};

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] |-> square_sum[SquareSumW-1:SquareW] == '0
                  && square_sum[SquareW-1:0] <= SquareW'(1 << 30));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[3] |-> factor_wide[FactorW] == factor_wide[FactorW-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[6] |-> corrected_wide < CorrectedLimit && corrected_wide >= -CorrectedLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[9] |-> energy_sum[EnergySumW-1-:2] == {2{energy_sum[EnergySumW-1]}});

endmodule
