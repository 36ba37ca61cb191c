# ============================================================================
# ctx_owner.sby: context rows and state written only by their owner
# ============================================================================
# Run by make formal, which writes the four-channel copy of sal_pkg named by
# SAL_FORMAL_PKG. The prove task is unbounded (k-induction of length 8, closed
# by the harness invariants).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 36
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc boolector

[script]
read_slang -DFORMAL --top fv_sal_context sal_pkg.sv sal_ram_1r1w.sv sal_context.sv fv_sal_context.sv
prep -top fv_sal_context

[files]
sal_pkg.sv ${SAL_FORMAL_PKG}
rtl/common/sal_ram_1r1w.sv
rtl/sal_context.sv
dv/formal/fv_sal_context.sv
