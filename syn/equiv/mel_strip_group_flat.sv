// Strip group with vector ports for the equivalence check
//
// The same file wraps the reference RTL and the working tree. Struct ports
// that both sides share pass through as vectors. The mask request and the
// source configuration gained fields with fine time, so we build them member
// by member, and the layout checks at the end stop the elaboration if either
// struct holds a bit that no port or tie below drives.
module mel_strip_group_flat
  import mel_pkg::*;
#(
    parameter int unsigned SRC_ID = NUM_DC_MAX
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     strip_valid_i,
    output logic                                     strip_ready_o,
    input  logic [$bits(strip_hit_t)-1:0]            strip_hit_i,
    input  logic [     STRIPS_PER_SG-1:0]            strip_prompt_i,
    output logic                                     prompt_o,
    input  logic [$bits(time_info_t)-1:0]            time_info_i,
    input  logic [                   1:0]            cfg_live_i,
    input  logic [                   1:0][DFE_W-1:0] cfg_dfe_i,
    input  logic [                   1:0]            cfg_fine_en_i,
    input  logic [    $bits(bcast_t)-1:0]            bcast_i,
    input  logic [  $bits(horizon_t)-1:0]            horizon_i,
    input  logic [  $bits(release_t)-1:0]            release_i,
    output logic                                     ne_o,
    output logic                                     credit_o,
    output logic [  $bits(rq_word_t)-1:0]            rq_word_o,
    output logic                                     rq_valid_o,
    input  logic                                     rq_pop_i,
    input  logic                                     mask_valid_i,
    input  logic                                     mask_write_i,
    input  logic [             SRC_W-1:0]            mask_src_i,
    input  logic                                     mask_hot_i,
    input  logic                                     mask_bank_i,
    input  logic [      MASK_WADDR_W-1:0]            mask_waddr_i,
    input  logic [       MASK_WORD_W-1:0]            mask_data_i,
    output logic [ $bits(mask_rsp_t)-1:0]            mask_rsp_o,
    output logic [  $bits(src_evt_t)-1:0]            evt_o
);

  localparam int unsigned CFG_SHARED_W = 2 + 2 * DFE_W;
  localparam int unsigned MASK_SHARED_W = 4 + SRC_W + MASK_WADDR_W + MASK_WORD_W;
  localparam bit HAS_FINE_EN = $bits(src_cfg_t) > CFG_SHARED_W;
  localparam bit HAS_OFFSET = $bits(mask_req_t) > MASK_SHARED_W;

  // Source configuration
  src_cfg_t src_cfg;

  assign src_cfg.live = cfg_live_i;
  assign src_cfg.dfe  = cfg_dfe_i;

  // FINE_EN stays a free input, because a strip group must ignore it. On RTL
  // before fine time the input is left unused.
  if (HAS_FINE_EN) begin : g_fine_en
    assign src_cfg.fine_en = cfg_fine_en_i;
  end

  // Mask request
  mask_req_t mask_req;

  assign mask_req.valid = mask_valid_i;
  assign mask_req.write = mask_write_i;
  assign mask_req.src   = mask_src_i;
  assign mask_req.hot   = mask_hot_i;
  assign mask_req.bank  = mask_bank_i;
  assign mask_req.waddr = mask_waddr_i;
  assign mask_req.data  = mask_data_i;

  // The offset flag is held at 0, because the configuration unit keeps offset
  // accesses to strip-group numbers off the mask bus (interface
  // specification, Region offsets).
  if (HAS_OFFSET) begin : g_offset
    assign mask_req.offset = 1'b0;
  end

  mel_strip_group #(
      .SRC_ID(SRC_ID)
  ) u_strip_group (
      .clk           (clk),
      .rst_n         (rst_n),
      .strip_valid_i (strip_valid_i),
      .strip_ready_o (strip_ready_o),
      .strip_hit_i   (strip_hit_t'(strip_hit_i)),
      .strip_prompt_i(strip_prompt_i),
      .prompt_o      (prompt_o),
      .time_info_i   (time_info_t'(time_info_i)),
      .src_cfg_i     (src_cfg),
      .bcast_i       (bcast_t'(bcast_i)),
      .horizon_i     (horizon_t'(horizon_i)),
      .release_i     (release_t'(release_i)),
      .ne_o          (ne_o),
      .credit_o      (credit_o),
      .rq_word_o     (rq_word_o),
      .rq_valid_o    (rq_valid_o),
      .rq_pop_i      (rq_pop_i),
      .mask_req_i    (mask_req),
      .mask_rsp_o    (mask_rsp_o),
      .evt_o         (evt_o)
  );

  // Layout checks
  if ($bits(src_cfg_t) != CFG_SHARED_W + (HAS_FINE_EN ? 2 : 0)) begin : g_cfg_layout
    $error("src_cfg_t has fields that the wrapper does not drive");
  end
  if ($bits(mask_req_t) != MASK_SHARED_W + (HAS_OFFSET ? 1 : 0)) begin : g_mask_layout
    $error("mask_req_t has fields that the wrapper does not drive");
  end

endmodule
