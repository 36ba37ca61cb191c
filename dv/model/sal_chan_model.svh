// ============================================================================
// sal_chan_model.svh: one channel from raw samples to symbols
// ============================================================================

class sal_chan_model;

  sal_fe_model fe;
  sal_engine_model engine;
  t2_t t2_queue[$];
  global_cfg_t glb;
  chan_cfg_t cfg;

  // Requests for the next symbol, and requests keyed by symbol index
  bit cfg_due;
  chan_cfg_t cfg_next;
  init_e init_due;
  chan_cfg_t cfg_at[longint unsigned];
  init_e init_at[longint unsigned];
  sal_deposit_t deposit_at[longint unsigned];

  // Symbols processed since the last reset, so also the next symbol's index
  longint unsigned symbols;

  function new(input chan_static_t stat, input global_cfg_t new_glb, input chan_cfg_t new_cfg);
    glb = new_glb;
    cfg = new_cfg;
    fe = new(
        32'(glb.agc_target),
        32'(stat.agc_shift),
        32'(stat.tr_kp),
        32'(stat.tr_ki),
        32'(glb.agc_fast_len),
        32'(glb.agc_fast_shift)
    );
    engine = new();
    engine.set_cfg(cfg);
    reset();
  endfunction

  // Per-channel reset or enable: front end, T/2 queue and a full initialization
  function void reset();
    fe.reset();
    t2_queue.delete();
    cfg_due  = 1'b0;
    init_due = INIT_FULL;
    cfg_at.delete();
    init_at.delete();
    deposit_at.delete();
    symbols = 0;
  endfunction

  // ==========================================================================
  // Requests
  // ==========================================================================
  function void apply_cfg(input chan_cfg_t new_cfg);
    cfg_due  = 1'b1;
    cfg_next = new_cfg;
  endfunction

  function void apply_init(input init_e kind);
    if (kind == INIT_FULL || init_due == INIT_NONE) begin
      init_due = kind;
    end
  endfunction

  function void schedule_cfg(input chan_cfg_t new_cfg, input longint unsigned index);
    cfg_at[index] = new_cfg;
  endfunction

  function void schedule_init(input init_e kind, input longint unsigned index);
    if (!init_at.exists(index) || kind == INIT_FULL) begin
      init_at[index] = kind;
    end
  endfunction

  function void set_global(input global_cfg_t new_glb);
    glb = new_glb;
    fe.set_global(glb);
  endfunction

  // ==========================================================================
  // Deposits and reads between symbols
  // ==========================================================================
  // A deposit for symbol index lands after the configuration and any
  // initialization of that pick, just before the symbol is processed.
  function void schedule_deposit(input sal_deposit_t value, input longint unsigned index);
    deposit_at[index] = value;
  endfunction

  function void deposit(input sal_deposit_t value);
    engine.deposit(value);
  endfunction

  function void read_taps(output tap_t taps[MODEL_TAPS]);
    engine.read_taps(taps);
  endfunction

  function void write_taps(input tap_t taps[MODEL_TAPS]);
    engine.write_taps(taps);
  endfunction

  function void write_phase(input logic [PHASE_W-1:0] theta, input logic [PHASE_W-1:0] integ);
    engine.write_phase(theta, integ);
  endfunction

  function chan_state_t state();
    return engine.state();
  endfunction

  // ==========================================================================
  // Data path
  // ==========================================================================
  function void push_sample(input int i, input int q, ref sal_eng_result_t results[$]);
    t2_t older;
    t2_t newer;
    fe.push_sample(i, q, t2_queue);
    while (t2_queue.size() >= 2) begin
      older = t2_queue.pop_front();
      newer = t2_queue.pop_front();
      results.push_back(push_pair(older, newer));
    end
  endfunction

  // One symbol from a T/2 pair, applying what is due at its pick
  function sal_eng_result_t push_pair(input t2_t older, input t2_t newer);
    sal_eng_result_t result;
    init_e applied;

    if (cfg_at.exists(symbols)) begin
      apply_cfg(cfg_at[symbols]);
      cfg_at.delete(symbols);
    end
    if (init_at.exists(symbols)) begin
      apply_init(init_at[symbols]);
      init_at.delete(symbols);
    end

    // The configuration switches first, so an initialization at the same
    // pick takes the new reference tap and loop mode.
    if (cfg_due) begin
      if (cfg_next.loop_mode != cfg.loop_mode || cfg_next.qam != cfg.qam) begin
        apply_init(INIT_REACQ);
      end
      cfg = cfg_next;
      engine.set_cfg(cfg);
      cfg_due = 1'b0;
    end
    applied = init_due;
    if (applied != INIT_NONE) begin
      engine.init(applied, int'(cfg.ref_tap));
      init_due = INIT_NONE;
    end
    if (deposit_at.exists(symbols)) begin
      engine.deposit(deposit_at[symbols]);
      deposit_at.delete(symbols);
    end

    result = engine.symbol(older, newer, glb);
    result.index = symbols;
    result.init = applied;
    symbols++;

    if (result.declare && cfg.auto_reacq) begin
      apply_init(INIT_REACQ);
    end
    return result;
  endfunction

endclass
