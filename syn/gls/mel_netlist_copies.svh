// Configuration copies of the synthesized netlist, included by mel_tb_top

// The copies of bit b sit in the flops copy_q[N]_reg of u_tmr, with N = copy
// * width + b, and each flop state is the inverted copy. The cases over every
// flop come from mel_netlist_flops.svh, which gls_test.sh writes from the
// netlist, so a copy that synthesis merged away fails the test. Copies are
// read from the flop state, not from its output net, so a read right after a
// flip already sees it.
`include "mel_netlist_flops.svh"

function automatic logic copy_bit(int copy, int position);
  return flop_copy_value(copy * NetlistCopyWidth + position);
endfunction

// Vote while one copy is flipped
// A flip is deposited after a falling edge and checked two time units later,
// ahead of the rising edge that scrubs it. Two copies of one bit flipped in
// one cycle move the vote, so that bit is not checked.
int          vote_position          [$];
logic        vote_expected          [$];
bit          vote_skip              [$];

function automatic void flip_copy_bit(int copy, int position);
  int found;
  logic ones;
  found = -1;
  foreach (vote_position[i]) if (vote_position[i] == position) found = i;
  if (found >= 0) begin
    vote_skip[found] = 1;
  end else begin
    ones = int'(copy_bit(0, position)) + int'(copy_bit(1, position)) +
        int'(copy_bit(2, position)) >= 2;
    vote_position.push_back(position);
    vote_expected.push_back(ones);
    vote_skip.push_back(0);
  end
  if (copy < 0 || copy > 2 || position < 0 || position >= NetlistCopyWidth ||
      !flip_flop_state(copy * NetlistCopyWidth + position))
    fail($sformatf("no flop for configuration copy %0d bit %0d in the netlist", copy, position));
endfunction

always @(negedge clk) begin
  #2;
  foreach (vote_position[i]) begin
    if (!vote_skip[i]) begin
      if (dut.u_config.u_tmr.q_o[vote_position[i]] !== vote_expected[i])
        fail($sformatf("configuration bit %0d votes %b with one copy flipped, majority was %b",
                       vote_position[i], dut.u_config.u_tmr.q_o[vote_position[i]],
                       vote_expected[i]));
      if (dut.u_config.u_tmr.corr_o[vote_position[i]] !== 1'b1)
        fail($sformatf("configuration bit %0d shows no correction with one copy flipped",
                       vote_position[i]));
    end
  end
  vote_position.delete();
  vote_expected.delete();
  vote_skip.delete();
end
