// Region offset banks of one double column, with mask bus write and readback
module mel_region_offsets
  import mel_pkg::*;
#(
    parameter int unsigned SRC_ID  = 0,
    parameter int unsigned REGIONS = REGIONS_PER_DC
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  mask_req_t                    mask_req_i,
    output mask_rsp_t                    mask_rsp_o,
    input  release_t                     release_i,
    output offset_t   [1:0][REGIONS-1:0] bank_o
);

  localparam int unsigned REGION_IDX_W = (REGIONS > 1) ? $clog2(REGIONS) : 1;

  // Request capture
  // Bits 6 and 5 together address no bank, so an offset access must have the
  // hot flag clear.
  logic                       offset_sel;
  logic                       offset_sel_q;
  logic                       offset_write_q;
  logic                       offset_bank_q;
  logic    [MASK_WADDR_W-1:0] offset_waddr_q;
  offset_t                    offset_data_q;

  assign offset_sel = mask_req_i.valid && mask_req_i.offset && !mask_req_i.hot &&
      (mask_req_i.src == SRC_W'(SRC_ID));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_sel_q <= 1'b0;
    end else begin
      offset_sel_q <= offset_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (offset_sel) begin
      offset_write_q <= mask_req_i.write;
      offset_bank_q  <= mask_req_i.bank;
      offset_waddr_q <= mask_req_i.waddr;
      offset_data_q  <= offset_t'(mask_req_i.data[OFFSET_W-1:0]);
    end
  end

  // Banks and readback
  logic                                      offset_in_range;
  logic      [REGION_IDX_W-1:0]              offset_region;
  offset_t   [             1:0][REGIONS-1:0] offset_q;
  mask_rsp_t                                 offset_rsp_q;

  assign offset_in_range = (32'(offset_waddr_q) < REGIONS);
  assign offset_region   = offset_waddr_q[REGION_IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q     <= '0;
      offset_rsp_q <= '0;
    end else begin
      offset_rsp_q <= '0;
      if (offset_sel_q && offset_write_q && offset_in_range) begin
        offset_q[offset_bank_q][offset_region] <= offset_data_q;
      end

      // Release copies the active bank into the shadow with the masks. Offset
      // writes are refused while the shadow is locked, so none meets the copy.
      if (release_i.valid) begin
        offset_q[release_i.idx] <= offset_q[!release_i.idx];
      end
      if (offset_sel_q && !offset_write_q) begin
        offset_rsp_q.valid <= 1'b1;
        if (offset_in_range) begin
          offset_rsp_q.data <= MASK_WORD_W'({offset_q[offset_bank_q][offset_region]});
        end
      end
    end
  end

  assign mask_rsp_o = offset_rsp_q;
  assign bank_o     = offset_q;

`ifndef SYNTHESIS
  initial
    assert (REGIONS <= (1 << MASK_WADDR_W) && OFFSET_W <= MASK_WORD_W)
    else $fatal(1, "mel_region_offsets needs every region within the word address range");

  logic offset_read;

  assign offset_read = offset_sel && !mask_req_i.write;

  // Readback answers exactly two cycles after an addressed read
  a_offset_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) mask_rsp_o.valid == $past(offset_read, 2));

  a_offset_rsp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_rsp_o.valid |-> mask_rsp_o.data == '0);

  a_offset_rsp_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    mask_rsp_o.data[MASK_WORD_W-1:OFFSET_W] == '0);

  // A hot or mask access never changes an offset
  a_offset_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      offset_sel_q && offset_write_q
  ) && !$past(
      release_i.valid
  ) |-> $stable(
      offset_q
  ));
`endif

endmodule
