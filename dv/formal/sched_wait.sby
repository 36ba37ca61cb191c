# ============================================================================
# sched_wait.sby: scheduler eligible-to-issue wait bound, four channels
# ============================================================================
# Run by make formal, which writes the four-channel copy of sal_pkg named by
# SAL_FORMAL_PKG. The prove task is unbounded (PDR). The cover task needs 71
# cycles, because a channel earns its first rate credit after 38.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 72
timeout 900

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -DFORMAL --top fv_sal_scheduler sal_pkg.sv sal_rr_arbiter.sv sal_scheduler.sv fv_sal_scheduler.sv
prep -top fv_sal_scheduler

[files]
sal_pkg.sv ${SAL_FORMAL_PKG}
rtl/common/sal_rr_arbiter.sv
rtl/sal_scheduler.sv
dv/formal/fv_sal_scheduler.sv
