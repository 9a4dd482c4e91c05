// Register file and triplicated configuration
//
// We keep the whole cfg_t (both epoch banks and the global fields) in one
// TMR register that is voted and scrubbed every cycle. Register writes land
// in the shadow bank and mask writes go out on the mask bus, both refused
// while the shadow is locked. Reads run through a fixed three-stage pipeline
// (so mask readback and monitor values line up with plain registers) into a
// four-entry response FIFO toward the framer. The hot-pixel interval timer
// sits here too, and hot-bank and offset-bank accesses go out on the mask bus
// only for double columns.
module mel_config
  import mel_pkg::*;
#(
    parameter type req_t = reg_req_t,
    parameter int unsigned NUM_SRC = NUM_SRC_MAX,
    parameter int unsigned NUM_DC = NUM_DC_MAX,
    parameter int unsigned NUM_SG = NUM_SG_MAX,
    parameter cfg_t RESET_CFG = CFG_DEFAULT
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  req_t                   reg_req_i,
    // Shared records carry fields meant for other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_ctl_t             epoch_ctl_i,
    input  time_info_t             time_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   locked_i,
    output cfg_t                   cfg_o,
    output mask_req_t              mask_req_o,
    input  mask_rsp_t              mask_rsp_i,
    output logic       [SRC_W+2:0] mon_sel_o,
    input  logic       [CNT_W-1:0] mon_value_i,
    output word_t                  rd_word_o,
    output logic                   rd_valid_o,
    input  logic                   rd_ready_i,
    output logic                   refused_write_o,
    output logic       [      7:0] tmr_corr_o,
    output hot_tick_t              hot_tick_o
);

  localparam int unsigned CFG_W = $bits(cfg_t);
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned NUM_CHUNKS = (CFG_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned RSP_DEPTH = 4;

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 16'h4D52;
  localparam logic [10:0] SLICE_MIN = 11'd256;
  localparam logic [10:0] SLICE_MAX = 11'd1024;
  localparam logic [SRC_W-1:0] SG_FIRST = SRC_W'(NUM_DC_MAX);
  localparam logic [SRC_W-1:0] SG_END = SRC_W'(NUM_DC_MAX + NUM_SG);

  // Register addresses
  typedef enum logic [REG_ADDR_W-1:0] {
    ADDR_ID            = 8'h00,
    ADDR_STATUS        = 8'h01,
    ADDR_COMP_GAMMA    = 8'h02,
    ADDR_COMP_FOCAL    = 8'h03,
    ADDR_SVC_INTERVAL  = 8'h04,
    ADDR_SVC_MAX_DEFER = 8'h05,
    ADDR_L2_HOLD       = 8'h06,
    ADDR_HOT_LIMIT     = 8'h07,
    ADDR_MASK_ADDR     = 8'h08,
    ADDR_MASK_DATA     = 8'h09,
    ADDR_MON_SEL       = 8'h0A,
    ADDR_MON_DATA_LO   = 8'h0B,
    ADDR_MON_DATA_HI   = 8'h0C,
    ADDR_HOT_INTERVAL  = 8'h0D,
    ADDR_FINE_EN       = 8'h20,
    ADDR_ACT_FINE_EN   = 8'h28
  } reg_addr_e;

  localparam logic [REG_ADDR_W-1:0] ADDR_SHADOW_BASE = 8'h10;
  localparam logic [REG_ADDR_W-1:0] ADDR_ACTIVE_BASE = 8'h18;

  // Where a read takes its data
  typedef enum logic [1:0] {
    SRC_PLAIN  = 2'd0,
    SRC_MASK   = 2'd1,
    SRC_MON_LO = 2'd2,
    SRC_MON_HI = 2'd3
  } read_src_e;

  typedef struct packed {
    logic                  valid;
    logic                  read;
    logic                  refused;
    read_src_e             src;
    logic                  invalid;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] data;
  } stage_t;

  // Voted configuration
  cfg_t             cfg;
  cfg_t             cfg_next;
  logic             cfg_we;
  logic [CFG_W-1:0] corr_bits;

  mel_tmr_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RESET_CFG)
  ) u_tmr (
      .clk   (clk),
      .rst_n (rst_n),
      .we_i  (cfg_we),
      .d_i   (cfg_next),
      .q_o   (cfg),
      .corr_o(corr_bits)
  );

  assign cfg_o = cfg;

  // Request decode
  logic                  req_write;
  logic                  req_read;
  logic [REG_ADDR_W-1:0] addr;
  logic [REG_DATA_W-1:0] wdata;
  logic                  shadow_locked;
  logic                  cur_idx;
  logic                  shadow_idx;
  logic                  is_epoch_field;
  logic                  is_active_field;
  logic                  is_shadow_field;
  logic [           2:0] field;

  assign req_write       = reg_req_i.valid && reg_req_i.write;
  assign req_read        = reg_req_i.valid && !reg_req_i.write;
  assign addr            = reg_req_i.addr;
  assign wdata           = reg_req_i.data;
  assign shadow_locked   = epoch_ctl_i.shadow_lock;
  assign cur_idx         = time_info_i.cur_idx;
  assign shadow_idx      = !cur_idx;
  assign is_epoch_field  = (addr[7:3] == ADDR_SHADOW_BASE[7:3]);
  assign is_active_field = (addr[7:3] == ADDR_ACTIVE_BASE[7:3]);
  assign is_shadow_field = is_epoch_field || addr == ADDR_FINE_EN;
  assign field           = addr[2:0];

  // Plain registers
  logic [       SRC_W-1:0] mask_src_q;
  logic                    mask_bank_q;
  logic                    mask_hot_q;
  logic                    mask_offset_q;
  logic [MASK_WADDR_W-1:0] mask_word_q;
  logic [       SRC_W+2:0] mon_sel_q;

  assign mon_sel_o = mon_sel_q;

  // Bank of the mask access
  // Strip groups have no hot or offset bank, and their mask logic looks at
  // neither flag, so we keep both kinds of access to a strip group number off
  // the bus and answer a read of a group in the build with zero here. Bits 6
  // and 5 together name no bank, so that access stays off the bus for every
  // source and reads as invalid.
  logic no_bank;
  logic off_bus;
  logic off_bus_zero;

  assign no_bank      = mask_hot_q && mask_offset_q;
  assign off_bus      = no_bank || ((mask_hot_q || mask_offset_q) && (mask_src_q >= SG_FIRST));
  assign off_bus_zero = off_bus && !no_bank && (mask_src_q < SG_END);

  // Write effect on the configuration
  logic write_ok;
  logic mask_write;
  logic mask_read;
  logic hot_restart;

  // The release copy goes first, because the lock is already clear in the
  // release_valid cycle and a write in that cycle must land on the copy.
  always_comb begin
    cfg_next = cfg;
    write_ok = 1'b0;

    if (epoch_ctl_i.release_valid) begin
      cfg_next.bank[epoch_ctl_i.release_idx] = cfg.bank[!epoch_ctl_i.release_idx];
    end

    if (req_write) begin
      unique case (addr)
        ADDR_COMP_GAMMA: begin
          cfg_next.glb.comp_gamma = wdata[COMP_W-1:0];
          write_ok = 1'b1;
        end
        ADDR_COMP_FOCAL: begin
          cfg_next.glb.comp_focal = wdata[COMP_W-1:0];
          write_ok = 1'b1;
        end
        ADDR_SVC_INTERVAL: begin
          cfg_next.glb.svc_interval = wdata;
          write_ok = 1'b1;
        end
        ADDR_SVC_MAX_DEFER: begin
          cfg_next.glb.svc_max_defer = wdata;
          write_ok = 1'b1;
        end
        ADDR_L2_HOLD: begin
          cfg_next.glb.l2_hold = wdata[L2_HOLD_W-1:0];
          write_ok = 1'b1;
        end
        ADDR_HOT_LIMIT: begin
          cfg_next.glb.hot_limit = wdata[HOT_LIMIT_W-1:0];
          write_ok = 1'b1;
        end
        ADDR_HOT_INTERVAL: begin
          if (wdata > 16'(HOT_INTERVAL_MAX)) begin
            cfg_next.glb.hot_interval = HOT_INTERVAL_W'(HOT_INTERVAL_MAX);
          end else begin
            cfg_next.glb.hot_interval = wdata[HOT_INTERVAL_W-1:0];
          end
          write_ok = 1'b1;
        end
        ADDR_MASK_ADDR, ADDR_MON_SEL: begin
          write_ok = 1'b1;
        end
        ADDR_MASK_DATA: begin
          write_ok = mask_hot_q || !shadow_locked;
        end
        ADDR_FINE_EN: begin
          if (!shadow_locked) begin
            cfg_next.bank[shadow_idx].fine_en = wdata[0];
            write_ok = 1'b1;
          end
        end
        default: begin
          if (is_epoch_field && !shadow_locked) begin
            write_ok = 1'b1;
            unique case (field)
              3'd0: cfg_next.bank[shadow_idx].latency = wdata[LAT_W-1:0];
              3'd1: cfg_next.bank[shadow_idx].window = wdata[WIN_W-1:0];
              3'd2: cfg_next.bank[shadow_idx].mode = mode_e'(wdata[1:0]);
              3'd3: cfg_next.bank[shadow_idx].lanes_m1 = wdata[1:0];
              3'd4: cfg_next.bank[shadow_idx].dfe = wdata[DFE_W-1:0];
              3'd5: begin
                if (wdata < 16'(SLICE_MIN)) begin
                  cfg_next.bank[shadow_idx].slice_len = SLICE_MIN;
                end else if (wdata > 16'(SLICE_MAX)) begin
                  cfg_next.bank[shadow_idx].slice_len = SLICE_MAX;
                end else begin
                  cfg_next.bank[shadow_idx].slice_len = wdata[SLICE_W-1:0];
                end
              end
              3'd6: cfg_next.bank[shadow_idx].self_delay = wdata[SELF_DELAY_W-1:0];
              default: cfg_next.bank[shadow_idx].self_holdoff = wdata[HOLDOFF_W-1:0];
            endcase
          end
        end
      endcase
    end
  end

  assign cfg_we      = (req_write && write_ok) || epoch_ctl_i.release_valid;
  assign mask_write  = req_write && write_ok && addr == ADDR_MASK_DATA && !off_bus;
  assign mask_read   = req_read && addr == ADDR_MASK_DATA && !off_bus;
  assign hot_restart = req_write && (addr == ADDR_HOT_LIMIT || addr == ADDR_HOT_INTERVAL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_src_q    <= '0;
      mask_bank_q   <= 1'b0;
      mask_hot_q    <= 1'b0;
      mask_offset_q <= 1'b0;
      mask_word_q   <= '0;
      mon_sel_q     <= '0;
    end else if (req_write) begin
      if (addr == ADDR_MASK_ADDR) begin
        mask_src_q    <= wdata[8+:SRC_W];
        mask_bank_q   <= wdata[7];
        mask_hot_q    <= wdata[6];
        mask_offset_q <= wdata[5];
        mask_word_q   <= wdata[MASK_WADDR_W-1:0];
      end
      if (addr == ADDR_MON_SEL) begin
        mon_sel_q <= wdata[SRC_W+2:0];
      end
    end
  end

  // Mask bus
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_req_o <= '0;
    end else begin
      mask_req_o.valid  <= mask_write || mask_read;
      mask_req_o.write  <= mask_write;
      mask_req_o.src    <= mask_src_q;
      mask_req_o.hot    <= mask_hot_q;
      mask_req_o.offset <= mask_offset_q;
      mask_req_o.bank   <= mask_write ? shadow_idx : mask_bank_q;
      mask_req_o.waddr  <= mask_word_q;
      mask_req_o.data   <= mask_write ? wdata : '0;
    end
  end

  // Hot-pixel interval
  mel_hot_timer #(
      .RESET_LIMIT(RESET_CFG.glb.hot_limit)
  ) u_hot_timer (
      .clk       (clk),
      .rst_n     (rst_n),
      .limit_i   (cfg.glb.hot_limit),
      .interval_i(cfg.glb.hot_interval),
      .restart_i (hot_restart),
      .hot_tick_o(hot_tick_o)
  );

  // Read data of plain registers
  epoch_cfg_t                  read_bank;
  logic       [REG_DATA_W-1:0] field_data;
  logic       [REG_DATA_W-1:0] read_data;
  logic                        read_invalid;
  read_src_e                   read_src;

  // From the release tick until the copy lands, the shadow fields read as
  // the active bank that they are about to hold
  logic                        releasing_q;
  logic                        copy_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      releasing_q <= 1'b0;
    end else begin
      releasing_q <= epoch_ctl_i.releasing;
    end
  end

  assign copy_ahead = releasing_q && epoch_ctl_i.releasing;
  assign read_bank  = (is_active_field || addr == ADDR_ACT_FINE_EN || copy_ahead) ?
      cfg.bank[cur_idx] : cfg.bank[shadow_idx];

  always_comb begin
    unique case (field)
      3'd0: field_data = 16'(read_bank.latency);
      3'd1: field_data = 16'(read_bank.window);
      3'd2: field_data = 16'(read_bank.mode);
      3'd3: field_data = 16'(read_bank.lanes_m1);
      3'd4: field_data = 16'(read_bank.dfe);
      3'd5: field_data = 16'(read_bank.slice_len);
      3'd6: field_data = 16'(read_bank.self_delay);
      default: field_data = 16'(read_bank.self_holdoff);
    endcase
  end

  always_comb begin
    read_data    = '0;
    read_invalid = 1'b0;
    read_src     = SRC_PLAIN;

    unique case (addr)
      ADDR_ID:            read_data = ID_VALUE;
      ADDR_STATUS: begin
        read_data[0]    = locked_i;
        read_data[1]    = cur_idx;
        read_data[2]    = shadow_locked;
        read_data[3]    = time_info_i.live[shadow_idx] && !epoch_ctl_i.releasing;
        read_data[15:8] = time_info_i.epoch_num[cur_idx];
      end
      ADDR_COMP_GAMMA:    read_data = 16'(cfg.glb.comp_gamma);
      ADDR_COMP_FOCAL:    read_data = 16'(cfg.glb.comp_focal);
      ADDR_SVC_INTERVAL:  read_data = cfg.glb.svc_interval;
      ADDR_SVC_MAX_DEFER: read_data = cfg.glb.svc_max_defer;
      ADDR_L2_HOLD:       read_data = 16'(cfg.glb.l2_hold);
      ADDR_HOT_LIMIT:     read_data = 16'(cfg.glb.hot_limit);
      ADDR_HOT_INTERVAL:  read_data = 16'(cfg.glb.hot_interval);
      ADDR_FINE_EN, ADDR_ACT_FINE_EN: begin
        read_data = 16'(read_bank.fine_en);
      end
      ADDR_MASK_ADDR: begin
        read_data[8+:SRC_W]         = mask_src_q;
        read_data[7]                = mask_bank_q;
        read_data[6]                = mask_hot_q;
        read_data[5]                = mask_offset_q;
        read_data[MASK_WADDR_W-1:0] = mask_word_q;
      end
      ADDR_MASK_DATA: begin
        // Accesses kept off the bus answer as plain registers
        if (off_bus) begin
          read_invalid = !off_bus_zero;
        end else begin
          read_src = SRC_MASK;
        end
      end
      ADDR_MON_SEL:       read_data = 16'(mon_sel_q);
      ADDR_MON_DATA_LO:   read_src = SRC_MON_LO;
      ADDR_MON_DATA_HI:   read_src = SRC_MON_HI;
      default: begin
        if (is_epoch_field || is_active_field) begin
          read_data = field_data;
        end else begin
          read_invalid = 1'b1;
        end
      end
    endcase
  end

  // Read pipeline
  stage_t             stage1_q;
  stage_t             stage2_q;
  stage_t             stage3_q;
  stage_t             with_monitor;
  // Only the payload of the last stage reaches the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t             with_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // mon_value_i lags mon_sel by two cycles, so the value taken in stage 2 is
  // the counter as it stood in the cycle of the request. A low-half read also
  // keeps the whole counter, and the high half is always read from that copy
  // so that the two halves belong together.
  logic   [CNT_W-1:0] mon_snapshot_q;
  logic               snapshot_take;

  assign snapshot_take = stage2_q.valid && stage2_q.read && stage2_q.src == SRC_MON_LO;

  always_comb begin
    with_monitor = stage2_q;
    if (stage2_q.src == SRC_MON_LO) begin
      with_monitor.data = mon_value_i[15:0];
    end else if (stage2_q.src == SRC_MON_HI) begin
      with_monitor.data = 16'(mon_snapshot_q[CNT_W-1:16]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_snapshot_q <= '0;
    end else if (snapshot_take) begin
      mon_snapshot_q <= mon_value_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= '0;
      stage2_q <= '0;
      stage3_q <= '0;
    end else begin
      stage1_q.valid   <= reg_req_i.valid;
      stage1_q.read    <= req_read;
      stage1_q.refused <= req_write && !write_ok;
      stage1_q.src     <= read_src;
      stage1_q.invalid <= read_invalid;
      stage1_q.addr    <= addr;
      stage1_q.data    <= read_data;
      stage2_q         <= stage1_q;
      stage3_q         <= with_monitor;
    end
  end

  // Mask readback arrives two cycles after the bus request
  always_comb begin
    with_mask = stage3_q;
    if (stage3_q.src == SRC_MASK) begin
      with_mask.data    = mask_rsp_i.valid ? mask_rsp_i.data : '0;
      with_mask.invalid = !mask_rsp_i.valid;
    end
  end

  // Response FIFO
  reg_read_word_t       rsp_word;
  logic                 rsp_push;
  logic                 rsp_ready;
  word_t                rsp_out;
  // Fullness is taken from wr_ready_o, so the count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [2:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rsp_word         = '0;
    rsp_word.wtype   = WT_REG_READ;
    rsp_word.addr    = with_mask.addr;
    rsp_word.invalid = with_mask.invalid;
    rsp_word.data    = with_mask.data;
  end

  // A read that finds the FIFO full is dropped rather than held, because the
  // pipeline behind it cannot stall.
  assign rsp_push = stage3_q.valid && stage3_q.read && rsp_ready;

  mel_fifo #(
      .T    (word_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid_i(rsp_push),
      .wr_ready_o(rsp_ready),
      .wr_data_i (word_t'(rsp_word)),
      .rd_valid_o(rd_valid_o),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rsp_out),
      .count_o   (rsp_count)
  );

  assign rd_word_o = rsp_out;

  // Refused accesses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_write_o <= 1'b0;
    end else begin
      refused_write_o <= stage3_q.valid && (stage3_q.refused || (stage3_q.read && !rsp_ready));
    end
  end

  // Corrected bits, counted per 16-bit chunk and then summed
  logic [NUM_CHUNKS*CHUNK_W-1:0] corr_padded;
  logic [                   4:0] chunk_count_q[NUM_CHUNKS];

  assign corr_padded = (NUM_CHUNKS * CHUNK_W)'(corr_bits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHUNKS; c++) begin
        chunk_count_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHUNKS; c++) begin
        chunk_count_q[c] <= 5'($countones(corr_padded[c*CHUNK_W+:CHUNK_W]));
      end
    end
  end

  logic [15:0] corr_total;

  always_comb begin
    corr_total = '0;
    for (int c = 0; c < NUM_CHUNKS; c++) begin
      corr_total = corr_total + 16'(chunk_count_q[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_corr_o <= '0;
    end else begin
      tmr_corr_o <= (corr_total > 16'd255) ? 8'd255 : corr_total[7:0];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (NUM_SRC <= NUM_SRC_MAX && NUM_DC <= NUM_DC_MAX && NUM_SG <= NUM_SG_MAX)
    else $fatal(1, "mel_config: source counts out of range");
    assert (RESET_CFG.glb.hot_interval <= HOT_INTERVAL_W'(HOT_INTERVAL_MAX))
    else $fatal(1, "mel_config: reset HOT_INTERVAL above its clamp");
  end

  a_release_announced :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_ctl_i.release_valid |-> epoch_ctl_i.releasing && $past(
      epoch_ctl_i.shadow_lock
  ));

  a_release_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_ctl_i.release_valid && !(req_write && write_ok && is_shadow_field) |=>
      cfg_o.bank[0] == cfg_o.bank[1]);

  a_write_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    epoch_ctl_i.release_valid && req_write && is_shadow_field |-> write_ok);

  a_snapshot_only_on_low_read :
  assert property (@(posedge clk) disable iff (!rst_n) !snapshot_take |=> $stable(mon_snapshot_q));

  a_mask_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    mask_rsp_i.valid |-> stage3_q.valid && stage3_q.src == SRC_MASK);

  a_slice_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_o.bank[0].slice_len inside {[SLICE_MIN : SLICE_MAX]}
    && cfg_o.bank[1].slice_len inside {[SLICE_MIN : SLICE_MAX]});

  a_l2_hold_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && addr == ADDR_L2_HOLD |-> write_ok);

  a_l2_hold_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage1_q.valid && stage1_q.read && stage1_q.addr == ADDR_L2_HOLD |->
      !stage1_q.invalid && stage1_q.data == 16'($past(
      cfg_o.glb.l2_hold
  )));

  a_hot_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && (addr == ADDR_HOT_LIMIT || addr == ADDR_HOT_INTERVAL
      || (addr == ADDR_MASK_DATA && mask_hot_q)) |-> write_ok);

  a_hot_limit_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && addr == ADDR_HOT_LIMIT |=> cfg_o.glb.hot_limit == $past(
      wdata[HOT_LIMIT_W-1:0]
  ));

  a_hot_interval_clamp :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && addr == ADDR_HOT_INTERVAL |=> 16'(cfg_o.glb.hot_interval) == ($past(
      wdata
  ) > 16'(HOT_INTERVAL_MAX) ? 16'(HOT_INTERVAL_MAX) : $past(
      wdata
  )));

  a_hot_interval_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_o.glb.hot_interval <= HOT_INTERVAL_W'(HOT_INTERVAL_MAX));

  a_hot_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage1_q.valid && stage1_q.read && stage1_q.src == SRC_PLAIN &&
      (stage1_q.addr == ADDR_HOT_LIMIT || stage1_q.addr == ADDR_HOT_INTERVAL) |->
      !stage1_q.invalid && stage1_q.data == ((stage1_q.addr == ADDR_HOT_LIMIT) ? 16'($past(
      cfg_o.glb.hot_limit
  )) : 16'($past(
      cfg_o.glb.hot_interval
  ))));

  a_hot_restart_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    hot_restart |-> ##2 hot_tick_o.clear && hot_tick_o.limit == $past(
      cfg_o.glb.hot_limit
  ));

  a_hot_never_to_strip :
  assert property (@(posedge clk) disable iff (!rst_n)
    mask_req_o.valid && mask_req_o.hot |-> mask_req_o.src < SG_FIRST);

  a_hot_strip_no_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req_i.valid && addr == ADDR_MASK_DATA && mask_hot_q && mask_src_q >= SG_FIRST |=>
      !mask_req_o.valid);

  a_strip_bank_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_read && addr == ADDR_MASK_DATA && (mask_hot_q != mask_offset_q)
      && mask_src_q >= SG_FIRST && mask_src_q < SG_END |=> stage1_q.src == SRC_PLAIN
      && !stage1_q.invalid && stage1_q.data == '0);

  a_mask_bus_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req_i.valid && addr == ADDR_MASK_DATA && !mask_hot_q && !mask_offset_q
      && (req_read || write_ok) |=> mask_req_o.valid && !mask_req_o.hot && !mask_req_o.offset);

  // Offset bank
  a_offset_never_to_strip :
  assert property (@(posedge clk) disable iff (!rst_n)
    mask_req_o.valid && mask_req_o.offset |-> mask_req_o.src < SG_FIRST && !mask_req_o.hot);

  a_offset_write_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    mask_req_o.valid && mask_req_o.write && mask_req_o.offset |-> $past(
      !shadow_locked
  ));

  a_offset_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && addr == ADDR_MASK_DATA && mask_offset_q && !mask_hot_q |->
      write_ok == !shadow_locked);

  a_offset_bus_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req_i.valid && addr == ADDR_MASK_DATA && mask_offset_q && !mask_hot_q
      && mask_src_q < SG_FIRST && (req_read || write_ok) |=> mask_req_o.valid
      && mask_req_o.offset && mask_req_o.bank == $past(
      req_write ? shadow_idx : mask_bank_q
  ));

  a_no_bank_off_bus :
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req_i.valid && addr == ADDR_MASK_DATA && mask_hot_q && mask_offset_q |=>
      !mask_req_o.valid && !stage1_q.refused && (!stage1_q.read
      || (stage1_q.src == SRC_PLAIN && stage1_q.invalid && stage1_q.data == '0)));

  // FINE_EN
  a_fine_en_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && addr == ADDR_FINE_EN && shadow_locked |-> !write_ok ##1 (cfg_o.bank == $past(
      cfg_o.bank
  )));

  a_fine_en_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && addr == ADDR_FINE_EN && !shadow_locked |=> cfg_o.bank[$past(
      shadow_idx
  )].fine_en == $past(
      wdata[0]
  ));

  a_fine_en_active_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_write && addr == ADDR_ACT_FINE_EN && !epoch_ctl_i.release_valid |-> !write_ok ##1 (cfg_o == $past(
      cfg_o
  )));

  a_fine_en_readback :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage1_q.valid && stage1_q.read && (stage1_q.addr == ADDR_FINE_EN
      || stage1_q.addr == ADDR_ACT_FINE_EN) |-> !stage1_q.invalid
      && stage1_q.data[REG_DATA_W-1:1] == '0);

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_word_o
  ));
`endif

endmodule
