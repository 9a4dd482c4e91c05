// Mask banks of one source, with mask bus write and readback
module mel_source_mask
  import mel_pkg::*;
#(
    parameter int unsigned SRC_ID = 0,
    parameter int unsigned MASK_BITS = PIXELS_PER_DC
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  mask_req_t                      mask_req_i,
    output mask_rsp_t                      mask_rsp_o,
    input  release_t                       release_i,
    output logic      [1:0][MASK_BITS-1:0] bank_o
);

  localparam int unsigned MASK_WORDS = MASK_BITS / MASK_WORD_W;
  localparam int unsigned WORD_IDX_W = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;

  // Request capture
  logic                    mask_for_banks;
  logic                    mask_sel;
  logic                    mask_sel_q;
  logic                    mask_write_q;
  logic                    mask_bank_q;
  logic [MASK_WADDR_W-1:0] mask_waddr_q;
  logic [ MASK_WORD_W-1:0] mask_data_q;

  // Hot and offset accesses belong to the double column's own banks
  assign mask_for_banks = !mask_req_i.hot && !mask_req_i.offset;
  assign mask_sel = mask_req_i.valid && mask_for_banks && (mask_req_i.src == SRC_W'(SRC_ID));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_sel_q <= 1'b0;
    end else begin
      mask_sel_q <= mask_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (mask_sel) begin
      mask_write_q <= mask_req_i.write;
      mask_bank_q  <= mask_req_i.bank;
      mask_waddr_q <= mask_req_i.waddr;
      mask_data_q  <= mask_req_i.data;
    end
  end

  // Banks and readback
  logic                                                        mask_in_range;
  logic      [WORD_IDX_W-1:0]                                  mask_word;
  logic      [           1:0][MASK_WORDS-1:0][MASK_WORD_W-1:0] mask_q;
  mask_rsp_t                                                   mask_rsp_q;

  // Word addresses past the last mask word read as zero and ignore writes.
  // The compare is done in 32 bits because a full-width bank has exactly
  // 2^MASK_WADDR_W words.
  assign mask_in_range = (32'(mask_waddr_q) < MASK_WORDS);
  assign mask_word     = mask_waddr_q[WORD_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q     <= '0;
      mask_rsp_q <= '0;
    end else begin
      mask_rsp_q <= '0;
      if (mask_sel_q && mask_write_q && mask_in_range) begin
        mask_q[mask_bank_q][mask_word] <= mask_data_q;
      end

      // The released bank becomes the shadow and starts as a copy of the
      // active one, as the configuration banks do. Mask writes are refused
      // while the shadow is locked, so none can meet this copy.
      if (release_i.valid) begin
        mask_q[release_i.idx] <= mask_q[!release_i.idx];
      end
      if (mask_sel_q && !mask_write_q) begin
        mask_rsp_q.valid <= 1'b1;
        if (mask_in_range) begin
          mask_rsp_q.data <= mask_q[mask_bank_q][mask_word];
        end
      end
    end
  end

  assign mask_rsp_o = mask_rsp_q;
  assign bank_o     = mask_q;

`ifndef SYNTHESIS
  initial
    assert (MASK_BITS % MASK_WORD_W == 0 && MASK_WORDS <= (1 << MASK_WADDR_W))
    else $fatal(1, "mel_source_mask needs whole mask words within the word address range");

  logic mask_read;

  assign mask_read = mask_sel && !mask_req_i.write;

  // Readback answers exactly two cycles after an addressed read
  a_mask_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) mask_rsp_o.valid == $past(mask_read, 2));

  // Offset requests never reach the mask banks
  a_mask_no_offset :
  assert property (@(posedge clk) disable iff (!rst_n) mask_req_i.offset |-> !mask_sel);

  a_mask_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      mask_sel_q && mask_write_q
  ) && !$past(
      release_i.valid
  ) |-> $stable(
      mask_q
  ));

  a_mask_rsp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_rsp_o.valid |-> mask_rsp_o.data == '0);
`endif

endmodule
