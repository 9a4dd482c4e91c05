// Reset synchronizer: asynchronous assertion, synchronous release
module mel_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // Constant one behind the reset
  mel_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (1'b1),
      .q_o  (rst_sync_n)
  );

`ifndef SYNTHESIS
  initial
    assert (STAGES >= 2)
    else $fatal(1, "mel_reset_sync needs at least two stages");
`endif

endmodule
