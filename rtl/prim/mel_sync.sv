// Two-flop synchronizer for a single-bit level
module mel_sync #(
  parameter int unsigned STAGES = 2,
  parameter logic RESET_VALUE = 1'b0
) (
  input  logic clk,
  input  logic rst_n,
  input  logic d_i,
  output logic q_o
);

  (* async_reg = "true" *) logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{RESET_VALUE}};
    end else begin
      stage_q <= {stage_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = stage_q[STAGES-1];

`ifndef SYNTHESIS
  initial assert (STAGES >= 2)
  else $fatal(1, "mel_sync needs at least two stages");
`endif

endmodule
