// Two banks of words of one source, written and read over the mask bus
//
// The mask banks answer requests with the hot and offset flags clear, and the
// region offset banks those with the offset flag set and the hot flag clear.
// A read answers two cycles after its request with the word zero-extended to
// the mask word, and a release copies the active bank into the shadow.
module mel_bus_banks
  import mel_pkg::*;
#(
    parameter int unsigned SRC_ID        = 0,
    parameter int unsigned WORDS         = PIXELS_PER_DC / MASK_WORD_W,
    parameter int unsigned WORD_BITS     = MASK_WORD_W,
    parameter bit          OFFSET_ACCESS = 1'b0
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  mask_req_t                                 mask_req_i,
    output mask_rsp_t                                 mask_rsp_o,
    input  release_t                                  release_i,
    output logic      [1:0][WORDS-1:0][WORD_BITS-1:0] bank_o
);

  localparam int unsigned WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  // Request capture
  logic                    bus_for_banks;
  logic                    bus_sel;
  logic                    bus_sel_q;
  logic                    bus_write_q;
  logic                    bus_bank_q;
  logic [MASK_WADDR_W-1:0] bus_waddr_q;
  logic [   WORD_BITS-1:0] bus_data_q;

  // Bits 6 and 5 together address no bank, so both kinds need the hot flag
  // clear.
  assign bus_for_banks = !mask_req_i.hot && (mask_req_i.offset == OFFSET_ACCESS);
  assign bus_sel = mask_req_i.valid && bus_for_banks && (mask_req_i.src == SRC_W'(SRC_ID));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_sel_q <= 1'b0;
    end else begin
      bus_sel_q <= bus_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (bus_sel) begin
      bus_write_q <= mask_req_i.write;
      bus_bank_q  <= mask_req_i.bank;
      bus_waddr_q <= mask_req_i.waddr;
      bus_data_q  <= mask_req_i.data[WORD_BITS-1:0];
    end
  end

  // Banks and readback
  logic                                                 bus_in_range;
  logic      [WORD_IDX_W-1:0]                           bus_word;
  logic      [           1:0][WORDS-1:0][WORD_BITS-1:0] banks_q;
  mask_rsp_t                                            rsp_q;

  // Word addresses past the last word read as zero and ignore writes. The
  // compare is done in 32 bits because a full-width bank has exactly
  // 2^MASK_WADDR_W words.
  assign bus_in_range = (32'(bus_waddr_q) < WORDS);
  assign bus_word     = bus_waddr_q[WORD_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      banks_q <= '0;
      rsp_q   <= '0;
    end else begin
      rsp_q <= '0;
      if (bus_sel_q && bus_write_q && bus_in_range) begin
        banks_q[bus_bank_q][bus_word] <= bus_data_q;
      end

      // The released bank becomes the shadow and starts as a copy of the
      // active one, as the configuration banks do. Writes are refused while
      // the shadow is locked, so none can meet this copy.
      if (release_i.valid) begin
        banks_q[release_i.idx] <= banks_q[!release_i.idx];
      end
      if (bus_sel_q && !bus_write_q) begin
        rsp_q.valid <= 1'b1;
        if (bus_in_range) begin
          rsp_q.data <= MASK_WORD_W'(banks_q[bus_bank_q][bus_word]);
        end
      end
    end
  end

  assign mask_rsp_o = rsp_q;
  assign bank_o     = banks_q;

`ifndef SYNTHESIS
  initial
    assert (WORDS <= (1 << MASK_WADDR_W) && WORD_BITS <= MASK_WORD_W &&
        (OFFSET_ACCESS || WORD_BITS == MASK_WORD_W))
    else $fatal(1, "mel_bus_banks needs mask words for masks and every word in the address range");

  logic bus_read;

  assign bus_read = bus_sel && !mask_req_i.write;

  // Readback answers exactly two cycles after an addressed read
  a_bus_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) mask_rsp_o.valid == $past(bus_read, 2));

  a_bus_rsp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_rsp_o.valid |-> mask_rsp_o.data == '0);

  // Hot requests and those of the other kind never reach the banks
  a_bus_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    mask_req_i.hot || (mask_req_i.offset != OFFSET_ACCESS) |-> !bus_sel);

  // Offsets read back zero-extended
  if (WORD_BITS < MASK_WORD_W) begin : g_offset_checks
    a_offset_rsp_high :
    assert property (@(posedge clk) disable iff (!rst_n)
      mask_rsp_o.data[MASK_WORD_W-1:WORD_BITS] == '0);
  end

  // Only a write or a release changes the banks
  a_bus_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      bus_sel_q && bus_write_q
  ) && !$past(
      release_i.valid
  ) |-> $stable(
      banks_q
  ));
`endif

endmodule
