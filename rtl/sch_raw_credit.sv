module sch_raw_credit
  import sch_pkg::*;
#(
    parameter sch_cfg_t CFG = SCH_CFG_DEFAULT,
    localparam int unsigned Pipes = CFG.pipelines,
    localparam int unsigned ChanBitsW = $clog2(CFG.max_window * CFG.sample_width + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,
    input logic [7:0] rate_i,
    input logic [SCH_RAW_BITS_W-1:0] burst_i,
    input logic [Pipes-1:0][ChanBitsW-1:0] debit_i,
    output logic [SCH_RAW_BITS_W-1:0] credit_o
);

  // quarter bits, with headroom for debits granted just before a burst is lowered
  localparam int unsigned LevelW = SCH_RAW_BITS_W + 2;
  localparam int unsigned SpentW = LevelW + 2;

  // the bucket is kept as the amount spent below the burst, so it is full after reset
  logic [SpentW-1:0] spent;
  logic [SpentW-1:0] cap;
  logic [SpentW-1:0] debit;
  logic [SpentW-1:0] gain;
  logic [SpentW-1:0] charged;
  logic [SpentW-1:0] spent_next;
  logic [LevelW-1:0] level;

  always_comb begin
    debit = '0;
    for (int p = 0; p < Pipes; p++) begin
      debit = debit + SpentW'({debit_i[p], 2'b00});
    end
  end

  assign cap = SpentW'({burst_i, 2'b00});
  assign gain = tick_i ? SpentW'(rate_i) : '0;
  assign charged = spent + debit;
  assign spent_next = (charged > gain) ? charged - gain : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spent <= '0;
      level <= '0;
    end else begin
      spent <= spent_next;
      level <= (cap > spent_next) ? LevelW'(cap - spent_next) : '0;
    end
  end

  assign credit_o = level[LevelW-1:2];

  // assertions
  logic idle;

  assign idle = !tick_i && debit == '0;

  assert property (@(posedge clk_i) disable iff (!rst_ni) !charged[SpentW-1]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> SpentW'(level) <= $past(cap));
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle |=> $stable(spent));

endmodule
