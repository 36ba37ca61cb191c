// ============================================================================
// common.f: source list of the shared building blocks
// ============================================================================
rtl/common/sal_reset_sync.sv
rtl/common/sal_fifo.sv
rtl/common/sal_rr_arbiter.sv
rtl/common/sal_ram_1r1w.sv
rtl/common/sal_cordic_stage.sv
