module sch_filter_tb
  import sch_pkg::*;
#(
    parameter int LINKS = 16,
    parameter int CHANNELS = 12,
    parameter int MAX_WINDOW = 9,
    parameter int SAMPLE_W = 10,
    parameter int PIPES = 2,
    parameter int REC_DEPTH = 32,
    parameter int RAW_DEPTH = 32,
    localparam sch_cfg_t Cfg = '{
        links: LINKS,
        channels: CHANNELS,
        max_window: MAX_WINDOW,
        sample_width: SAMPLE_W,
        pipelines: PIPES,
        record_fifo_depth: REC_DEPTH,
        raw_fifo_depth: RAW_DEPTH
    }
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0][SCH_AMP_MIN_W-1:0] amp_min_i,

    input logic chan_valid_i,
    input sch_chan_t chan_i,

    output sch_coef_rd_t   coef_ab_rd_o,
    input  sch_coef_ab_t   coef_ab_i,
    output sch_coef_rd_t   coef_gh_rd_o,
    input  sch_coef_gh_t   coef_gh_i,
    output sch_coef_rd_t   coef_misc_rd_o,
    input  sch_coef_misc_t coef_misc_i,

    output logic result_valid_o,
    output sch_result_t result_o
);

  // hold the pipeline in reset until the first falling clock edge, because Verilator can see a
  // rising edge in its first evaluation while the reset input still holds a random value
  logic hold;

  initial hold = 1'b1;

  always @(negedge clk_i) hold <= 1'b0;

  sch_filter_pipe #(
      .CFG(Cfg)
  ) u_pipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni && !hold),
      .amp_min_i     (amp_min_i),
      .chan_valid_i  (chan_valid_i),
      .chan_i        (chan_i),
      .coef_ab_rd_o  (coef_ab_rd_o),
      .coef_ab_i     (coef_ab_i),
      .coef_gh_rd_o  (coef_gh_rd_o),
      .coef_gh_i     (coef_gh_i),
      .coef_misc_rd_o(coef_misc_rd_o),
      .coef_misc_i   (coef_misc_i),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

endmodule
