module sch_out_arbiter_dut_formal
  import sch_pkg::*;
  import sch_formal_pkg::*;
#(
    localparam int unsigned Links = SCH_FORMAL_CFG.links,
    localparam int unsigned Pipes = SCH_FORMAL_CFG.pipelines,
    localparam int unsigned RecAW = $clog2(SCH_FORMAL_CFG.record_fifo_depth),
    localparam int unsigned LeftW = $clog2(sch_fragment_rec_words(SCH_FORMAL_CFG) + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_valid_i,
    input logic [SCH_LINK_W-1:0] reserve_link_i,
    input logic [SCH_SEQ_W-1:0] reserve_seq_i,
    output logic [Links-1:0][SCH_REC_AW:0] rec_free_o,
    input sch_rec_wr_t [Pipes-1:0] rec_wr_i,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [Links-1:0][RecAW:0] alloc_ptr_o,
    output logic [Links-1:0][RecAW:0] commit_ptr_o,
    output logic [Links-1:0][RecAW:0] start_ptr_o,
    output logic [Links-1:0][RecAW:0] rec_rd_ptr_o,
    output logic [Links-1:0] ready_o,
    output logic [Links-1:0][SCH_SEQ_W-1:0] head_seq_o,
    output logic active_o,
    output logic [SCH_LINK_W-1:0] cur_link_o,
    output logic [LeftW-1:0] rec_left_o,
    output logic advance_o,
    output logic pick_valid_o,
    output logic [SCH_LINK_W-1:0] pick_link_o
);

  sch_link_ctrl_t [Links-1:0] link_ctrl;
  sch_raw_wr_t [Pipes-1:0] raw_wr;
  sch_raw_debit_t [Pipes-1:0] raw_debit;

  assign link_ctrl = '0;
  assign raw_wr = '0;
  assign raw_debit = '0;

  // outputs that the proof does not look at
  /* verilator lint_off PINCONNECTEMPTY */
  sch_out_arbiter #(
      .CFG(SCH_FORMAL_CFG)
  ) u_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .xing_tick_i    (1'b0),
      .link_ctrl_i    (link_ctrl),
      .reserve_valid_i(reserve_valid_i),
      .reserve_link_i (reserve_link_i),
      .reserve_seq_i  (reserve_seq_i),
      .rec_free_o     (rec_free_o),
      .rec_alloc_ptr_o(),
      .rec_wr_i       (rec_wr_i),
      .raw_wr_i       (raw_wr),
      .raw_debit_i    (raw_debit),
      .raw_credit_o   (),
      .raw_free_o     (),
      .commit_valid_o (),
      .commit_link_o  (),
      .commit_bank_o  (),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (),
      .m_axis_tlast_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // internal state for the proof
  for (genvar l = 0; l < Links; l++) begin : g_link
    assign alloc_ptr_o[l]  = u_arbiter.g_link[l].u_buffer.alloc_ptr;
    assign commit_ptr_o[l] = u_arbiter.g_link[l].u_buffer.commit_ptr;
    assign start_ptr_o[l]  = u_arbiter.g_link[l].u_buffer.start_ptr;
    assign rec_rd_ptr_o[l] = u_arbiter.g_link[l].u_buffer.rec_rd_ptr;
  end

  assign ready_o      = u_arbiter.ready;
  assign head_seq_o   = u_arbiter.head_seq;
  assign active_o     = u_arbiter.active;
  assign cur_link_o   = u_arbiter.cur_link;
  assign rec_left_o   = u_arbiter.rec_left;
  assign advance_o    = u_arbiter.advance;
  assign pick_valid_o = u_arbiter.pick_valid_q;
  assign pick_link_o  = u_arbiter.pick_link_q;

endmodule
