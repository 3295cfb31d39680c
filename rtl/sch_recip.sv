module sch_recip #(
    localparam int unsigned ValueW = 31,
    localparam int unsigned RecipW = 24,
    localparam int unsigned ExpW   = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [ValueW-1:0] value_i,
    output logic valid_o,
    output logic [RecipW-1:0] recip_o,
    output logic [ExpW-1:0] exponent_o
);

  localparam int unsigned Stages = 9;
  localparam int unsigned MantW = 24;
  localparam int unsigned HalfW = 16;
  localparam int unsigned MantHighW = MantW - HalfW;
  localparam int unsigned SeedW = 16;
  localparam int unsigned IndexW = 6;
  localparam int unsigned FracW = 16;
  localparam int unsigned StepW = 9;
  localparam int unsigned SlopeW = StepW + FracW;
  localparam int unsigned DeltaW = 11;
  localparam int unsigned NewtonW = SeedW + DeltaW + 1;
  localparam int unsigned NewtonShift = 14;
  localparam int unsigned SeedShift = 8;
  localparam int unsigned ErrorSumW = MantHighW + SeedW + 1;
  localparam logic [ExpW-1:0] TopBit = ExpW'(ValueW - 1);
  localparam logic [SeedW-1:0] SeedOne = SeedW'(1) << (SeedW - 1);
  localparam logic [RecipW-1:0] RecipOne = RecipW'(1) << (RecipW - 1);

  // e x 2^-16 stays within 2^22 - 112 to 2^22 + 390 for every mantissa
  localparam logic [ErrorSumW-1:0] ErrorSumLow = ErrorSumW'((1 << 22) - 112);
  localparam logic [ErrorSumW-1:0] ErrorSumHigh = ErrorSumW'((1 << 22) + 390);

  logic [Stages:1] valid_q;
  logic [Stages:1] nonzero_q;

  // normalization
  logic [ValueW-1:0] coarse;
  logic [ValueW-1:0] coarse_q;
  logic [1:0] coarse_shift;
  logic [1:0] coarse_shift_q;
  logic [ValueW-1:0] fine;
  logic [2:0] fine_shift;
  logic [MantW-1:0] mantissa_q;
  logic [ExpW-1:0] shift_q;

  // seed lookup and interpolation
  logic [IndexW-1:0] index;
  logic [SeedW-1:0] seed;
  logic [SeedW-1:0] seed_next;
  logic [SeedW-1:0] seed_q;
  logic [StepW-1:0] step_q;
  logic [FracW-1:0] fraction_q;
  logic [MantW-1:0] lookup_mantissa_q;
  logic [ExpW-1:0] lookup_exponent_q;
  logic [SlopeW-1:0] slope_q;
  logic [SeedW-1:0] slope_seed_q;
  logic [MantW-1:0] slope_mantissa_q;
  logic [ExpW-1:0] slope_exponent_q;
  logic [SeedW-1:0] r0_q;
  logic [MantW-1:0] r0_mantissa_q;
  logic [ExpW-1:0] r0_exponent_q;

  // newton-raphson step
  logic [2*HalfW-1:0] error_low_q;
  logic [MantHighW+SeedW-1:0] error_high_q;
  logic [SeedW-1:0] error_r0_q;
  logic [ExpW-1:0] error_exponent_q;
  logic [DeltaW-1:0] delta_sum;
  logic signed [DeltaW-1:0] delta_q;
  logic [SeedW-1:0] delta_r0_q;
  logic [ExpW-1:0] delta_exponent_q;
  logic signed [NewtonW-1:0] newton_q;
  logic [SeedW-1:0] newton_r0_q;
  logic [ExpW-1:0] newton_exponent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    nonzero_q <= {nonzero_q[Stages-1:1], |value_i};
  end

  // leading one, coarse steps
  always_comb begin
    coarse = value_i;
    coarse_shift = '0;
    if (coarse[ValueW-1-:16] == '0) begin
      coarse = coarse << 16;
      coarse_shift[1] = 1'b1;
    end
    if (coarse[ValueW-1-:8] == '0) begin
      coarse = coarse << 8;
      coarse_shift[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    coarse_q <= coarse;
    coarse_shift_q <= coarse_shift;
  end

  // leading one, fine steps
  always_comb begin
    fine = coarse_q;
    fine_shift = '0;
    if (fine[ValueW-1-:4] == '0) begin
      fine = fine << 4;
      fine_shift[2] = 1'b1;
    end
    if (fine[ValueW-1-:2] == '0) begin
      fine = fine << 2;
      fine_shift[1] = 1'b1;
    end
    if (!fine[ValueW-1]) begin
      fine = fine << 1;
      fine_shift[0] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    mantissa_q <= fine[ValueW-1-:MantW];
    shift_q <= {coarse_shift_q, fine_shift};
  end

  // seed lookup
  assign index = mantissa_q[MantW-2-:IndexW];

  sch_recip_table u_table (
      .index_i(index),
      .value_o(seed),
      .next_o (seed_next)
  );

  always_ff @(posedge clk_i) begin
    seed_q <= seed;
    step_q <= StepW'(seed - seed_next);
    fraction_q <= mantissa_q[FracW:1];
    lookup_mantissa_q <= mantissa_q;
    lookup_exponent_q <= TopBit - shift_q;
  end

  // linear interpolation
  always_ff @(posedge clk_i) begin
    slope_q <= step_q * fraction_q;
    slope_seed_q <= seed_q;
    slope_mantissa_q <= lookup_mantissa_q;
    slope_exponent_q <= lookup_exponent_q;
  end

  always_ff @(posedge clk_i) begin
    r0_q <= slope_seed_q - SeedW'(slope_q[SlopeW-1:HalfW]);
    r0_mantissa_q <= slope_mantissa_q;
    r0_exponent_q <= slope_exponent_q;
  end

  // e = m x r0 in two partial products
  always_ff @(posedge clk_i) begin
    error_low_q <= r0_mantissa_q[HalfW-1:0] * r0_q;
    error_high_q <= r0_mantissa_q[MantW-1:HalfW] * r0_q;
    error_r0_q <= r0_q;
    error_exponent_q <= r0_exponent_q;
  end

  // d - 2^22 = -ceil(e / 2^16) modulo 2^11, which is exact because d stays close to 2^22
  assign delta_sum = error_high_q[DeltaW-1:0] + error_low_q[HalfW+:DeltaW]
      + DeltaW'(|error_low_q[HalfW-1:0]);

  always_ff @(posedge clk_i) begin
    delta_q <= -$signed(delta_sum);
    delta_r0_q <= error_r0_q;
    delta_exponent_q <= error_exponent_q;
  end

  // r1 = r0 x 2^8 + floor(r0 x (d - 2^22) / 2^14)
  always_ff @(posedge clk_i) begin
    newton_q <= $signed({1'b0, delta_r0_q}) * delta_q;
    newton_r0_q <= delta_r0_q;
    newton_exponent_q <= delta_exponent_q;
  end

  always_ff @(posedge clk_i) begin
    recip_o <= (RecipW'(newton_r0_q) << SeedShift) + RecipW'(newton_q >>> NewtonShift);
    exponent_o <= newton_exponent_q;
  end

  assign valid_o = valid_q[Stages];

  // slope bits below the seed LSB
  logic unused_slope;
  assign unused_slope = ^slope_q[HalfW-1:0];

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[2] && nonzero_q[2] |-> mantissa_q[MantW-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[5] && nonzero_q[5] |-> r0_q > SeedOne / 2 && r0_q <= SeedOne);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[6] && nonzero_q[6] |->
      ErrorSumW'(error_high_q) + ErrorSumW'(error_low_q[2*HalfW-1:HalfW])
      + ErrorSumW'(|error_low_q[HalfW-1:0]) inside {[ErrorSumLow : ErrorSumHigh]});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && nonzero_q[Stages] |-> recip_o >= RecipOne / 2 - 1 && recip_o <= RecipOne);

endmodule
