# ============================================================================
# sched_fair.sby: scheduler overtake bound, four channels
# ============================================================================
# Run by make formal, which writes the four-channel copy of sal_pkg named by
# SAL_FORMAL_PKG. The prove task checks the harness properties without a depth
# bound (k-induction of length 8, closed by the harness invariants). The
# scheduler task proves the scheduler's own properties under the same retire
# timing, also without a depth bound (PDR). The cover task needs 48 cycles,
# because the last channel must wait for three picks after its first rate
# credit.

[tasks]
prove
scheduler
cover

[options]
prove: mode prove
prove: depth 8
scheduler: mode prove
cover: mode cover
cover: depth 50
timeout 900

[engines]
prove: smtbmc yices
scheduler: abc pdr
cover: smtbmc boolector

[script]
read_slang -DFORMAL --top fv_sal_sched_fair sal_pkg.sv sal_rr_arbiter.sv sal_scheduler.sv fv_sal_sched_fair.sv
prep -top fv_sal_sched_fair
prove: chformal -assert -remove c:u_scheduler.*
scheduler: chformal -assert -remove c:* c:u_scheduler.* %d

[files]
sal_pkg.sv ${SAL_FORMAL_PKG}
rtl/common/sal_rr_arbiter.sv
rtl/sal_scheduler.sv
dv/formal/fv_sal_sched_fair.sv
