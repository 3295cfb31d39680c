module sch_filter_pipe
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type chan_t = sch_chan_t,
    parameter type result_t = sch_result_t,
    parameter type coef_rd_t = sch_coef_rd_t,
    parameter type coef_ab_t = sch_coef_ab_t,
    parameter type coef_gh_t = sch_coef_gh_t,
    parameter type coef_misc_t = sch_coef_misc_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0][SCH_AMP_MIN_W-1:0] amp_min_i,

    // channels in
    input logic  chan_valid_i,
    input chan_t chan_i,

    // coefficient reads, data one cycle later
    output coef_rd_t   coef_ab_rd_o,
    input  coef_ab_t   coef_ab_i,
    output coef_rd_t   coef_gh_rd_o,
    input  coef_gh_t   coef_gh_i,
    output coef_rd_t   coef_misc_rd_o,
    input  coef_misc_t coef_misc_i,

    // results out
    output logic    result_valid_o,
    output result_t result_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned Window = CFG.max_window;
  localparam int unsigned SampleW = CFG.sample_width;
  localparam int unsigned AmpW = 32;
  localparam int unsigned FineW = 24;
  localparam int unsigned PhaseW = 16;
  localparam int unsigned QualityW = 16;
  localparam int unsigned EnergyW = 20;

  // stage of each step, counted in cycles after a channel enters
  localparam int unsigned MacStage = 1;
  localparam int unsigned AmpStage = MacStage + 3;
  localparam int unsigned ShapeReadStage = AmpStage;
  localparam int unsigned QualityStage = AmpStage + 8;
  localparam int unsigned PhaseStage = AmpStage + 14;
  localparam int unsigned Latency = PhaseStage + 11;
  localparam int unsigned MiscReadStage = PhaseStage - 1;

  localparam logic [SCH_MAX_SAMPLE_W-1:0] FullScale = SCH_MAX_SAMPLE_W'((1 << SampleW) - 1);

  typedef struct packed {
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_CHAN_W-1:0] channel;
    logic first;
    logic last;
    logic bank;
    logic [SCH_WIN_W-1:0] window;
    logic sample_low;
    logic sample_high;
    logic [SCH_MAX_WINDOW-1:0][SCH_MAX_SAMPLE_W-1:0] samples;
  } tag_t;

  logic [Latency:1] valid_q;
  tag_t tag_in;
  tag_t tag_q[1:Latency];

  logic signed [AmpW-1:0] u;
  logic signed [AmpW-1:0] v;
  logic signed [AmpW-1:0] amp_q[AmpStage+1:PhaseStage];
  logic [SCH_AMP_MIN_W-1:0] amp_min;
  logic [QualityW-1:0] quality;
  logic quality_clamped;
  logic [QualityW-1:0] quality_q[QualityStage+1:Latency];
  logic quality_clamped_q[QualityStage+1:Latency];
  logic phase_valid;
  logic signed [FineW-1:0] fine_phase;
  logic signed [PhaseW-1:0] phase;
  logic phase_clamped;
  logic phase_invalid;
  logic signed [PhaseW-1:0] phase_q[PhaseStage+1:Latency];
  logic phase_clamped_q[PhaseStage+1:Latency];
  logic phase_invalid_q[PhaseStage+1:Latency];
  logic energy_valid;
  logic signed [EnergyW-1:0] energy;
  logic energy_clamped;
  logic raw_request;

  // tags, sample flags and the a/b read
  always_comb begin
    tag_in.link = chan_i.link;
    tag_in.channel = chan_i.channel;
    tag_in.first = chan_i.first;
    tag_in.last = chan_i.last;
    tag_in.bank = chan_i.bank;
    tag_in.window = chan_i.window;
    tag_in.samples = chan_i.samples;
    tag_in.sample_low = 1'b0;
    tag_in.sample_high = 1'b0;
    for (int i = 0; i < Window; i++) begin
      if (SCH_WIN_W'(i) < chan_i.window) begin
        tag_in.sample_low |= chan_i.samples[i] == '0;
        tag_in.sample_high |= chan_i.samples[i] == FullScale;
      end
    end
  end

  always_comb begin
    coef_ab_rd_o = '0;
    coef_ab_rd_o.valid = chan_valid_i;
    coef_ab_rd_o.bank = chan_i.bank;
    coef_ab_rd_o.link = chan_i.link;
    coef_ab_rd_o.channel = chan_i.channel;
  end

  // channel tags down the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], chan_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[1] <= tag_in;
    for (int k = 2; k <= Latency; k++) begin
      tag_q[k] <= tag_q[k-1];
    end
  end

  // u and v
  sch_filter_mac #(
      .WINDOW(Window)
  ) u_mac (
      .clk_i    (clk_i),
      .window_i (tag_q[MacStage].window),
      .samples_i(tag_q[MacStage].samples[Window-1:0]),
      .a_i      (coef_ab_i.a[Window-1:0]),
      .b_i      (coef_ab_i.b[Window-1:0]),
      .u_o      (u),
      .v_o      (v)
  );

  // quality factor, g and h read as u and v arrive
  always_comb begin
    coef_gh_rd_o = '0;
    coef_gh_rd_o.valid = valid_q[ShapeReadStage];
    coef_gh_rd_o.bank = tag_q[ShapeReadStage].bank;
    coef_gh_rd_o.link = tag_q[ShapeReadStage].link;
    coef_gh_rd_o.channel = tag_q[ShapeReadStage].channel;
  end

  sch_filter_quality #(
      .WINDOW(Window)
  ) u_quality (
      .clk_i    (clk_i),
      .window_i (tag_q[AmpStage].window),
      .samples_i(tag_q[AmpStage].samples[Window-1:0]),
      .u_i      (u),
      .v_i      (v),
      .g_i      (coef_gh_i.g[Window-1:0]),
      .h_i      (coef_gh_i.h[Window-1:0]),
      .quality_o(quality),
      .clamped_o(quality_clamped)
  );

  always_ff @(posedge clk_i) begin
    quality_q[QualityStage+1] <= quality;
    quality_clamped_q[QualityStage+1] <= quality_clamped;
    for (int k = QualityStage + 2; k <= Latency; k++) begin
      quality_q[k] <= quality_q[k-1];
      quality_clamped_q[k] <= quality_clamped_q[k-1];
    end
  end

  // phase, with the minimum of the channel's bank
  assign amp_min = amp_min_i[tag_q[AmpStage].bank];

  sch_filter_phase u_phase (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_q[AmpStage]),
      .amp_min_i   (amp_min),
      .u_i         (u),
      .v_i         (v),
      .valid_o     (phase_valid),
      .fine_phase_o(fine_phase),
      .phase_o     (phase),
      .clamped_o   (phase_clamped),
      .invalid_o   (phase_invalid)
  );

  always_ff @(posedge clk_i) begin
    phase_q[PhaseStage+1] <= phase;
    phase_clamped_q[PhaseStage+1] <= phase_clamped;
    phase_invalid_q[PhaseStage+1] <= phase_invalid;
    for (int k = PhaseStage + 2; k <= Latency; k++) begin
      phase_q[k] <= phase_q[k-1];
      phase_clamped_q[k] <= phase_clamped_q[k-1];
      phase_invalid_q[k] <= phase_invalid_q[k-1];
    end
  end

  // correction and energy, k1, k2, calib and threshold read as the phase arrives
  always_ff @(posedge clk_i) begin
    amp_q[AmpStage+1] <= u;
    for (int k = AmpStage + 2; k <= PhaseStage; k++) begin
      amp_q[k] <= amp_q[k-1];
    end
  end

  always_comb begin
    coef_misc_rd_o = '0;
    coef_misc_rd_o.valid = valid_q[MiscReadStage];
    coef_misc_rd_o.bank = tag_q[MiscReadStage].bank;
    coef_misc_rd_o.link = tag_q[MiscReadStage].link;
    coef_misc_rd_o.channel = tag_q[MiscReadStage].channel;
  end

  sch_filter_energy u_energy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_q[PhaseStage]),
      .u_i          (amp_q[PhaseStage]),
      .fine_phase_i (fine_phase),
      .k1_i         (coef_misc_i.k1),
      .k2_i         (coef_misc_i.k2),
      .calib_i      (coef_misc_i.calib),
      .threshold_i  (coef_misc_i.threshold),
      .valid_o      (energy_valid),
      .energy_o     (energy),
      .clamped_o    (energy_clamped),
      .raw_request_o(raw_request)
  );

  // result
  always_comb begin
    result_o = '0;
    result_o.link = tag_q[Latency].link;
    result_o.channel = tag_q[Latency].channel;
    result_o.first = tag_q[Latency].first;
    result_o.last = tag_q[Latency].last;
    result_o.window = tag_q[Latency].window;
    result_o.samples = tag_q[Latency].samples;
    result_o.raw_request = raw_request;
    result_o.record.energy = energy;
    result_o.record.phase = phase_q[Latency];
    result_o.record.quality = quality_q[Latency];
    result_o.record.flags.sample_low = tag_q[Latency].sample_low;
    result_o.record.flags.sample_high = tag_q[Latency].sample_high;
    result_o.record.flags.energy_clamped = energy_clamped;
    result_o.record.flags.phase_clamped = phase_clamped_q[Latency];
    result_o.record.flags.quality_clamped = quality_clamped_q[Latency];
    result_o.record.flags.phase_invalid = phase_invalid_q[Latency];
    result_o.record.channel = tag_q[Latency].channel;
  end

  assign result_valid_o = valid_q[Latency];

  // coefficient positions past the largest window are never read
  if (Window < SCH_MAX_WINDOW) begin : g_unused
    logic unused_coef;
    assign unused_coef = ^{
        coef_ab_i.a[SCH_MAX_WINDOW-1:Window],
        coef_ab_i.b[SCH_MAX_WINDOW-1:Window],
        coef_gh_i.g[SCH_MAX_WINDOW-1:Window],
        coef_gh_i.h[SCH_MAX_WINDOW-1:Window]
    };
  end

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_valid_i |-> chan_i.window >= SCH_WIN_W'(SCH_MIN_WINDOW)
                    && chan_i.window <= SCH_WIN_W'(Window));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_valid_i |-> 32'(chan_i.link) < Links && 32'(chan_i.channel) < Channels);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_valid == valid_q[PhaseStage]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) energy_valid == valid_q[Latency]);

  if (SampleW < SCH_MAX_SAMPLE_W) begin : g_sample_check
    for (genvar i = 0; i < SCH_MAX_WINDOW; i++) begin : g_sample
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          chan_valid_i |-> chan_i.samples[i] <= FullScale);
    end
  end

endmodule
