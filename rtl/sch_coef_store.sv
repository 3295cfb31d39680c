module sch_coef_store
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    parameter type coef_cmd_t = sch_coef_cmd_t,
    parameter type coef_rec_t = sch_coef_rec_t,
    parameter type coef_rd_t = sch_coef_rd_t,
    parameter type coef_ab_t = sch_coef_ab_t,
    parameter type coef_gh_t = sch_coef_gh_t,
    parameter type coef_misc_t = sch_coef_misc_t,
    localparam int unsigned Pipes = CFG.pipelines
) (
    input logic clk_i,
    input logic rst_ni,

    // minimum amplitude, taken by idle banks
    input  logic [              1:0]                    bank_idle_i,
    input  logic [SCH_AMP_MIN_W-1:0]                    amp_min_i,
    output logic [              1:0][SCH_AMP_MIN_W-1:0] amp_min_o,

    // register commands
    input  coef_cmd_t cmd_i,
    input  coef_rec_t cmd_data_i,
    output logic      load_valid_o,
    output coef_rec_t load_data_o,

    // pipeline reads
    input  coef_rd_t   [Pipes-1:0] ab_rd_i,
    output coef_ab_t   [Pipes-1:0] ab_o,
    input  coef_rd_t   [Pipes-1:0] gh_rd_i,
    output coef_gh_t   [Pipes-1:0] gh_o,
    input  coef_rd_t   [Pipes-1:0] misc_rd_i,
    output coef_misc_t [Pipes-1:0] misc_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned Channels = CFG.channels;
  localparam int unsigned Depth = Links * Channels;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Banks = 2;

  function automatic logic [AddrW-1:0] address(logic [SCH_LINK_W-1:0] link,
                                               logic [SCH_CHAN_W-1:0] channel);
    return AddrW'(link * Channels) + AddrW'(channel);
  endfunction

  logic [AddrW-1:0] cmd_addr;
  coef_ab_t cmd_ab;
  coef_gh_t cmd_gh;
  coef_misc_t cmd_misc;
  logic load_q;
  logic load_bank_q;
  logic [Banks-1:0][SCH_AMP_MIN_W-1:0] amp_min_q;

  coef_ab_t ab_data[Pipes][Banks];
  coef_gh_t gh_data[Pipes][Banks];
  coef_misc_t misc_data[Pipes][Banks];
  logic [Pipes-1:0] ab_bank_q;
  logic [Pipes-1:0] gh_bank_q;
  logic [Pipes-1:0] misc_bank_q;

  // A bank takes the register only while idle, because no event of it is then in flight, so
  // every channel of an event sees one minimum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_min_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (bank_idle_i[b]) begin
          amp_min_q[b] <= amp_min_i;
        end
      end
    end
  end

  assign amp_min_o = amp_min_q;

  // store data split by group
  assign cmd_addr  = address(cmd_i.link, cmd_i.channel);

  always_comb begin
    cmd_ab = '0;
    cmd_ab.a = cmd_data_i.a;
    cmd_ab.b = cmd_data_i.b;
    cmd_gh = '0;
    cmd_gh.g = cmd_data_i.g;
    cmd_gh.h = cmd_data_i.h;
    cmd_misc = '0;
    cmd_misc.k1 = cmd_data_i.k1;
    cmd_misc.k2 = cmd_data_i.k2;
    cmd_misc.calib = cmd_data_i.calib;
    cmd_misc.threshold = cmd_data_i.threshold;
  end

  // one copy of both banks for every pipeline
  for (genvar p = 0; p < Pipes; p++) begin : g_pipe
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic cmd_hit;
      logic cmd_read;
      logic ab_read;
      logic gh_read;
      logic misc_read;

      // commands go to an idle bank, so they never meet a pipeline read here
      assign cmd_hit   = cmd_i.valid && cmd_i.bank == b[0];
      assign cmd_read  = cmd_hit && !cmd_i.store && p == 0;
      assign ab_read   = ab_rd_i[p].valid && ab_rd_i[p].bank == b[0];
      assign gh_read   = gh_rd_i[p].valid && gh_rd_i[p].bank == b[0];
      assign misc_read = misc_rd_i[p].valid && misc_rd_i[p].bank == b[0];

      sch_ram_1p #(
          .DEPTH(Depth),
          .WIDTH($bits(coef_ab_t))
      ) u_ab (
          .clk_i  (clk_i),
          .en_i   ((cmd_hit && cmd_i.store) || cmd_read || ab_read),
          .we_i   (cmd_hit && cmd_i.store),
          .addr_i (cmd_hit ? cmd_addr : address(ab_rd_i[p].link, ab_rd_i[p].channel)),
          .wdata_i(cmd_ab),
          .rdata_o(ab_data[p][b])
      );

      sch_ram_1p #(
          .DEPTH(Depth),
          .WIDTH($bits(coef_gh_t))
      ) u_gh (
          .clk_i  (clk_i),
          .en_i   ((cmd_hit && cmd_i.store) || cmd_read || gh_read),
          .we_i   (cmd_hit && cmd_i.store),
          .addr_i (cmd_hit ? cmd_addr : address(gh_rd_i[p].link, gh_rd_i[p].channel)),
          .wdata_i(cmd_gh),
          .rdata_o(gh_data[p][b])
      );

      sch_ram_1p #(
          .DEPTH(Depth),
          .WIDTH($bits(coef_misc_t))
      ) u_misc (
          .clk_i  (clk_i),
          .en_i   ((cmd_hit && cmd_i.store) || cmd_read || misc_read),
          .we_i   (cmd_hit && cmd_i.store),
          .addr_i (cmd_hit ? cmd_addr : address(misc_rd_i[p].link, misc_rd_i[p].channel)),
          .wdata_i(cmd_misc),
          .rdata_o(misc_data[p][b])
      );

      // assertions
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_hit && ab_read));
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_hit && gh_read));
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_hit && misc_read));
    end

    // read data of the bank that was addressed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ab_bank_q[p]   <= 1'b0;
        gh_bank_q[p]   <= 1'b0;
        misc_bank_q[p] <= 1'b0;
      end else begin
        if (ab_rd_i[p].valid) begin
          ab_bank_q[p] <= ab_rd_i[p].bank;
        end
        if (gh_rd_i[p].valid) begin
          gh_bank_q[p] <= gh_rd_i[p].bank;
        end
        if (misc_rd_i[p].valid) begin
          misc_bank_q[p] <= misc_rd_i[p].bank;
        end
      end
    end

    assign ab_o[p]   = ab_data[p][ab_bank_q[p]];
    assign gh_o[p]   = gh_data[p][gh_bank_q[p]];
    assign misc_o[p] = misc_data[p][misc_bank_q[p]];
  end

  // load from the first pipeline's copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      load_bank_q <= 1'b0;
    end else begin
      load_q <= cmd_i.valid && !cmd_i.store;
      if (cmd_i.valid && !cmd_i.store) begin
        load_bank_q <= cmd_i.bank;
      end
    end
  end

  always_comb begin
    load_data_o = '0;
    load_data_o.a = ab_data[0][load_bank_q].a;
    load_data_o.b = ab_data[0][load_bank_q].b;
    load_data_o.g = gh_data[0][load_bank_q].g;
    load_data_o.h = gh_data[0][load_bank_q].h;
    load_data_o.k1 = misc_data[0][load_bank_q].k1;
    load_data_o.k2 = misc_data[0][load_bank_q].k2;
    load_data_o.calib = misc_data[0][load_bank_q].calib;
    load_data_o.threshold = misc_data[0][load_bank_q].threshold;
  end

  assign load_valid_o = load_q;

  // assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_i.valid |-> 32'(cmd_i.link) < Links && 32'(cmd_i.channel) < Channels);
  for (genvar p = 0; p < Pipes; p++) begin : g_read_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ab_rd_i[p].valid |-> 32'(ab_rd_i[p].link) < Links && 32'(ab_rd_i[p].channel) < Channels);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        gh_rd_i[p].valid |-> 32'(gh_rd_i[p].link) < Links && 32'(gh_rd_i[p].channel) < Channels);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        misc_rd_i[p].valid |-> 32'(misc_rd_i[p].link) < Links
                            && 32'(misc_rd_i[p].channel) < Channels);
  end

endmodule
