module sch_gl_tb_top #(
    parameter int LINKS = 4,
    parameter int CHANNELS = 6,
    parameter int MAX_WINDOW = 5,
    parameter int SAMPLE_W = 10,
    parameter int PIPES = 1,
    parameter int REC_DEPTH = 64,
    parameter int RAW_DEPTH = 64,
    localparam int unsigned BcidW = 12,
    localparam int unsigned EvidW = 24,
    localparam int unsigned AxiW = 128,
    localparam int unsigned ApbAW = 12,
    localparam int unsigned ApbDW = 32,
    localparam int unsigned FrameW = CHANNELS * SAMPLE_W + 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [LINKS-1:0] link_valid_i,
    input logic [LINKS-1:0][FrameW-1:0] link_data_i,
    input logic [LINKS-1:0] link_error_i,

    input logic strobe_i,
    input logic [BcidW-1:0] strobe_bcid_i,
    input logic [EvidW-1:0] strobe_evid_i,
    input logic accept_i,
    input logic [BcidW-1:0] accept_bcid_i,
    input logic [EvidW-1:0] accept_evid_i,
    output logic busy_o,
    output logic [LINKS-1:0] link_busy_o,

    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [AxiW-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o,

    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAW-1:0] paddr_i,
    input logic [ApbDW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [ApbDW-1:0] prdata_o,
    output logic pslverr_o
);

  sch_layout_top u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_valid_i   (link_valid_i),
      .link_data_i    (link_data_i),
      .link_error_i   (link_error_i),
      .strobe_i       (strobe_i),
      .strobe_bcid_i  (strobe_bcid_i),
      .strobe_evid_i  (strobe_evid_i),
      .accept_i       (accept_i),
      .accept_bcid_i  (accept_bcid_i),
      .accept_evid_i  (accept_evid_i),
      .busy_o         (busy_o),
      .link_busy_o    (link_busy_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o)
  );

endmodule
