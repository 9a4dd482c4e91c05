// Gate-level reset check of the synthesized top, started from X
`timescale 1ns / 1ps

module mel_gls_tb;

  localparam int ColHitWidth = `COL_HIT_W;
  localparam int StripHitWidth = `STRIP_HIT_W;
  localparam int NumDc = `NUM_DC;
  localparam int NumSg = `NUM_SG;
  localparam int NumLanes = `NUM_LANES;
  localparam int BlockWidth = `BLOCK_W;
  localparam int TimeBusWidth = `TIME_BUS_W;
  localparam int StripsPerGroup = `STRIPS_PER_SG;
  localparam int ResetCycles = 20;
  localparam int RunCycles = 400;

  logic clk;
  logic rst_n;
  logic cmd_serial;
  logic [TimeBusWidth-1:0] time_bus;
  logic [NumDc-1:0] col_valid;
  logic [NumDc-1:0] col_ready;
  logic [NumDc*ColHitWidth-1:0] col_hit;
  logic [NumSg-1:0] strip_valid;
  logic [NumSg-1:0] strip_ready;
  logic [NumSg*StripHitWidth-1:0] strip_hit;
  logic [NumSg*StripsPerGroup-1:0] strip_prompt;
  logic [NumLanes-1:0] lane_strobe;
  logic [NumLanes*BlockWidth-1:0] lane_block;

  integer cycle;
  integer errors;

  mel_top dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_serial  (cmd_serial),
      .time_bus    (time_bus),
      .col_valid   (col_valid),
      .col_ready   (col_ready),
      .col_hit     (col_hit),
      .strip_valid (strip_valid),
      .strip_ready (strip_ready),
      .strip_hit   (strip_hit),
      .strip_prompt(strip_prompt),
      .lane_strobe (lane_strobe),
      .lane_block  (lane_block)
  );

  // 333 MHz clock
  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Quiet inputs, lane strobes every 16 cycles
  initial begin
    cmd_serial = 1'b0;
    col_valid = '0;
    col_hit = '0;
    strip_valid = '0;
    strip_hit = '0;
    strip_prompt = '0;
    lane_strobe = '0;
  end

  always @(posedge clk) begin
    lane_strobe <= (cycle % 16 == 0) ? {NumLanes{1'b1}} : '0;
  end

  // Control outputs must be known
  task automatic check_outputs(input string phase);
    if ((^{col_ready, strip_ready, time_bus, lane_block}) === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("FAIL %s cycle %0d: col_ready=%b strip_ready=%b time_bus=%h", phase, cycle,
                 col_ready, strip_ready, time_bus);
        $display("     lane_block=%h", lane_block);
      end
    end
  endtask

  // Ready must stay low in reset
  task automatic check_reset_ready;
    if (col_ready !== '0 || strip_ready !== '0) begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("FAIL reset cycle %0d: ready asserted (col %b, strip %b)", cycle, col_ready,
                 strip_ready);
      end
    end
  endtask

  // Reset from X, then run
  initial begin
    errors = 0;
    cycle  = 0;
    rst_n  = 1'bx;
    repeat (2) @(negedge clk);
    rst_n = 1'b0;
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= 2) begin
        check_outputs("reset");
        check_reset_ready();
      end
    end

    rst_n = 1'b1;
    for (cycle = ResetCycles; cycle < ResetCycles + RunCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs("run");
    end

    if (errors == 0) begin
      $display("PASS gate-level reset: outputs known for %0d cycles after reset", RunCycles);
    end else begin
      $display("FAIL gate-level reset: %0d cycles with unknown or asserted outputs", errors);
    end
    $finish;
  end

endmodule
