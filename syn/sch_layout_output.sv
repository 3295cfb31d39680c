module sch_layout_output
  import sch_pkg::*;
#(
    localparam sch_cfg_t Cfg = '{
        links: 4,
        channels: 6,
        max_window: 5,
        sample_width: 10,
        pipelines: 1,
        record_fifo_depth: 64,
        raw_fifo_depth: 64
    },
    localparam int unsigned Links = Cfg.links,
    localparam int unsigned Pipes = Cfg.pipelines
) (
    input logic clk_i,
    input logic rst_ni,
    input logic xing_tick_i,
    input sch_link_ctrl_t [Links-1:0] link_ctrl_i,

    // reservations
    input logic reserve_valid_i,
    input logic [SCH_LINK_W-1:0] reserve_link_i,
    input logic [SCH_SEQ_W-1:0] reserve_seq_i,
    output logic [Links-1:0][SCH_REC_AW:0] rec_free_o,
    output logic [Links-1:0][SCH_REC_AW-1:0] rec_alloc_ptr_o,

    // packer writes
    input sch_rec_wr_t [Pipes-1:0] rec_wr_i,
    input sch_raw_wr_t [Pipes-1:0] raw_wr_i,
    input sch_raw_debit_t [Pipes-1:0] raw_debit_i,
    output logic [Links-1:0][SCH_RAW_BITS_W-1:0] raw_credit_o,
    output logic [Links-1:0][SCH_RAW_AW:0] raw_free_o,
    output logic [Pipes-1:0] commit_valid_o,
    output logic [Pipes-1:0][SCH_LINK_W-1:0] commit_link_o,
    output logic [Pipes-1:0] commit_bank_o,

    // daq stream
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [SCH_AXI_W-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o
);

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
      .link_ctrl_i    (link_ctrl_i),
      .reserve_valid_i(reserve_valid_i),
      .reserve_link_i (reserve_link_i),
      .reserve_seq_i  (reserve_seq_i),
      .rec_free_o     (rec_free_o),
      .rec_alloc_ptr_o(rec_alloc_ptr_o),
      .rec_wr_i       (rec_wr_i),
      .raw_wr_i       (raw_wr_i),
      .raw_debit_i    (raw_debit_i),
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
