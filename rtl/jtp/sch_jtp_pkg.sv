package sch_jtp_pkg;

  // build limits
  localparam int unsigned JTP_MAX_LINKS = 16;
  localparam int unsigned JTP_MAX_TOP_K = 8;

  // grid
  localparam int unsigned JTP_ROWS = 12;
  localparam int unsigned JTP_MARGIN = 2;
  localparam int unsigned JTP_CORE_ROWS = JTP_ROWS - 2 * JTP_MARGIN;
  localparam int unsigned JTP_BLOCKS = JTP_CORE_ROWS / 2;
  localparam int unsigned JTP_TOWER_W = 10;
  localparam logic [JTP_TOWER_W-1:0] JTP_TOWER_FULL = '1;
  localparam int unsigned JTP_TOWERS_W = JTP_ROWS * JTP_TOWER_W;

  // field widths
  localparam int unsigned JTP_LINK_W = 4;
  localparam int unsigned JTP_PAIR_W = 3;
  localparam int unsigned JTP_ROW_W = 4;
  localparam int unsigned JTP_COL_W = 4;
  localparam int unsigned JTP_XING_W = 16;
  localparam int unsigned JTP_BCID_W = 12;
  localparam int unsigned JTP_BCID_BYTE_W = 8;
  localparam int unsigned JTP_EVID_W = 24;
  localparam int unsigned JTP_DELAY_W = 3;
  localparam int unsigned JTP_ALIGN_W = 4;
  localparam int unsigned JTP_WEIGHT_W = 8;
  localparam int unsigned JTP_COUNT_W = 16;
  localparam int unsigned JTP_S3_W = 14;
  localparam int unsigned JTP_S5_W = 15;
  localparam int unsigned JTP_TOTAL_W = 17;
  localparam int unsigned JTP_MULT_W = 3;
  localparam int unsigned JTP_THRESHOLDS = 8;
  localparam int unsigned JTP_ISO_FRACTION_W = 8;
  localparam int unsigned JTP_ISO_OFFSET_W = 14;

  // rings and queues
  localparam int unsigned JTP_RING_DEPTH = 512;
  localparam int unsigned JTP_RING_AW = 9;
  localparam int unsigned JTP_ACCEPT_DEPTH = 16;
  localparam int unsigned JTP_QCOUNT_W = 5;
  localparam int unsigned JTP_EXPIRE_AGE = JTP_RING_DEPTH - 8;
  localparam int unsigned JTP_AGE_MARGIN_W = 9;
  localparam int unsigned JTP_BANK_DRAIN = 32;

  // output
  localparam int unsigned JTP_AXI_W = 128;
  localparam int unsigned JTP_RECORD_WORDS = 4;
  localparam int unsigned JTP_RECORD_W = JTP_RECORD_WORDS * JTP_AXI_W;
  localparam int unsigned JTP_OBJECT_W = 24;
  localparam int unsigned JTP_WORDS_W = 8;
  localparam logic [7:0] JTP_MARKER = 8'h5A;
  localparam logic [31:0] JTP_ID = 32'h534A5450;

  // apb
  localparam int unsigned JTP_APB_AW = 12;
  localparam int unsigned JTP_APB_DW = 32;

  typedef struct packed {
    int unsigned links;
    int unsigned top_k;
    int unsigned out_fifo_depth;
  } sch_jtp_cfg_t;

  localparam sch_jtp_cfg_t JTP_CFG_DEFAULT = '{links: 16, top_k: 6, out_fifo_depth: 64};

  // derived sizes
  function automatic int unsigned jtp_pairs(sch_jtp_cfg_t cfg);
    return cfg.links / 2;
  endfunction

  function automatic int unsigned jtp_core_pairs(sch_jtp_cfg_t cfg);
    return cfg.links / 2 - JTP_MARGIN;
  endfunction

  function automatic int unsigned jtp_rt_latency(sch_jtp_cfg_t cfg);
    return cfg.links / 2 + 16;
  endfunction

  function automatic int unsigned jtp_fragment_words(sch_jtp_cfg_t cfg);
    return 1 + JTP_RECORD_WORDS + cfg.links;
  endfunction

  typedef logic [JTP_TOWER_W-1:0] jtp_tower_t;
  typedef jtp_tower_t [JTP_ROWS-1:0] jtp_column_t;

  // ring row
  typedef struct packed {
    logic second_frame;
    logic missing;
    logic bcid_mismatch;
    logic frame_error;
  } sch_jtp_row_status_t;

  typedef struct packed {
    sch_jtp_row_status_t status;
    jtp_column_t towers;
  } sch_jtp_row_t;

  // per-link control from the registers
  typedef struct packed {
    logic enable;
    logic force_quarantine;
    logic auto_rejoin;
    logic [JTP_DELAY_W-1:0] delay;
    logic [JTP_WEIGHT_W-1:0] error_weight;
    logic [JTP_COUNT_W-1:0] error_limit;
    logic [JTP_COUNT_W-1:0] stuck_limit;
    logic [JTP_COUNT_W-1:0] rejoin_count;
  } sch_jtp_link_ctrl_t;

  // per-link state, ingress to processing and registers
  typedef struct packed {
    logic enabled;
    logic quarantined;
    logic joining;
    logic cause_forced;
    logic cause_stuck;
    logic cause_score;
    logic [JTP_COUNT_W-1:0] score;
    logic [JTP_COUNT_W-1:0] clean_run;
    logic [JTP_XING_W-1:0] first_crossing;
  } sch_jtp_link_state_t;

  // global control from the registers
  typedef struct packed {
    logic enable;
    logic tower_readout;
    logic [JTP_BCID_W-1:0] orbit;
    logic [JTP_ALIGN_W-1:0] align;
    logic [JTP_QCOUNT_W-1:0] queue_busy_level;
    logic [JTP_AGE_MARGIN_W-1:0] age_margin;
    logic swap_armed;
    logic [JTP_BCID_W-1:0] swap_bcid;
  } sch_jtp_global_ctrl_t;

  // one bank of trigger settings
  typedef struct packed {
    logic [JTP_TOWER_W-1:0] cluster_seed;
    logic [JTP_S5_W-1:0] jet_seed;
    logic [JTP_ISO_FRACTION_W-1:0] iso_fraction;
    logic [JTP_ISO_OFFSET_W-1:0] iso_offset;
    logic [JTP_THRESHOLDS-1:0][JTP_S5_W-1:0] jet_threshold;
    logic [JTP_THRESHOLDS-1:0][JTP_S3_W-1:0] cluster_threshold;
    logic [JTP_THRESHOLDS-1:0] cluster_iso_only;
  } sch_jtp_bank_t;

  // tower table of one bank, one entry a tower
  typedef struct packed {
    logic mask;
    logic [JTP_TOWER_W-1:0] noise_cut;
  } sch_jtp_tower_ctrl_t;

  typedef sch_jtp_tower_ctrl_t [JTP_MAX_LINKS-1:0][JTP_ROWS-1:0] sch_jtp_tower_table_t;

  // processing schedule, timing to ingress and tower prep, one column pair a cycle
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [JTP_PAIR_W-1:0] pair;
    logic [JTP_XING_W-1:0] crossing;
    logic bank;
  } sch_jtp_sched_t;

  // crossing close, timing to record stage, in the cycle of the first real-time word
  typedef struct packed {
    logic valid;
    logic record_valid;
    logic [JTP_XING_W-1:0] crossing;
    logic [JTP_BCID_W-1:0] bcid;
    logic bank;
  } sch_jtp_close_t;

  // prepared column pair, tower prep to window engine
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [JTP_PAIR_W-1:0] pair;
    logic [JTP_XING_W-1:0] crossing;
    logic bank;
    jtp_column_t [1:0] towers;
    logic [1:0][JTP_ROWS-1:0] saturated;
    logic [JTP_MAX_LINKS-1:0] zeroed_links;
    logic [JTP_MAX_LINKS-1:0] inactive_links;
  } sch_jtp_columns_t;

  // trigger objects
  typedef struct packed {
    logic saturated;
    logic [JTP_COL_W-1:0] column;
    logic [JTP_ROW_W-1:0] row;
    logic [JTP_S5_W-1:0] energy;
  } sch_jtp_jet_t;

  typedef struct packed {
    logic saturated;
    logic isolated;
    logic [JTP_COL_W-1:0] column;
    logic [JTP_ROW_W-1:0] row;
    logic [JTP_S3_W-1:0] energy;
  } sch_jtp_cluster_t;

  // candidates of one core column pair, window engine to sorter, at most one a 2x2 block
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [JTP_XING_W-1:0] crossing;
    logic bank;
    logic [JTP_BLOCKS-1:0] jet_valid;
    sch_jtp_jet_t [JTP_BLOCKS-1:0] jets;
    logic [JTP_BLOCKS-1:0] cluster_valid;
    sch_jtp_cluster_t [JTP_BLOCKS-1:0] clusters;
    logic [JTP_TOTAL_W-1:0] core_sum;
    logic core_saturated;
    logic [JTP_MAX_LINKS-1:0] zeroed_links;
    logic [JTP_MAX_LINKS-1:0] inactive_links;
  } sch_jtp_candidates_t;

  // result of one crossing, sorter to record stage
  typedef struct packed {
    logic valid;
    logic [JTP_XING_W-1:0] crossing;
    logic bank;
    sch_jtp_jet_t [JTP_MAX_TOP_K-1:0] jets;
    sch_jtp_cluster_t [JTP_MAX_TOP_K-1:0] clusters;
    logic [JTP_THRESHOLDS-1:0][JTP_MULT_W-1:0] jet_mult;
    logic [JTP_THRESHOLDS-1:0][JTP_MULT_W-1:0] cluster_mult;
    logic [JTP_TOTAL_W-1:0] total;
    logic jet_overflow;
    logic cluster_overflow;
    logic [JTP_MAX_LINKS-1:0] zeroed_links;
    logic [JTP_MAX_LINKS-1:0] inactive_links;
  } sch_jtp_result_t;

  // record word 0
  typedef struct packed {
    logic [JTP_MAX_LINKS-1:0] inactive_links;
    logic [JTP_MAX_LINKS-1:0] zeroed_links;
    logic [JTP_THRESHOLDS-1:0][JTP_MULT_W-1:0] cluster_mult;
    logic [JTP_THRESHOLDS-1:0][JTP_MULT_W-1:0] jet_mult;
    logic [14:0] reserved;
    logic [JTP_TOTAL_W-1:0] total;
    logic cluster_overflow;
    logic jet_overflow;
    logic bank;
    logic valid;
    logic [JTP_BCID_W-1:0] bcid;
  } sch_jtp_summary_t;

  // the whole record, word 0 in the low 128 bits
  typedef struct packed {
    sch_jtp_cluster_t [JTP_MAX_TOP_K-1:0] clusters;
    sch_jtp_jet_t [JTP_MAX_TOP_K-1:0] jets;
    sch_jtp_summary_t summary;
  } sch_jtp_record_t;

  // last record written to the record ring
  typedef struct packed {
    logic valid;
    logic [JTP_XING_W-1:0] crossing;
  } sch_jtp_written_t;

  // ring reads: request with its slot, data in the cycle after the grant
  typedef struct packed {
    logic valid;
    logic [JTP_RING_AW-1:0] slot;
  } sch_jtp_ring_req_t;

  // accept queue entry
  typedef struct packed {
    logic [JTP_EVID_W-1:0] evid;
    logic [JTP_BCID_W-1:0] bcid;
    logic [JTP_XING_W-1:0] crossing;
    logic towers;
    logic expired;
    logic accepts_lost;
    logic evid_jump;
  } sch_jtp_accept_t;

  // fragment header flags, header bits 79:72
  typedef struct packed {
    logic [3:0] reserved;
    logic towers;
    logic evid_jump;
    logic accepts_lost;
    logic expired;
  } sch_jtp_frag_flags_t;

  typedef struct packed {
    logic [7:0] marker;
    logic [JTP_EVID_W-1:0] evid;
    logic [JTP_BCID_W-1:0] bcid;
    logic [3:0] reserved_hi;
    sch_jtp_frag_flags_t flags;
    logic [JTP_WORDS_W-1:0] words;
    logic [47:0] reserved_lo;
    logic [3:0] top_k;
    logic [3:0] reserved_build;
    logic [7:0] links;
  } sch_jtp_header_t;

  // tower readout word
  typedef struct packed {
    logic [JTP_LINK_W-1:0] link;
    sch_jtp_row_status_t status;
    jtp_column_t towers;
  } sch_jtp_tower_word_t;

  // counter increments, units to registers
  typedef struct packed {
    logic processed;
    logic invalid;
    logic jet_overflow;
    logic cluster_overflow;
    logic accepted;
    logic fragment;
    logic accept_lost;
    logic expired;
    logic busy_crossing;
    logic timing_error;
    logic evid_mismatch;
  } sch_jtp_events_t;

  typedef struct packed {
    logic frame;
    logic errored;
    logic quarantine;
  } sch_jtp_link_events_t;

endpackage
