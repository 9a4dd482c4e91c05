// Registered epoch release and the squash of a checked hit of that epoch
//
// Sources register the release once, in step with the match core's own copy.
// A checked hit whose epoch index is released in that cycle would reach the
// core or the cluster table after the release, so we squash it and the source
// counts it as a no-epoch discard.
module mel_release_squash
  import mel_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  release_t release_i,
    input  logic     pass_i,
    input  logic     epoch_i,
    output release_t release_o,
    output logic     valid_o,
    output logic     squash_o
);

  release_t release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= release_i;
    end
  end

  assign squash_o  = pass_i && release_q.valid && (release_q.idx == epoch_i);
  assign valid_o   = pass_i && !squash_o;
  assign release_o = release_q;

`ifndef SYNTHESIS
  a_release_registered :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> release_o == $past(release_i));

  a_squash_released_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    squash_o == (pass_i && release_o.valid && release_o.idx == epoch_i));

  a_pass_split :
  assert property (@(posedge clk) disable iff (!rst_n) pass_i |-> valid_o != squash_o);

  a_no_pass_no_output :
  assert property (@(posedge clk) disable iff (!rst_n) !pass_i |-> !valid_o && !squash_o);
`endif

endmodule
