module sch_layout_top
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
    localparam int unsigned FrameW = sch_frame_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // front-end links
    input logic [Links-1:0] link_valid_i,
    input logic [Links-1:0][FrameW-1:0] link_data_i,
    input logic [Links-1:0] link_error_i,

    // timing interface
    input logic strobe_i,
    input logic [SCH_BCID_W-1:0] strobe_bcid_i,
    input logic [SCH_EVID_W-1:0] strobe_evid_i,
    input logic accept_i,
    input logic [SCH_BCID_W-1:0] accept_bcid_i,
    input logic [SCH_EVID_W-1:0] accept_evid_i,
    output logic busy_o,
    output logic [Links-1:0] link_busy_o,

    // daq stream
    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [SCH_AXI_W-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o,

    // configuration
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [SCH_APB_AW-1:0] paddr_i,
    input logic [SCH_APB_DW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [SCH_APB_DW-1:0] prdata_o,
    output logic pslverr_o
);

  sch_top #(
      .CFG(Cfg)
  ) u_top (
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
