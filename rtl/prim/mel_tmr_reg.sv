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

`ifndef SYNTHESIS
  logic [WIDTH-1:0] agree;
  logic [WIDTH-1:0] loaded;

  assign agree  = (copy_q[0] ~^ copy_q[1]) & (copy_q[1] ~^ copy_q[2]);
  assign loaded = we_i ? d_i : q_o;

  // Vote and correction flags
  a_vote_majority :
  assert property (@(posedge clk) disable iff (!rst_n)
    q_o == (((copy_q[0] ~^ copy_q[1]) & copy_q[0]) | ((copy_q[0] ^ copy_q[1]) & copy_q[2])));

  a_corr_disagree :
  assert property (@(posedge clk) disable iff (!rst_n) corr_o == ~agree);

  // Load and scrub
  a_agreeing_bits_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (agree & (copy_q[0] ^ $past(
      loaded
  ))) == '0);

  // A bit upset in two cycles in a row would fire this as well.
  a_disagreement_scrubbed :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (~agree & ~$past(agree)) == '0);
`endif

endmodule
