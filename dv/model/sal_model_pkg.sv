// ============================================================================
// sal_model_pkg.sv: bit-exact transaction model of one channel
// ============================================================================

package sal_model_pkg;

  import sal_pkg::*;

  // ==========================================================================
  // Register reset values
  // ==========================================================================
  localparam int unsigned RESET_AGC_TARGET = 320000;
  localparam int unsigned RESET_LOCK_VAR = 10240;
  localparam int unsigned RESET_UNLOCK_VAR = 49152;
  localparam int unsigned RESET_LOCK_PWR = 81920;
  localparam int unsigned RESET_UNLOCK_PWR = 524288;
  localparam int unsigned RESET_PLATEAU_SHIFT = 4;
  localparam int unsigned RESET_ACQ_TIMEOUT = 64;
  localparam int unsigned RESET_SAT_LIMIT = 64;
  localparam int unsigned RESET_BLOCK_TIMEOUT = 1024;
  localparam int unsigned RESET_AGC_FAST_LEN = 256;
  localparam int unsigned RESET_AGC_FAST_SHIFT = 10;
  localparam int unsigned RESET_EQ_HOLD = 256;
  localparam int unsigned RESET_PLATEAU_ARM = 12288;
  localparam int unsigned RESET_PLATEAU_HORIZON = 4;
  localparam int unsigned RESET_SEARCH_EN = 1;
  localparam int unsigned RESET_SEARCH_START = 256;

  localparam logic [31:0] RESET_CFG0 = 32'h0121_0000;
  localparam logic [31:0] RESET_CFG1 = 32'h0700_100F;
  localparam logic [31:0] RESET_CFG2 = 32'h0701_0A04;
  localparam logic [31:0] RESET_FRONT = 32'h0010_080E;

  // Shadow words CFG0 to CFG2 as the channel applies them
  function automatic chan_cfg_t model_decode_cfg(input logic [31:0] cfg0, input logic [31:0] cfg1,
                                                 input logic [31:0] cfg2);
    chan_cfg_t cfg;
    cfg.rate = cfg0[15:0];
    cfg.qam = qam_e'(cfg0[18:16]);
    cfg.loop_mode = loop_mode_e'(cfg0[21:20]);
    cfg.auto_reacq = cfg0[24];
    cfg.mu_acq = cfg1[4:0];
    cfg.mu_trk = cfg1[12:8];
    cfg.leak = cfg1[19:16];
    cfg.ref_tap = cfg1[24+:TAP_IDX_W];
    cfg.loop_kp = cfg2[3:0];
    cfg.loop_ki = cfg2[12:8];
    cfg.acq_kp = cfg2[19:16];
    cfg.acq_ki = cfg2[28:24];
    return cfg;
  endfunction

  function automatic chan_cfg_t model_reset_cfg();
    return model_decode_cfg(RESET_CFG0, RESET_CFG1, RESET_CFG2);
  endfunction

  // FRONT word, with the partition left at zero
  function automatic chan_static_t model_decode_front(input logic [31:0] front);
    chan_static_t stat;
    stat = '0;
    stat.agc_shift = front[4:0];
    stat.tr_kp = front[12:8];
    stat.tr_ki = front[20:16];
    return stat;
  endfunction

  function automatic chan_static_t model_reset_static();
    return model_decode_front(RESET_FRONT);
  endfunction

  function automatic global_cfg_t model_reset_global();
    global_cfg_t glb;
    glb.agc_target = AGC_TARGET_W'(RESET_AGC_TARGET);
    glb.lock_var = 24'(RESET_LOCK_VAR);
    glb.unlock_var = 26'(RESET_UNLOCK_VAR);
    glb.lock_pwr = 28'(RESET_LOCK_PWR);
    glb.unlock_pwr = 30'(RESET_UNLOCK_PWR);
    glb.plateau_shift = 4'(RESET_PLATEAU_SHIFT);
    glb.sat_limit = 16'(RESET_SAT_LIMIT);
    glb.acq_timeout = 8'(RESET_ACQ_TIMEOUT);
    glb.block_timeout = 16'(RESET_BLOCK_TIMEOUT);
    glb.agc_fast_len = AID_COUNT_W'(RESET_AGC_FAST_LEN);
    glb.agc_fast_shift = 5'(RESET_AGC_FAST_SHIFT);
    glb.eq_hold = AID_COUNT_W'(RESET_EQ_HOLD);
    glb.plateau_arm = PLATEAU_ARM_W'(RESET_PLATEAU_ARM);
    glb.plateau_horizon = 3'(RESET_PLATEAU_HORIZON);
    glb.search_en = 1'(RESET_SEARCH_EN);
    glb.search_ring = 1'b0;
    glb.search_start = SEARCH_START_W'(RESET_SEARCH_START);
    return glb;
  endfunction

  `include "sal_model_math.svh"
  `include "sal_search_model.svh"
  `include "sal_fe_model.svh"
  `include "sal_engine_model.svh"
  `include "sal_chan_model.svh"

endpackage
