package sch_pkg;

  // build limits
  localparam int unsigned SCH_MAX_LINKS = 16;
  localparam int unsigned SCH_MAX_CHANNELS = 12;
  localparam int unsigned SCH_MAX_WINDOW = 9;
  localparam int unsigned SCH_MAX_SAMPLE_W = 12;
  localparam int unsigned SCH_MAX_PIPES = 2;
  localparam int unsigned SCH_MIN_WINDOW = 5;

  // field widths
  localparam int unsigned SCH_LINK_W = 4;
  localparam int unsigned SCH_CHAN_W = 4;
  localparam int unsigned SCH_WIN_W = 4;
  localparam int unsigned SCH_XING_W = 16;
  localparam int unsigned SCH_BCID_W = 12;
  localparam int unsigned SCH_BCID_BYTE_W = 8;
  localparam int unsigned SCH_EVID_W = 24;
  localparam int unsigned SCH_OFFSET_W = 8;
  localparam int unsigned SCH_DELAY_W = 4;
  localparam int unsigned SCH_WEIGHT_W = 4;
  localparam int unsigned SCH_BANK_COUNT_W = 12;
  localparam int unsigned SCH_AMP_MIN_W = 16;

  // ring, accept queue and derandomizer
  localparam int unsigned SCH_RING_DEPTH = 512;
  localparam int unsigned SCH_RING_AW = 9;
  localparam int unsigned SCH_RING_REACH = SCH_RING_DEPTH - 2;
  localparam int unsigned SCH_ACCEPT_DEPTH = 16;
  localparam int unsigned SCH_QPTR_W = 5;
  localparam int unsigned SCH_DERAND_EVENTS = 8;
  localparam int unsigned SCH_SLOT_W = 3;
  localparam int unsigned SCH_JOIN_SPAN = 1024;

  // Accept sequence numbers order the fragments at the output. Waiting fragments span fewer than
  // 2^(SCH_SEQ_W-1) accepts, so their ages compare correctly modulo 2^SCH_SEQ_W.
  localparam int unsigned SCH_SEQ_W = 7;

  // coefficient record
  localparam int unsigned SCH_COEF_W = 16;
  localparam int unsigned SCH_COEF_COUNT = 4 * SCH_MAX_WINDOW + 4;
  localparam int unsigned SCH_COEF_REC_W = SCH_COEF_COUNT * SCH_COEF_W;
  localparam int unsigned SCH_STAGING_WORDS = SCH_COEF_REC_W / 32;

  // output
  localparam int unsigned SCH_AXI_W = 128;
  localparam int unsigned SCH_RECORD_W = 64;
  localparam int unsigned SCH_REC_AW = 6;
  localparam int unsigned SCH_RAW_AW = 6;
  localparam int unsigned SCH_RAW_BITS_W = 16;
  localparam int unsigned SCH_RAW_WORDS_W = 8;
  localparam logic [7:0] SCH_HEADER_MARKER = 8'hA5;

  // apb
  localparam int unsigned SCH_APB_AW = 12;
  localparam int unsigned SCH_APB_DW = 32;

  typedef struct packed {
    int unsigned links;
    int unsigned channels;
    int unsigned max_window;
    int unsigned sample_width;
    int unsigned pipelines;
    int unsigned record_fifo_depth;
    int unsigned raw_fifo_depth;
  } sch_cfg_t;

  localparam sch_cfg_t SCH_CFG_DEFAULT = '{
      links: 16,
      channels: 12,
      max_window: 9,
      sample_width: 10,
      pipelines: 2,
      record_fifo_depth: 64,
      raw_fifo_depth: 64
  };

  // derived sizes
  function automatic int unsigned sch_samples_w(sch_cfg_t cfg);
    return cfg.channels * cfg.sample_width;
  endfunction

  function automatic int unsigned sch_frame_w(sch_cfg_t cfg);
    return cfg.channels * cfg.sample_width + SCH_BCID_BYTE_W;
  endfunction

  function automatic int unsigned sch_record_words(sch_cfg_t cfg);
    return (cfg.channels + 1) / 2;
  endfunction

  function automatic int unsigned sch_fragment_rec_words(sch_cfg_t cfg);
    return 1 + (cfg.channels + 1) / 2;
  endfunction

  function automatic int unsigned sch_raw_max_bits(sch_cfg_t cfg);
    return cfg.channels * cfg.max_window * cfg.sample_width;
  endfunction

  function automatic int unsigned sch_raw_max_words(sch_cfg_t cfg);
    return (cfg.channels * cfg.max_window * cfg.sample_width + SCH_AXI_W - 1) / SCH_AXI_W;
  endfunction

  // ring row status
  typedef struct packed {
    logic missing;
    logic bcid_mismatch;
    logic frame_error;
  } sch_row_status_t;

  // event status flags, header bits 103:96
  typedef struct packed {
    logic strobe_error;
    logic raw_dropped;
    logic accepts_lost;
    logic evid_jump;
    logic window_lost;
    logic missing;
    logic bcid_mismatch;
    logic frame_error;
  } sch_evflags_t;

  // channel record flags, record bits 11:4
  typedef struct packed {
    logic raw_dropped;
    logic raw_sent;
    logic phase_invalid;
    logic quality_clamped;
    logic phase_clamped;
    logic energy_clamped;
    logic sample_high;
    logic sample_low;
  } sch_recflags_t;

  typedef struct packed {
    logic signed [19:0] energy;
    logic signed [15:0] phase;
    logic [15:0] quality;
    sch_recflags_t flags;
    logic [SCH_CHAN_W-1:0] channel;
  } sch_record_t;

  typedef struct packed {
    logic [7:0] marker;
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_WIN_W-1:0] window;
    logic [SCH_CHAN_W-1:0] channels;
    logic bank;
    logic [2:0] reserved_hi;
    sch_evflags_t flags;
    logic [SCH_EVID_W-1:0] evid;
    logic [SCH_BCID_W-1:0] bcid;
    logic [SCH_MAX_CHANNELS-1:0] raw_mask;
    logic [SCH_RAW_WORDS_W-1:0] raw_words;
    logic [23:0] reserved_lo;
    logic [SCH_MAX_LINKS-1:0] live;
  } sch_header_t;

  // per-link control from the registers
  typedef struct packed {
    logic enable;
    logic force_quarantine;
    logic auto_rejoin;
    logic [SCH_DELAY_W-1:0] delay;
    logic [7:0] error_weight;
    logic [15:0] error_limit;
    logic [15:0] stuck_limit;
    logic [15:0] rejoin_count;
    logic [SCH_WEIGHT_W-1:0] weight;
    logic [7:0] raw_rate;
    logic [15:0] raw_burst;
  } sch_link_ctrl_t;

  typedef struct packed {
    logic [SCH_WIN_W-1:0] window;
    logic signed [SCH_OFFSET_W-1:0] offset;
  } sch_bank_ctrl_t;

  typedef struct packed {
    logic enable;
    logic [SCH_BCID_W-1:0] orbit;
    logic [SCH_AMP_MIN_W-1:0] amp_min;
    logic [3:0] link_busy_level;
    logic [4:0] queue_busy_level;
    logic [SCH_EVID_W-1:0] swap_evid;
    sch_bank_ctrl_t [1:0] bank;
  } sch_global_ctrl_t;

  // link health, ingress to synchronizer and registers
  typedef struct packed {
    logic active;
    logic joining;
    logic [SCH_XING_W-1:0] clean_since;
  } sch_link_state_t;

  typedef struct packed {
    logic quarantined;
    logic cause_forced;
    logic cause_stuck;
    logic cause_score;
    logic [15:0] score;
    logic [15:0] clean_run;
  } sch_link_health_t;

  // accept queue entry
  typedef struct packed {
    logic [SCH_EVID_W-1:0] evid;
    logic [SCH_BCID_W-1:0] bcid;
    logic [SCH_XING_W-1:0] start;
    logic [SCH_WIN_W-1:0] window;
    logic bank;
    logic [SCH_SEQ_W-1:0] seq;
    logic [SCH_MAX_LINKS-1:0] live;
    logic evid_jump;
    logic accepts_lost;
    logic strobe_error;
    logic window_lost;
  } sch_accept_t;

  // derandomizer event descriptor
  typedef struct packed {
    logic [SCH_EVID_W-1:0] evid;
    logic [SCH_BCID_W-1:0] bcid;
    logic [SCH_WIN_W-1:0] window;
    logic bank;
    logic [SCH_SEQ_W-1:0] seq;
    logic [SCH_MAX_LINKS-1:0] live;
    sch_evflags_t flags;
  } sch_desc_t;

  // ring read, event builder to ingress
  typedef struct packed {
    logic valid;
    logic [SCH_RING_AW-1:0] addr;
  } sch_ring_req_t;

  // derandomizer read, feeder to event builder
  typedef struct packed {
    logic valid;
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_WIN_W-1:0] row;
    logic pop;
  } sch_derand_req_t;

  // scheduler grant to a feeder
  typedef struct packed {
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_REC_AW-1:0] rec_base;
    sch_desc_t desc;
  } sch_grant_t;

  // feeder to packer, one per link event
  typedef sch_grant_t sch_pack_event_t;

  // feeder to filter pipeline, one per channel
  typedef struct packed {
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_CHAN_W-1:0] channel;
    logic first;
    logic last;
    logic bank;
    logic [SCH_WIN_W-1:0] window;
    logic [SCH_MAX_WINDOW-1:0][SCH_MAX_SAMPLE_W-1:0] samples;
  } sch_chan_t;

  // filter pipeline to packer, one per channel
  typedef struct packed {
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_CHAN_W-1:0] channel;
    logic first;
    logic last;
    logic [SCH_WIN_W-1:0] window;
    logic raw_request;
    sch_record_t record;
    logic [SCH_MAX_WINDOW-1:0][SCH_MAX_SAMPLE_W-1:0] samples;
  } sch_result_t;

  // coefficients, in staging order from bit 0: a, b, g, h, k1, k2, calib, threshold
  typedef struct packed {
    logic signed [SCH_COEF_W-1:0] threshold;
    logic [SCH_COEF_W-1:0] calib;
    logic signed [SCH_COEF_W-1:0] k2;
    logic signed [SCH_COEF_W-1:0] k1;
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] h;
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] g;
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] b;
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] a;
  } sch_coef_rec_t;

  typedef struct packed {
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] b;
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] a;
  } sch_coef_ab_t;

  typedef struct packed {
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] h;
    logic [SCH_MAX_WINDOW-1:0][SCH_COEF_W-1:0] g;
  } sch_coef_gh_t;

  typedef struct packed {
    logic signed [SCH_COEF_W-1:0] threshold;
    logic [SCH_COEF_W-1:0] calib;
    logic signed [SCH_COEF_W-1:0] k2;
    logic signed [SCH_COEF_W-1:0] k1;
  } sch_coef_misc_t;

  typedef struct packed {
    logic valid;
    logic bank;
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_CHAN_W-1:0] channel;
  } sch_coef_rd_t;

  typedef struct packed {
    logic valid;
    logic store;
    logic bank;
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_CHAN_W-1:0] channel;
  } sch_coef_cmd_t;

  // packer to output buffers
  typedef struct packed {
    logic valid;
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_REC_AW-1:0] addr;
    logic commit;
    logic bank;
    logic [SCH_AXI_W-1:0] data;
  } sch_rec_wr_t;

  typedef struct packed {
    logic valid;
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_AXI_W-1:0] data;
  } sch_raw_wr_t;

  typedef struct packed {
    logic valid;
    logic [SCH_LINK_W-1:0] link;
    logic [SCH_RAW_BITS_W-1:0] bits;
  } sch_raw_debit_t;

  // synchronizer status to the registers
  typedef struct packed {
    logic active_bank;
    logic swap_armed;
    logic [1:0] bank_idle;
    logic [1:0][SCH_BANK_COUNT_W-1:0] bank_count;
    logic [4:0] queue_level;
    logic queue_busy;
  } sch_sync_status_t;

  // counter increments, one cycle each
  typedef struct packed {
    logic accept;
    logic accept_lost;
    logic evid_mismatch;
    logic timing_error;
  } sch_global_count_t;

endpackage
