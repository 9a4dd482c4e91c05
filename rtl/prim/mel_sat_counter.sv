// Saturating event counter, cleared when reported
module mel_sat_counter #(
    parameter int unsigned CNT_W = 24,
    parameter int unsigned INC_W = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear_i,
    input  logic [INC_W-1:0] inc_i,
    output logic [CNT_W-1:0] count_o
);

  function automatic logic [CNT_W-1:0] sat_add(logic [CNT_W-1:0] count, logic [INC_W-1:0] inc);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + (CNT_W + 1)'(inc);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  // The increment of the report cycle starts the next count
  logic [CNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= CNT_W'(inc_i);
    end else begin
      count_q <= sat_add(count_q, inc_i);
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  initial begin
    assert (INC_W <= CNT_W)
    else $fatal(1, "mel_sat_counter: increment wider than the count");
  end

  a_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == '1 && !clear_i |=> count_q == '1);
`endif

endmodule
