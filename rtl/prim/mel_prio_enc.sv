// Lowest-index-first priority encoder
module mel_prio_enc #(
  parameter int unsigned WIDTH = 8,
  localparam int unsigned IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
  input  logic [WIDTH-1:0] req_i,
  output logic             any_o,
  output logic [IDX_W-1:0] idx_o
);

  always_comb begin
    any_o = 1'b0;
    idx_o = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        any_o = 1'b1;
        idx_o = IDX_W'(i);
      end
    end
  end

`ifndef SYNTHESIS
  logic [WIDTH-1:0] below_idx;

  assign below_idx = (WIDTH'(1) << idx_o) - WIDTH'(1);

  always_comb begin
    a_any_is_or :
    assert (any_o == (|req_i))
    else $error("any_o disagrees with the request vector");

    if (any_o) begin
      a_idx_requested :
      assert (req_i[idx_o])
      else $error("index %0d points at a clear request bit", idx_o);

      a_idx_lowest :
      assert ((req_i & below_idx) == '0)
      else $error("a request below index %0d is set", idx_o);
    end
  end
`endif

endmodule
