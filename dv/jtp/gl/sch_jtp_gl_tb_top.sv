module sch_jtp_gl_tb_top #(
    parameter int LINKS = 8,
    parameter int TOP_K = 6,
    localparam int unsigned BcidW = 12,
    localparam int unsigned EvidW = 24,
    localparam int unsigned AxiW = 128,
    localparam int unsigned ApbAW = 12,
    localparam int unsigned ApbDW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [LINKS-1:0] link_valid_i,
    input logic [LINKS-1:0][AxiW-1:0] link_data_i,
    input logic [LINKS-1:0] link_error_i,

    input logic strobe_i,
    input logic [BcidW-1:0] strobe_bcid_i,
    input logic [EvidW-1:0] strobe_evid_i,
    input logic accept_i,
    input logic [BcidW-1:0] accept_bcid_i,
    input logic [EvidW-1:0] accept_evid_i,

    output logic rt_valid_o,
    output logic rt_first_o,
    output logic [AxiW-1:0] rt_data_o,
    output logic busy_o,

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

  // the clock is held off and the reset high until the first falling edge, because a simulator
  // without x can otherwise see a rising clock edge on its random start values
  logic started;
  logic clk;
  logic rst_n;

  initial started = 1'b0;

  always @(negedge clk_i) begin
    started <= 1'b1;
  end

  assign clk   = clk_i && started;
  assign rst_n = rst_ni || !started;

  // the netlist of the 8-link build, with its parameters fixed at synthesis
  sch_jtp_build u_top (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .link_valid_i   (link_valid_i),
      .link_data_i    (link_data_i),
      .link_error_i   (link_error_i),
      .strobe_i       (strobe_i),
      .strobe_bcid_i  (strobe_bcid_i),
      .strobe_evid_i  (strobe_evid_i),
      .accept_i       (accept_i),
      .accept_bcid_i  (accept_bcid_i),
      .accept_evid_i  (accept_evid_i),
      .rt_valid_o     (rt_valid_o),
      .rt_first_o     (rt_first_o),
      .rt_data_o      (rt_data_o),
      .busy_o         (busy_o),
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
