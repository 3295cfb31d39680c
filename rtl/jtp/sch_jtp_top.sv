module sch_jtp_top
  import sch_jtp_pkg::*;
#(
    parameter  sch_jtp_cfg_t CFG   = JTP_CFG_DEFAULT,
    localparam int unsigned  Links = CFG.links
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Links-1:0] link_valid_i,
    input logic [Links-1:0][JTP_AXI_W-1:0] link_data_i,
    input logic [Links-1:0] link_error_i,

    input logic strobe_i,
    input logic [JTP_BCID_W-1:0] strobe_bcid_i,
    input logic [JTP_EVID_W-1:0] strobe_evid_i,
    input logic accept_i,
    input logic [JTP_BCID_W-1:0] accept_bcid_i,
    input logic [JTP_EVID_W-1:0] accept_evid_i,

    output logic rt_valid_o,
    output logic rt_first_o,
    output logic [JTP_AXI_W-1:0] rt_data_o,
    output logic busy_o,

    output logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    output logic [JTP_AXI_W-1:0] m_axis_tdata_o,
    output logic m_axis_tlast_o,

    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [JTP_APB_AW-1:0] paddr_i,
    input logic [JTP_APB_DW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [JTP_APB_DW-1:0] prdata_o,
    output logic pslverr_o
);

  logic rst_n;

  // configuration
  sch_jtp_global_ctrl_t global_ctrl;
  sch_jtp_link_ctrl_t [Links-1:0] link_ctrl;
  logic [Links-1:0] delay_write;
  sch_jtp_bank_t [1:0] banks;
  sch_jtp_tower_table_t [1:0] tables;

  // timing
  logic strobe;
  logic [JTP_XING_W-1:0] crossing;
  logic [JTP_BCID_W-1:0] crossing_bcid;
  sch_jtp_sched_t sched;
  sch_jtp_close_t close;
  logic active_bank;
  logic swap_taken;
  logic [JTP_QCOUNT_W-1:0] queue_count;
  logic head_valid;
  sch_jtp_accept_t head;
  logic head_pop;

  // links
  sch_jtp_link_state_t [Links-1:0] link_state;
  sch_jtp_link_events_t [Links-1:0] link_events;
  sch_jtp_row_t [Links-1:0] proc_rows;
  sch_jtp_ring_req_t [Links-1:0] ring_req;
  logic [Links-1:0] ring_grant;
  sch_jtp_row_t [Links-1:0] ring_rows;

  // processing
  sch_jtp_columns_t columns;
  sch_jtp_candidates_t candidates;
  sch_jtp_result_t result;

  // record ring and readout
  sch_jtp_written_t written;
  sch_jtp_ring_req_t record_req;
  logic record_grant;
  logic [JTP_RECORD_W-1:0] record_data;

  // counter events
  sch_jtp_events_t timing_events;
  sch_jtp_events_t record_events;
  sch_jtp_events_t readout_events;
  sch_jtp_events_t events;

  assign events = timing_events | record_events | readout_events;

  sch_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  sch_jtp_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .pready_o     (pready_o),
      .prdata_o     (prdata_o),
      .pslverr_o    (pslverr_o),
      .global_ctrl_o(global_ctrl),
      .link_ctrl_o  (link_ctrl),
      .delay_write_o(delay_write),
      .banks_o      (banks),
      .tables_o     (tables),
      .link_state_i (link_state),
      .active_bank_i(active_bank),
      .swap_taken_i (swap_taken),
      .busy_i       (busy_o),
      .queue_count_i(queue_count),
      .events_i     (events),
      .link_events_i(link_events)
  );

  sch_jtp_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .strobe_i       (strobe_i),
      .strobe_bcid_i  (strobe_bcid_i),
      .strobe_evid_i  (strobe_evid_i),
      .accept_i       (accept_i),
      .accept_bcid_i  (accept_bcid_i),
      .accept_evid_i  (accept_evid_i),
      .ctrl_i         (global_ctrl),
      .strobe_o       (strobe),
      .crossing_o     (crossing),
      .crossing_bcid_o(crossing_bcid),
      .sched_o        (sched),
      .close_o        (close),
      .active_bank_o  (active_bank),
      .swap_taken_o   (swap_taken),
      .busy_o         (busy_o),
      .queue_count_o  (queue_count),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .head_pop_i     (head_pop),
      .events_o       (timing_events)
  );

  for (genvar l = 0; l < Links; l++) begin : g_link
    sch_jtp_link_ingress #(
        .LINK(l)
    ) u_ingress (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .frame_valid_i  (link_valid_i[l]),
        .frame_data_i   (link_data_i[l]),
        .frame_error_i  (link_error_i[l]),
        .ctrl_i         (link_ctrl[l]),
        .delay_write_i  (delay_write[l]),
        .orbit_i        (global_ctrl.orbit),
        .align_i        (global_ctrl.align),
        .strobe_i       (strobe),
        .crossing_i     (crossing),
        .crossing_bcid_i(crossing_bcid),
        .sched_i        (sched),
        .proc_row_o     (proc_rows[l]),
        .ring_req_i     (ring_req[l]),
        .ring_grant_o   (ring_grant[l]),
        .ring_row_o     (ring_rows[l]),
        .state_o        (link_state[l]),
        .events_o       (link_events[l])
    );
  end

  sch_jtp_tower_prep #(
      .CFG(CFG)
  ) u_prep (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .sched_i     (sched),
      .rows_i      (proc_rows),
      .link_state_i(link_state),
      .tables_i    (tables),
      .columns_o   (columns)
  );

  sch_jtp_window #(
      .CFG(CFG)
  ) u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .columns_i   (columns),
      .banks_i     (banks),
      .candidates_o(candidates)
  );

  sch_jtp_sorter #(
      .CFG(CFG)
  ) u_sorter (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .candidates_i(candidates),
      .banks_i     (banks),
      .result_o    (result)
  );

  sch_jtp_record #(
      .CFG(CFG)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .result_i      (result),
      .close_i       (close),
      .rt_valid_o    (rt_valid_o),
      .rt_first_o    (rt_first_o),
      .rt_data_o     (rt_data_o),
      .written_o     (written),
      .record_req_i  (record_req),
      .record_grant_o(record_grant),
      .record_data_o (record_data),
      .events_o      (record_events)
  );

  sch_jtp_readout #(
      .CFG(CFG)
  ) u_readout (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .strobe_i       (strobe),
      .crossing_i     (crossing),
      .head_valid_i   (head_valid),
      .head_i         (head),
      .head_pop_o     (head_pop),
      .written_i      (written),
      .record_req_o   (record_req),
      .record_grant_i (record_grant),
      .record_data_i  (record_data),
      .ring_req_o     (ring_req),
      .ring_grant_i   (ring_grant),
      .ring_row_i     (ring_rows),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .events_o       (readout_events)
  );

  // assertions
  initial begin
    assert (Links >= 8 && Links <= JTP_MAX_LINKS && Links % 2 == 0);
    assert (CFG.top_k >= 4 && CFG.top_k <= JTP_MAX_TOP_K);
  end

  assert property (@(posedge clk_i) disable iff (!rst_n)
                   m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   m_axis_tvalid_o && !m_axis_tready_i |=> $stable(
      m_axis_tdata_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   m_axis_tvalid_o && !m_axis_tready_i |=> $stable(
      m_axis_tlast_o
  ));

  // a readout ring read must find the accepted crossing's row, so the crossing open at the grant
  // is less than the ring's depth past it. the readout takes one entry at a time and makes no
  // read once the entry has expired
  logic [JTP_XING_W-1:0] read_crossing;
  logic [JTP_XING_W-1:0] read_age;
  logic [Links-1:0] ring_read;
  logic record_read;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      read_crossing <= '0;
    end else if (head_pop) begin
      read_crossing <= head.crossing;
    end
  end

  assign read_age = crossing - read_crossing;

  for (genvar l = 0; l < Links; l++) begin : g_read_check
    assign ring_read[l] = ring_req[l].valid && ring_grant[l];
  end

  assign record_read = record_req.valid && record_grant;

  assert property (@(posedge clk_i) disable iff (!rst_n)
                   ring_read != '0 |-> 32'(read_age) < JTP_RING_DEPTH);
  assert property (@(posedge clk_i) disable iff (!rst_n)
                   ring_read != '0 || record_read |-> 32'(read_age) < JTP_EXPIRE_AGE);

  // no crossing sees a bank change, from its first column pair to the sorter's last threshold
  // test, which the bank drain after a swap must cover
  localparam int unsigned BankUseCycles = Links / 2 + 8;
  localparam int unsigned BankUseW = $clog2(BankUseCycles + 1);

  logic [1:0][BankUseW-1:0] bank_use;

  for (genvar b = 0; b < 2; b++) begin : g_bank_use
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        bank_use[b] <= '0;
      end else if (sched.valid && sched.first && sched.bank == 1'(b)) begin
        bank_use[b] <= BankUseW'(BankUseCycles);
      end else if (bank_use[b] != '0) begin
        bank_use[b] <= bank_use[b] - 1'b1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_n) bank_use[b] != '0 |=> $stable(
        banks[b]
    ) && $stable(
        tables[b]
    ));
  end

endmodule
