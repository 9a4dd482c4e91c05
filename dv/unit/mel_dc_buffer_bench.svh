// Ports, instance and run bookkeeping of the mel_dc_buffer unit testbenches.
// The includer declares ClockHalf, SrcId and rst_n first.

  // DUT ports
  logic       clk = 1'b0;
  logic       col_valid;
  logic       col_ready;
  col_hit_t   col_hit;
  time_info_t time_info;
  src_cfg_t   src_cfg;
  bcast_t     bcast;
  horizon_t   horizon;
  release_t   rel;
  hot_tick_t  hot_tick;
  logic       ne;
  logic       credit;
  rq_word_t   rq_word;
  logic       rq_valid;
  logic       rq_pop;
  mask_req_t  mask_req;
  mask_rsp_t  mask_rsp;
  src_evt_t   evt;

  mel_dc_buffer #(
      .SRC_ID(SrcId),
      .hit_t (col_hit_t),
      .rq_t  (rq_word_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .col_valid_i(col_valid),
      .col_ready_o(col_ready),
      .col_hit_i  (col_hit),
      .time_info_i(time_info),
      .src_cfg_i  (src_cfg),
      .bcast_i    (bcast),
      .horizon_i  (horizon),
      .release_i  (rel),
      .hot_tick_i (hot_tick),
      .ne_o       (ne),
      .credit_o   (credit),
      .rq_word_o  (rq_word),
      .rq_valid_o (rq_valid),
      .rq_pop_i   (rq_pop),
      .mask_req_i (mask_req),
      .mask_rsp_o (mask_rsp),
      .evt_o      (evt)
  );

  always #(ClockHalf) clk = ~clk;

  // Run settings and errors
  string test_name;
  int    seed;
  int    run_cycles;
  int    cycle;
  int    errors;

  function automatic void read_settings();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void require(string name, int value);
    if (value == 0) fail($sformatf("corner %s never reached", name));
    else $display("COVER %s %0d", name, value);
  endfunction

  function automatic void finish_run();
    if (errors == 0) $display("RESULT PASS %s seed %0d", test_name, seed);
    else $display("RESULT FAIL %s seed %0d (%0d errors)", test_name, seed, errors);
    $finish;
  endfunction
