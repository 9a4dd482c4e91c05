// Command line decoder
//
// The serial line is synchronized and shifted into a 16-bit window that is
// checked at one frame boundary every 16 cycles. While unlocked we hunt for
// alignment frames (SYNC or IDLE) and slip the boundary one bit after every
// miss. Once locked, the aligner registers each frame with its CRC result and
// stamp, and the command stage turns it into a validation, epoch request,
// register request, reject or error pulse, all DECODE_DELAY cycles after the
// tick of bit 0.
module mel_cmd_decoder
  import mel_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       cmd_serial,
    // The decoder only needs time_info_i.now for the stamp
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_info_t time_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cmd_val_t   val_o,
    output cmd_epoch_t epoch_o,
    output reg_req_t   reg_o,
    output cmd_rej_t   rej_o,
    output cmd_err_t   err_o,
    output logic       locked_o
);

  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned DECODE_DELAY = 5;
  localparam int unsigned BIT_CNT_W = $clog2(FRAME_W);
  localparam int unsigned SYNC_CNT_W = $clog2(LOCK_SYNCS);
  localparam int unsigned ERR_CNT_W = $clog2(UNLOCK_ERRORS);
  localparam int HEAD_W = FRAME_W - CRC_W;
  localparam int PAYLOAD_W = HEAD_W - 1 - $bits(opcode_e);
  localparam logic [HEAD_W-1:0] SYNC_HEAD = {1'b0, OP_SYNC, SYNC_PAYLOAD};
  localparam logic [HEAD_W-1:0] IDLE_HEAD = {1'b0, OP_IDLE, IDLE_PAYLOAD};
  localparam logic [FRAME_W-1:0] SYNC_FRAME = {SYNC_HEAD, crc4(SYNC_HEAD)};
  localparam logic [FRAME_W-1:0] IDLE_FRAME = {IDLE_HEAD, crc4(IDLE_HEAD)};

  // The aligner sees bit 0 of a frame SYNC_STAGES + 1 cycles after its tick,
  // and bit 15 went in FRAME_W - 1 ticks earlier.
  localparam int unsigned STAMP_BACK = FRAME_W - 1 + SYNC_STAGES + 1;

  // Frame head layouts
  typedef struct packed {
    logic               marker;
    logic               vsrc;
    logic [PHASE_W-1:0] phase;
    logic [TAG_W-1:0]   tag;
  } validate_head_t;

  typedef struct packed {
    logic                 marker;
    opcode_e              opcode;
    logic [PAYLOAD_W-1:0] payload;
  } opcode_head_t;

  typedef union packed {
    validate_head_t validate;
    opcode_head_t   opcode;
  } frame_head_t;

  // Line input
  logic               serial_sync;
  logic [FRAME_W-1:0] shift_q;
  tsx_t               now_q;

  mel_sync #(
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (cmd_serial),
      .q_o  (serial_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
      now_q   <= '0;
    end else begin
      shift_q <= {shift_q[FRAME_W-2:0], serial_sync};
      now_q   <= time_info_i.now;
    end
  end

  // Frame boundary
  logic [BIT_CNT_W-1:0] bit_cnt_q;
  logic                 slip_q;
  logic                 at_boundary;
  logic                 slip_d;

  assign at_boundary = (bit_cnt_q == BIT_CNT_W'(FRAME_W - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_cnt_q <= '0;
      slip_q    <= 1'b0;
    end else begin
      if (!slip_q) begin
        bit_cnt_q <= bit_cnt_q + 1'b1;
      end
      slip_q <= slip_d;
    end
  end

  // Alignment and lock
  logic                  locked_q;
  logic [SYNC_CNT_W-1:0] sync_cnt_q;
  logic [ ERR_CNT_W-1:0] err_cnt_q;
  logic                  window_crc_ok;
  logic                  window_is_align;
  logic                  locked_d;
  logic [SYNC_CNT_W-1:0] sync_cnt_d;
  logic [ ERR_CNT_W-1:0] err_cnt_d;
  logic                  lose_lock;

  assign window_crc_ok   = (crc4(shift_q[FRAME_W-1:CRC_W]) == shift_q[CRC_W-1:0]);
  assign window_is_align = (shift_q == SYNC_FRAME) || (shift_q == IDLE_FRAME);

  always_comb begin
    locked_d   = locked_q;
    sync_cnt_d = sync_cnt_q;
    err_cnt_d  = err_cnt_q;
    slip_d     = 1'b0;
    lose_lock  = 1'b0;

    if (at_boundary && !locked_q) begin
      if (!window_is_align) begin
        sync_cnt_d = '0;
        slip_d     = 1'b1;
      end else if (sync_cnt_q == SYNC_CNT_W'(LOCK_SYNCS - 1)) begin
        sync_cnt_d = '0;
        locked_d   = 1'b1;
      end else begin
        sync_cnt_d = sync_cnt_q + 1'b1;
      end
    end

    if (at_boundary && locked_q) begin
      if (window_crc_ok) begin
        err_cnt_d = '0;
      end else if (err_cnt_q == ERR_CNT_W'(UNLOCK_ERRORS - 1)) begin
        err_cnt_d = '0;
        locked_d  = 1'b0;
        lose_lock = 1'b1;
        slip_d    = 1'b1;
      end else begin
        err_cnt_d = err_cnt_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q   <= 1'b0;
      sync_cnt_q <= '0;
      err_cnt_q  <= '0;
    end else begin
      locked_q   <= locked_d;
      sync_cnt_q <= sync_cnt_d;
      err_cnt_q  <= err_cnt_d;
    end
  end

  // Frame register
  logic        frame_valid_q;
  logic        frame_crc_ok_q;
  logic        frame_lose_lock_q;
  logic        frame_locked_q;
  frame_head_t frame_q;
  tsx_t        frame_stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q     <= 1'b0;
      frame_crc_ok_q    <= 1'b0;
      frame_lose_lock_q <= 1'b0;
      frame_locked_q    <= 1'b0;
      frame_q           <= '0;
      frame_stamp_q     <= '0;
    end else begin
      frame_valid_q     <= at_boundary && locked_q;
      frame_crc_ok_q    <= window_crc_ok;
      frame_lose_lock_q <= lose_lock;
      frame_locked_q    <= locked_d;
      frame_q           <= frame_head_t'(shift_q[FRAME_W-1:CRC_W]);
      frame_stamp_q     <= now_q - TSX_W'(STAMP_BACK);
    end
  end

  logic                    frame_is_validate;
  opcode_e                 frame_opcode;
  logic    [PAYLOAD_W-1:0] frame_payload;

  assign frame_is_validate = frame_q.validate.marker;
  assign frame_opcode      = frame_q.opcode.opcode;
  assign frame_payload     = frame_q.opcode.payload;

  // Command stage
  logic                        open_q;
  opcode_e                     open_op_q;
  logic                        open_has_high_q;
  logic       [ PAYLOAD_W-1:0] open_payload_q;
  logic       [ PAYLOAD_W-1:0] open_high_q;
  logic       [     TAG_W-1:0] expected_tag_q;
  logic                        open_d;
  opcode_e                     open_op_d;
  logic                        open_has_high_d;
  logic       [ PAYLOAD_W-1:0] open_payload_d;
  logic       [ PAYLOAD_W-1:0] open_high_d;
  logic       [     TAG_W-1:0] expected_tag_d;
  logic       [REG_DATA_W-1:0] open_word;
  cmd_val_t                    val_d;
  cmd_epoch_t                  epoch_d;
  reg_req_t                    reg_d;
  cmd_rej_t                    rej_d;
  cmd_err_t                    err_d;

  assign open_word = {open_high_q, frame_payload};

  always_comb begin
    open_d          = open_q;
    open_op_d       = open_op_q;
    open_has_high_d = open_has_high_q;
    open_payload_d  = open_payload_q;
    open_high_d     = open_high_q;
    expected_tag_d  = expected_tag_q;
    val_d           = '0;
    epoch_d         = '0;
    reg_d           = '0;
    rej_d           = '0;
    err_d           = '0;

    if (frame_valid_q) begin
      err_d.lock_loss = frame_lose_lock_q;

      // Interrupted multi-frame command
      if (open_q && !(frame_crc_ok_q && !frame_is_validate && frame_opcode == OP_DATA)) begin
        err_d.broken = 1'b1;
        open_d       = 1'b0;
      end

      if (!frame_crc_ok_q) begin
        err_d.crc = 1'b1;
      end else if (frame_is_validate) begin
        val_d.valid    = 1'b1;
        val_d.vsrc     = frame_q.validate.vsrc;
        val_d.phase    = frame_q.validate.phase;
        val_d.tag      = frame_q.validate.tag;
        val_d.lost_cnt = frame_q.validate.tag - expected_tag_q;
        val_d.stamp    = frame_stamp_q;
        expected_tag_d = frame_q.validate.tag + 1'b1;
      end else begin
        unique case (frame_opcode)
          OP_IDLE: begin
            err_d.bad_opcode = (frame_payload != IDLE_PAYLOAD);
          end

          OP_SYNC: begin
            err_d.bad_opcode = (frame_payload != SYNC_PAYLOAD);
          end

          OP_TS_RESET: begin
            epoch_d.ts_reset = 1'b1;
          end

          OP_EPOCH_SWITCH, OP_REG_WRITE: begin
            open_d          = 1'b1;
            open_op_d       = frame_opcode;
            open_has_high_d = 1'b0;
            open_payload_d  = frame_payload;
          end

          OP_REG_READ: begin
            reg_d.valid = 1'b1;
            reg_d.write = 1'b0;
            reg_d.addr  = frame_payload;
          end

          // The tag fills payload bits 5:0, and the two bits above must be zero
          OP_REJECT: begin
            if (frame_payload[PAYLOAD_W-1:TAG_W] != '0) begin
              err_d.bad_opcode = 1'b1;
            end else begin
              rej_d.valid = 1'b1;
              rej_d.tag   = frame_payload[TAG_W-1:0];
            end
          end

          OP_DATA: begin
            if (!open_q) begin
              err_d.bad_opcode = 1'b1;
            end else if (!open_has_high_q) begin
              open_has_high_d = 1'b1;
              open_high_d     = frame_payload;
            end else begin
              open_d = 1'b0;
              if (open_op_q == OP_EPOCH_SWITCH) begin
                epoch_d.switch_valid = 1'b1;
                epoch_d.switch_at    = open_word;
              end else begin
                reg_d.valid = 1'b1;
                reg_d.write = 1'b1;
                reg_d.addr  = open_payload_q;
                reg_d.data  = open_word;
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q          <= 1'b0;
      open_op_q       <= OP_IDLE;
      open_has_high_q <= 1'b0;
      open_payload_q  <= '0;
      open_high_q     <= '0;
      expected_tag_q  <= '0;
      val_o           <= '0;
      epoch_o         <= '0;
      reg_o           <= '0;
      rej_o           <= '0;
      err_o           <= '0;
      locked_o        <= 1'b0;
    end else begin
      open_q          <= open_d;
      open_op_q       <= open_op_d;
      open_has_high_q <= open_has_high_d;
      open_payload_q  <= open_payload_d;
      open_high_q     <= open_high_d;
      expected_tag_q  <= expected_tag_d;
      val_o           <= val_d;
      epoch_o         <= epoch_d;
      reg_o           <= reg_d;
      rej_o           <= rej_d;
      err_o           <= err_d;
      locked_o        <= frame_locked_q;
    end
  end

`ifndef SYNTHESIS
  // Boundary spacing
  logic [BIT_CNT_W:0] since_boundary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_boundary_q <= '0;
    end else if (at_boundary) begin
      since_boundary_q <= '0;
    end else if (since_boundary_q != '1) begin
      since_boundary_q <= since_boundary_q + 1'b1;
    end
  end

  logic first_boundary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_boundary_q <= 1'b1;
    end else if (at_boundary) begin
      first_boundary_q <= 1'b0;
    end
  end

  a_boundary_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    at_boundary && !first_boundary_q |->
      since_boundary_q == (BIT_CNT_W + 1)'(FRAME_W - 1) || since_boundary_q == (BIT_CNT_W + 1)'(FRAME_W))
  else $error("frame boundaries are not 16 or 17 cycles apart");

  a_no_slip_on_align :
  assert property (@(posedge clk) disable iff (!rst_n)
    at_boundary && !locked_q && window_is_align |=> !slip_q)
  else $error("slip after an alignment frame while hunting");

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {val_o.valid, epoch_o.switch_valid, epoch_o.ts_reset, reg_o.valid, rej_o.valid}
  ))
  else $error("two commands completed in one cycle");

  a_command_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    val_o.valid || epoch_o.switch_valid || epoch_o.ts_reset || reg_o.valid || rej_o.valid |->
      locked_o)
  else $error("command output while unlocked");

  a_error_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_o.crc || err_o.bad_opcode || err_o.broken |-> locked_o || err_o.lock_loss)
  else $error("command error counted while unlocked");

  a_lock_loss_on_crc :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_o.lock_loss |-> err_o.crc && !locked_o && $past(
      locked_o
  ))
  else $error("lock lost without a CRC error");

  a_open_locked :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> frame_locked_q)
  else $error("command open while unlocked");

  a_open_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q |-> open_op_q == OP_EPOCH_SWITCH || open_op_q == OP_REG_WRITE)
  else $error("open command is not a multi-frame command");

  a_reject_no_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    rej_o.valid |-> !err_o.crc && !err_o.bad_opcode && !err_o.lock_loss)
  else $error("reject and a frame error from one frame");

  a_tag_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
    val_o.valid |-> expected_tag_q == val_o.tag + 1'b1)
  else $error("expected tag not advanced past the reported tag");

  // The stamp must name the tick of bit 15, FRAME_W - 1 + DECODE_DELAY
  // cycles before the validation leaves.
  a_stamp_age :
  assert property (@(posedge clk) disable iff (!rst_n)
    val_o.valid |-> now_q - val_o.stamp == TSX_W'(FRAME_W - 1 + DECODE_DELAY))
  else $error("validation stamp does not match the decode delay");
`endif

endmodule
