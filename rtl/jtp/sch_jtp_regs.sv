module sch_jtp_regs
  import sch_jtp_pkg::*;
#(
    parameter sch_jtp_cfg_t CFG = JTP_CFG_DEFAULT,
    parameter type global_ctrl_t = sch_jtp_global_ctrl_t,
    parameter type link_ctrl_t = sch_jtp_link_ctrl_t,
    parameter type bank_t = sch_jtp_bank_t,
    parameter type tower_ctrl_t = sch_jtp_tower_ctrl_t,
    parameter type table_t = sch_jtp_tower_table_t,
    parameter type link_state_t = sch_jtp_link_state_t,
    parameter type events_t = sch_jtp_events_t,
    parameter type link_events_t = sch_jtp_link_events_t,
    localparam int unsigned Links = CFG.links
) (
    input logic clk_i,
    input logic rst_ni,

    // apb
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [JTP_APB_AW-1:0] paddr_i,
    input logic [JTP_APB_DW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic pready_o,
    output logic [JTP_APB_DW-1:0] prdata_o,
    output logic pslverr_o,

    // configuration
    output global_ctrl_t global_ctrl_o,
    output link_ctrl_t [Links-1:0] link_ctrl_o,
    output logic [Links-1:0] delay_write_o,
    output bank_t [1:0] banks_o,
    output table_t [1:0] tables_o,

    // status
    input link_state_t [Links-1:0] link_state_i,
    input logic active_bank_i,
    input logic swap_taken_i,
    input logic busy_i,
    input logic [JTP_QCOUNT_W-1:0] queue_count_i,

    // counter events
    input events_t events_i,
    input link_events_t [Links-1:0] link_events_i
);

  localparam int unsigned DataW = JTP_APB_DW;
  localparam int unsigned Entries = JTP_ROWS * Links;
  localparam int unsigned EntryW = 8;
  localparam int unsigned EntryIdxW = $clog2(Entries);
  localparam int unsigned LinkIdxW = $clog2(Links);
  localparam int unsigned Counters = 11;
  localparam int unsigned LinkCounters = 3;
  localparam logic [JTP_MAX_LINKS-1:0] LinkMap = JTP_MAX_LINKS'((33'd1 << Links) - 33'd1);
  localparam logic [JTP_BCID_W-1:0] OrbitMin = JTP_BCID_W'(16);

  // a write completing in cycle s + 32 or later is taken. the swap shows one cycle after its
  // strobe and the count starts one cycle later, hence two cycles less
  localparam int unsigned DrainCycles = JTP_BANK_DRAIN - 2;
  localparam int unsigned DrainW = $clog2(JTP_BANK_DRAIN);

  // global word offsets
  localparam logic [5:0] WordId = 6'h00;
  localparam logic [5:0] WordBuild = 6'h01;
  localparam logic [5:0] WordCtrl = 6'h02;
  localparam logic [5:0] WordOrbit = 6'h03;
  localparam logic [5:0] WordAlign = 6'h04;
  localparam logic [5:0] WordBusyLevel = 6'h05;
  localparam logic [5:0] WordSwapBcid = 6'h06;
  localparam logic [5:0] WordSwapCtrl = 6'h07;
  localparam logic [5:0] WordStatus = 6'h08;
  localparam logic [5:0] WordSticky = 6'h09;
  localparam logic [5:0] WordLive = 6'h0A;

  // bank word offsets
  localparam logic [4:0] WordClusterSeed = 5'h00;
  localparam logic [4:0] WordJetSeed = 5'h01;
  localparam logic [4:0] WordIsolation = 5'h02;
  localparam logic [1:0] GroupJetThreshold = 2'd1;
  localparam logic [1:0] GroupClusterThreshold = 2'd2;

  // per-link word offsets
  localparam logic [3:0] WordLinkCtrl = 4'h0;
  localparam logic [3:0] WordLinkHealth = 4'h1;
  localparam logic [3:0] WordLinkStuck = 4'h2;
  localparam logic [3:0] WordLinkStatus = 4'h3;
  localparam logic [3:0] WordLinkClean = 4'h4;
  localparam logic [3:0] WordFrames = 4'h8;
  localparam logic [3:0] WordErrors = 4'h9;
  localparam logic [3:0] WordQuarantines = 4'hA;

  // address regions, paddr 11:8
  localparam logic [3:0] RegionGlobal = 4'h0;
  localparam logic [3:0] RegionCounters = 4'h1;
  localparam logic [3:0] RegionBanks = 4'h2;

  // global counters in map order
  typedef enum logic [3:0] {
    CountProcessed,
    CountInvalid,
    CountJetOverflows,
    CountClusterOverflows,
    CountAccepts,
    CountAcceptsLost,
    CountExpired,
    CountFragments,
    CountBusyXings,
    CountTimingErrors,
    CountEvidMismatch
  } counter_e;

  typedef enum logic [3:0] {
    TargetNone,
    TargetCtrl,
    TargetOrbit,
    TargetAlign,
    TargetBusyLevel,
    TargetSwapBcid,
    TargetSwapCtrl,
    TargetSticky,
    TargetLinkCtrl,
    TargetLinkHealth,
    TargetLinkStuck,
    TargetBank,
    TargetTable
  } target_e;

  typedef struct packed {
    logic evid_jump;
    logic accept_lost;
    logic timing_error;
  } sticky_t;

  // state
  global_ctrl_t global_ctrl_q;
  link_ctrl_t [Links-1:0] link_ctrl_q;
  bank_t [1:0] banks_q;
  tower_ctrl_t [1:0][Entries-1:0] table_q;
  sticky_t sticky_q;
  logic [DrainW-1:0] drain_q;
  logic [Counters-1:0][DataW-1:0] counters_q;
  logic [Links-1:0][LinkCounters-1:0][DataW-1:0] link_counters_q;

  // link activity as the delay rule sees it: enabled, not forced and not quarantined by a strobe
  logic [Links-1:0] active_now;
  logic [Links-1:0] live;
  logic [1:0] bank_writable;

  for (genvar l = 0; l < Links; l++) begin : g_active
    assign active_now[l] = link_ctrl_q[l].enable && !link_ctrl_q[l].force_quarantine &&
        !link_state_i[l].quarantined;
    assign live[l] = link_state_i[l].enabled && !link_state_i[l].quarantined;
  end

  for (genvar b = 0; b < 2; b++) begin : g_writable
    assign bank_writable[b] = (active_bank_i != 1'(b)) && !global_ctrl_q.swap_armed &&
        (drain_q == '0);
  end

  // address decode
  logic first;
  logic [JTP_APB_AW-1:2] addr;
  logic [3:0] region;
  logic [5:0] global_word;
  logic [3:0] counter_index;
  logic counter_space;
  logic bank_index;
  logic [4:0] bank_word;
  logic [JTP_LINK_W-1:0] link_index;
  logic [3:0] link_word;
  logic link_space;
  logic table_index;
  logic [EntryW-1:0] entry;
  logic table_space;
  logic respond_q;

  assign first = psel_i && penable_i && !respond_q;
  assign addr = paddr_i[JTP_APB_AW-1:2];
  assign region = addr[11:8];
  assign global_word = addr[7:2];
  assign counter_index = addr[5:2];
  assign counter_space = (region == RegionCounters) && (addr[7:6] == 2'b00) &&
      (32'(counter_index) < Counters);
  assign bank_index = addr[7];
  assign bank_word = addr[6:2];
  assign link_index = addr[9:6];
  assign link_word = addr[5:2];
  assign link_space = (addr[11:10] == 2'b01) && LinkMap[link_index];
  assign table_index = addr[10];
  assign entry = addr[9:2];
  assign table_space = addr[11] && (32'(entry) < Entries);

  // addressed link
  link_ctrl_t sel_ctrl;
  link_state_t sel_state;
  logic [LinkCounters-1:0][DataW-1:0] sel_counters;

  assign sel_ctrl = link_ctrl_q[link_index[LinkIdxW-1:0]];
  assign sel_state = link_state_i[link_index[LinkIdxW-1:0]];
  assign sel_counters = link_counters_q[link_index[LinkIdxW-1:0]];

  // addressed bank setting and tower table entry
  bank_t sel_bank;
  tower_ctrl_t sel_entry;

  assign sel_bank  = banks_q[bank_index];

  assign sel_entry = table_q[table_index][entry[EntryIdxW-1:0]];

  // read data and write rules
  logic [DataW-1:0] read_data;
  logic [DataW-1:0] build_word;
  logic mapped;
  logic data_refused;
  logic delay_change;
  logic [JTP_ALIGN_W-1:0] new_align;
  logic [JTP_DELAY_W-1:0] new_delay;
  logic align_conflict;
  target_e target;

  assign build_word = DataW'({4'(CFG.top_k), 3'b000, 5'(Links)});
  assign new_align = pwdata_i[JTP_ALIGN_W-1:0];
  assign new_delay = pwdata_i[10:8];
  assign delay_change = new_delay != sel_ctrl.delay;

  always_comb begin
    align_conflict = 1'b0;
    for (int l = 0; l < Links; l++) begin
      if (link_ctrl_q[l].enable && JTP_ALIGN_W'(link_ctrl_q[l].delay) >= new_align) begin
        align_conflict = 1'b1;
      end
    end
  end

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    data_refused = 1'b0;
    target = TargetNone;

    if (region == RegionGlobal) begin
      unique case (global_word)
        WordId: read_data = JTP_ID;
        WordBuild: read_data = build_word;
        WordCtrl: begin
          read_data[0] = global_ctrl_q.enable;
          read_data[2] = global_ctrl_q.tower_readout;
          target = TargetCtrl;
        end
        WordOrbit: begin
          read_data[JTP_BCID_W-1:0] = global_ctrl_q.orbit;
          data_refused = pwdata_i[JTP_BCID_W-1:0] < OrbitMin;
          target = TargetOrbit;
        end
        WordAlign: begin
          read_data[JTP_ALIGN_W-1:0] = global_ctrl_q.align;
          data_refused = global_ctrl_q.enable || (new_align == '0) || align_conflict;
          target = TargetAlign;
        end
        WordBusyLevel: begin
          read_data[4:0] = global_ctrl_q.queue_busy_level;
          read_data[24:16] = global_ctrl_q.age_margin;
          target = TargetBusyLevel;
        end
        WordSwapBcid: begin
          read_data[JTP_BCID_W-1:0] = global_ctrl_q.swap_bcid;
          target = TargetSwapBcid;
        end
        WordSwapCtrl: begin
          read_data[0] = global_ctrl_q.swap_armed;
          target = TargetSwapCtrl;
        end
        WordStatus: begin
          read_data[0] = active_bank_i;
          read_data[1] = global_ctrl_q.swap_armed;
          read_data[3:2] = bank_writable;
          read_data[4] = busy_i;
          read_data[20:16] = queue_count_i;
        end
        WordSticky: begin
          read_data[2:0] = sticky_q;
          target = TargetSticky;
        end
        WordLive: read_data[Links-1:0] = live;
        default: mapped = 1'b0;
      endcase
    end else if (region == RegionCounters) begin
      mapped = counter_space;
      read_data = counters_q[counter_index];
    end else if (region == RegionBanks) begin
      unique case (bank_word[4:3])
        2'd0: begin
          unique case (bank_word)
            WordClusterSeed: read_data[JTP_TOWER_W-1:0] = sel_bank.cluster_seed;
            WordJetSeed: read_data[JTP_S5_W-1:0] = sel_bank.jet_seed;
            WordIsolation: begin
              read_data[JTP_ISO_FRACTION_W-1:0] = sel_bank.iso_fraction;
              read_data[16+:JTP_ISO_OFFSET_W]   = sel_bank.iso_offset;
            end
            default: mapped = 1'b0;
          endcase
        end
        GroupJetThreshold: read_data[JTP_S5_W-1:0] = sel_bank.jet_threshold[bank_word[2:0]];
        GroupClusterThreshold: begin
          read_data[JTP_S3_W-1:0] = sel_bank.cluster_threshold[bank_word[2:0]];
          read_data[31] = sel_bank.cluster_iso_only[bank_word[2:0]];
        end
        default: mapped = 1'b0;
      endcase
      target = mapped ? TargetBank : TargetNone;
    end else if (link_space) begin
      unique case (link_word)
        WordLinkCtrl: begin
          read_data[0] = sel_ctrl.enable;
          read_data[1] = sel_ctrl.force_quarantine;
          read_data[2] = sel_ctrl.auto_rejoin;
          read_data[10:8] = sel_ctrl.delay;
          data_refused = pwdata_i[0] && (JTP_ALIGN_W'(new_delay) >= global_ctrl_q.align);
          target = TargetLinkCtrl;
        end
        WordLinkHealth: begin
          read_data[7:0] = sel_ctrl.error_weight;
          read_data[31:16] = sel_ctrl.error_limit;
          target = TargetLinkHealth;
        end
        WordLinkStuck: begin
          read_data[15:0] = sel_ctrl.stuck_limit;
          read_data[31:16] = sel_ctrl.rejoin_count;
          target = TargetLinkStuck;
        end
        WordLinkStatus: begin
          read_data[0] = sel_state.enabled && !sel_state.quarantined;
          read_data[1] = sel_state.quarantined;
          read_data[2] = sel_state.joining;
          read_data[3] = sel_state.cause_forced;
          read_data[4] = sel_state.cause_stuck;
          read_data[5] = sel_state.cause_score;
          read_data[31:16] = sel_state.score;
        end
        WordLinkClean: begin
          read_data[15:0]  = sel_state.clean_run;
          read_data[31:16] = sel_state.first_crossing;
        end
        WordFrames: read_data = sel_counters[0];
        WordErrors: read_data = sel_counters[1];
        WordQuarantines: read_data = sel_counters[2];
        default: mapped = 1'b0;
      endcase
    end else if (table_space) begin
      read_data[JTP_TOWER_W-1:0] = sel_entry.noise_cut;
      read_data[16] = sel_entry.mask;
      target = TargetTable;
    end else begin
      mapped = 1'b0;
    end
  end

  // first access cycle: read data, address, write data and the rules that depend on them
  logic [DataW-1:0] rdata_q;
  logic [JTP_APB_AW-2:2] addr_q;
  logic [DataW-1:0] wdata_q;
  logic write_q;
  logic error_q;
  logic bank_write_q;
  logic delay_change_q;
  target_e target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      respond_q <= 1'b0;
      rdata_q <= '0;
      addr_q <= '0;
      wdata_q <= '0;
      write_q <= 1'b0;
      error_q <= 1'b0;
      bank_write_q <= 1'b0;
      delay_change_q <= 1'b0;
      target_q <= TargetNone;
    end else begin
      respond_q <= first;
      if (first) begin
        rdata_q <= pwrite_i ? '0 : read_data;
        addr_q <= addr[JTP_APB_AW-2:2];
        wdata_q <= pwdata_i;
        write_q <= pwrite_i;
        error_q <= !mapped ||
            (pwrite_i && ((target == TargetNone) || (pstrb_i != 4'hF) || data_refused));
        bank_write_q <= (target == TargetBank) || (target == TargetTable);
        delay_change_q <= (target == TargetLinkCtrl) && delay_change;
        target_q <= target;
      end
    end
  end

  // completing cycle: rules on live state
  logic write_bank;
  logic [JTP_LINK_W-1:0] write_link;
  logic [EntryW-1:0] write_entry;
  logic [4:0] write_word;
  logic write_link_active;
  logic refused_now;
  logic write_ok;
  logic arm_write;
  logic clear_counters;

  assign write_link_active = active_now[write_link[LinkIdxW-1:0]];

  assign write_bank = (target_q == TargetTable) ? addr_q[10] : addr_q[7];
  assign write_link = addr_q[9:6];
  assign write_entry = addr_q[9:2];
  assign write_word = addr_q[6:2];
  assign refused_now = (bank_write_q && !bank_writable[write_bank]) ||
      (delay_change_q && write_link_active);
  assign write_ok = respond_q && write_q && !error_q && !refused_now;
  assign clear_counters = write_ok && (target_q == TargetCtrl) && wdata_q[1];
  assign arm_write = write_ok && (target_q == TargetSwapCtrl) && wdata_q[0];

  assign pready_o = respond_q;
  assign prdata_o = rdata_q;
  assign pslverr_o = respond_q && (error_q || (write_q && refused_now));

  // global control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_ctrl_q <= '{
          enable: 1'b0,
          tower_readout: 1'b0,
          orbit: JTP_BCID_W'(3564),
          align: JTP_ALIGN_W'(4),
          queue_busy_level: 5'd12,
          age_margin: JTP_AGE_MARGIN_W'(64),
          swap_armed: 1'b0,
          swap_bcid: '0
      };
    end else begin
      if (write_ok) begin
        unique case (target_q)
          TargetCtrl: begin
            global_ctrl_q.enable <= wdata_q[0];
            global_ctrl_q.tower_readout <= wdata_q[2];
          end
          TargetOrbit: global_ctrl_q.orbit <= wdata_q[JTP_BCID_W-1:0];
          TargetAlign: global_ctrl_q.align <= wdata_q[JTP_ALIGN_W-1:0];
          TargetBusyLevel: begin
            global_ctrl_q.queue_busy_level <= wdata_q[4:0];
            global_ctrl_q.age_margin <= wdata_q[16+:JTP_AGE_MARGIN_W];
          end
          TargetSwapBcid: global_ctrl_q.swap_bcid <= wdata_q[JTP_BCID_W-1:0];
          default: ;
        endcase
      end

      // the swap reaches the registers a cycle after its strobe, so an arm written then wins
      if (arm_write) begin
        global_ctrl_q.swap_armed <= 1'b1;
      end else if (swap_taken_i) begin
        global_ctrl_q.swap_armed <= 1'b0;
      end
    end
  end

  assign global_ctrl_o = global_ctrl_q;

  // bank drain after a swap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else if (swap_taken_i) begin
      drain_q <= DrainW'(DrainCycles);
    end else if (drain_q != '0) begin
      drain_q <= drain_q - 1'b1;
    end
  end

  // per-link control
  for (genvar l = 0; l < Links; l++) begin : g_link_ctrl
    logic select;

    assign select = write_ok && (write_link == JTP_LINK_W'(l));
    assign delay_write_o[l] = select && delay_change_q;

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
            rejoin_count: 16'd256
        };
      end else if (select) begin
        unique case (target_q)
          TargetLinkCtrl: begin
            link_ctrl_q[l].enable <= wdata_q[0];
            link_ctrl_q[l].force_quarantine <= wdata_q[1];
            link_ctrl_q[l].auto_rejoin <= wdata_q[2];
            link_ctrl_q[l].delay <= wdata_q[10:8];
          end
          TargetLinkHealth: begin
            link_ctrl_q[l].error_weight <= wdata_q[7:0];
            link_ctrl_q[l].error_limit  <= wdata_q[31:16];
          end
          TargetLinkStuck: begin
            link_ctrl_q[l].stuck_limit  <= wdata_q[15:0];
            link_ctrl_q[l].rejoin_count <= wdata_q[31:16];
          end
          default: ;
        endcase
      end
    end
  end

  assign link_ctrl_o = link_ctrl_q;

  // bank settings
  logic [1:0] bank_we;
  logic [1:0] table_we;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b]  = write_ok && (target_q == TargetBank) && (write_bank == 1'(b));
    assign table_we[b] = write_ok && (target_q == TargetTable) && (write_bank == 1'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        banks_q[b] <= '0;
      end else if (bank_we[b]) begin
        unique case (write_word[4:3])
          2'd0: begin
            unique case (write_word)
              WordClusterSeed: banks_q[b].cluster_seed <= wdata_q[JTP_TOWER_W-1:0];
              WordJetSeed: banks_q[b].jet_seed <= wdata_q[JTP_S5_W-1:0];
              WordIsolation: begin
                banks_q[b].iso_fraction <= wdata_q[JTP_ISO_FRACTION_W-1:0];
                banks_q[b].iso_offset   <= wdata_q[16+:JTP_ISO_OFFSET_W];
              end
              default: ;
            endcase
          end
          GroupJetThreshold: banks_q[b].jet_threshold[write_word[2:0]] <= wdata_q[JTP_S5_W-1:0];
          GroupClusterThreshold: begin
            banks_q[b].cluster_threshold[write_word[2:0]] <= wdata_q[JTP_S3_W-1:0];
            banks_q[b].cluster_iso_only[write_word[2:0]]  <= wdata_q[31];
          end
          default: ;
        endcase
      end
    end

    // tower table, one entry a tower of the build's links
    for (genvar i = 0; i < Entries; i++) begin : g_entry
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          table_q[b][i] <= '0;
        end else if (table_we[b] && (write_entry == EntryW'(i))) begin
          table_q[b][i] <= '{mask: wdata_q[16], noise_cut: wdata_q[JTP_TOWER_W-1:0]};
        end
      end
    end

    for (genvar l = 0; l < JTP_MAX_LINKS; l++) begin : g_table_link
      for (genvar r = 0; r < JTP_ROWS; r++) begin : g_table_row
        if (l < Links) begin : g_built
          assign tables_o[b][l][r] = table_q[b][l*JTP_ROWS+r];
        end else begin : g_absent
          assign tables_o[b][l][r] = '0;
        end
      end
    end
  end

  assign banks_o = banks_q;

  // unit events are registered here because the readout's come straight from its take decision.
  // link events leave the ingress from flops and count without this stage
  events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  // sticky bits, an event wins over a clear in the same cycle
  sticky_t sticky_set;
  sticky_t sticky_clear;

  assign sticky_set = '{
          evid_jump: events_q.evid_mismatch,
          accept_lost: events_q.accept_lost,
          timing_error: events_q.timing_error
      };
  assign sticky_clear = (write_ok && (target_q == TargetSticky)) ? sticky_t'(wdata_q[2:0]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= '0;
    end else begin
      sticky_q <= (sticky_q & ~sticky_clear) | sticky_set;
    end
  end

  // counters, a clear wins over an increment in the same cycle
  logic [Counters-1:0] count_up;

  always_comb begin
    count_up = '0;
    count_up[CountProcessed] = events_q.processed;
    count_up[CountInvalid] = events_q.invalid;
    count_up[CountJetOverflows] = events_q.jet_overflow;
    count_up[CountClusterOverflows] = events_q.cluster_overflow;
    count_up[CountAccepts] = events_q.accepted;
    count_up[CountAcceptsLost] = events_q.accept_lost;
    count_up[CountExpired] = events_q.expired;
    count_up[CountFragments] = events_q.fragment;
    count_up[CountBusyXings] = events_q.busy_crossing;
    count_up[CountTimingErrors] = events_q.timing_error;
    count_up[CountEvidMismatch] = events_q.evid_mismatch;
  end

  for (genvar c = 0; c < Counters; c++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counters_q[c] <= '0;
      end else if (clear_counters) begin
        counters_q[c] <= '0;
      end else if (count_up[c]) begin
        counters_q[c] <= counters_q[c] + 1'b1;
      end
    end
  end

  for (genvar l = 0; l < Links; l++) begin : g_link_counter
    logic [LinkCounters-1:0] link_up;

    assign link_up = {
      link_events_i[l].quarantine, link_events_i[l].errored, link_events_i[l].frame
    };

    for (genvar c = 0; c < LinkCounters; c++) begin : g_count
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          link_counters_q[l][c] <= '0;
        end else if (clear_counters) begin
          link_counters_q[l][c] <= '0;
        end else if (link_up[c]) begin
          link_counters_q[l][c] <= link_counters_q[l][c] + 1'b1;
        end
      end
    end
  end

  // assertions
  logic waiting;
  logic [JTP_APB_AW+JTP_APB_DW+4:0] request;

  assign waiting = psel_i && penable_i && !pready_o;
  assign request = {paddr_i, pwrite_i, pwdata_i, pstrb_i};

  // apb protocol, exactly one wait state
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> $stable(request));
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);

  // swaps only while armed, and the arm drops with the swap unless written again
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_taken_i |-> global_ctrl_q.swap_armed);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   swap_taken_i && !arm_write |=> !global_ctrl_q.swap_armed);

  // the build's configuration rules hold after every write
  assert property (@(posedge clk_i) disable iff (!rst_ni) global_ctrl_q.align != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) global_ctrl_q.orbit >= OrbitMin);
  for (genvar l = 0; l < Links; l++) begin : g_delay_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_ctrl_q[l].enable |-> JTP_ALIGN_W'(link_ctrl_q[l].delay) < global_ctrl_q.align);
  end

endmodule
