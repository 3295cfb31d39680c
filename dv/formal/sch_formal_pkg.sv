package sch_formal_pkg;

  import sch_pkg::*;

  // smallest legal build, with both pipelines
  localparam sch_cfg_t SCH_FORMAL_CFG = '{
      links: 4,
      channels: 6,
      max_window: 5,
      sample_width: 10,
      pipelines: 2,
      record_fifo_depth: 32,
      raw_fifo_depth: 32
  };

  // the output buffer at its default depth
  localparam sch_cfg_t SCH_FORMAL_BUFFER_CFG = '{
      links: SCH_FORMAL_CFG.links,
      channels: SCH_FORMAL_CFG.channels,
      max_window: SCH_FORMAL_CFG.max_window,
      sample_width: SCH_FORMAL_CFG.sample_width,
      pipelines: SCH_FORMAL_CFG.pipelines,
      record_fifo_depth: 64,
      raw_fifo_depth: 64
  };

  // every depth that the units give sch_fifo
  localparam int unsigned SCH_FORMAL_FIFOS = 3;
  localparam int unsigned SCH_FORMAL_FIFO_DEPTH[SCH_FORMAL_FIFOS] = '{3, 4, 8};
  localparam int unsigned SCH_FORMAL_FIFO_MAX_DEPTH = 8;
  localparam int unsigned SCH_FORMAL_FIFO_COUNT_W = 4;

  typedef logic [7:0] sch_formal_word_t;

endpackage
