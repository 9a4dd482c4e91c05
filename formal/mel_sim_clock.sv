// Clock, cycle count and resets of the property simulations
module mel_sim_clock #(
    parameter int unsigned CYCLES = 200000
) (
    output logic        clk,
    output logic        rst_n,
    output int unsigned cycle
);

  localparam int unsigned RESET_AT = CYCLES / 2;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Power-on reset for three cycles
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  // Reset again in mid-run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == RESET_AT) begin
      rst_n <= 1'b0;
    end else if (cycle == RESET_AT + 3) begin
      rst_n <= 1'b1;
    end
  end

endmodule
