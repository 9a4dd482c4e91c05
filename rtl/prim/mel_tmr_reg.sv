// Triplicated register with bitwise majority vote and scrub
module mel_tmr_reg #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic [WIDTH-1:0] corr_o
);

  // All three copies load the same value, so synthesis merges them unless the
  // flops themselves carry keep. Yosys ignores keep on the signal here, and
  // the synthesis script must set it on the flop cells of this module.
  (* keep *) logic [2:0][WIDTH-1:0] copy_q;
  (* keep *) logic [WIDTH-1:0] vote;
  logic [WIDTH-1:0] next;

  assign vote   = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);
  assign corr_o = (copy_q[0] ^ copy_q[1]) | (copy_q[1] ^ copy_q[2]);
  assign q_o    = vote;
  assign next   = we_i ? d_i : vote;

  // Load or scrub
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= {3{RESET_VALUE}};
    end else begin
      copy_q <= {3{next}};
    end
  end

endmodule
