module sch_jtp_readout_dut_formal
  import sch_jtp_pkg::*;
  import sch_jtp_formal_pkg::*;
#(
    localparam sch_jtp_cfg_t Cfg   = JTP_FORMAL_READOUT_CFG,
    localparam int unsigned  Links = Cfg.links,
    localparam int unsigned  Depth = Cfg.out_fifo_depth,
    localparam int unsigned  PtrW  = $clog2(Depth) + 1,
    localparam int unsigned  LinkW = $clog2(Links)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic strobe_i,
    input logic [JTP_XING_W-1:0] crossing_i,
    input logic head_valid_i,
    input sch_jtp_accept_t head_i,
    output logic head_pop_o,
    input sch_jtp_written_t written_i,
    output sch_jtp_ring_req_t record_req_o,
    input logic record_grant_i,
    input logic [JTP_RECORD_W-1:0] record_data_i,
    output sch_jtp_ring_req_t [Links-1:0] ring_req_o,
    input logic [Links-1:0] ring_grant_i,
    input sch_jtp_row_t [Links-1:0] ring_row_i,
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [JTP_AXI_W-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o,
    output logic wr_valid_o,
    output logic wr_last_o,
    output logic [JTP_AXI_W-1:0] wr_data_o,
    output logic [PtrW-1:0] wr_ptr_o,
    output logic [PtrW-1:0] alloc_ptr_o,
    output logic [PtrW-1:0] commit_ptr_o,
    output logic [PtrW-1:0] rd_ptr_o,
    output logic [PtrW-1:0] frag_start_o,
    output logic abort_o,
    output logic read_valid_o,
    output logic skid_full_o,
    output logic [2:0] state_o,
    output logic [JTP_WORDS_W-1:0] frag_words_o,
    output logic frag_expired_o,
    output logic frag_towers_o,
    output logic [1:0] word_index_o,
    output logic [LinkW-1:0] link_o,
    output logic tower_arrives_o,
    output logic [LinkW-1:0] arrive_link_o,
    output logic [1:0] skid_count_o,
    output logic [1:0] skid_wr_ptr_o,
    output logic [1:0] skid_rd_ptr_o,
    output logic [2:0] skid_last_o,
    output logic [2:0][JTP_AXI_W-1:0] skid_data_o,
    output logic [Depth-1:0][JTP_AXI_W-1:0] mem_o,
    output logic [JTP_AXI_W-1:0] read_data_o,
    output logic [JTP_WORDS_W-1:0] words_left_o
);

  sch_jtp_readout #(
      .CFG(Cfg)
  ) u_readout (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .strobe_i       (strobe_i),
      .crossing_i     (crossing_i),
      .head_valid_i   (head_valid_i),
      .head_i         (head_i),
      .head_pop_o     (head_pop_o),
      .written_i      (written_i),
      .record_req_o   (record_req_o),
      .record_grant_i (record_grant_i),
      .record_data_i  (record_data_i),
      .ring_req_o     (ring_req_o),
      .ring_grant_i   (ring_grant_i),
      .ring_row_i     (ring_row_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .events_o       ()
  );

  // internal state for the proof
  assign wr_valid_o      = u_readout.wr_valid;
  assign wr_last_o       = u_readout.wr_last;
  assign wr_data_o       = u_readout.wr_data;
  assign wr_ptr_o        = u_readout.wr_ptr;
  assign alloc_ptr_o     = u_readout.alloc_ptr;
  assign commit_ptr_o    = u_readout.commit_ptr;
  assign rd_ptr_o        = u_readout.rd_ptr;
  assign frag_start_o    = u_readout.frag_start;
  assign abort_o         = u_readout.abort;
  assign read_valid_o    = u_readout.read_valid;
  assign skid_full_o     = u_readout.skid_full;
  assign state_o         = u_readout.state;
  assign frag_words_o    = u_readout.frag_words;
  assign frag_expired_o  = u_readout.frag.expired;
  assign frag_towers_o   = u_readout.frag.towers;
  assign word_index_o    = u_readout.word_index;
  assign link_o          = u_readout.link;
  assign tower_arrives_o = u_readout.tower_arrives;
  assign skid_count_o    = u_readout.u_skid.count;
  assign skid_wr_ptr_o   = u_readout.u_skid.wr_ptr;
  assign skid_rd_ptr_o   = u_readout.u_skid.rd_ptr;
  assign read_data_o     = u_readout.read_data;
  assign arrive_link_o   = u_readout.arrive_link;
  assign words_left_o    = u_readout.words_left;

  for (genvar i = 0; i < 3; i++) begin : g_skid
    assign skid_last_o[i] = u_readout.u_skid.mem[i].last;
    assign skid_data_o[i] = u_readout.u_skid.mem[i].data;
  end

  for (genvar i = 0; i < Depth; i++) begin : g_word
    assign mem_o[i] = u_readout.u_fifo_ram.g_flops.mem[i];
  end

endmodule
