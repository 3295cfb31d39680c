module sch_top
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned FrameW = sch_frame_w(CFG)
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

  localparam int unsigned Pipes = CFG.pipelines;
  localparam int unsigned SamplesW = sch_samples_w(CFG);

  logic rst_n;

  // configuration and status
  sch_global_ctrl_t gctrl;
  sch_link_ctrl_t [Links-1:0] link_ctrl;
  logic [Links-1:0] delay_commit;
  logic [Links-1:0] delay_write;
  logic swap_arm;
  sch_sync_status_t sync_status;
  logic [1:0][SCH_AMP_MIN_W-1:0] bank_amp_min;
  sch_global_count_t global_count;
  sch_link_state_t [Links-1:0] link_state;
  sch_link_health_t [Links-1:0] link_health;
  logic [Links-1:0] link_errored;

  // crossing timebase
  logic xing_tick;
  logic [SCH_XING_W-1:0] xing;
  logic [SCH_BCID_W-1:0] xing_bcid;

  // accept queue
  sch_accept_t [SCH_ACCEPT_DEPTH-1:0] queue_entry;
  logic [SCH_ACCEPT_DEPTH-1:0] queue_expired;
  logic [SCH_ACCEPT_DEPTH-1:0][SCH_DELAY_W:0] queue_split;
  logic [SCH_QPTR_W-1:0] queue_wr_ptr;
  logic [Links-1:0][SCH_QPTR_W-1:0] builder_ptr;

  // ring and derandomizer access
  logic [Links-1:0][SCH_XING_W-1:0] written_xing;
  sch_ring_req_t [Links-1:0] ring_req;
  logic [Links-1:0] ring_gnt;
  logic [Links-1:0][SamplesW-1:0] ring_rdata;
  sch_row_status_t [Links-1:0] ring_rstatus;
  sch_derand_req_t [Links-1:0] derand_req;
  logic [Links-1:0][SamplesW-1:0] derand_rdata;
  logic [Links-1:0] event_ready;
  sch_desc_t [Links-1:0] event_desc;
  logic [Links-1:0] event_take;
  logic [Links-1:0] link_busy;
  logic [Links-1:0] link_busy_next;
  logic [3:0] link_busy_level;
  logic [Links-1:0] link_events;

  // scheduling
  logic [Links-1:0][SCH_REC_AW:0] rec_free;
  logic [Links-1:0][SCH_REC_AW-1:0] rec_alloc_ptr;
  logic reserve_valid;
  logic [SCH_LINK_W-1:0] reserve_link;
  logic [SCH_SEQ_W-1:0] reserve_seq;
  logic [Pipes-1:0] feeder_ready;
  logic [Pipes-1:0] grant_valid;
  sch_grant_t [Pipes-1:0] grant;
  logic [Pipes-1:0] feeder_read;
  logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_read_link;
  logic [Pipes-1:0] feeder_done;
  logic [Pipes-1:0][SCH_LINK_W-1:0] feeder_done_link;
  logic [Pipes-1:0] result_done;
  logic [Pipes-1:0][SCH_LINK_W-1:0] result_done_link;
  sch_derand_req_t [Pipes-1:0] feeder_derand_req;

  // pipelines
  logic [Pipes-1:0] pack_event_valid;
  sch_pack_event_t [Pipes-1:0] pack_event;
  logic [Pipes-1:0] chan_valid;
  sch_chan_t [Pipes-1:0] chan;
  logic [Pipes-1:0] result_valid;
  sch_result_t [Pipes-1:0] result;
  sch_coef_rd_t [Pipes-1:0] coef_ab_rd;
  sch_coef_rd_t [Pipes-1:0] coef_gh_rd;
  sch_coef_rd_t [Pipes-1:0] coef_misc_rd;
  sch_coef_ab_t [Pipes-1:0] coef_ab;
  sch_coef_gh_t [Pipes-1:0] coef_gh;
  sch_coef_misc_t [Pipes-1:0] coef_misc;
  sch_coef_cmd_t coef_cmd;
  sch_coef_rec_t coef_cmd_data;
  logic coef_load_valid;
  sch_coef_rec_t coef_load_data;

  // output buffers
  sch_rec_wr_t [Pipes-1:0] rec_wr;
  sch_raw_wr_t [Pipes-1:0] raw_wr;
  sch_raw_debit_t [Pipes-1:0] raw_debit;
  logic [Links-1:0][SCH_RAW_BITS_W-1:0] raw_credit;
  logic [Links-1:0][SCH_RAW_AW:0] raw_free;
  logic [Pipes-1:0] raw_drop_valid;
  logic [Pipes-1:0][SCH_LINK_W-1:0] raw_drop_link;
  logic [Pipes-1:0] commit_valid;
  logic [Pipes-1:0][SCH_LINK_W-1:0] commit_link;
  logic [Pipes-1:0] commit_bank;

  sch_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  sch_regs #(
      .CFG(CFG),
      .global_ctrl_t(sch_global_ctrl_t),
      .link_ctrl_t(sch_link_ctrl_t),
      .coef_cmd_t(sch_coef_cmd_t),
      .coef_rec_t(sch_coef_rec_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .gctrl_o          (gctrl),
      .link_ctrl_o      (link_ctrl),
      .delay_commit_o   (delay_commit),
      .delay_write_o    (delay_write),
      .swap_arm_o       (swap_arm),
      .coef_cmd_o       (coef_cmd),
      .coef_cmd_data_o  (coef_cmd_data),
      .coef_load_valid_i(coef_load_valid),
      .coef_load_data_i (coef_load_data),
      .sync_status_i    (sync_status),
      .link_state_i     (link_state),
      .link_health_i    (link_health),
      .link_busy_i      (link_busy),
      .link_events_i    (link_events),
      .busy_i           (busy_o),
      .xing_tick_i      (xing_tick),
      .global_count_i   (global_count),
      .link_errored_i   (link_errored),
      .commit_valid_i   (commit_valid),
      .commit_link_i    (commit_link),
      .raw_drop_valid_i (raw_drop_valid),
      .raw_drop_link_i  (raw_drop_link)
  );

  sch_trigger_sync #(
      .CFG(CFG),
      .accept_t(sch_accept_t),
      .link_state_t(sch_link_state_t)
  ) u_trigger_sync (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .strobe_i         (strobe_i),
      .strobe_bcid_i    (strobe_bcid_i),
      .strobe_evid_i    (strobe_evid_i),
      .accept_i         (accept_i),
      .accept_bcid_i    (accept_bcid_i),
      .accept_evid_i    (accept_evid_i),
      .gctrl_i          (gctrl),
      .swap_arm_i       (swap_arm),
      .link_state_i     (link_state),
      .link_busy_next_i (link_busy_next),
      .builder_ptr_i    (builder_ptr),
      .commit_valid_i   (commit_valid),
      .commit_bank_i    (commit_bank),
      .xing_tick_o      (xing_tick),
      .xing_o           (xing),
      .xing_bcid_o      (xing_bcid),
      .queue_entry_o    (queue_entry),
      .queue_expired_o  (queue_expired),
      .queue_split_o    (queue_split),
      .queue_wr_ptr_o   (queue_wr_ptr),
      .link_busy_level_o(link_busy_level),
      .busy_o           (busy_o),
      .status_o         (sync_status),
      .count_o          (global_count)
  );

  assign link_busy_o = link_busy;

  // derandomizer reads, routed by link; a link is in one feeder at most
  always_comb begin
    derand_req = '0;
    for (int l = 0; l < Links; l++) begin
      for (int p = 0; p < Pipes; p++) begin
        if (feeder_derand_req[p].valid && feeder_derand_req[p].link == SCH_LINK_W'(l)) begin
          derand_req[l] = feeder_derand_req[p];
        end
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_link
    sch_link_ingress #(
        .CFG(CFG),
        .link_ctrl_t(sch_link_ctrl_t),
        .link_state_t(sch_link_state_t),
        .link_health_t(sch_link_health_t),
        .ring_req_t(sch_ring_req_t),
        .row_status_t(sch_row_status_t)
    ) u_ingress (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .frame_valid_i (link_valid_i[l]),
        .frame_data_i  (link_data_i[l]),
        .frame_error_i (link_error_i[l]),
        .xing_tick_i   (xing_tick),
        .xing_i        (xing),
        .xing_bcid_i   (xing_bcid),
        .orbit_i       (gctrl.orbit),
        .ctrl_i        (link_ctrl[l]),
        .delay_commit_i(delay_commit[l]),
        .delay_write_i (delay_write[l]),
        .state_o       (link_state[l]),
        .health_o      (link_health[l]),
        .errored_o     (link_errored[l]),
        .written_xing_o(written_xing[l]),
        .ring_req_i    (ring_req[l]),
        .ring_gnt_o    (ring_gnt[l]),
        .ring_rdata_o  (ring_rdata[l]),
        .ring_rstatus_o(ring_rstatus[l])
    );

    sch_event_builder #(
        .CFG(CFG),
        .LINK(l),
        .accept_t(sch_accept_t),
        .desc_t(sch_desc_t),
        .ring_req_t(sch_ring_req_t),
        .row_status_t(sch_row_status_t),
        .derand_req_t(sch_derand_req_t)
    ) u_builder (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .queue_entry_i  (queue_entry),
        .queue_expired_i(queue_expired),
        .queue_split_i  (queue_split),
        .delay_i        (link_ctrl[l].delay),
        .queue_wr_ptr_i (queue_wr_ptr),
        .rd_ptr_o       (builder_ptr[l]),
        .written_xing_i (written_xing[l]),
        .ring_req_o     (ring_req[l]),
        .ring_gnt_i     (ring_gnt[l]),
        .ring_rdata_i   (ring_rdata[l]),
        .ring_rstatus_i (ring_rstatus[l]),
        .derand_req_i   (derand_req[l]),
        .derand_rdata_o (derand_rdata[l]),
        .event_ready_o  (event_ready[l]),
        .event_desc_o   (event_desc[l]),
        .event_take_i   (event_take[l]),
        .busy_level_i   (link_busy_level),
        .busy_o         (link_busy[l]),
        .busy_next_o    (link_busy_next[l]),
        .events_o       (link_events[l])
    );
  end

  sch_scheduler #(
      .CFG(CFG),
      .desc_t(sch_desc_t),
      .grant_t(sch_grant_t)
  ) u_scheduler (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .event_ready_i     (event_ready),
      .event_desc_i      (event_desc),
      .event_take_o      (event_take),
      .link_state_i      (link_state),
      .link_ctrl_i       (link_ctrl),
      .rec_free_i        (rec_free),
      .rec_alloc_ptr_i   (rec_alloc_ptr),
      .reserve_valid_o   (reserve_valid),
      .reserve_link_o    (reserve_link),
      .reserve_seq_o     (reserve_seq),
      .feeder_ready_i    (feeder_ready),
      .grant_valid_o     (grant_valid),
      .grant_o           (grant),
      .feeder_read_i     (feeder_read),
      .feeder_read_link_i(feeder_read_link),
      .feeder_done_i     (feeder_done),
      .feeder_done_link_i(feeder_done_link),
      .result_done_i     (result_done),
      .result_done_link_i(result_done_link)
  );

  sch_coef_store #(
      .CFG(CFG),
      .coef_cmd_t(sch_coef_cmd_t),
      .coef_rec_t(sch_coef_rec_t),
      .coef_rd_t(sch_coef_rd_t),
      .coef_ab_t(sch_coef_ab_t),
      .coef_gh_t(sch_coef_gh_t),
      .coef_misc_t(sch_coef_misc_t)
  ) u_coef_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .bank_idle_i (sync_status.bank_idle),
      .amp_min_i   (gctrl.amp_min),
      .amp_min_o   (bank_amp_min),
      .cmd_i       (coef_cmd),
      .cmd_data_i  (coef_cmd_data),
      .load_valid_o(coef_load_valid),
      .load_data_o (coef_load_data),
      .ab_rd_i     (coef_ab_rd),
      .ab_o        (coef_ab),
      .gh_rd_i     (coef_gh_rd),
      .gh_o        (coef_gh),
      .misc_rd_i   (coef_misc_rd),
      .misc_o      (coef_misc)
  );

  for (genvar p = 0; p < Pipes; p++) begin : g_pipe
    assign feeder_read[p] = feeder_derand_req[p].valid && feeder_derand_req[p].pop;
    assign feeder_read_link[p] = feeder_derand_req[p].link;
    assign result_done[p] = result_valid[p] && result[p].last;
    assign result_done_link[p] = result[p].link;

    sch_feeder #(
        .CFG(CFG),
        .grant_t(sch_grant_t),
        .derand_req_t(sch_derand_req_t),
        .pack_event_t(sch_pack_event_t),
        .chan_t(sch_chan_t)
    ) u_feeder (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .grant_valid_i     (grant_valid[p]),
        .grant_i           (grant[p]),
        .ready_o           (feeder_ready[p]),
        .derand_req_o      (feeder_derand_req[p]),
        .derand_rdata_i    (derand_rdata),
        .pack_event_valid_o(pack_event_valid[p]),
        .pack_event_o      (pack_event[p]),
        .chan_valid_o      (chan_valid[p]),
        .chan_o            (chan[p]),
        .done_o            (feeder_done[p]),
        .done_link_o       (feeder_done_link[p])
    );

    sch_filter_pipe #(
        .CFG(CFG),
        .chan_t(sch_chan_t),
        .result_t(sch_result_t),
        .coef_rd_t(sch_coef_rd_t),
        .coef_ab_t(sch_coef_ab_t),
        .coef_gh_t(sch_coef_gh_t),
        .coef_misc_t(sch_coef_misc_t)
    ) u_filter (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .amp_min_i     (bank_amp_min),
        .chan_valid_i  (chan_valid[p]),
        .chan_i        (chan[p]),
        .coef_ab_rd_o  (coef_ab_rd[p]),
        .coef_ab_i     (coef_ab[p]),
        .coef_gh_rd_o  (coef_gh_rd[p]),
        .coef_gh_i     (coef_gh[p]),
        .coef_misc_rd_o(coef_misc_rd[p]),
        .coef_misc_i   (coef_misc[p]),
        .result_valid_o(result_valid[p]),
        .result_o      (result[p])
    );

    sch_packer #(
        .CFG(CFG),
        .pack_event_t(sch_pack_event_t),
        .result_t(sch_result_t),
        .rec_wr_t(sch_rec_wr_t),
        .raw_wr_t(sch_raw_wr_t),
        .raw_debit_t(sch_raw_debit_t)
    ) u_packer (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .event_valid_i   (pack_event_valid[p]),
        .event_i         (pack_event[p]),
        .result_valid_i  (result_valid[p]),
        .result_i        (result[p]),
        .raw_credit_i    (raw_credit),
        .raw_free_i      (raw_free),
        .raw_debit_o     (raw_debit[p]),
        .raw_drop_valid_o(raw_drop_valid[p]),
        .raw_drop_link_o (raw_drop_link[p]),
        .rec_wr_o        (rec_wr[p]),
        .raw_wr_o        (raw_wr[p])
    );
  end

  sch_out_arbiter #(
      .CFG(CFG),
      .link_ctrl_t(sch_link_ctrl_t),
      .rec_wr_t(sch_rec_wr_t),
      .raw_wr_t(sch_raw_wr_t),
      .raw_debit_t(sch_raw_debit_t)
  ) u_out_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .xing_tick_i    (xing_tick),
      .link_ctrl_i    (link_ctrl),
      .reserve_valid_i(reserve_valid),
      .reserve_link_i (reserve_link),
      .reserve_seq_i  (reserve_seq),
      .rec_free_o     (rec_free),
      .rec_alloc_ptr_o(rec_alloc_ptr),
      .rec_wr_i       (rec_wr),
      .raw_wr_i       (raw_wr),
      .raw_debit_i    (raw_debit),
      .raw_credit_o   (raw_credit),
      .raw_free_o     (raw_free),
      .commit_valid_o (commit_valid),
      .commit_link_o  (commit_link),
      .commit_bank_o  (commit_bank),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o)
  );

  // a link is read by one feeder at most
  logic [Links-1:0][Pipes-1:0] derand_claim;

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      for (int p = 0; p < Pipes; p++) begin
        derand_claim[l][p] = feeder_derand_req[p].valid &&
                             feeder_derand_req[p].link == SCH_LINK_W'(l);
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_claim_check
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(derand_claim[l]));
  end

  // a link has channels in one pipeline at most
  localparam int unsigned FlightW = 8;

  logic [Links-1:0][Pipes-1:0][FlightW-1:0] chan_in_flight;
  logic [Links-1:0][Pipes-1:0] link_in_pipe;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      chan_in_flight <= '0;
    end else begin
      for (int l = 0; l < Links; l++) begin
        for (int p = 0; p < Pipes; p++) begin
          chan_in_flight[l][p] <= chan_in_flight[l][p]
              + FlightW'(chan_valid[p] && chan[p].link == SCH_LINK_W'(l))
              - FlightW'(result_valid[p] && result[p].link == SCH_LINK_W'(l));
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      for (int p = 0; p < Pipes; p++) begin
        link_in_pipe[l][p] = chan_in_flight[l][p] != '0;
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_pipe_check
    assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(link_in_pipe[l]));
    for (genvar p = 0; p < Pipes; p++) begin : g_flight
      assert property (@(posedge clk_i) disable iff (!rst_n)
                       result_valid[p] && result[p].link == SCH_LINK_W'(l) |->
                       chan_in_flight[l][p] != '0);
      assert property (@(posedge clk_i) disable iff (!rst_n) chan_in_flight[l][p] != '1);
    end
  end

  // one writer a link and cycle
  for (genvar p = 0; p < Pipes; p++) begin : g_writer_check
    for (genvar q = p + 1; q < Pipes; q++) begin : g_other
      assert property (@(posedge clk_i) disable iff (!rst_n)
                       !(rec_wr[p].valid && rec_wr[q].valid && rec_wr[p].link == rec_wr[q].link));
      assert property (@(posedge clk_i) disable iff (!rst_n)
                       !(raw_wr[p].valid && raw_wr[q].valid && raw_wr[p].link == raw_wr[q].link));
    end
  end

  // A count is seen by the idle state one cycle later, so a bank with events in flight keeps its
  // minimum from two cycles on.
  for (genvar b = 0; b < 2; b++) begin : g_amp_min_check
    assert property (@(posedge clk_i) disable iff (!rst_n)
                     sync_status.bank_count[b] != '0 |-> ##2 $stable(
        bank_amp_min[b]
    ));
  end

  assert property (@(posedge clk_i) disable iff (!rst_n)
                   m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o &&
                   $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tlast_o
  ));

endmodule
