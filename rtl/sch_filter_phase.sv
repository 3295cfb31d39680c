module sch_filter_phase #(
    localparam int unsigned AmpW = 32,
    localparam int unsigned FineW = 24,
    localparam int unsigned PhaseW = 16,
    localparam int unsigned AmpMinW = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [AmpMinW-1:0] amp_min_i,
    input logic signed [AmpW-1:0] u_i,
    input logic signed [AmpW-1:0] v_i,
    output logic valid_o,
    output logic signed [FineW-1:0] fine_phase_o,
    output logic signed [PhaseW-1:0] phase_o,
    output logic clamped_o,
    output logic invalid_o
);

  localparam int unsigned RecipStages = 9;
  localparam int unsigned Stages = RecipStages + 5;
  localparam int unsigned HalfW = AmpW / 2;
  localparam int unsigned RecipW = 24;
  localparam int unsigned RecipHighW = RecipW - HalfW;
  localparam int unsigned ExpW = 5;
  localparam int unsigned ShiftW = ExpW + 1;
  localparam int unsigned AmpFracW = 12;
  localparam int unsigned RoundW = 2 * HalfW + 1;
  localparam int unsigned CrossW = 2 * HalfW + 2;
  localparam int unsigned UpperW = 41;
  localparam int unsigned ProductW = UpperW + HalfW;
  localparam int unsigned PhaseShift = 8;
  localparam int unsigned TauW = FineW + 1;
  localparam logic signed [FineW-1:0] FineMax = {1'b0, {(FineW - 1) {1'b1}}};
  localparam logic signed [FineW-1:0] FineMin = {1'b1, {(FineW - 1) {1'b0}}};
  localparam logic signed [PhaseW-1:0] PhaseMax = {1'b0, {(PhaseW - 1) {1'b1}}};
  localparam logic signed [PhaseW-1:0] PhaseMin = {1'b1, {(PhaseW - 1) {1'b0}}};
  localparam logic signed [TauW-1:0] TauHalf = TauW'(1 << (PhaseShift - 1));

  logic [Stages:1] valid_q;
  logic invalid;
  logic recip_valid;
  logic [RecipW-1:0] recip;
  logic [ExpW-1:0] exponent;
  logic signed [AmpW-1:0] v_delay_q[RecipStages];
  logic invalid_delay_q[RecipStages];

  // v times the reciprocal
  logic [HalfW-1:0] v_low;
  logic signed [HalfW-1:0] v_high;
  logic [HalfW-1:0] recip_low;
  logic [RecipHighW-1:0] recip_high;
  logic [2*HalfW-1:0] low_low_q;
  logic [HalfW+RecipHighW-1:0] low_high_q;
  logic signed [2*HalfW:0] high_low_q;
  logic signed [HalfW+RecipHighW:0] high_high_q;
  logic [RoundW-1:0] round_bit_q;
  logic [ExpW-1:0] product_exponent_q;
  logic product_invalid_q;
  logic [RoundW-1:0] low_round_q;
  logic signed [CrossW-1:0] cross_q;
  logic signed [HalfW+RecipHighW:0] top_q;
  logic [ExpW-1:0] cross_exponent_q;
  logic cross_invalid_q;
  logic signed [UpperW-1:0] upper;
  logic signed [ProductW-1:0] product_q;
  logic [ExpW-1:0] rounded_exponent_q;
  logic rounded_invalid_q;

  // scaling and clamps
  logic signed [ProductW-1:0] scaled;
  logic signed [FineW-1:0] fine_q;
  logic over_high_q;
  logic over_low_q;
  logic fine_invalid_q;
  logic signed [TauW-PhaseShift-1:0] tau;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  // phase validity
  assign invalid = (u_i <= 0) || (u_i < $signed(AmpW'({amp_min_i, AmpFracW'(0)})));

  // reciprocal of u, with v and the validity alongside
  sch_recip u_recip (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .value_i   (u_i[AmpW-2:0]),
      .valid_o   (recip_valid),
      .recip_o   (recip),
      .exponent_o(exponent)
  );

  always_ff @(posedge clk_i) begin
    v_delay_q[0] <= v_i;
    invalid_delay_q[0] <= invalid;
    for (int k = 1; k < RecipStages; k++) begin
      v_delay_q[k] <= v_delay_q[k-1];
      invalid_delay_q[k] <= invalid_delay_q[k-1];
    end
  end

  // partial products and rounding bit 2^(n+2)
  assign v_low = v_delay_q[RecipStages-1][HalfW-1:0];
  assign v_high = v_delay_q[RecipStages-1][AmpW-1:HalfW];
  assign recip_low = recip[HalfW-1:0];
  assign recip_high = recip[RecipW-1:HalfW];

  always_ff @(posedge clk_i) begin
    low_low_q <= v_low * recip_low;
    low_high_q <= v_low * recip_high;
    high_low_q <= v_high * $signed({1'b0, recip_low});
    high_high_q <= v_high * $signed({1'b0, recip_high});
    round_bit_q <= RoundW'(1) << (ShiftW'(exponent) + ShiftW'(2));
    product_exponent_q <= exponent;
    product_invalid_q <= invalid_delay_q[RecipStages-1];
  end

  // sums by weight
  always_ff @(posedge clk_i) begin
    low_round_q <= RoundW'(low_low_q) + round_bit_q;
    cross_q <= CrossW'(low_high_q) + CrossW'(high_low_q);
    top_q <= high_high_q;
    cross_exponent_q <= product_exponent_q;
    cross_invalid_q <= product_invalid_q;
  end

  assign upper = UpperW'(low_round_q[RoundW-1:HalfW]) + UpperW'(cross_q)
      + (UpperW'(top_q) <<< HalfW);

  always_ff @(posedge clk_i) begin
    product_q <= {upper, low_round_q[HalfW-1:0]};
    rounded_exponent_q <= cross_exponent_q;
    rounded_invalid_q <= cross_invalid_q;
  end

  // t = product x 2^-(n+3), clamped to 24 bits
  assign scaled = product_q >>> (ShiftW'(rounded_exponent_q) + ShiftW'(3));

  always_ff @(posedge clk_i) begin
    fine_q <= scaled[FineW-1:0];
    over_high_q <= !scaled[ProductW-1] && |scaled[ProductW-2:FineW-1];
    over_low_q <= scaled[ProductW-1] && !(&scaled[ProductW-2:FineW-1]);
    fine_invalid_q <= rounded_invalid_q;
  end

  // tau, t rounded to 2^-8 ns
  assign tau = (TauW - PhaseShift)'((TauW'(fine_q) + TauHalf) >>> PhaseShift);

  always_ff @(posedge clk_i) begin
    fine_phase_o <= fine_q;
    phase_o <= tau[PhaseW-1:0];
    clamped_o <= 1'b0;
    if (fine_invalid_q) begin
      fine_phase_o <= '0;
      phase_o <= '0;
    end else if (over_high_q) begin
      fine_phase_o <= FineMax;
      phase_o <= PhaseMax;
      clamped_o <= 1'b1;
    end else if (over_low_q) begin
      fine_phase_o <= FineMin;
      phase_o <= PhaseMin;
      clamped_o <= 1'b1;
    end else if (tau > (TauW - PhaseShift)'(PhaseMax)) begin
      phase_o   <= PhaseMax;
      clamped_o <= 1'b1;
    end
    invalid_o <= fine_invalid_q;
  end

  assign valid_o = valid_q[Stages];

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[RecipStages] |-> recip_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[Stages-2] && !rounded_invalid_q |-> product_q[ProductW-1] == product_q[ProductW-2]);

  // an unclamped phase is the rounded fine phase
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !invalid_o && !clamped_o |->
      TauW'(phase_o) == (TauW'(fine_phase_o) + TauHalf) >>> PhaseShift);

  // a fine phase short of the clamp values is the unclamped t
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !invalid_o && fine_phase_o != FineMax && fine_phase_o != FineMin |->
      ProductW'(fine_phase_o) == $past(
      scaled, 2
  ));

endmodule
