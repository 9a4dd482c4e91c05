// Hot-pixel rate interval counter
//
// One free-running cycle counter marks the end of each interval of
// 2^(HOT_INTERVAL_BASE + interval) cycles, and a write of either hot register
// restarts it. The tick toward the double columns is registered here and once
// more at every column input, so a column sees the clear two cycles after the
// cycle in which we decide it.
module mel_hot_timer
  import mel_pkg::*;
#(
    parameter logic [HOT_LIMIT_W-1:0] RESET_LIMIT = '0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic      [   HOT_LIMIT_W-1:0] limit_i,
    input  logic      [HOT_INTERVAL_W-1:0] interval_i,
    input  logic                           restart_i,
    output hot_tick_t                      hot_tick_o
);

  // Interval length, the register clamps the exponent on write
  logic [HOT_PERIOD_W-1:0] period_mask;
  logic [            31:0] period_log;

  assign period_log  = HOT_INTERVAL_BASE + 32'(interval_i);
  assign period_mask = (HOT_PERIOD_W'(1) << period_log) - HOT_PERIOD_W'(1);

  // Cycle counter
  // The count runs one ahead of the cycle within the interval, and the clear
  // leaves here a cycle before the column sees it, so a count with all
  // interval bits set marks the second cycle before a boundary. Reset loads
  // one for the interval that starts in the first cycle after release, and a
  // restart seen in the cycle after the register write loads zero for the
  // interval that starts two cycles later.
  logic [HOT_PERIOD_W-1:0] count_q;
  logic                    restart_q;
  logic                    boundary;

  assign boundary = (count_q & period_mask) == period_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= HOT_PERIOD_W'(1);
      restart_q <= 1'b0;
    end else begin
      count_q   <= restart_q ? '0 : count_q + HOT_PERIOD_W'(1);
      restart_q <= restart_i;
    end
  end

  // Tick register
  // The limit follows the register one cycle after it is written, which is
  // the cycle of the restart clear, because every write of it restarts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_tick_o.clear <= 1'b0;
      hot_tick_o.limit <= RESET_LIMIT;
    end else begin
      hot_tick_o.clear <= boundary || restart_q;
      hot_tick_o.limit <= limit_i;
    end
  end

`ifndef SYNTHESIS
  // Reference interval
  // Cycles since the last clear, where reset stands for a clear one cycle
  // before the first cycle after release. A clear is due when the interval
  // in force has elapsed or two cycles after a restart request.
  localparam int unsigned ELAPSED_W = HOT_PERIOD_W + 1;

  logic [ELAPSED_W-1:0] elapsed_q;
  logic [ELAPSED_W-1:0] period_q;
  logic                 restart_d2_q;
  logic                 clear_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q    <= ELAPSED_W'(1);
      period_q     <= ELAPSED_W'(1) << HOT_INTERVAL_BASE;
      restart_d2_q <= 1'b0;
    end else begin
      elapsed_q    <= hot_tick_o.clear ? ELAPSED_W'(1) : elapsed_q + ELAPSED_W'(1);
      period_q     <= ELAPSED_W'(1) << period_log;
      restart_d2_q <= restart_q;
    end
  end

  assign clear_due = restart_d2_q || (elapsed_q == period_q);

  a_clear_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) hot_tick_o.clear == clear_due);

  a_restart_clear :
  assert property (@(posedge clk) disable iff (!rst_n) restart_i |-> ##2 hot_tick_o.clear);

  a_limit_with_clear :
  assert property (@(posedge clk) disable iff (!rst_n) hot_tick_o.limit != $past(
      hot_tick_o.limit
  ) |-> hot_tick_o.clear);

  a_interval_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    interval_i <= HOT_INTERVAL_W'(HOT_INTERVAL_MAX));
`endif

endmodule
