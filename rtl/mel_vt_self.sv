// Strip-OR self-validation source with hold-off
module mel_vt_self
  import mel_pkg::*;
#(
    parameter int unsigned NUM_SG = NUM_SG_MAX
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic       [NUM_SG-1:0] prompt_i,
    input  tsx_t                    now_i,
    input  logic                    cur_idx_i,
    input  epoch_cfg_t [       1:0] bank_i,
    input  ts_t        [       1:0] base_i,
    input  tsx_t       [       1:0] lw_i,
    output logic                    req_valid_o,
    output ts_t                     req_v_ts_o,
    output logic                    req_idx_o,
    output tsx_t       [       1:0] req_start_o
);

  // The prompt bits reach us two ticks after the pins and we register their
  // OR once more, so a pulse seen here belongs to pin tick now - 3.
  localparam int unsigned PROMPT_AGE = 3;

  logic                 strip_or_q;
  tsx_t [          1:0] delay_adj_q;
  logic [HOLDOFF_W-1:0] holdoff_q;
  logic [HOLDOFF_W-1:0] holdoff_len;
  logic                 take;
  logic                 v_valid_q;
  tsx_t                 v_q;
  logic                 idx_q;

  // Strip OR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strip_or_q <= 1'b0;
    end else begin
      strip_or_q <= |prompt_i;
    end
  end

  // Bank constants, one per index so a switch needs no extra cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_adj_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        delay_adj_q[e] <= tsx_t'(bank_i[e].self_delay) - tsx_t'(PROMPT_AGE);
      end
    end
  end

  // A hold-off of zero acts as one to leave a decision tick free for VALIDATEs
  assign holdoff_len = (bank_i[cur_idx_i].self_holdoff == '0) ? HOLDOFF_W'(1) :
                                                                 bank_i[cur_idx_i].self_holdoff;

  assign take = strip_or_q && (holdoff_q == '0) && (bank_i[cur_idx_i].mode == MODE_SELF);

  // Hold-off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_q <= '0;
    end else if (take) begin
      holdoff_q <= holdoff_len;
    end else if (holdoff_q != '0) begin
      holdoff_q <= holdoff_q - 1'b1;
    end
  end

  // Validation time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_valid_q <= 1'b0;
      v_q       <= '0;
      idx_q     <= 1'b0;
    end else begin
      v_valid_q <= take;
      if (take) begin
        v_q   <= now_i + delay_adj_q[cur_idx_i];
        idx_q <= cur_idx_i;
      end
    end
  end

  // Window starts and header time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_o <= 1'b0;
      req_v_ts_o  <= '0;
      req_idx_o   <= 1'b0;
      req_start_o <= '0;
    end else begin
      req_valid_o <= v_valid_q;
      if (v_valid_q) begin
        req_v_ts_o <= v_q[TS_W-1:0] - base_i[idx_q];
        req_idx_o  <= idx_q;
        for (int e = 0; e < 2; e++) begin
          req_start_o[e] <= v_q - lw_i[e];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_holdoff_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take);

  a_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid_o |=> !req_valid_o);
`endif

endmodule
