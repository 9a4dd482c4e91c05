// One output lane: two-block holding register, scrambler and output register
//
// The framer pushes unscrambled blocks, and the lane shows the oldest one
// scrambled with its own x^58 + x^39 + 1 state, or a scrambled idle block
// when it holds none. The output register is recomputed every cycle from the
// state after this cycle's strobe, so a strobe on any edge takes a correct
// block. Idle blocks are not part of the striped stream and a strobe that
// takes one leaves the holding register alone.
module mel_framer_lane
  import mel_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_i,
    input  logic [BLOCK_W-1:0] push_block_i,
    output logic               room_o,
    input  logic               strobe_i,
    output logic [BLOCK_W-1:0] block_o
);

  localparam int unsigned PAYLOAD_W = BLOCK_W - 2;
  localparam int unsigned SCR_W = 58;
  localparam int unsigned SCR_TAP = 39;

  // Scramble one payload, bit 0 first. line[57:0] is the history with the
  // oldest bit at index 0, and line[121:58] collects the scrambled bits.
  function automatic logic [PAYLOAD_W-1:0] scramble(logic [PAYLOAD_W-1:0] data,
                                                    logic [SCR_W-1:0] state);
    logic [SCR_W+PAYLOAD_W-1:0] line;
    for (int j = 0; j < SCR_W; j++) begin
      line[j] = state[SCR_W-1-j];
    end
    for (int i = 0; i < PAYLOAD_W; i++) begin
      line[SCR_W+i] = data[i] ^ line[i+SCR_W-SCR_TAP] ^ line[i];
    end
    return line[SCR_W+PAYLOAD_W-1:SCR_W];
  endfunction

  logic [        1:0] count_q;
  logic [BLOCK_W-1:0] head_q;
  logic [BLOCK_W-1:0] second_q;
  logic [  SCR_W-1:0] state_q;
  logic [BLOCK_W-1:0] out_q;
  logic               out_data_q;

  logic               pop;
  logic [        1:0] count_after_pop;
  logic [  SCR_W-1:0] state_next;
  logic [BLOCK_W-1:0] shown_next;
  logic [BLOCK_W-1:0] plain_next;

  assign room_o          = (count_q != 2'd2);
  assign block_o         = out_q;

  // Strobe consumes the shown block
  assign pop             = strobe_i && out_data_q;
  assign count_after_pop = count_q - 2'(pop);

  // After a block goes out the state is its last 58 payload bits, newest at
  // bit 0
  always_comb begin
    state_next = state_q;
    if (strobe_i) begin
      for (int j = 0; j < SCR_W; j++) begin
        state_next[j] = out_q[BLOCK_W-1-j];
      end
    end
  end

  // Next shown block, ignoring this cycle's push
  always_comb begin
    shown_next = pop ? second_q : head_q;
    if (count_after_pop == 2'd0) begin
      plain_next = IDLE_BLOCK;
    end else begin
      plain_next = shown_next;
    end
  end

  // Holding register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_after_pop + 2'(push_i);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head_q <= second_q;
    end
    if (push_i) begin
      if (count_after_pop == 2'd0) begin
        head_q <= push_block_i;
      end else begin
        second_q <= push_block_i;
      end
    end
  end

  // Scrambler state and output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= '0;
      out_q      <= IDLE_BLOCK;
      out_data_q <= 1'b0;
    end else begin
      state_q    <= state_next;
      out_q      <= {scramble(plain_next[BLOCK_W-1:2], state_next), plain_next[1:0]};
      out_data_q <= (count_after_pop != 2'd0);
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 2'd2);

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> room_o);

  a_held_without_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) !strobe_i |=> count_q >= $past(count_q));

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_q != 2'd0 && !strobe_i) |=> head_q == $past(
      head_q
  ));

  a_shown_block_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_data_q && !strobe_i) |=> out_data_q && out_q == $past(
      out_q
  ));

  // The unscrambled reset block is replaced at the first edge after reset
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_reset_q <= 1'b1;
    end else begin
      after_reset_q <= 1'b0;
    end
  end

  a_idle_not_rescrambled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!out_data_q && !strobe_i && !after_reset_q) |=> out_data_q || out_q == $past(
      out_q
  ));
`endif

endmodule
