# bounded depths: fixed priority and rate monotonic 10 steps, EDF 7 steps, step 0 in reset
# induct is k-induction over the same properties with the lemmas, 6 steps
# cover finds the first step of a preemption request and of a standby choice
[tasks]
prove
induct
bmc_fp
bmc_rm
bmc_edf
cover

[options]
prove: mode prove
prove: timeout 480
induct: mode prove
induct: depth 6
bmc_fp: mode bmc
bmc_fp: depth 10
bmc_rm: mode bmc
bmc_rm: depth 10
bmc_edf: mode bmc
bmc_edf: depth 7
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
induct: smtbmc yices
bmc_fp: abc bmc3
bmc_rm: abc bmc3
bmc_edf: abc bmc3
cover: smtbmc yices

[script]
induct: read_slang -U SYNTHESIS mar_pkg.sv mar_ram_1r1w.sv mar_sched_queue.sv mar_sched_release.sv mar_sched_first.sv mar_sched_order.sv mar_sched_decide.sv mar_sched_budget.sv mar_sched.sv mar_sched_formal.sv --top mar_sched_formal
prove: read_slang -U SYNTHESIS mar_pkg.sv mar_ram_1r1w.sv mar_sched_queue.sv mar_sched_release.sv mar_sched_first.sv mar_sched_order.sv mar_sched_decide.sv mar_sched_budget.sv mar_sched.sv mar_sched_formal.sv --top mar_sched_formal
bmc_fp: read_slang -U SYNTHESIS -D PROOF_DISC=0 mar_pkg.sv mar_ram_1r1w.sv mar_sched_queue.sv mar_sched_release.sv mar_sched_first.sv mar_sched_order.sv mar_sched_decide.sv mar_sched_budget.sv mar_sched.sv mar_sched_formal.sv --top mar_sched_formal
bmc_rm: read_slang -U SYNTHESIS -D PROOF_DISC=1 mar_pkg.sv mar_ram_1r1w.sv mar_sched_queue.sv mar_sched_release.sv mar_sched_first.sv mar_sched_order.sv mar_sched_decide.sv mar_sched_budget.sv mar_sched.sv mar_sched_formal.sv --top mar_sched_formal
bmc_edf: read_slang -U SYNTHESIS -D PROOF_DISC=2 mar_pkg.sv mar_ram_1r1w.sv mar_sched_queue.sv mar_sched_release.sv mar_sched_first.sv mar_sched_order.sv mar_sched_decide.sv mar_sched_budget.sv mar_sched.sv mar_sched_formal.sv --top mar_sched_formal
cover: read_slang -U SYNTHESIS -D PROOF_DISC=0 -D PROOF_COVER mar_pkg.sv mar_ram_1r1w.sv mar_sched_queue.sv mar_sched_release.sv mar_sched_first.sv mar_sched_order.sv mar_sched_decide.sv mar_sched_budget.sv mar_sched.sv mar_sched_formal.sv --top mar_sched_formal
prep -top mar_sched_formal
async2sync

[files]
mar_pkg.sv
mar_ram_1r1w.sv
mar_sched_queue.sv
mar_sched_release.sv
mar_sched_first.sv
mar_sched_order.sv
mar_sched_decide.sv
mar_sched_budget.sv
mar_sched.sv
mar_sched_formal.sv
