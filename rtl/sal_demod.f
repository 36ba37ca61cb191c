// ============================================================================
// sal_demod.f: source list of the demodulator, in compile order
// ============================================================================
rtl/sal_pkg.sv
-f rtl/common/common.f
rtl/sal_ingress.sv
rtl/sal_t2_fifo.sv
rtl/sal_fe_pass.sv
rtl/sal_frontend.sv
rtl/sal_scheduler.sv
rtl/sal_context.sv
rtl/sal_eq_filter_lane.sv
rtl/sal_eq_update_lane.sv
rtl/sal_error_power.sv
rtl/sal_stop_and_go.sv
rtl/sal_equalizer.sv
rtl/sal_phasor.sv
rtl/sal_slicer.sv
rtl/sal_trial_slicer.sv
rtl/sal_detector.sv
rtl/sal_phase_loop.sv
rtl/sal_lock_detector.sv
rtl/sal_twiddle_rom.sv
rtl/sal_freq_search.sv
rtl/sal_search_capture.sv
rtl/sal_carrier_headers.sv
rtl/sal_carrier.sv
rtl/sal_egress.sv
rtl/sal_admission.sv
rtl/sal_control_regs.sv
rtl/sal_counters.sv
rtl/sal_control.sv
rtl/sal_demod.sv
