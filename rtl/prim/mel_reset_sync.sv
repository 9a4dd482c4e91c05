// Reset synchronizer: asynchronous assertion, synchronous release
module mel_reset_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n,
  output logic rst_sync_n
);

  (* async_reg = "true" *) logic [STAGES-1:0] stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = stage_q[STAGES-1];

`ifndef SYNTHESIS
  initial assert (STAGES >= 2)
  else $fatal(1, "mel_reset_sync needs at least two stages");
`endif

endmodule
