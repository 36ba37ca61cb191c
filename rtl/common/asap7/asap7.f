// ============================================================================
// asap7.f: simulation models of the ASAP7 register-file macros
// ============================================================================
rtl/common/asap7/sal_regfile_model.sv
rtl/common/asap7/fakeregfile_64x64.sv
rtl/common/asap7/fakeregfile_128x64.sv
