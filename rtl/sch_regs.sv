module sch_regs
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type global_ctrl_t = sch_global_ctrl_t,
    parameter type link_ctrl_t = sch_link_ctrl_t,
    parameter type coef_cmd_t = sch_coef_cmd_t,
    parameter type coef_rec_t = sch_coef_rec_t,
    parameter type sync_status_t = sch_sync_status_t,
    parameter type link_state_t = sch_link_state_t,
    parameter type link_health_t = sch_link_health_t,
    parameter type global_count_t = sch_global_count_t,
    localparam int unsigned Links = CFG.links,
    localparam int unsigned Pipes = CFG.pipelines
) (
    input logic clk_i,
    input logic rst_ni,

    // apb
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [SCH_APB_AW-1:0] paddr_i,
    input logic [SCH_APB_DW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [SCH_APB_DW-1:0] prdata_o,
    output logic pslverr_o,

    // control
    output global_ctrl_t gctrl_o,
    output link_ctrl_t [Links-1:0] link_ctrl_o,
    output logic [Links-1:0] delay_commit_o,
    output logic [Links-1:0] delay_write_o,
    output logic swap_arm_o,

    // coefficient commands
    output coef_cmd_t coef_cmd_o,
    output coef_rec_t coef_cmd_data_o,
    input logic coef_load_valid_i,
    input coef_rec_t coef_load_data_i,

    // status
    input sync_status_t sync_status_i,
    input link_state_t [Links-1:0] link_state_i,
    input link_health_t [Links-1:0] link_health_i,
    input logic [Links-1:0] link_busy_i,
    input logic [Links-1:0] link_events_i,
    input logic busy_i,

    // counter events
    input logic xing_tick_i,
    input global_count_t global_count_i,
    input logic [Links-1:0] link_errored_i,
    input logic [Pipes-1:0] commit_valid_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] commit_link_i,
    input logic [Pipes-1:0] raw_drop_valid_i,
    input logic [Pipes-1:0][SCH_LINK_W-1:0] raw_drop_link_i
);

  localparam int unsigned DataW = SCH_APB_DW;
  localparam int unsigned IncW = $clog2(Pipes + 1);
  localparam logic [SCH_MAX_LINKS-1:0] LinkMap = SCH_MAX_LINKS'((33'd1 << Links) - 33'd1);
  localparam logic [DataW-1:0] IdValue = 32'h5343_4844;
  localparam int unsigned WindowDefault = (CFG.max_window < 7) ? CFG.max_window : 7;
  localparam logic [SCH_WIN_W-1:0] WindowReset = SCH_WIN_W'(WindowDefault);
  localparam int unsigned HoldCycles = 3;
  localparam logic [SCH_BCID_W-1:0] OrbitMin = SCH_BCID_W'(16);

  // global offsets
  localparam logic [SCH_APB_AW-1:0] AddrId = 12'h000;
  localparam logic [SCH_APB_AW-1:0] AddrBuild = 12'h004;
  localparam logic [SCH_APB_AW-1:0] AddrCtrl = 12'h008;
  localparam logic [SCH_APB_AW-1:0] AddrOrbit = 12'h00C;
  localparam logic [SCH_APB_AW-1:0] AddrAmpMin = 12'h010;
  localparam logic [SCH_APB_AW-1:0] AddrBusyLevel = 12'h014;
  localparam logic [SCH_APB_AW-1:0] AddrSwapEvid = 12'h018;
  localparam logic [SCH_APB_AW-1:0] AddrSwapCtrl = 12'h01C;
  localparam logic [SCH_APB_AW-1:0] AddrStatus = 12'h020;
  localparam logic [SCH_APB_AW-1:0] AddrSticky = 12'h024;
  localparam logic [SCH_APB_AW-1:0] AddrLive = 12'h028;
  localparam logic [SCH_APB_AW-1:0] AddrLinkBusy = 12'h02C;
  localparam logic [SCH_APB_AW-1:0] AddrBankCount = 12'h030;
  localparam logic [SCH_APB_AW-1:0] AddrBank0Window = 12'h040;
  localparam logic [SCH_APB_AW-1:0] AddrBank1Window = 12'h044;
  localparam logic [SCH_APB_AW-1:0] AddrCoefCmd = 12'h050;
  localparam logic [SCH_APB_AW-1:0] AddrAccepts = 12'h100;
  localparam logic [SCH_APB_AW-1:0] AddrAcceptsLost = 12'h104;
  localparam logic [SCH_APB_AW-1:0] AddrEvidMismatch = 12'h108;
  localparam logic [SCH_APB_AW-1:0] AddrTimingErrors = 12'h10C;

  // per-link word offsets
  localparam logic [3:0] WordLinkCtrl = 4'h0;
  localparam logic [3:0] WordLinkHealth = 4'h1;
  localparam logic [3:0] WordLinkStuck = 4'h2;
  localparam logic [3:0] WordLinkSched = 4'h3;
  localparam logic [3:0] WordLinkRaw = 4'h4;
  localparam logic [3:0] WordLinkStatus = 4'h5;
  localparam logic [3:0] WordLinkClean = 4'h6;
  localparam logic [3:0] WordEvents = 4'h8;
  localparam logic [3:0] WordErrors = 4'h9;
  localparam logic [3:0] WordBusyXings = 4'hA;
  localparam logic [3:0] WordRawDropped = 4'hB;

  // address spaces
  localparam logic [1:0] SpaceGlobal = 2'd0;
  localparam logic [1:0] SpaceLink = 2'd1;
  localparam logic [4:0] BlockStaging = 5'd1;

  // coefficient commands
  localparam logic [1:0] CmdStore = 2'd1;
  localparam logic [1:0] CmdLoad = 2'd2;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbRespond,
    ApbLoad,
    ApbHold
  } apb_state_e;

  typedef struct packed {
    logic [1:0] space;
    logic [3:0] link;
    logic [3:0] word;
    logic [1:0] byte_offset;
  } link_addr_t;

  typedef struct packed {
    logic [4:0] block;
    logic [4:0] index;
    logic [1:0] byte_offset;
  } staging_addr_t;

  typedef struct packed {
    logic [3:0] channel;
    logic [3:0] link;
    logic bank;
    logic [1:0] command;
  } coef_cmd_reg_t;

  typedef struct packed {
    logic [15:0] unused_high;
    logic [3:0] channel;
    logic [3:0] link;
    logic [2:0] unused_mid;
    logic bank;
    logic [1:0] unused_low;
    logic [1:0] command;
  } coef_cmd_word_t;

  typedef struct packed {
    logic [19:0] unused_high;
    logic [SCH_DELAY_W-1:0] delay;
    logic [4:0] unused_low;
    logic auto_rejoin;
    logic force_quarantine;
    logic enable;
  } link_ctrl_word_t;

  typedef struct packed {
    logic evid_jump;
    logic accept_lost;
    logic timing_error;
  } sticky_t;

  apb_state_e state;
  logic [1:0] hold_count;
  logic [DataW-1:0] rdata_q;
  logic error_q;

  global_ctrl_t gctrl_q;
  link_ctrl_t [Links-1:0] link_ctrl_q;
  coef_cmd_reg_t coef_cmd_q;
  logic [SCH_STAGING_WORDS-1:0][DataW-1:0] staging_q;
  sticky_t sticky_q;

  logic [DataW-1:0] accepts_q;
  logic [DataW-1:0] accepts_lost_q;
  logic [DataW-1:0] evid_mismatch_q;
  logic [DataW-1:0] timing_errors_q;
  logic [Links-1:0][DataW-1:0] events_q;
  logic [Links-1:0][DataW-1:0] errors_q;
  logic [Links-1:0][DataW-1:0] busy_xings_q;
  logic [Links-1:0][DataW-1:0] raw_dropped_q;

  // access decode
  logic access;
  logic [SCH_APB_AW-1:0] addr;
  // byte offsets and reserved bits unused
  // verilator lint_off UNUSEDSIGNAL
  link_addr_t link_addr;
  staging_addr_t staging_addr;
  coef_cmd_word_t cmd_word;
  link_ctrl_word_t ctrl_word;
  // verilator lint_on UNUSEDSIGNAL
  logic write_full;
  logic global_space;
  logic staging_space;
  logic [4:0] staging_index;
  logic link_space;
  logic [SCH_LINK_W-1:0] link_index;
  logic [3:0] link_word;
  logic [SCH_MAX_LINKS-1:0] link_hit;

  assign access = psel_i && penable_i && (state == ApbIdle);
  assign addr = {paddr_i[SCH_APB_AW-1:2], 2'b00};
  assign write_full = (pstrb_i == 4'hF);
  assign link_addr = addr;
  assign staging_addr = addr;
  assign cmd_word = pwdata_i;
  assign ctrl_word = pwdata_i;

  assign global_space = (link_addr.space == SpaceGlobal);
  assign staging_index = staging_addr.index;
  assign staging_space = (staging_addr.block == BlockStaging) &&
      (staging_index < 5'(SCH_STAGING_WORDS));
  assign link_index = link_addr.link;
  assign link_word = link_addr.word;
  assign link_space = (link_addr.space == SpaceLink) && LinkMap[link_index];

  always_comb begin
    link_hit = '0;
    link_hit[link_index] = link_space;
  end

  // link inactivity
  // a delay change is decided in the fourth access cycle and needs the link inactive in all four.
  // an accept samples the link state one cycle after it arrives and shows in link_events_i five
  // cycles after it arrives, so every accept that the flag still misses saw the link inactive.
  // the hold wait lets a write that follows a quarantine at once pass this check
  logic [Links-1:0][HoldCycles-1:0] inactive_q;
  logic [Links-1:0] settled;

  for (genvar l = 0; l < Links; l++) begin : g_inactive
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inactive_q[l] <= '1;
      end else begin
        inactive_q[l] <= {inactive_q[l][HoldCycles-2:0], !link_state_i[l].active};
      end
    end

    assign settled[l] = !link_state_i[l].active && (&inactive_q[l]);
  end

  // addressed link
  link_ctrl_t sel_ctrl;
  link_health_t sel_health;
  link_state_t sel_state;
  logic sel_busy;
  logic sel_settled;
  logic sel_held;
  logic [DataW-1:0] sel_events;
  logic [DataW-1:0] sel_errors;
  logic [DataW-1:0] sel_busy_xings;
  logic [DataW-1:0] sel_raw_dropped;

  always_comb begin
    sel_ctrl = '0;
    sel_health = '0;
    sel_state = '0;
    sel_busy = 1'b0;
    sel_settled = 1'b0;
    sel_held = 1'b0;
    sel_events = '0;
    sel_errors = '0;
    sel_busy_xings = '0;
    sel_raw_dropped = '0;
    for (int l = 0; l < Links; l++) begin
      sel_ctrl = sel_ctrl | (link_ctrl_q[l] & {$bits(link_ctrl_t) {link_hit[l]}});
      sel_health = sel_health | (link_health_i[l] & {$bits(link_health_t) {link_hit[l]}});
      sel_state = sel_state | (link_state_i[l] & {$bits(link_state_t) {link_hit[l]}});
      sel_busy = sel_busy | (link_busy_i[l] & link_hit[l]);
      sel_settled = sel_settled | (settled[l] & link_hit[l]);
      sel_held = sel_held | (link_events_i[l] & link_hit[l]);
      sel_events = sel_events | (events_q[l] & {DataW{link_hit[l]}});
      sel_errors = sel_errors | (errors_q[l] & {DataW{link_hit[l]}});
      sel_busy_xings = sel_busy_xings | (busy_xings_q[l] & {DataW{link_hit[l]}});
      sel_raw_dropped = sel_raw_dropped | (raw_dropped_q[l] & {DataW{link_hit[l]}});
    end
  end

  // read data and access rules
  logic [DataW-1:0] read_data;
  logic delay_change;
  logic mapped;
  logic writable;
  logic refused;
  logic [DataW-1:0] build_word;
  logic [Links-1:0] live;
  logic [3:0] new_window;
  logic window_ok;
  coef_cmd_reg_t new_cmd;
  logic cmd_ok;

  assign build_word = {
    10'b0,
    2'(CFG.pipelines),
    4'(CFG.sample_width),
    4'(CFG.max_window),
    4'(CFG.channels),
    3'b0,
    5'(CFG.links)
  };

  assign new_window = pwdata_i[3:0];
  assign window_ok = (new_window >= 4'd5) && (32'(new_window) <= CFG.max_window);

  assign new_cmd = '{
          channel: cmd_word.channel,
          link: cmd_word.link,
          bank: cmd_word.bank,
          command: cmd_word.command
      };
  assign cmd_ok = ((new_cmd.command == CmdStore) || (new_cmd.command == CmdLoad))
      && LinkMap[new_cmd.link] && (32'(new_cmd.channel) < CFG.channels)
      && sync_status_i.bank_idle[new_cmd.bank];

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      live[l] = link_state_i[l].active;
    end
  end

  assign delay_change = pwrite_i && link_space && (link_word == WordLinkCtrl) &&
                        (ctrl_word.delay != sel_ctrl.delay);

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    writable = 1'b0;
    refused = 1'b0;

    if (global_space) begin
      unique case (addr)
        AddrId: read_data = IdValue;
        AddrBuild: read_data = build_word;
        AddrCtrl: begin
          read_data[0] = gctrl_q.enable;
          writable = 1'b1;
        end
        AddrOrbit: begin
          read_data[SCH_BCID_W-1:0] = gctrl_q.orbit;
          writable = 1'b1;
          refused = pwdata_i[SCH_BCID_W-1:0] < OrbitMin;
        end
        AddrAmpMin: begin
          read_data[15:0] = gctrl_q.amp_min;
          writable = 1'b1;
        end
        AddrBusyLevel: begin
          read_data[3:0] = gctrl_q.link_busy_level;
          read_data[12:8] = gctrl_q.queue_busy_level;
          writable = 1'b1;
        end
        AddrSwapEvid: begin
          read_data[SCH_EVID_W-1:0] = gctrl_q.swap_evid;
          writable = 1'b1;
        end
        AddrSwapCtrl: begin
          read_data[0] = sync_status_i.swap_armed;
          writable = 1'b1;
        end
        AddrStatus: begin
          read_data[0] = sync_status_i.active_bank;
          read_data[1] = sync_status_i.swap_armed;
          read_data[3:2] = sync_status_i.bank_idle;
          read_data[4] = busy_i;
          read_data[20:16] = sync_status_i.queue_level;
        end
        AddrSticky: begin
          read_data[2:0] = sticky_q;
          writable = 1'b1;
        end
        AddrLive: read_data[Links-1:0] = live;
        AddrLinkBusy: read_data[Links-1:0] = link_busy_i;
        AddrBankCount: begin
          read_data[11:0]  = sync_status_i.bank_count[0];
          read_data[27:16] = sync_status_i.bank_count[1];
        end
        AddrBank0Window, AddrBank1Window: begin
          read_data[3:0] = gctrl_q.bank[addr[2]].window;
          read_data[15:8] = gctrl_q.bank[addr[2]].offset;
          writable = 1'b1;
          refused = !window_ok || !sync_status_i.bank_idle[addr[2]];
        end
        AddrCoefCmd: begin
          read_data = coef_cmd_word_t'{
              channel: coef_cmd_q.channel,
              link: coef_cmd_q.link,
              bank: coef_cmd_q.bank,
              command: coef_cmd_q.command,
              default: '0
          };
          writable = 1'b1;
          refused = !cmd_ok;
        end
        AddrAccepts: read_data = accepts_q;
        AddrAcceptsLost: read_data = accepts_lost_q;
        AddrEvidMismatch: read_data = evid_mismatch_q;
        AddrTimingErrors: read_data = timing_errors_q;
        default: begin
          if (staging_space) begin
            read_data = staging_q[staging_index];
            writable  = 1'b1;
          end else begin
            mapped = 1'b0;
          end
        end
      endcase
    end else if (link_space) begin
      unique case (link_word)
        WordLinkCtrl: begin
          read_data = link_ctrl_word_t'{
              delay: sel_ctrl.delay,
              auto_rejoin: sel_ctrl.auto_rejoin,
              force_quarantine: sel_ctrl.force_quarantine,
              enable: sel_ctrl.enable,
              default: '0
          };
          writable = 1'b1;
          refused = delay_change &&
              !((!sel_ctrl.enable || sel_health.quarantined) && sel_settled && !sel_held);
        end
        WordLinkHealth: begin
          read_data[7:0] = sel_ctrl.error_weight;
          read_data[31:16] = sel_ctrl.error_limit;
          writable = 1'b1;
        end
        WordLinkStuck: begin
          read_data[15:0] = sel_ctrl.stuck_limit;
          read_data[31:16] = sel_ctrl.rejoin_count;
          writable = 1'b1;
        end
        WordLinkSched: begin
          read_data[3:0] = sel_ctrl.weight;
          writable = 1'b1;
        end
        WordLinkRaw: begin
          read_data[7:0] = sel_ctrl.raw_rate;
          read_data[31:16] = sel_ctrl.raw_burst;
          writable = 1'b1;
        end
        WordLinkStatus: begin
          read_data[0] = sel_state.active;
          read_data[1] = sel_health.quarantined;
          read_data[2] = sel_state.joining;
          read_data[3] = sel_busy;
          read_data[4] = sel_health.cause_forced;
          read_data[5] = sel_health.cause_stuck;
          read_data[6] = sel_health.cause_score;
          read_data[31:16] = sel_health.score;
        end
        WordLinkClean: begin
          read_data[15:0]  = sel_health.clean_run;
          read_data[31:16] = sel_state.clean_since;
        end
        WordEvents: read_data = sel_events;
        WordErrors: read_data = sel_errors;
        WordBusyXings: read_data = sel_busy_xings;
        WordRawDropped: read_data = sel_raw_dropped;
        default: mapped = 1'b0;
      endcase
    end else begin
      mapped = 1'b0;
    end
  end

  // write strobes
  logic decide;
  logic write_ok;
  logic error;
  logic clear_counters;
  sticky_t sticky_clear;
  sticky_t sticky_set;

  assign decide = (access && !delay_change) || (state == ApbHold && hold_count == '0);
  assign write_ok = decide && pwrite_i && mapped && writable && write_full && !refused;
  assign error = !mapped || (pwrite_i && !(writable && write_full && !refused));
  assign clear_counters = write_ok && (addr == AddrCtrl) && pwdata_i[1];
  assign sticky_clear = (write_ok && addr == AddrSticky) ? sticky_t'(pwdata_i[2:0]) : '0;

  // a new event wins over a clear in the same cycle
  assign sticky_set = '{
          evid_jump: global_count_i.evid_mismatch,
          accept_lost: global_count_i.accept_lost,
          timing_error: global_count_i.timing_error
      };

  // delay change taken
  // the commit leaves unregistered, because the ingress must hold off a rejoin in the deciding
  // cycle as well as in the cycles before it sees delay_write_o
  for (genvar l = 0; l < Links; l++) begin : g_delay_commit
    assign delay_commit_o[l] = write_ok && link_hit[l] && (link_word == WordLinkCtrl) &&
                               (ctrl_word.delay != link_ctrl_q[l].delay);
  end

  // apb handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state   <= ApbIdle;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      unique case (state)
        ApbIdle: begin
          if (access && delay_change) begin
            state <= ApbHold;
          end else if (access) begin
            rdata_q <= pwrite_i ? '0 : read_data;
            error_q <= error;
            state   <= (write_ok && addr == AddrCoefCmd && new_cmd.command == CmdLoad) ?
                ApbLoad : ApbRespond;
          end
        end
        ApbHold: begin
          if (hold_count == '0) begin
            rdata_q <= '0;
            error_q <= error;
            state   <= ApbRespond;
          end
        end
        ApbLoad: begin
          if (coef_load_valid_i) begin
            state <= ApbRespond;
          end
        end
        ApbRespond: state <= ApbIdle;
        default: state <= ApbIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count <= '0;
    end else if (access) begin
      hold_count <= 2'(HoldCycles - 1);
    end else if (state == ApbHold) begin
      hold_count <= hold_count - 1'b1;
    end
  end

  assign pready_o  = (state == ApbRespond);
  assign prdata_o  = rdata_q;
  assign pslverr_o = error_q && pready_o;

  // global control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gctrl_q <= '{
          enable: 1'b0,
          orbit: 12'd3564,
          amp_min: 16'd8,
          link_busy_level: 4'd10,
          queue_busy_level: 5'd12,
          swap_evid: '0,
          bank: '{
              '{window: WindowReset, offset: -8'sd3},
              '{window: WindowReset, offset: -8'sd3}
          }
      };
      sticky_q <= '0;
    end else begin
      if (write_ok) begin
        unique case (addr)
          AddrCtrl: gctrl_q.enable <= pwdata_i[0];
          AddrOrbit: gctrl_q.orbit <= pwdata_i[SCH_BCID_W-1:0];
          AddrAmpMin: gctrl_q.amp_min <= pwdata_i[15:0];
          AddrBusyLevel: begin
            gctrl_q.link_busy_level  <= pwdata_i[3:0];
            gctrl_q.queue_busy_level <= pwdata_i[12:8];
          end
          AddrSwapEvid: gctrl_q.swap_evid <= pwdata_i[SCH_EVID_W-1:0];
          AddrBank0Window, AddrBank1Window: begin
            gctrl_q.bank[addr[2]].window <= new_window;
            gctrl_q.bank[addr[2]].offset <= pwdata_i[15:8];
          end
          default: ;
        endcase
      end

      sticky_q <= (sticky_q & ~sticky_clear) | sticky_set;
    end
  end

  assign gctrl_o = gctrl_q;

  // swap arm
  // the arm leaves in the completing cycle, so an accept in that cycle still sees the old state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_arm_o <= 1'b0;
    end else begin
      swap_arm_o <= write_ok && (addr == AddrSwapCtrl) && pwdata_i[0];
    end
  end

  // per-link control
  for (genvar l = 0; l < Links; l++) begin : g_link_ctrl
    logic select;

    assign select = write_ok && link_hit[l];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_ctrl_q[l] <= '{
            enable: 1'b0,
            force_quarantine: 1'b0,
            auto_rejoin: 1'b1,
            delay: '0,
            error_weight: 8'd16,
            error_limit: 16'd256,
            stuck_limit: 16'd64,
            rejoin_count: 16'd256,
            weight: 4'd1,
            raw_rate: 8'd4,
            raw_burst: 16'd2048
        };
        delay_write_o[l] <= 1'b0;
      end else begin
        delay_write_o[l] <= delay_commit_o[l];
        if (select) begin
          unique case (link_word)
            WordLinkCtrl: begin
              link_ctrl_q[l].enable <= ctrl_word.enable;
              link_ctrl_q[l].force_quarantine <= ctrl_word.force_quarantine;
              link_ctrl_q[l].auto_rejoin <= ctrl_word.auto_rejoin;
              link_ctrl_q[l].delay <= ctrl_word.delay;
            end
            WordLinkHealth: begin
              link_ctrl_q[l].error_weight <= pwdata_i[7:0];
              link_ctrl_q[l].error_limit  <= pwdata_i[31:16];
            end
            WordLinkStuck: begin
              link_ctrl_q[l].stuck_limit  <= pwdata_i[15:0];
              link_ctrl_q[l].rejoin_count <= pwdata_i[31:16];
            end
            WordLinkSched: link_ctrl_q[l].weight <= pwdata_i[3:0];
            WordLinkRaw: begin
              link_ctrl_q[l].raw_rate  <= pwdata_i[7:0];
              link_ctrl_q[l].raw_burst <= pwdata_i[31:16];
            end
            default: ;
          endcase
        end
      end
    end
  end

  assign link_ctrl_o = link_ctrl_q;

  // coefficient staging and commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_cmd_q <= '0;
      staging_q  <= '0;
      coef_cmd_o <= '0;
    end else begin
      coef_cmd_o <= '0;
      if (write_ok && staging_space) begin
        staging_q[staging_index] <= pwdata_i;
      end
      if (write_ok && addr == AddrCoefCmd) begin
        coef_cmd_q <= new_cmd;
        coef_cmd_o <= '{
            valid: 1'b1,
            store: (new_cmd.command == CmdStore),
            bank: new_cmd.bank,
            link: new_cmd.link,
            channel: new_cmd.channel
        };
      end
      if (state == ApbLoad && coef_load_valid_i) begin
        staging_q <= coef_load_data_i;
      end
    end
  end

  assign coef_cmd_data_o = staging_q;

  // global counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepts_q <= '0;
      accepts_lost_q <= '0;
      evid_mismatch_q <= '0;
      timing_errors_q <= '0;
    end else if (clear_counters) begin
      accepts_q <= '0;
      accepts_lost_q <= '0;
      evid_mismatch_q <= '0;
      timing_errors_q <= '0;
    end else begin
      accepts_q <= accepts_q + DataW'(global_count_i.accept);
      accepts_lost_q <= accepts_lost_q + DataW'(global_count_i.accept_lost);
      evid_mismatch_q <= evid_mismatch_q + DataW'(global_count_i.evid_mismatch);
      timing_errors_q <= timing_errors_q + DataW'(global_count_i.timing_error);
    end
  end

  // per-link counters
  for (genvar l = 0; l < Links; l++) begin : g_link_count
    logic [IncW-1:0] commits;
    logic [IncW-1:0] drops;

    always_comb begin
      commits = '0;
      drops   = '0;
      for (int p = 0; p < Pipes; p++) begin
        commits = commits + IncW'(commit_valid_i[p] && commit_link_i[p] == SCH_LINK_W'(l));
        drops   = drops + IncW'(raw_drop_valid_i[p] && raw_drop_link_i[p] == SCH_LINK_W'(l));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        events_q[l] <= '0;
        errors_q[l] <= '0;
        busy_xings_q[l] <= '0;
        raw_dropped_q[l] <= '0;
      end else if (clear_counters) begin
        events_q[l] <= '0;
        errors_q[l] <= '0;
        busy_xings_q[l] <= '0;
        raw_dropped_q[l] <= '0;
      end else begin
        events_q[l] <= events_q[l] + DataW'(commits);
        errors_q[l] <= errors_q[l] + DataW'(link_errored_i[l]);
        busy_xings_q[l] <= busy_xings_q[l] + DataW'(xing_tick_i && link_busy_i[l]);
        raw_dropped_q[l] <= raw_dropped_q[l] + DataW'(drops);
      end
    end

  end

  // assertions
  logic waiting;
  logic [SCH_APB_AW+SCH_APB_DW+4:0] request;
  logic [Links-1:0] unlocked;
  logic [Links-1:0] held;
  logic [Links-1:0] active;
  logic [Links-1:0] run_restarted;
  logic [Links-1:0] delay_written;
  logic [Links-1:0] restart_due;
  logic cmd_bank_idle;

  assign waiting = psel_i && penable_i && !pready_o;
  assign request = {paddr_i, pwrite_i, pwdata_i, pstrb_i};
  assign cmd_bank_idle = sync_status_i.bank_idle[coef_cmd_o.bank];

  always_comb begin
    for (int l = 0; l < Links; l++) begin
      unlocked[l] = !link_ctrl_q[l].enable || link_health_i[l].quarantined;
      held[l] = link_events_i[l] || !settled[l];
      active[l] = link_state_i[l].active;
      run_restarted[l] = link_health_i[l].clean_run == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_written <= '0;
      restart_due   <= '0;
    end else begin
      delay_written <= delay_write_o;
      restart_due   <= delay_written;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> $stable(request));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_load_valid_i |-> state == ApbLoad);
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_cmd_o.valid |=> !coef_cmd_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_cmd_o.valid |-> cmd_bank_idle);
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_arm_o |=> !swap_arm_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) gctrl_q.orbit >= OrbitMin);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (delay_write_o & ~$past(unlocked)) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (delay_write_o & $past(held)) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) state == ApbHold |-> delay_change);

  // no rejoin during a delay change
  assert property (@(posedge clk_i) disable iff (!rst_ni) (delay_write_o & active) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (delay_written & active) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) (restart_due & ~run_restarted) == '0);

endmodule
