module sch_output_tb
  import sch_pkg::*;
#(
    parameter int LINKS = 16,
    parameter int CHANNELS = 12,
    parameter int MAX_WINDOW = 9,
    parameter int SAMPLE_W = 12,
    parameter int PIPES = 2,
    parameter int REC_DEPTH = 64,
    parameter int RAW_DEPTH = 64,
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
    input logic xing_tick_i,
    input logic [LINKS-1:0][7:0] raw_rate_i,
    input logic [LINKS-1:0][15:0] raw_burst_i,

    // scheduler side
    input logic reserve_valid_i,
    input logic [SCH_LINK_W-1:0] reserve_link_i,
    input logic [SCH_SEQ_W-1:0] reserve_seq_i,
    output logic [LINKS-1:0][SCH_REC_AW:0] rec_free_o,
    output logic [LINKS-1:0][SCH_REC_AW-1:0] rec_alloc_ptr_o,

    // pipeline side
    input logic [PIPES-1:0] event_valid_i,
    input sch_pack_event_t [PIPES-1:0] event_i,
    input logic [PIPES-1:0] result_valid_i,
    input sch_result_t [PIPES-1:0] result_i,

    // observation
    output logic [LINKS-1:0][SCH_RAW_BITS_W-1:0] raw_credit_o,
    output logic [LINKS-1:0][SCH_RAW_AW:0] raw_free_o,
    output logic [PIPES-1:0] raw_drop_valid_o,
    output logic [PIPES-1:0][SCH_LINK_W-1:0] raw_drop_link_o,
    output logic [PIPES-1:0] commit_valid_o,
    output logic [PIPES-1:0][SCH_LINK_W-1:0] commit_link_o,
    output logic [PIPES-1:0] commit_bank_o,

    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [SCH_AXI_W-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o
);

  sch_link_ctrl_t [LINKS-1:0] link_ctrl;
  sch_rec_wr_t [PIPES-1:0] rec_wr;
  sch_raw_wr_t [PIPES-1:0] raw_wr;
  sch_raw_debit_t [PIPES-1:0] raw_debit;

  always_comb begin
    for (int l = 0; l < LINKS; l++) begin
      link_ctrl[l] = '0;
      link_ctrl[l].raw_rate = raw_rate_i[l];
      link_ctrl[l].raw_burst = raw_burst_i[l];
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    sch_packer #(
        .CFG(Cfg),
        .pack_event_t(sch_pack_event_t),
        .result_t(sch_result_t),
        .rec_wr_t(sch_rec_wr_t),
        .raw_wr_t(sch_raw_wr_t),
        .raw_debit_t(sch_raw_debit_t)
    ) u_packer (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .event_valid_i   (event_valid_i[p]),
        .event_i         (event_i[p]),
        .result_valid_i  (result_valid_i[p]),
        .result_i        (result_i[p]),
        .raw_credit_i    (raw_credit_o),
        .raw_free_i      (raw_free_o),
        .raw_debit_o     (raw_debit[p]),
        .raw_drop_valid_o(raw_drop_valid_o[p]),
        .raw_drop_link_o (raw_drop_link_o[p]),
        .rec_wr_o        (rec_wr[p]),
        .raw_wr_o        (raw_wr[p])
    );
  end

  sch_out_arbiter #(
      .CFG(Cfg),
      .link_ctrl_t(sch_link_ctrl_t),
      .rec_wr_t(sch_rec_wr_t),
      .raw_wr_t(sch_raw_wr_t),
      .raw_debit_t(sch_raw_debit_t)
  ) u_out_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .xing_tick_i    (xing_tick_i),
      .link_ctrl_i    (link_ctrl),
      .reserve_valid_i(reserve_valid_i),
      .reserve_link_i (reserve_link_i),
      .reserve_seq_i  (reserve_seq_i),
      .rec_free_o     (rec_free_o),
      .rec_alloc_ptr_o(rec_alloc_ptr_o),
      .rec_wr_i       (rec_wr),
      .raw_wr_i       (raw_wr),
      .raw_debit_i    (raw_debit),
      .raw_credit_o   (raw_credit_o),
      .raw_free_o     (raw_free_o),
      .commit_valid_o (commit_valid_o),
      .commit_link_o  (commit_link_o),
      .commit_bank_o  (commit_bank_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

endmodule
