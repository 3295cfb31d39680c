package sch_jtp_formal_pkg;

  import sch_jtp_pkg::*;

  // top-K merge with every key of a small width
  localparam int unsigned JTP_FORMAL_MERGE_DEPTH = 3;
  localparam int unsigned JTP_FORMAL_MERGE_KEY_W = 4;
  localparam int unsigned JTP_FORMAL_MERGE_DATA_W = 2;

  // readout with two links and the smallest output FIFO that holds two tower fragments
  localparam sch_jtp_cfg_t JTP_FORMAL_READOUT_CFG = '{links: 2, top_k: 4, out_fifo_depth: 16};

endpackage
