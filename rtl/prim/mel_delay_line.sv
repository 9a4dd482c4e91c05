// Delay line with reset, every stage visible
module mel_delay_line #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  T                 in_i,
    output T     [DEPTH-1:0] stage_o
);

  T [DEPTH-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q[0] <= in_i;
      for (int d = 1; d < DEPTH; d++) begin
        stage_q[d] <= stage_q[d-1];
      end
    end
  end

  assign stage_o = stage_q;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "mel_delay_line: no stage");
  end
`endif

endmodule
