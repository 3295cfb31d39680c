module sch_feeder
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type grant_t = sch_grant_t,
    parameter type derand_req_t = sch_derand_req_t,
    parameter type pack_event_t = sch_pack_event_t,
    parameter type chan_t = sch_chan_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned SamplesW = sch_samples_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // scheduler
    input  logic   grant_valid_i,
    input  grant_t grant_i,
    output logic   ready_o,

    // derandomizer rows
    output derand_req_t derand_req_o,
    input logic [Links-1:0][SamplesW-1:0] derand_rdata_i,

    // pipeline and packer
    output logic pack_event_valid_o,
    output pack_event_t pack_event_o,
    output logic chan_valid_o,
    output chan_t chan_o,
    output logic done_o,
    output logic [SCH_LINK_W-1:0] done_link_o
);

  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned MaxWindow = CFG.max_window;
  localparam int unsigned SampleW = CFG.sample_width;
  localparam int unsigned LeftW = SCH_CHAN_W + 1;

  // the next event's first row is requested this many channels before the send buffer empties,
  // and it lands in the load buffer two cycles later, on the edge that copies the previous event
  localparam logic [LeftW-1:0] StartLead = LeftW'(3);

  // ready rises this many channels before the load buffer frees, to cover the scheduler's pick
  // and grant registers and one lost arbitration, so that W = C streams without a gap
  localparam logic [LeftW-1:0] ReadyLead = LeftW'(8);

  typedef enum logic [1:0] {
    PendEmpty,
    PendWait,
    PendLoad
  } pend_state_e;

  typedef logic [Channels-1:0][MaxWindow-1:0][SampleW-1:0] window_buf_t;

  pend_state_e pend_state_q;
  grant_t pend_grant_q;
  derand_req_t req_q;
  logic [SCH_WIN_W-1:0] last_row_q;
  derand_req_t capture_q;
  logic req_handover_q;
  logic capture_handover_q;

  window_buf_t load_buf_q;
  grant_t load_grant_q;
  logic load_full_q;

  window_buf_t send_buf_q;
  grant_t send_grant_q;
  logic [LeftW-1:0] send_left_q;
  logic [SCH_CHAN_W-1:0] send_chan_q;

  logic chan_valid_q;
  chan_t chan_q;

  logic load_busy;
  logic start;
  logic copy;
  logic [SamplesW-1:0] row_data;

  assign load_busy = req_q.valid || capture_q.valid || load_full_q;
  assign start = (pend_state_q == PendWait) && (!req_q.valid || req_q.pop)
      && (!load_busy || send_left_q <= StartLead);
  assign copy = load_full_q && (send_left_q <= LeftW'(1));
  assign ready_o = (pend_state_q == PendEmpty) && (!load_busy || send_left_q <= ReadyLead);

  // pending grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_state_q <= PendEmpty;
    end else begin
      unique case (pend_state_q)
        PendEmpty: begin
          if (grant_valid_i) begin
            pend_state_q <= PendWait;
          end
        end
        PendWait: begin
          if (start) begin
            pend_state_q <= load_busy ? PendLoad : PendEmpty;
          end
        end
        PendLoad: begin
          if (capture_handover_q) begin
            pend_state_q <= PendEmpty;
          end
        end
        default: pend_state_q <= PendEmpty;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid_i) begin
      pend_grant_q <= grant_i;
    end
  end

  // row requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      last_row_q <= '0;
      capture_q <= '0;
      req_handover_q <= 1'b0;
      capture_handover_q <= 1'b0;
    end else begin
      if (start) begin
        req_q.valid <= 1'b1;
        req_q.link  <= pend_grant_q.link;
        req_q.row   <= '0;
        req_q.pop   <= (pend_grant_q.desc.window == SCH_WIN_W'(1));
        last_row_q  <= pend_grant_q.desc.window - 1'b1;
      end else if (req_q.valid && !req_q.pop) begin
        req_q.row <= req_q.row + 1'b1;
        req_q.pop <= (req_q.row + 1'b1 == last_row_q);
      end else begin
        req_q <= '0;
      end
      req_handover_q <= start && load_busy;
      capture_q <= req_q;
      capture_handover_q <= req_handover_q;
    end
  end

  assign derand_req_o = req_q;

  // transpose into the load buffer
  assign row_data = derand_rdata_i[capture_q.link];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Channels; c++) begin
      for (int i = 0; i < MaxWindow; i++) begin
        if (capture_q.valid && capture_q.row == SCH_WIN_W'(i)) begin
          load_buf_q[c][i] <= row_data[c*SampleW+:SampleW];
        end
      end
    end
    if ((start && !load_busy) || capture_handover_q) begin
      load_grant_q <= pend_grant_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_full_q <= 1'b0;
    end else begin
      if (copy) begin
        load_full_q <= 1'b0;
      end
      if (capture_q.valid && capture_q.pop) begin
        load_full_q <= 1'b1;
      end
    end
  end

  // send buffer
  always_ff @(posedge clk_i) begin
    if (copy) begin
      send_buf_q   <= load_buf_q;
      send_grant_q <= load_grant_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_left_q <= '0;
      send_chan_q <= '0;
    end else if (copy) begin
      send_left_q <= LeftW'(Channels);
      send_chan_q <= '0;
    end else if (send_left_q != '0) begin
      send_left_q <= send_left_q - 1'b1;
      send_chan_q <= send_chan_q + 1'b1;
    end
  end

  // one channel a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_valid_q <= 1'b0;
    end else begin
      chan_valid_q <= (send_left_q != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_left_q != '0) begin
      chan_q.link <= send_grant_q.link;
      chan_q.channel <= send_chan_q;
      chan_q.first <= (send_chan_q == '0);
      chan_q.last <= (send_left_q == LeftW'(1));
      chan_q.bank <= send_grant_q.desc.bank;
      chan_q.window <= send_grant_q.desc.window;
      chan_q.samples <= '0;
      for (int i = 0; i < MaxWindow; i++) begin
        if (SCH_WIN_W'(i) < send_grant_q.desc.window) begin
          chan_q.samples[i] <= SCH_MAX_SAMPLE_W'(send_buf_q[send_chan_q][i]);
        end
      end
    end
  end

  assign chan_valid_o = chan_valid_q;
  assign chan_o = chan_q;

  // the send grant changes only on the last channel, so it still names the event at its first
  assign pack_event_valid_o = chan_valid_q && chan_q.first;
  assign pack_event_o = pack_event_t'(send_grant_q);
  assign done_o = chan_valid_q && chan_q.last;
  assign done_link_o = chan_q.link;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_i |-> ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o && !grant_valid_i |=> ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i |-> grant_i.desc.window != '0 && 32'(grant_i.desc.window) <= MaxWindow);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i |-> 32'(grant_i.link) < Links);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_q.valid |-> req_q.row <= last_row_q && req_q.pop == (req_q.row == last_row_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_q.valid && !req_q.pop |=> req_q.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_q.valid |-> !load_full_q || copy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      capture_handover_q |-> pend_state_q == PendLoad && capture_q.valid && capture_q.row == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_left_q <= LeftW'(Channels));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_valid_q && !chan_q.last |=> chan_valid_q && !chan_q.first);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chan_valid_q |-> chan_q.first == (chan_q.channel == '0)
          && chan_q.last == (chan_q.channel == SCH_CHAN_W'(Channels - 1)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pack_event_valid_o |-> chan_q.link == send_grant_q.link);

endmodule
