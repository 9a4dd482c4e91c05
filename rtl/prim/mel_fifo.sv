// Synchronous FIFO with registered output and valid/ready on both sides
//
// Entries sit in a flop array with a read pointer. The head is presented from
// the array, so rd_data_o is valid in the cycle rd_valid_o is high and a pop
// shows the next entry one cycle later. Push and pop may happen in the same
// cycle, including on a full FIFO when pop is high.
module mel_fifo #(
  parameter type T = logic [7:0],
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             wr_valid_i,
  output logic             wr_ready_o,
  input  T                 wr_data_i,
  output logic             rd_valid_o,
  input  logic             rd_ready_i,
  output T                 rd_data_o,
  output logic [CNT_W-1:0] count_o
);

  T                 mem_q   [DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic             push;
  logic             pop;

  assign rd_valid_o = (count_q != '0);
  assign wr_ready_o = (count_q != CNT_W'(DEPTH)) || rd_ready_i;
  assign push       = wr_valid_i && wr_ready_o;
  assign pop        = rd_valid_o && rd_ready_i;
  assign rd_data_o  = mem_q[rd_ptr_q];
  assign count_o    = count_q;

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // Storage, qualified by count
  always_ff @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= wr_data_i;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CNT_W'(DEPTH));

  a_push_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid_i && !wr_ready_o) |=> wr_valid_i);
`endif

endmodule
