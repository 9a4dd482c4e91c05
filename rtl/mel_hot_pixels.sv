// Hot-pixel counts and hot bits of one double column
//
// Every pixel has a 4-bit saturating count of the hits counted in the current
// rate interval and a sticky hot bit. A hit reads both one cycle after
// acceptance and, once the input checks let it count, writes its incremented
// count back one cycle later and sets the hot bit when the count passes the
// limit it was accepted under. Interval clears and software clears win over a
// count write in flight, and software reads and clears the hot bits over the
// mask bus.
module mel_hot_pixels
  import mel_pkg::*;
#(
    parameter  int unsigned SRC_ID  = 0,
    parameter  int unsigned PIXELS  = PIXELS_PER_DC,
    localparam int unsigned INDEX_W = $clog2(PIXELS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  hot_tick_t               hot_tick_i,
    input  logic                    hit_valid_i,
    input  logic      [INDEX_W-1:0] hit_index_i,
    output logic                    check_hot_o,
    input  logic                    check_pass_i,
    input  logic                    check_epoch_i,
    input  release_t                release_i,
    output logic                    hot_set_o,
    // verilator lint_off UNUSEDSIGNAL
    // The hot bank has no epoch banks, so the bank bit is ignored.
    input  mask_req_t               mask_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output mask_rsp_t               mask_rsp_o
);

  localparam int unsigned HOT_WORDS = PIXELS / MASK_WORD_W;
  localparam int unsigned WORD_IDX_W = (HOT_WORDS > 1) ? $clog2(HOT_WORDS) : 1;
  localparam int unsigned BIT_IDX_W = $clog2(MASK_WORD_W);
  localparam logic [HOT_CNT_W-1:0] COUNT_MAX = '1;

  typedef logic [HOT_CNT_W-1:0] count_t;

  // Interval tick
  // Registered once here so that every column sees the clear in the same
  // cycle, whatever its distance from the configuration unit.
  hot_tick_t hot_tick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_tick_q <= '0;
    end else begin
      hot_tick_q <= hot_tick_i;
    end
  end

  // Mask bus capture
  logic                    bus_for_hot;
  logic                    bus_sel;
  logic                    bus_sel_q;
  logic                    bus_write_q;
  logic [MASK_WADDR_W-1:0] bus_waddr_q;
  logic [ MASK_WORD_W-1:0] bus_data_q;

  // Bits 6 and 5 together address no bank, so a hot access needs the offset
  // flag clear.
  assign bus_for_hot = mask_req_i.hot && !mask_req_i.offset;
  assign bus_sel = mask_req_i.valid && bus_for_hot && (mask_req_i.src == SRC_W'(SRC_ID));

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
      bus_waddr_q <= mask_req_i.waddr;
      bus_data_q  <= mask_req_i.data;
    end
  end

  // Software clear
  // Word addresses past the last hot word read as zero and clear nothing.
  logic                  bus_in_range;
  logic                  soft_clear;
  logic [WORD_IDX_W-1:0] bus_word;
  logic [    PIXELS-1:0] soft_clear_bits;

  assign bus_in_range = (32'(bus_waddr_q) < HOT_WORDS);
  assign bus_word     = bus_waddr_q[WORD_IDX_W-1:0];
  assign soft_clear   = bus_sel_q && bus_write_q && bus_in_range;

  always_comb begin
    soft_clear_bits = '0;
    if (soft_clear) begin
      soft_clear_bits[bus_word*MASK_WORD_W+:MASK_WORD_W] = bus_data_q;
    end
  end

  // Interval limit
  // The limit is kept from the clear cycle on, so it does not matter whether
  // the tick holds it between clears.
  logic [HOT_LIMIT_W-1:0] limit_q;
  logic [HOT_LIMIT_W-1:0] limit;

  assign limit = hot_tick_q.clear ? hot_tick_q.limit : limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else begin
      limit_q <= limit;
    end
  end

  // Capture stage
  logic                   in_valid_q;
  logic [    INDEX_W-1:0] in_index_q;
  logic [HOT_LIMIT_W-1:0] in_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= hit_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (hit_valid_i) begin
      in_index_q <= hit_index_i;
      in_limit_q <= limit;
    end
  end

  // Read stage
  // A hit whose read meets a clear of its pixel still belongs to the old
  // interval or to the state before the software clear, so it keeps what it
  // read and only its count write is dropped.
  count_t [PIXELS-1:0] count_q;
  logic   [PIXELS-1:0] hot_q;
  logic                in_soft_cleared;
  logic                in_stale;

  assign in_soft_cleared = soft_clear && (in_index_q[INDEX_W-1:BIT_IDX_W] == bus_word) &&
      bus_data_q[in_index_q[BIT_IDX_W-1:0]];
  assign in_stale = hot_tick_q.clear || in_soft_cleared;

  logic   [    INDEX_W-1:0] check_index_q;
  logic   [HOT_LIMIT_W-1:0] check_limit_q;
  count_t                   check_count_q;
  logic                     check_hot_q;
  logic                     check_stale_q;

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      check_index_q <= in_index_q;
      check_limit_q <= in_limit_q;
      check_count_q <= count_q[in_index_q];
      check_hot_q   <= hot_q[in_index_q];
      check_stale_q <= in_stale;
    end
  end

  assign check_hot_o = check_hot_q;

  // Count and hot set
  // A hit squashed by the release of its epoch in the next cycle becomes a
  // no-epoch discard, so it does not count.
  logic                 check_squash;
  logic                 counted;
  logic   [HOT_CNT_W:0] count_sum;
  count_t               count_next;
  logic                 count_write;
  logic                 hot_set;
  logic   [ PIXELS-1:0] hit_sel;

  assign check_squash = release_i.valid && (release_i.idx == check_epoch_i);
  assign counted      = check_pass_i && !check_squash && (check_limit_q != '0);
  assign count_sum    = {1'b0, check_count_q} + 1'b1;
  assign count_next   = count_sum[HOT_CNT_W] ? COUNT_MAX : count_sum[HOT_CNT_W-1:0];
  assign count_write  = counted && !check_stale_q;
  assign hot_set      = counted && (count_sum > (HOT_CNT_W + 1)'(check_limit_q));

  always_comb begin
    hit_sel = '0;
    hit_sel[check_index_q] = 1'b1;
  end

  // Counts and hot bits
  // A clear wins over a count write in the same cycle, and a hot set wins
  // over a software clear of the same pixel.
  logic [PIXELS-1:0] count_clear;

  assign count_clear = {PIXELS{hot_tick_q.clear}} | soft_clear_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      hot_q   <= '0;
    end else begin
      for (int i = 0; i < PIXELS; i++) begin
        if (count_clear[i]) begin
          count_q[i] <= '0;
        end else if (count_write && hit_sel[i]) begin
          count_q[i] <= count_next;
        end

        if (hot_set && hit_sel[i]) begin
          hot_q[i] <= 1'b1;
        end else if (soft_clear_bits[i]) begin
          hot_q[i] <= 1'b0;
        end
      end
    end
  end

  logic hot_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_set_q <= 1'b0;
    end else begin
      hot_set_q <= hot_set;
    end
  end

  assign hot_set_o = hot_set_q;

  // Hot bank readback
  logic      [HOT_WORDS-1:0][MASK_WORD_W-1:0] hot_words;
  mask_rsp_t                                  rsp_q;

  assign hot_words = hot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (bus_sel_q && !bus_write_q) begin
        rsp_q.valid <= 1'b1;
        if (bus_in_range) begin
          rsp_q.data <= hot_words[bus_word];
        end
      end
    end
  end

  assign mask_rsp_o = rsp_q;

`ifndef SYNTHESIS
  initial
    assert (PIXELS % MASK_WORD_W == 0 && HOT_WORDS <= (1 << MASK_WADDR_W) && $bits(
        count_t
    ) == 4 && HOT_LIMIT_W <= HOT_CNT_W)
    else $fatal(1, "mel_hot_pixels needs whole hot words and 4-bit counts");

  logic bus_read;
  logic count_lands;

  assign bus_read    = bus_sel && !mask_req_i.write;
  assign count_lands = count_write && !count_clear[check_index_q];

  // Cycle stamps of each pixel's last clear and of the read of the hit in the
  // check stage
  logic [      31:0]       cycle_q;
  logic [PIXELS-1:0][31:0] cleared_at_q;
  logic [      31:0]       check_read_at_q;
  logic [PIXELS-1:0]       cleared_q;
  logic [PIXELS-1:0]       count_nonzero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= 32'd1;
      cleared_at_q <= '0;
      cleared_q    <= '0;
    end else begin
      cycle_q   <= cycle_q + 32'd1;
      cleared_q <= count_clear;
      for (int i = 0; i < PIXELS; i++) begin
        if (count_clear[i]) begin
          cleared_at_q[i] <= cycle_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      check_read_at_q <= cycle_q;
    end
  end

  always_comb begin
    for (int i = 0; i < PIXELS; i++) begin
      count_nonzero[i] = count_q[i] != '0;
    end
  end

  // No count write from before a clear lands after it
  a_no_stale_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_lands |-> check_read_at_q > cleared_at_q[check_index_q]);

  a_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n) (cleared_q & count_nonzero) == '0);

  // Counts saturate at 15 and never wrap
  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_write |-> (count_next == ((check_count_q == COUNT_MAX) ? COUNT_MAX : check_count_q + 1'b1))
      && (count_next != '0));

  a_count_written :
  assert property (@(posedge clk) disable iff (!rst_n) count_lands |=> count_q[$past(
      check_index_q
  )] == $past(
      count_next
  ));

  // Hot pixels never count, and a pixel becomes hot once until cleared
  a_hot_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n) check_hot_q |-> !check_pass_i);

  a_set_from_clear :
  assert property (@(posedge clk) disable iff (!rst_n) hot_set |-> !hot_q[check_index_q]);

  a_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) hot_set |=> hot_q[$past(check_index_q)]);

  a_limit_zero_off :
  assert property (@(posedge clk) disable iff (!rst_n) check_limit_q == '0 |-> !counted);

  // Readback answers exactly two cycles after an addressed read
  a_hot_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) mask_rsp_o.valid == $past(bus_read, 2));

  a_hot_no_offset :
  assert property (@(posedge clk) disable iff (!rst_n) mask_req_i.offset |-> !bus_sel);

  a_hot_rsp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_rsp_o.valid |-> mask_rsp_o.data == '0);
`endif

endmodule
